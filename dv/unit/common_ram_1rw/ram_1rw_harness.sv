// Random traffic on one blx_ram_1rw against an array model
module ram_1rw_harness #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic en;
  logic wr_en;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_valid;

  blx_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Stimulus: fill every word, then a random mix of reads, writes and idle cycles
  initial begin
    done = 1'b0;
    en = 1'b0;
    wr_en = 1'b0;
    addr = '0;
    wr_data = '0;
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      en = 1'b1;
      wr_en = 1'b1;
      addr = ADDR_W'(address);
      wr_data = random_word();
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      en = $urandom_range(0, 4) != 0;
      wr_en = $urandom_range(0, 2) == 0;
      addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
    end
    @(negedge clk);
    en = 1'b0;
    repeat (2) @(negedge clk);
    done = 1'b1;
  end

  // Read data is due the cycle after a read and holds through writes and idle cycles
  initial begin
    errors = 0;
    checks = 0;
    expected_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (expected_valid) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          $error("DEPTH %0d WIDTH %0d: read data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
      end
      if (en && !wr_en) begin
        expected = model[addr];
        expected_valid = 1'b1;
      end
      if (en && wr_en) begin
        model[addr] = wr_data;
      end
    end
  end

endmodule
