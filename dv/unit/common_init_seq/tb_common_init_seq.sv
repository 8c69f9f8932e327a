// blx_init_seq behind blx_reset_sync, as at the top: clear timing, and resets before, during and after it
module tb_common_init_seq;

  import blx_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int NUM_RESETS = 40;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic init_busy;
  logic init_clear_valid;
  logic [LINK_W-1:0] init_clear_index;
  int errors;
  int full_clears;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  blx_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  blx_init_seq u_dut (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .init_busy       (init_busy),
      .init_clear_valid(init_clear_valid),
      .init_clear_index(init_clear_index)
  );

  // Waits a random time, keeping rst_n edges away from the clock edges and the checks after them
  task automatic random_delay(input int low, input int high);
    int delay;
    delay = $urandom_range(low, high);
    while (($time + delay) % 10 == 5 || ($time + delay) % 10 == 6) begin
      delay++;
    end
    #(delay);
  endtask

  // Expected outputs, counted in edges since the synchronized reset released. The release edge
  // itself is cycle 0, and the clear runs after the next 32 edges.
  initial begin
    cycle = -1;
    full_clears = 0;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_sync_n) begin
        cycle = -1;
      end else begin
        cycle++;
      end
      if (cycle <= 0) begin
        if (init_busy !== 1'b1 || init_clear_valid !== 1'b0) begin
          errors++;
          $error("in reset: busy %b clear %b", init_busy, init_clear_valid);
        end
      end else if (cycle <= MAX_LINKS) begin
        if (init_busy !== 1'b1 || init_clear_valid !== 1'b1 ||
            init_clear_index !== LINK_W'(cycle - 1)) begin
          errors++;
          $error("clear cycle %0d: busy %b clear %b index %0d", cycle, init_busy, init_clear_valid,
                 init_clear_index);
        end
      end else begin
        if (cycle == MAX_LINKS + 1) begin
          full_clears++;
        end
        if (init_busy !== 1'b0 || init_clear_valid !== 1'b0) begin
          errors++;
          $error("%0d cycles after release: busy %b clear %b", cycle, init_busy, init_clear_valid);
        end
      end
    end
  end

  initial begin
    errors = 0;
    // A falling edge after time 0, so the synchronizer's flops see the reset from any start
    rst_n  = 1'b1;
    #1;
    rst_n  = 1'b0;
    #16;
    for (int i = 0; i < NUM_RESETS; i++) begin
      rst_n = 1'b1;
      // Reset again after a random time: some land in the clear, some after it
      random_delay(10, 600);
      rst_n = 1'b0;
      random_delay(1, 30);
    end
    rst_n = 1'b1;
    repeat (MAX_LINKS + 10) @(posedge clk);
    $display("%0d complete clears, %0d errors", full_clears, errors);
    if (errors == 0 && full_clears >= NUM_RESETS / 4) begin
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
