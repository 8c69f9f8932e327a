// blx_reset_sync with asynchronous assertion at random times, short pulses and release timing
module tb_common_reset_sync;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int NUM_PULSES = 200;
  localparam int NUM_SHORT_PULSES = 50;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  int   errors;
  int   releases;
  int   edges_since_release;
  int   held_pulses;
  int   cleared_pulses;

  // Set while the flops are forced set, as a pulse too short to clear them leaves them
  bit   held;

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

  // Released exactly on the second rising edge after rst_n rises, unless the fall left the flops
  // set
  always @(negedge rst_n) begin
    if (!held) edges_since_release = 0;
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

  // Nothing may move the output while the flops are held set
  always @(rst_sync_n) begin
    if (held) begin
      errors++;
      $error("rst_sync_n went %b during a pulse that left the flops set", rst_sync_n);
    end
  end

  // Pulse of 1 to 5 ns starting 2 ns after a rising edge, so it ends before the next one
  task automatic short_pulse(input bit hold_flops);
    @(posedge clk);
    #2;
    if (hold_flops) begin
      held = 1'b1;
      force u_dut.meta_n = 1'b1;
      force u_dut.release_n = 1'b1;
    end
    rst_n = 1'b0;
    #1;
    if (!hold_flops && rst_sync_n !== 1'b0) begin
      errors++;
      $error("rst_sync_n not asserted by a pulse that cleared the flops");
    end
    #($urandom_range(0, 4));
    rst_n = 1'b1;
    if (hold_flops) begin
      #1;
      release u_dut.meta_n;
      release u_dut.release_n;
      held = 1'b0;
      held_pulses++;
    end
  endtask

  initial begin
    errors = 0;
    releases = 0;
    held = 1'b0;
    held_pulses = 0;
    cleared_pulses = 0;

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
      // Pulses shorter than a clock period reset too, once they clear the flops
      random_delay(1, ($urandom_range(0, 3) == 0) ? 3 : 30);
    end
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Short pulses between two edges: one that leaves the flops set must leave the output high,
    // one that clears them must give a whole reset, released at the second edge after it
    for (int pulse = 0; pulse < NUM_SHORT_PULSES; pulse++) begin
      if (pulse % 2 == 0) begin
        short_pulse(1'b1);
        repeat (2) @(posedge clk);
      end else begin
        short_pulse(1'b0);
        @(posedge clk);
        #1;
        if (rst_sync_n !== 1'b0) begin
          errors++;
          $error("rst_sync_n released on the first edge after a short pulse");
        end
        @(posedge clk);
        #1;
        if (rst_sync_n !== 1'b1) begin
          errors++;
          $error("rst_sync_n not released on the second edge after a short pulse");
        end else begin
          cleared_pulses++;
        end
        repeat (2) @(posedge clk);
      end
    end

    $display("%0d releases, %0d pulses left the flops set, %0d cleared them, %0d errors", releases,
             held_pulses, cleared_pulses, errors);
    if (errors == 0 && held_pulses == NUM_SHORT_PULSES / 2 && cleared_pulses == NUM_SHORT_PULSES / 2)
    begin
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
