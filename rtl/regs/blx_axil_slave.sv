// AXI4-Lite slave front end of the register file.
// Write address and write data are taken in either order and held until both are in, and the
// write is handed to the register file in the cycle the later of the two handshakes completes.
// A read address is registered at its handshake, where slave_regs_rd_take lets the register file
// register its own decode of s_axil_araddr, and the register file is read in the cycle after it,
// so RVALID rises two cycles after the handshake. A register that needs longer (a read of the
// quality table) says so in that cycle and ends the read with regs_slave_rd_done.
// One write and one read may be outstanding, and nothing is accepted while init_busy is high.
module blx_axil_slave
  import blx_pkg::*;
  import blx_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [   STROBE_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [     RESP_W-1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [     RESP_W-1:0] s_axil_rresp,

    // Register access, decoded by the register file in the same cycle
    output logic                   slave_regs_wr_valid,
    output logic [WORD_ADDR_W-1:0] slave_regs_wr_addr,
    output logic [AXIL_DATA_W-1:0] slave_regs_wr_data,
    output logic [   STROBE_W-1:0] slave_regs_wr_strb,
    input  logic                   regs_slave_wr_error,
    output logic                   slave_regs_rd_take,
    output logic                   slave_regs_rd_valid,
    output logic [WORD_ADDR_W-1:0] slave_regs_rd_addr,
    input  logic [AXIL_DATA_W-1:0] regs_slave_rd_data,
    input  logic                   regs_slave_rd_error,
    input  logic                   regs_slave_rd_long,
    input  logic                   regs_slave_rd_done
);

  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;

  logic                   accept_q;
  logic                   aw_held_q;
  logic [WORD_ADDR_W-1:0] aw_addr_q;
  logic                   w_held_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [   STROBE_W-1:0] w_strb_q;
  logic                   bvalid_q;
  logic [     RESP_W-1:0] bresp_q;
  logic                   read_pending_q;
  logic                   read_long_q;
  logic [WORD_ADDR_W-1:0] ar_addr_q;
  logic                   rvalid_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic [     RESP_W-1:0] rresp_q;

  logic                   aw_handshake;
  logic                   w_handshake;
  logic                   ar_handshake;
  logic                   write_fire;

  // Registers are word aligned, and the byte offset is ignored.
  logic                   unused_byte_offset;
  assign unused_byte_offset = ^{s_axil_awaddr[BYTE_OFFSET_W-1:0], s_axil_araddr[BYTE_OFFSET_W-1:0]};

  // Accept gate, low in reset and during the context clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  assign s_axil_awready = accept_q & ~init_busy & ~aw_held_q & ~bvalid_q;
  assign s_axil_wready = accept_q & ~init_busy & ~w_held_q & ~bvalid_q;
  assign s_axil_arready = accept_q & ~init_busy & ~read_pending_q & ~read_long_q & ~rvalid_q;

  assign aw_handshake = s_axil_awvalid & s_axil_awready;
  assign w_handshake = s_axil_wvalid & s_axil_wready;
  assign ar_handshake = s_axil_arvalid & s_axil_arready;

  // Write pairing
  assign write_fire = (aw_held_q | aw_handshake) & (w_held_q | w_handshake);

  assign slave_regs_wr_valid = write_fire;
  assign slave_regs_wr_addr = aw_held_q ? aw_addr_q : s_axil_awaddr[AXIL_ADDR_W-1:BYTE_OFFSET_W];
  assign slave_regs_wr_data = w_held_q ? w_data_q : s_axil_wdata;
  assign slave_regs_wr_strb = w_held_q ? w_strb_q : s_axil_wstrb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (write_fire) begin
      aw_held_q <= 1'b0;
    end else if (aw_handshake) begin
      aw_held_q <= 1'b1;
    end
  end

  // The held address and data load in every cycle their channel is ready, so the valid inputs
  // drive the handshakes alone. They are read only while held, and a held channel is not ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
    end else if (s_axil_awready) begin
      aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:BYTE_OFFSET_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (write_fire) begin
      w_held_q <= 1'b0;
    end else if (w_handshake) begin
      w_held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data_q <= '0;
      w_strb_q <= '0;
    end else if (s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // Write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
    end else if (write_fire) begin
      bvalid_q <= 1'b1;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // The response registers load in every cycle without a response pending, which keeps the
  // handshake out of their data path. They hold once valid is up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bresp_q <= RESP_OKAY;
    end else if (!bvalid_q) begin
      bresp_q <= regs_slave_wr_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = bresp_q;

  // Read. The address is registered first, because the input delay of s_axil_araddr leaves too
  // little of the cycle for the decode and the read mux of the whole map.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ar_handshake;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_addr_q <= '0;
    end else if (ar_handshake) begin
      ar_addr_q <= s_axil_araddr[AXIL_ADDR_W-1:BYTE_OFFSET_W];
    end
  end

  assign slave_regs_rd_take  = ar_handshake;
  assign slave_regs_rd_valid = read_pending_q;
  assign slave_regs_rd_addr  = ar_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_long_q <= 1'b0;
    end else if (read_pending_q && regs_slave_rd_long) begin
      read_long_q <= 1'b1;
    end else if (regs_slave_rd_done) begin
      read_long_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
    end else if ((read_pending_q && !regs_slave_rd_long) || (read_long_q && regs_slave_rd_done)) begin
      rvalid_q <= 1'b1;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      rresp_q <= RESP_OKAY;
    end else if (!rvalid_q) begin
      rdata_q <= regs_slave_rd_error ? '0 : regs_slave_rd_data;
      rresp_q <= regs_slave_rd_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata  = rdata_q;
  assign s_axil_rresp  = rresp_q;

endmodule
