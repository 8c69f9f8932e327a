// blx_axis_checker: legal traffic with assertions on, and injected faults seen on its flags
module tb_common_axis_checker;

  localparam int WIDTH = 40;
  localparam int CYCLES = 8000;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk;
  logic rst_n;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Legal stream
  logic good_valid;
  logic good_ready;
  logic [WIDTH-1:0] good_payload;

  blx_axis_checker #(
      .WIDTH(WIDTH)
  ) u_good (
      .clk     (clk),
      .rst_n   (rst_n),
      .tvalid  (good_valid),
      .tready  (good_ready),
      .tpayload(good_payload)
  );

  // Faulty stream, watched with its assertions off
  logic bad_valid;
  logic bad_ready;
  logic [WIDTH-1:0] bad_payload;

  blx_axis_checker #(
      .WIDTH    (WIDTH),
      .ASSERT_ON(1'b0)
  ) u_bad (
      .clk     (clk),
      .rst_n   (rst_n),
      .tvalid  (bad_valid),
      .tready  (bad_ready),
      .tpayload(bad_payload)
  );

  function automatic logic [WIDTH-1:0] random_payload();
    return {8'($urandom()), $urandom()};
  endfunction

  // Each stream changes only after a transfer or while idle, except the injected faults
  logic inject_drop;
  logic inject_change;
  int   injected_drops;
  int   injected_changes;
  int   transfers;

  initial begin
    rst_n = 1'b0;
    good_valid = 1'b0;
    good_ready = 1'b0;
    good_payload = '0;
    bad_valid = 1'b0;
    bad_ready = 1'b0;
    bad_payload = '0;
    inject_drop = 1'b0;
    inject_change = 1'b0;
    injected_drops = 0;
    injected_changes = 0;
    transfers = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (!good_valid || good_ready) begin
        good_valid   = $urandom_range(0, 2) != 0;
        good_payload = random_payload();
      end
      good_ready = $urandom_range(0, 2) != 0;

      inject_drop = 1'b0;
      inject_change = 1'b0;
      if (bad_valid && !bad_ready) begin
        case ($urandom_range(
            0, 19
        ))
          0: begin
            bad_valid   = 1'b0;
            inject_drop = 1'b1;
            injected_drops++;
          end
          1: begin
            bad_payload   = bad_payload ^ (WIDTH'(1) << $urandom_range(0, WIDTH - 1));
            inject_change = 1'b1;
            injected_changes++;
          end
          default: ;
        endcase
      end else begin
        bad_valid   = $urandom_range(0, 2) != 0;
        bad_payload = random_payload();
      end
      bad_ready = $urandom_range(0, 2) != 0;
      @(negedge clk);
    end
    good_valid = 1'b0;
    bad_valid  = 1'b0;
  end

  // Flags must rise exactly on the injected cycles
  int detected_drops;
  int detected_changes;

  initial begin
    errors = 0;
    detected_drops = 0;
    detected_changes = 0;
    wait (rst_n);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (good_valid && good_ready) begin
        transfers++;
      end
      if (u_good.valid_dropped || u_good.payload_changed || u_good.valid_unknown) begin
        errors++;
        $error("flag raised on legal traffic");
      end
      if (u_bad.valid_dropped !== inject_drop || u_bad.payload_changed !== inject_change) begin
        errors++;
        $error("flags drop %b change %b, injected %b %b", u_bad.valid_dropped,
               u_bad.payload_changed, inject_drop, inject_change);
      end
      detected_drops += int'(u_bad.valid_dropped);
      detected_changes += int'(u_bad.payload_changed);
    end
    $display("%0d transfers, %0d and %0d faults injected, %0d and %0d detected, %0d errors",
             transfers, injected_drops, injected_changes, detected_drops, detected_changes, errors);
    if (errors == 0 && injected_drops > 20 && injected_changes > 20 && transfers > CYCLES / 4) begin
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
