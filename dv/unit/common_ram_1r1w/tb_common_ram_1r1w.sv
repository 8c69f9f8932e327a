// blx_ram_1r1w at shapes that stay in flops and shapes that map to each register-file macro
module tb_common_ram_1r1w;

  localparam int WATCHDOG_CYCLES = 80000;
  localparam int NUM_CASES = 7;

  logic clk;
  logic [NUM_CASES-1:0] done;
  int errors[NUM_CASES];
  int checks[NUM_CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Sample tile, a fakeregfile_128x64 because its depth matches and the macro is smaller
  ram_1r1w_harness #(
      .DEPTH(128),
      .WIDTH(24)
  ) u_tile (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  ram_1r1w_harness #(
      .DEPTH(100),
      .WIDTH(13)
  ) u_odd (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  ram_1r1w_harness #(
      .DEPTH(2),
      .WIDTH(70)
  ) u_tiny (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // Depth of a macro, but fewer bits than the macro's area in flops
  ram_1r1w_harness #(
      .DEPTH(32),
      .WIDTH(4)
  ) u_narrow (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  // fakeregfile_128x64, four banks and two columns
  ram_1r1w_harness #(
      .DEPTH(512),
      .WIDTH(70)
  ) u_rf128 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // fakeregfile_64x64, two columns
  ram_1r1w_harness #(
      .DEPTH(48),
      .WIDTH(100)
  ) u_rf64 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  // fakeregfile_32x46, five columns
  ram_1r1w_harness #(
      .DEPTH(30),
      .WIDTH(200)
  ) u_rf32 (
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

  // The small shapes stay in flops, and the large ones and the tile really take the macro path
  initial begin
    #1;
    if ($bits(
            u_tile.u_dut.g_macro.g_bank[0].g_column[0].g_rf128.u_macro.rdata_out
        ) != 64 || $bits(
            u_odd.u_dut.g_flops.mem[0]
        ) != 13 || $bits(
            u_tiny.u_dut.g_flops.mem[0]
        ) != 70 || $bits(
            u_narrow.u_dut.g_flops.mem[0]
        ) != 4 || $bits(
            u_rf128.u_dut.g_macro.g_bank[3].g_column[1].g_rf128.u_macro.rdata_out
        ) != 64 || $bits(
            u_rf64.u_dut.g_macro.g_bank[0].g_column[1].g_rf64.u_macro.rdata_out
        ) != 64 || $bits(
            u_rf32.u_dut.g_macro.g_bank[0].g_column[4].g_rf32.u_macro.rdata_out
        ) != 46) begin
      $error("RAM mapping differs from the expected one");
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
