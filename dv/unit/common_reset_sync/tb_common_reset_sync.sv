// blx_reset_sync with asynchronous assertion at random times, short pulses and release timing
module tb_common_reset_sync;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int NUM_PULSES = 200;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  int   errors;
  int   releases;
  int   edges_since_release;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  blx_reset_sync u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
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

  // Released exactly on the second rising edge after rst_n rises
  always @(negedge rst_n) begin
    edges_since_release = 0;
  end

  initial begin
    edges_since_release = 0;
    forever begin
      @(posedge clk);
      #1;
      if (rst_n) begin
        edges_since_release++;
      end
      if (rst_sync_n !== (edges_since_release >= 2)) begin
        errors++;
        $error("rst_sync_n %b after %0d edges with rst_n high", rst_sync_n, edges_since_release);
      end
    end
  end

  initial begin
    errors = 0;
    releases = 0;
    // A falling edge after time 0, so flops that start from a random state see the reset
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    #22;
    for (int pulse = 0; pulse < NUM_PULSES; pulse++) begin
      rst_n = 1'b1;
      releases++;
      random_delay(1, 80);
      rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) begin
        errors++;
        $error("rst_sync_n not asserted at once");
      end
      // Pulses shorter than a clock period must still reset
      random_delay(1, ($urandom_range(0, 3) == 0) ? 3 : 30);
    end
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    $display("%0d releases, %0d errors", releases, errors);
    if (errors == 0) begin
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
