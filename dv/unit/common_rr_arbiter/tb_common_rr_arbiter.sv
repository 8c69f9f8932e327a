// blx_rr_arbiter at the sizes the design uses, and the degenerate single requester
module tb_common_rr_arbiter;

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

  arbiter_harness #(
      .N(1)
  ) u_n1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  arbiter_harness #(
      .N(3)
  ) u_n3 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  arbiter_harness #(
      .N(4)
  ) u_n4 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  arbiter_harness #(
      .N(32)
  ) u_n32 (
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
    if (total_errors == 0 && total_checks > 15000) begin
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
