// blx_rx_ctrl behind blx_reset_sync, as at the top, against the testbench's own reference
module tb_common_rx_ctrl;

  import blx_pkg::*;

  localparam int WATCHDOG_CYCLES = 40000;
  localparam int NUM_RESETS = 80;
  localparam int NUM_SHORT_PULSES = 40;
  localparam int GATED_A = 8;
  localparam int GATED_B = 3;
  localparam int MAX_REPORTS = 50;
  // Cycle after the release edge from which the clear is over
  localparam int CLEAR_DONE = MAX_LINKS + 1;

  logic clk;
  logic rst_n;

  logic               rst_sync_n_a;
  logic               init_busy_a;
  logic               init_clear_valid_a;
  logic [LINK_W-1:0]  init_clear_index_a;
  logic [GATED_A-1:0] gate_in_a;
  logic [GATED_A-1:0] gate_out_a;

  logic               rst_sync_n_b;
  logic               init_busy_b;
  logic               init_clear_valid_b;
  logic [LINK_W-1:0]  init_clear_index_b;
  logic [GATED_B-1:0] gate_in_b;
  logic [GATED_B-1:0] gate_out_b;

  int errors;
  // Reference: edges with rst_n high since rst_n was last seen low
  int edges;
  bit seen_edge;
  bit prev_rst_n;
  // What the checks met, for the pass condition
  int full_clears;
  int resets_before_clear;
  int resets_during_clear;
  int resets_after_clear;
  int async_assertions;
  int short_pulses;
  int gated_open;
  int gated_shut;
  int samples;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  blx_reset_sync u_reset_sync_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n_a)
  );

  blx_rx_ctrl #(
      .NUM_GATED(GATED_A)
  ) u_dut_a (
      .clk             (clk),
      .rst_n           (rst_sync_n_a),
      .init_busy       (init_busy_a),
      .init_clear_valid(init_clear_valid_a),
      .init_clear_index(init_clear_index_a),
      .gate_in         (gate_in_a),
      .gate_out        (gate_out_a)
  );

  blx_reset_sync u_reset_sync_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n_b)
  );

  blx_rx_ctrl #(
      .NUM_GATED(GATED_B)
  ) u_dut_b (
      .clk             (clk),
      .rst_n           (rst_sync_n_b),
      .init_busy       (init_busy_b),
      .init_clear_valid(init_clear_valid_b),
      .init_clear_index(init_clear_index_b),
      .gate_in         (gate_in_b),
      .gate_out        (gate_out_b)
  );

  function automatic void report(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("at %0t: %s", $time, text);
    end
  endfunction

  // Every stimulus is driven with nonblocking assignments, so the checks below, which wake on the
  // same nanosecond, read the values settled since the nanosecond before. No stimulus lands on a
  // rising edge of the clock.
  task automatic wait_off_edge(input int low, input int high);
    int delay;
    delay = $urandom_range(low, high);
    while (($time + delay) % 10 == 5) begin
      delay++;
    end
    #(delay);
  endtask

  // Gate inputs change at random, between edges as well as on them
  initial begin
    gate_in_a = '0;
    gate_in_b = '0;
    forever begin
      #($urandom_range(1, 3));
      if ($urandom_range(0, 1) == 0) gate_in_a <= GATED_A'($urandom);
      if ($urandom_range(0, 1) == 0) gate_in_b <= GATED_B'($urandom);
    end
  end

  // Expected outputs of one instance, given the reference. The gate is checked against the
  // reference's rst_sync_n as well as the instance's own.
  task automatic check_instance(input string name, input bit check_clear, input logic sync_n,
                                input logic busy, input logic clear_valid,
                                input logic [LINK_W-1:0] clear_index, input logic [7:0] gate_in,
                                input logic [7:0] gate_out);
    bit exp_sync;
    int cycle;
    exp_sync = rst_n && edges >= 2;
    cycle = edges - 2;
    if (sync_n !== exp_sync) begin
      report($sformatf("%s: rst_sync_n %b, expected %b (rst_n %b, %0d edges with rst_n high)",
                       name, sync_n, exp_sync, rst_n, edges));
    end
    if (gate_out !== (exp_sync ? gate_in : 8'h00) || gate_out !== (sync_n === 1'b1 ? gate_in : 8'h00))
    begin
      report($sformatf("%s: gate_out %h with gate_in %h, rst_sync_n %b (expected %b), rst_n %b",
                       name, gate_out, gate_in, sync_n, exp_sync, rst_n));
    end
    if (!check_clear) begin
      return;
    end
    if (!exp_sync) begin
      if (busy !== 1'b1 || clear_valid !== 1'b0) begin
        report($sformatf("%s in reset: busy %b clear %b", name, busy, clear_valid));
      end
    end else if (cycle == 0) begin
      if (busy !== 1'b1 || clear_valid !== 1'b0 || clear_index !== '0) begin
        report($sformatf("%s on the release edge: busy %b clear %b index %0d", name, busy,
                         clear_valid, clear_index));
      end
    end else if (cycle < CLEAR_DONE) begin
      if (busy !== 1'b1 || clear_valid !== 1'b1 || clear_index !== LINK_W'(cycle - 1)) begin
        report($sformatf("%s clear cycle %0d: busy %b clear %b index %0d", name, cycle, busy,
                         clear_valid, clear_index));
      end
    end else begin
      if (busy !== 1'b0 || clear_valid !== 1'b0 || clear_index !== '0) begin
        report($sformatf("%s %0d cycles after release: busy %b clear %b index %0d", name, cycle,
                         busy, clear_valid, clear_index));
      end
    end
  endtask

  // Reference and checks on every nanosecond. On a rising edge the reference counts the edge and
  // the outputs are left alone, as the flops move on that same nanosecond; they are checked one
  // nanosecond later. rst_n is never changed on an edge, and every level it takes lasts at least
  // a nanosecond, so the reference sees every fall.
  initial begin
    edges = 0;
    seen_edge = 1'b0;
    prev_rst_n = 1'b1;
    #2;
    forever begin
      if (!rst_n) begin
        if (prev_rst_n) begin
          // A fall: where it landed in the clear, and whether the block was out of reset
          if (edges >= 2) async_assertions++;
          if (edges <= 2) resets_before_clear++;
          else if (edges - 2 < CLEAR_DONE) resets_during_clear++;
          else resets_after_clear++;
        end
        edges = 0;
      end
      prev_rst_n = rst_n;
      if ($time % 10 == 5) begin
        if (rst_n && edges < 1000) begin
          edges++;
          if (edges - 2 == CLEAR_DONE) full_clears++;
        end
        seen_edge = 1'b1;
      end else begin
        samples++;
        if (rst_n && edges >= 2) begin
          if (gate_in_a != '0) gated_open++;
        end else begin
          if (gate_in_a != '0) gated_shut++;
        end
        // Flops that start at random before the reset fall see no clear edge and are cleared by
        // the first clock edge, so the clear outputs are checked from then on
        check_instance("A", seen_edge, rst_sync_n_a, init_busy_a, init_clear_valid_a,
                       init_clear_index_a, 8'(gate_in_a), 8'(gate_out_a));
        check_instance("B", seen_edge, rst_sync_n_b, init_busy_b, init_clear_valid_b,
                       init_clear_index_b, 8'(gate_in_b), 8'(gate_out_b));
      end
      #1;
    end
  end

  initial begin
    errors = 0;
    full_clears = 0;
    resets_before_clear = 0;
    resets_during_clear = 0;
    resets_after_clear = 0;
    async_assertions = 0;
    short_pulses = 0;
    gated_open = 0;
    gated_shut = 0;
    samples = 0;

    // A falling edge after time 0, so flops that start from a random state see the reset
    rst_n = 1'b1;
    #1;
    rst_n <= 1'b0;
    wait_off_edge(10, 30);

    // Releases held for a random time: some reset again before the clear starts, some during it
    // and some after it. The resets last from a nanosecond to a few cycles.
    for (int i = 0; i < NUM_RESETS; i++) begin
      rst_n <= 1'b1;
      case ($urandom_range(0, 3))
        0: wait_off_edge(1, 30);
        1, 2: wait_off_edge(30, 350);
        default: wait_off_edge(350, 700);
      endcase
      rst_n <= 1'b0;
      wait_off_edge(1, ($urandom_range(0, 2) == 0) ? 3 : 40);
    end
    rst_n <= 1'b1;
    repeat (CLEAR_DONE + 4) @(posedge clk);

    // Pulses of 1 to 8 ns between two edges, away from both, each after a complete clear or in
    // the middle of one
    for (int pulse = 0; pulse < NUM_SHORT_PULSES; pulse++) begin
      @(posedge clk);
      #($urandom_range(1, 2));
      rst_n <= 1'b0;
      #($urandom_range(1, 8 - ($time % 10 == 7 ? 2 : 1)));
      rst_n <= 1'b1;
      short_pulses++;
      repeat ((pulse % 2 == 0) ? CLEAR_DONE + 3 : $urandom_range(3, 20)) @(posedge clk);
    end
    repeat (CLEAR_DONE + 10) @(posedge clk);
    #2;

    $display("%0d samples, %0d complete clears, resets %0d before / %0d during / %0d after the clear",
             samples, full_clears, resets_before_clear, resets_during_clear, resets_after_clear);
    $display("%0d asynchronous assertions, %0d short pulses, gate inputs set %0d times open and %0d shut",
             async_assertions, short_pulses, gated_open, gated_shut);
    $display("%0d errors", errors);
    if (errors == 0 && full_clears >= NUM_RESETS / 4 && resets_before_clear >= NUM_RESETS / 10 &&
        resets_during_clear >= NUM_RESETS / 10 && resets_after_clear >= NUM_RESETS / 10 &&
        async_assertions >= NUM_RESETS / 2 && gated_open > 1000 && gated_shut > 100) begin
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
