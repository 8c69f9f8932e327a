// FFT unit test, single and diversity builds side by side
module tb_fft;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  bit   single_done;
  bit   diversity_done;
  int   single_errors;
  int   diversity_errors;
  int   cycle = 0;

  always #1 clk = ~clk;

  tb_fft_env #(
      .NUM_ANTENNAS(1),
      .NUM_JOBS    (420)
  ) u_single (
      .clk   (clk),
      .done  (single_done),
      .errors(single_errors)
  );

  tb_fft_env #(
      .NUM_ANTENNAS(2),
      .NUM_JOBS    (260)
  ) u_diversity (
      .clk   (clk),
      .done  (diversity_done),
      .errors(diversity_errors)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  initial begin
    wait (single_done && diversity_done);
    if (single_errors == 0 && diversity_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in the single build, %0d in the diversity build", single_errors,
             diversity_errors);
    end
    $finish;
  end

endmodule
