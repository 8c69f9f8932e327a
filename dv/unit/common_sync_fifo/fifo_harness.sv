// Random traffic on one blx_sync_fifo against a queue model, with resets in mid-traffic
module fifo_harness #(
    parameter int DEPTH  = 4,
    parameter int WIDTH  = 16,
    parameter int CYCLES = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  int in_rate;
  int out_rate;
  int pops;
  int full_cycles;
  int first_cycle_pushes;

  blx_sync_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Stimulus in phases of different fill pressure, with a reset between phases
  initial begin
    done = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    first_cycle_pushes = 0;
    repeat (3) @(negedge clk);
    for (int phase = 0; phase < 6; phase++) begin
      in_rate = (phase % 3 == 0) ? 90 : (phase % 3 == 1) ? 50 : 20;
      out_rate = (phase % 3 == 0) ? 20 : (phase % 3 == 1) ? 50 : 90;
      rst_n = 1'b1;
      for (int cycle = 0; cycle < CYCLES / 6; cycle++) begin
        // Hold a stalled offer on most cycles, as a source normally does
        if (!(in_valid && !in_ready) || $urandom_range(0, 9) == 0) begin
          in_valid = $urandom_range(1, 100) <= in_rate;
          in_data  = WIDTH'($urandom());
        end
        // An access in the first cycle after reset
        if (cycle == 0) begin
          in_valid = 1'b1;
        end
        out_ready = $urandom_range(1, 100) <= out_rate;
        @(negedge clk);
      end
      // Reset lands in mid-traffic, asynchronously
      #2 rst_n = 1'b0;
      @(negedge clk);
    end
    rst_n = 1'b1;
    in_valid = 1'b0;
    out_ready = 1'b1;
    repeat (DEPTH + 2) @(negedge clk);
    if (pops < CYCLES / 10 || full_cycles == 0 || first_cycle_pushes != 6) begin
      $error("DEPTH %0d: weak run, %0d pops, %0d full cycles, %0d first-cycle pushes", DEPTH, pops,
             full_cycles, first_cycle_pushes);
      errors++;
    end
    done = 1'b1;
  end

  // Model and comparison at every edge
  logic rst_seen;

  initial begin
    errors = 0;
    checks = 0;
    pops = 0;
    full_cycles = 0;
    rst_seen = 1'b0;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        model.delete();
        rst_seen = 1'b1;
      end else begin
        checks++;
        if (count !== COUNT_W'(model.size()) || out_valid !== (model.size() != 0) ||
            in_ready !== (model.size() < DEPTH)) begin
          errors++;
          $error("DEPTH %0d: count %0d out_valid %b in_ready %b, model holds %0d", DEPTH, count,
                 out_valid, in_ready, model.size());
        end
        if (model.size() == DEPTH) begin
          full_cycles++;
        end
        if (out_valid && out_ready) begin
          pops++;
          if (model.size() == 0) begin
            errors++;
            $error("DEPTH %0d: pop from an empty model", DEPTH);
          end else if (out_data !== model.pop_front()) begin
            errors++;
            $error("DEPTH %0d: popped %h out of order", DEPTH, out_data);
          end
        end
        if (in_valid && in_ready) begin
          if (rst_seen) begin
            first_cycle_pushes++;
          end
          model.push_back(in_data);
        end
        rst_seen = 1'b0;
      end
    end
  end

endmodule
