// blx_ram_1rw at shapes that stay in flops and shapes that map to each single-port macro
module tb_common_ram_1rw;

  localparam int WATCHDOG_CYCLES = 80000;
  localparam int NUM_CASES = 6;

  logic clk;
  logic [NUM_CASES-1:0] done;
  int errors[NUM_CASES];
  int checks[NUM_CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ram_1rw_harness #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_wide (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  ram_1rw_harness #(
      .DEPTH(100),
      .WIDTH(13)
  ) u_odd (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  ram_1rw_harness #(
      .DEPTH(2),
      .WIDTH(70)
  ) u_tiny (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // fakeram7_128x64, two columns
  ram_1rw_harness #(
      .DEPTH(100),
      .WIDTH(70)
  ) u_ram128 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // fakeram7_256x32, two columns
  ram_1rw_harness #(
      .DEPTH(200),
      .WIDTH(50)
  ) u_ram256 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  // fakeram7_2048x39, two banks and two columns
  ram_1rw_harness #(
      .DEPTH (3000),
      .WIDTH (40),
      .CYCLES(6000)
  ) u_ram2048 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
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
    $display("%0d reads checked, %0d errors", total_checks, total_errors);
    if (total_errors == 0 && total_checks > 20000) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  // The small shapes stay in flops and the large ones really take the macro path
  initial begin
    #1;
    if ($bits(
            u_wide.u_dut.g_flops.mem[0]
        ) != 64 || $bits(
            u_ram128.u_dut.g_macro.g_bank[0].g_column[1].g_ram128.u_macro.rd_out
        ) != 64 || $bits(
            u_ram256.u_dut.g_macro.g_bank[0].g_column[1].g_ram256.u_macro.rd_out
        ) != 32 || $bits(
            u_ram2048.u_dut.g_macro.g_bank[1].g_column[1].g_ram2048.u_macro.rd_out
        ) != 39) begin
      $error("RAM mapping differs from the expected one");
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
