// blx_sync_fifo at several depths, including one and a non-power of two
module tb_common_sync_fifo;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int NUM_CASES = 4;

  logic clk;
  logic [NUM_CASES-1:0] done;
  int errors[NUM_CASES];
  int checks[NUM_CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fifo_harness #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_depth1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  fifo_harness #(
      .DEPTH(3),
      .WIDTH(16)
  ) u_depth3 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  fifo_harness #(
      .DEPTH(4),
      .WIDTH(33)
  ) u_depth4 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  fifo_harness #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_depth64 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  initial begin
    int total_errors;
    int total_checks;
    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < NUM_CASES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
    end
    $display("%0d cycles checked, %0d errors", total_checks, total_errors);
    if (total_errors == 0 && total_checks > 20000) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
