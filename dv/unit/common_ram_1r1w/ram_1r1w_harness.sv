// Random traffic on one blx_ram_1r1w against an array model
module ram_1r1w_harness #(
    parameter int DEPTH  = 128,
    parameter int WIDTH  = 24,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_valid;
  int collisions;

  blx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Stimulus: fill every word, then random reads and writes with forced collisions
  initial begin
    done = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    collisions = 0;
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(address);
      wr_data = random_word();
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      wr_en   = $urandom_range(0, 1) == 1;
      wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      rd_en   = $urandom_range(0, 3) != 0;
      rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
      if (wr_en && rd_en && rd_addr == wr_addr) begin
        collisions++;
      end
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(negedge clk);
    if (collisions < CYCLES / 20) begin
      $error("only %0d read-write collisions exercised", collisions);
      errors++;
    end
    done = 1'b1;
  end

  // Read data is due the cycle after the read and holds until the next one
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
      if (rd_en) begin
        expected = model[rd_addr];
        expected_valid = 1'b1;
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
      end
    end
  end

endmodule
