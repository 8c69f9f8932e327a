// Register file test, run on the single and the diversity build side by side
module tb_regfile;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk;
  bit   single_done;
  bit   diversity_done;
  int   single_errors;
  int   diversity_errors;

  tb_regfile_bench #(
      .NUM_ANTENNAS(1)
  ) u_single (
      .clk   (clk),
      .done  (single_done),
      .errors(single_errors)
  );

  tb_regfile_bench #(
      .NUM_ANTENNAS(2)
  ) u_diversity (
      .clk   (clk),
      .done  (diversity_done),
      .errors(diversity_errors)
  );

  // The first rising edge comes after the benches pull rst_n low at time 1
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    wait (single_done && diversity_done);
    if (single_errors == 0 && diversity_errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
