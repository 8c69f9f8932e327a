// One-read one-write RAM wrapper with registered read data
module blx_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 24
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);

  // Macro choice and tiling
  localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  // Areas in hundredths of um2, the macros' from their Liberty and a flop bit with its write
  // enable and share of the read select as measured on the sample tiles
  localparam int MACRO_AREA = (MACRO_DEPTH == 32) ? 8241 : (MACRO_DEPTH == 64) ? 22932 : 27519;
  localparam int FLOP_BIT_AREA = 54;
  localparam int MACRO_MIN_BITS = 4096;

  // An array goes to macros when it is over 4,096 bits, or when its depth is exactly a macro's
  // and the macros take less area than its flops
`ifdef BLX_USE_MACROS
  localparam bit MACROS_ENABLED = 1'b1;
`else
  localparam bit MACROS_ENABLED = 1'b0;
`endif
  localparam bit LARGE_ARRAY = DEPTH * WIDTH > MACRO_MIN_BITS;
  localparam bit MACRO_FITS = (DEPTH == MACRO_DEPTH)
      && (COLUMNS * MACRO_AREA < DEPTH * WIDTH * FLOP_BIT_AREA);
  localparam bit USE_MACRO = MACROS_ENABLED && (LARGE_ARRAY || MACRO_FITS);

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // Read before write, so a read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macro

    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int PAD_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [ADDR_W+MACRO_ADDR_W-1:0] wr_addr_wide;
    logic [ADDR_W+MACRO_ADDR_W-1:0] rd_addr_wide;
    logic [BANK_W-1:0] wr_bank;
    logic [BANK_W-1:0] rd_bank;
    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [BANKS-1:0][PAD_WIDTH-1:0] bank_rd_data;
    // The pad bits above WIDTH are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_WIDTH-1:0] rd_data_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_addr_wide = {{MACRO_ADDR_W{1'b0}}, wr_addr};
    assign rd_addr_wide = {{MACRO_ADDR_W{1'b0}}, rd_addr};
    assign wr_bank = BANK_W'(wr_addr_wide >> MACRO_ADDR_W);
    assign rd_bank = BANK_W'(rd_addr_wide >> MACRO_ADDR_W);
    assign wr_data_pad = PAD_WIDTH'(wr_data);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_wr_en;
      logic bank_rd_en;

      assign bank_wr_en = wr_en && (wr_bank == BANK_W'(bank));
      assign bank_rd_en = rd_en && (rd_bank == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int LSB = column * MACRO_WIDTH;

        if (MACRO_DEPTH == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_addr_wide[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rd_data[bank][LSB+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_addr_wide[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[LSB+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO_DEPTH == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_addr_wide[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rd_data[bank][LSB+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_addr_wide[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[LSB+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_addr_wide[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rd_data[bank][LSB+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_addr_wide[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[LSB+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Output select by the bank of the last read
    if (BANKS > 1) begin : g_bank_select
      logic [BANK_W-1:0] rd_bank_q;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_bank_q <= rd_bank;
        end
      end

      assign rd_data_pad = bank_rd_data[rd_bank_q];
    end else begin : g_one_bank
      assign rd_data_pad = bank_rd_data[0];
    end

    assign rd_data = rd_data_pad[WIDTH-1:0];

  end

endmodule
