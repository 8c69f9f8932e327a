// Hop sets of the timebase against the reference model: arms, refusals, starts and retunes
module tb_hop_set_ctrl;
  logic single_done;
  logic single_passed;
  logic pair_done;
  logic pair_passed;

  // Both builds run side by side
  tb_hop_set_ctrl_run #(
      .NUM_ANTENNAS(1)
  ) u_single (
      .done  (single_done),
      .passed(single_passed)
  );

  tb_hop_set_ctrl_run #(
      .NUM_ANTENNAS(2)
  ) u_pair (
      .done  (pair_done),
      .passed(pair_passed)
  );

  initial begin
    wait (single_done === 1'b1 && pair_done === 1'b1);
    if (single_passed && pair_passed) begin
      $display("TEST PASSED");
    end else begin
      $error("single build %s, diversity build %s", single_passed ? "passed" : "failed",
             pair_passed ? "passed" : "failed");
    end
    $finish;
  end
endmodule

module tb_hop_set_ctrl_run #(
    parameter int NUM_ANTENNAS = 1
) (
    output logic done,
    output logic passed
);
  import blx_pkg::*;
  import blx_hop_pkg::*;
  import blx_hopset_pkg::*;
  import blx_ref_pkg::*;

  localparam int TEST_LINKS = 4;
  localparam int TEST_STREAMS = TEST_LINKS * NUM_ANTENNAS;
  localparam int BOUNDARY_LEAD = 24;
  localparam int RESULT_DELAY = 3;
  localparam int TICK_TO_APPLY = 2;
  localparam int ARM_DELAY = 1;
  localparam int APPLY_POS = NOMINAL_SLOT_LEN - 1;
  localparam int RANDOM_HOPS = 40;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  // DUT
  logic                               tick_valid;
  blx_tick_t                          tick;
  logic                               cmd_valid;
  blx_cmd_t                           cmd;
  blx_freq_set_t                      start_set;
  logic                               arm_valid;
  blx_set_arm_t                       arm;
  blx_link_cfg_t      [MAX_LINKS-1:0] cfg_shadow;
  logic                               result_valid;
  blx_search_result_t                 result;
  logic                               event_valid;
  blx_event_t                         event_out;
  logic               [ SYMBOL_W-1:0] event_num;
  blx_hop_info_t      [MAX_LINKS-1:0] info_cur;
  blx_hop_info_t      [MAX_LINKS-1:0] info_prev;
  logic               [MAX_LINKS-1:0] regs_apply;
  blx_link_status_t   [MAX_LINKS-1:0] status;
  blx_link_events_t   [MAX_LINKS-1:0] stats;
  blx_set_status_t    [MAX_LINKS-1:0] set_status;
  logic                               retune_valid;
  logic               [         31:0] retune_data;

  blx_hop_seq #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_busy            (1'b0),
      .ingest_hop_tick_valid(tick_valid),
      .ingest_hop_tick      (tick),
      .regs_hop_cmd_valid   (cmd_valid),
      .regs_hop_cmd         (cmd),
      .regs_cfg_shadow      (cfg_shadow),
      .regs_hop_start_set   (start_set),
      .regs_hop_arm_valid   (arm_valid),
      .regs_hop_arm         (arm),
      .pool_result_valid    (result_valid),
      .pool_result          (result),
      .sched_link_busy      ('0),
      .hop_sched_event_valid(event_valid),
      .hop_sched_event      (event_out),
      .hop_sched_event_num  (event_num),
      .hop_info_cur         (info_cur),
      .hop_info_prev        (info_prev),
      .hop_regs_apply       (regs_apply),
      .hop_regs_status      (status),
      .hop_stats_events     (stats),
      .hop_regs_set_status  (set_status),
      .m_axis_retune_tvalid (retune_valid),
      .m_axis_retune_tready (1'b1),
      .m_axis_retune_tdata  (retune_data)
  );

  // Every search of the model hits at offset 0, as the bench answers the design's
  class tb_searcher extends blx_ref_searcher;
    virtual function blx_search_result_t search(int link, blx_hop_info_t info);
      blx_search_result_t answer;
      answer = '0;
      answer.link = LINK_W'(link);
      answer.hop = info.hop;
      answer.epoch = info.epoch;
      answer.hit = 1'b1;
      return answer;
    endfunction
  endclass

  typedef struct {
    int hop;
    int freq;
  } retune_t;

  typedef struct {
    longint due;
    blx_search_result_t result;
  } pending_result_t;

  typedef struct {
    longint due;
    int stream;
    bit [COUNT_W-1:0] count;
  } pending_tick_t;

  typedef struct {
    longint due;
    int link;
    blx_ref_freq_set_t set;
    bit [HOP_W-1:0] instant;
  } pending_arm_t;

  blx_ref_timebase   model              [TEST_LINKS];
  tb_searcher        searcher;
  retune_t           expected_retunes   [TEST_LINKS][$];
  pending_result_t   results            [$];
  pending_tick_t     model_ticks        [$];
  pending_arm_t      model_arms         [$];
  bit [COUNT_W-1:0]  stream_count       [TEST_STREAMS];
  int                tick_stream;
  int                errors;
  int                retunes_checked;
  int                refusals_seen      [TEST_LINKS];
  int                switches_seen;
  int                applies_seen       [TEST_LINKS];

  // Arms waiting for a cycle relative to a link's next apply point
  int                arm_at_apply_link;
  int                arm_at_apply_offset;
  blx_ref_freq_set_t arm_at_apply_set;
  int                arm_at_apply_ahead;
  bit                arm_at_apply_done;
  longint            arm_cycle_due;

  function void fail(string text);
    errors++;
    $error("[%0d antennas, cycle %0d] %s", NUM_ANTENNAS, cycle, text);
  endfunction

  // A set of the given size drawn at random
  function automatic blx_ref_freq_set_t random_set(int size);
    blx_ref_freq_set_t set;
    int order[NUM_FREQS];
    set = '0;
    foreach (order[i]) order[i] = i;
    order.shuffle();
    for (int i = 0; i < size; i++) set[order[i]] = 1'b1;
    return set;
  endfunction

  function void drain_model(int link);
    while (model[link].events.size() > 0) begin
      blx_ref_event item;
      item = model[link].events.pop_front();
      if (item.kind == REF_EV_RETUNE) begin
        expected_retunes[link].push_back('{int'(item.info.hop), int'(item.info.freq)});
      end
    end
  endfunction

  // The set state that the design shows now is the model's after the previous cycle
  function void compare_status();
    for (int link = 0; link < TEST_LINKS; link++) begin
      blx_set_status_t seen;
      seen = set_status[link];
      if (seen.active !== model[link].active_set || seen.armed !== model[link].armed ||
          int'(seen.refusal) != model[link].refusal ||
          int'(seen.size) != blx_ref_hop_set::count(model[link].active_set)) begin
        fail($sformatf(
             "link %0d: set %h size %0d armed %0d refusal %0d, expected %h armed %0d refusal %0d",
             link, seen.active, seen.size, seen.armed, seen.refusal, model[link].active_set,
             model[link].armed, model[link].refusal));
      end
      if (seen.refused === 1'b1) refusals_seen[link]++;
    end
  endfunction

  // Ports seen at the end of the previous cycle
  function void observe();
    if (retune_valid === 1'b1) begin
      blx_retune_t request;
      int link;
      request = retune_data;
      link = int'(request.link);
      if (link >= TEST_LINKS || expected_retunes[link].size() == 0) begin
        fail($sformatf("unexpected retune of link %0d hop %0d", link, request.hop));
      end else begin
        retune_t expected;
        expected = expected_retunes[link].pop_front();
        retunes_checked++;
        if (int'(request.hop) != expected.hop || int'(request.freq) != expected.freq) begin
          fail($sformatf("link %0d: retune hop %0d freq %0d, expected hop %0d freq %0d", link,
                         request.hop, request.freq, expected.hop, expected.freq));
        end
      end
    end
    if (event_valid === 1'b1 && event_out.kind == EV_SYNC) begin
      pending_result_t item;
      item.due = cycle + RESULT_DELAY;
      item.result = '0;
      item.result.link = event_out.link;
      item.result.hop = event_out.hop;
      item.result.epoch = event_out.epoch;
      item.result.hit = 1'b1;
      results.push_back(item);
    end
  endfunction

  // One cycle: compare, drive the ticks and results, and feed the model in the design's order
  task automatic step_cycle(input bit send_tick = 1'b1);
    @(posedge clk);
    #1;
    compare_status();
    observe();
    tick_valid   = 1'b0;
    cmd_valid    = 1'b0;
    arm_valid    = 1'b0;
    result_valid = 1'b0;

    if (results.size() != 0 && results[0].due <= cycle) begin
      result_valid = 1'b1;
      result = results.pop_front().result;
    end

    if (send_tick) begin
      tick_valid = 1'b1;
      tick.stream = STREAM_W'(tick_stream);
      tick.count = stream_count[tick_stream];
      model_ticks.push_back('{cycle + TICK_TO_APPLY, tick_stream, stream_count[tick_stream]});
      stream_count[tick_stream]++;
      tick_stream = (tick_stream + 1) % TEST_STREAMS;
    end

    // The hop sequencer registers an arm, and the link judges it a cycle later against the hop
    // counter of the arm cycle, before that later cycle's apply point
    while (model_arms.size() != 0 && model_arms[0].due <= cycle) begin
      pending_arm_t item;
      item = model_arms.pop_front();
      model[item.link].arm(item.set, item.instant);
    end

    // A tick reaches the apply point two cycles after the port, and the model applies with it
    while (model_ticks.size() != 0 && model_ticks[0].due <= cycle) begin
      pending_tick_t item;
      int link;
      bit [HOP_W-1:0] hop_before;
      item = model_ticks.pop_front();
      link = item.stream / NUM_ANTENNAS;
      hop_before = model[link].hop;
      model[link].tick(item.stream % NUM_ANTENNAS, item.count);
      drain_model(link);
      if (model[link].hop != hop_before) applies_seen[link]++;
    end

    // An arm around an apply point is placed from the model's position
    if (arm_at_apply_link >= 0 && !arm_at_apply_done && arm_cycle_due < 0 && send_tick) begin
      int link;
      link = arm_at_apply_link;
      // The link moves on its later stream's tick, which is antenna B's in the diversity build
      if (int'(tick.stream) == link * NUM_ANTENNAS + NUM_ANTENNAS - 1 &&
          model[link].link_position == APPLY_POS - 1) begin
        arm_cycle_due = cycle + TICK_TO_APPLY + arm_at_apply_offset;
      end
    end
    if (arm_at_apply_link >= 0 && !arm_at_apply_done && arm_cycle_due == cycle) begin
      int link;
      link = arm_at_apply_link;
      drive_arm(link, arm_at_apply_set, model[link].hop + HOP_W'(arm_at_apply_ahead));
      arm_at_apply_done = 1;
    end
  endtask

  function void drive_arm(int link, blx_ref_freq_set_t set, bit [HOP_W-1:0] instant);
    arm_valid   = 1'b1;
    arm.link    = LINK_W'(link);
    arm.set     = set;
    arm.instant = instant;
    model_arms.push_back('{cycle + ARM_DELAY, link, set, instant});
  endfunction

  task automatic run_cycles(int count);
    repeat (count) step_cycle();
  endtask

  // Hops are 640 ticks of each of the link's streams, one tick every TEST_STREAMS cycles
  task automatic run_hops(int link, int hops);
    int target;
    target = applies_seen[link] + hops;
    while (applies_seen[link] < target) step_cycle();
  endtask

  // Runs to the middle of the link's current hop
  task automatic run_to_mid_hop(int link);
    while (model[link].link_position < 0 || model[link].link_position != 300) step_cycle();
  endtask

  // The model takes the arm in the next cycle, as the design does
  task automatic arm_now(int link, blx_ref_freq_set_t set, bit [HOP_W-1:0] instant);
    step_cycle();
    drive_arm(link, set, instant);
    step_cycle();
  endtask

  task automatic command(int link, blx_cmd_e kind, int hop, bit [31:0] seed,
                         blx_ref_freq_set_t set);
    blx_cmd_t value;
    step_cycle();
    value = '0;
    value.link = LINK_W'(link);
    value.cmd = kind;
    value.hop = HOP_W'(hop);
    value.seed = seed;
    value.boundary_a = stream_count[link*NUM_ANTENNAS] + COUNT_W'(BOUNDARY_LEAD);
    value.boundary_b = stream_count[link*NUM_ANTENNAS+NUM_ANTENNAS-1] + COUNT_W'(BOUNDARY_LEAD);
    cmd_valid = 1'b1;
    cmd = value;
    start_set = set;
    case (kind)
      CMD_START: model[link].start(value, set);
      CMD_STOP:  model[link].stop();
      CMD_COLD:  model[link].cold_restart();
      default:   ;
    endcase
    drain_model(link);
  endtask

  task automatic arm_at_apply(int link, int offset, blx_ref_freq_set_t set, int ahead);
    arm_at_apply_link   = link;
    arm_at_apply_offset = offset;
    arm_at_apply_set    = set;
    arm_at_apply_ahead  = ahead;
    arm_at_apply_done   = 0;
    arm_cycle_due       = -1;
    while (!arm_at_apply_done) step_cycle();
    arm_at_apply_link = -1;
  endtask

  task automatic expect_refusals(int link, int count, string what);
    step_cycle();
    step_cycle();
    if (refusals_seen[link] != count || model[link].refused_count != count) begin
      fail($sformatf("%s: link %0d refused %0d times, model %0d, expected %0d", what, link,
                     refusals_seen[link], model[link].refused_count, count));
    end
  endtask

  task automatic expect_switches(int link, bit armed, string what);
    if (model[link].armed != armed) begin
      fail($sformatf("%s: link %0d armed %0d in the model, expected %0d", what, link,
                     model[link].armed, armed));
    end
  endtask

  // Refusal codes and every edge of the instant
  task automatic refusals();
    int link;
    blx_ref_freq_set_t good;
    link = 0;
    good = random_set(30);
    run_to_mid_hop(link);
    arm_now(link, random_set(19), model[link].hop + 16'd10);
    expect_refusals(link, 1, "set of 19");
    arm_now(link, random_set(19), model[link].hop);
    expect_refusals(link, 2, "set of 19 and instant passed");
    arm_now(link, good, model[link].hop - 16'd1);
    expect_refusals(link, 3, "instant passed");
    arm_now(link, good, model[link].hop);
    expect_refusals(link, 4, "instant is the current hop");
    arm_now(link, good, model[link].hop + 16'd1);
    expect_refusals(link, 5, "instant one ahead");
    arm_now(link, good, model[link].hop + 16'h8000);
    expect_refusals(link, 6, "instant 2^15 ahead");
    arm_now(link, good, model[link].hop + 16'h7FFF);
    expect_refusals(link, 6, "instant 2^15 - 1 ahead");
    expect_switches(link, 1, "instant 2^15 - 1 ahead");
    arm_now(link, random_set(20), model[link].hop + 16'd2);
    expect_refusals(link, 6, "set of 20 two ahead");
    arm_now(link, random_set(12), model[link].hop + 16'd3);
    expect_refusals(link, 7, "refused arm after an accepted one");
    expect_switches(link, 1, "refused arm keeps the armed change");
    run_hops(link, 3);
    expect_switches(link, 0, "switch two hops ahead");
  endtask

  // A second arm replaces the first, and a change can be taken away from the next hop
  task automatic replacement();
    int link;
    link = 1;
    run_to_mid_hop(link);
    arm_now(link, random_set(25), model[link].hop + 16'd2);
    run_hops(link, 1);
    run_to_mid_hop(link);
    arm_now(link, random_set(33), model[link].hop + 16'd3);
    run_hops(link, 4);
    expect_switches(link, 0, "replaced change");
  endtask

  // Arms in the cycles around an apply point see the hop counter after it from the apply cycle on
  task automatic arms_at_apply();
    for (int offset = -1; offset <= 1; offset++) begin
      arm_at_apply(2, offset, random_set(28), 2);
      run_hops(2, 3);
      arm_at_apply(2, offset, random_set(36), 1);
      run_hops(2, 2);
    end
  endtask

  // The hop counter wraps between the arm and the instant
  task automatic wrap();
    int link;
    link = 3;
    command(link, CMD_STOP, 0, 0, '1);
    run_cycles(200);
    command(link, CMD_START, 16'hFFFC, 32'h1234_5678, '1);
    run_hops(link, 1);
    run_to_mid_hop(link);
    arm_now(link, random_set(22), 16'h0002);
    run_hops(link, 8);
    expect_switches(link, 0, "switch after the wrap");
  endtask

  // Start, stop and cold restart around an armed change
  task automatic restarts();
    int link;
    bit [HOP_W-1:0] agreed;
    blx_ref_freq_set_t old_set;
    blx_ref_freq_set_t new_set;
    link = 0;
    old_set = model[link].active_set;
    new_set = random_set(27);
    run_to_mid_hop(link);
    agreed = model[link].hop + 16'd12;
    arm_now(link, new_set, agreed);

    // Cold restart and stop keep the change
    command(link, CMD_COLD, 0, 0, '1);
    run_hops(link, 1);
    run_to_mid_hop(link);
    command(link, CMD_STOP, 0, 0, '1);
    run_cycles(400);
    expect_switches(link, 1, "stop keeps the change");

    // Restarts before the instant keep it, one of them one hop before
    command(link, CMD_START, agreed - 16'd4, 32'h0BAD_CAFE, old_set);
    run_hops(link, 1);
    run_to_mid_hop(link);
    command(link, CMD_STOP, 0, 0, '1);
    run_cycles(400);
    command(link, CMD_START, agreed - 16'd1, 32'h0000_0000, old_set);
    run_hops(link, 2);
    expect_switches(link, 0, "restart one hop before the instant");

    // A restart at the instant cancels a change, and a start set below the floor is refused
    run_to_mid_hop(link);
    agreed = model[link].hop + 16'd20;
    arm_now(link, random_set(21), agreed);
    command(link, CMD_STOP, 0, 0, '1);
    run_cycles(400);
    command(link, CMD_START, agreed, 32'h7777_0001, random_set(24));
    expect_switches(link, 0, "restart at the instant");
    run_hops(link, 2);
    run_to_mid_hop(link);
    arm_now(link, random_set(38), model[link].hop + 16'd5);
    command(link, CMD_STOP, 0, 0, '1);
    run_cycles(400);
    command(link, CMD_START, model[link].hop + 16'd30, 32'h7777_0002, random_set(19));
    expect_switches(link, 0, "restart after the instant");
    run_hops(link, 2);
  endtask

  // Random arms on every link, now and then refused
  task automatic random_arms();
    longint end_cycle;
    for (int hop = 0; hop < RANDOM_HOPS; hop++) begin
      for (int link = 0; link < TEST_LINKS; link++) begin
        if ($urandom_range(1) == 0) begin
          int size;
          int ahead;
          size = ($urandom_range(9) == 0) ? $urandom_range(10, 19) : $urandom_range(20, 40);
          ahead = ($urandom_range(9) == 0) ? $urandom_range(0, 1) : $urandom_range(2, 6);
          arm_now(link, random_set(size), model[link].hop + HOP_W'(ahead));
        end
      end
      end_cycle = cycle + longint'(NOMINAL_SLOT_LEN * TEST_STREAMS);
      while (cycle < end_cycle) step_cycle();
    end
  endtask

  initial begin
    done = 1'b0;
    passed = 1'b0;
    tick_valid = 1'b0;
    cmd_valid = 1'b0;
    arm_valid = 1'b0;
    result_valid = 1'b0;
    tick = '0;
    cmd = '0;
    arm = '0;
    result = '0;
    start_set = '1;
    for (int link = 0; link < MAX_LINKS; link++) begin
      cfg_shadow[link] = '0;
      cfg_shadow[link].miss_limit = 4'd4;
    end
    searcher = new();
    for (int link = 0; link < TEST_LINKS; link++) begin
      model[link] = new(link, NUM_ANTENNAS, cfg_shadow[link]);
      model[link].searcher = searcher;
    end
    for (int stream = 0; stream < TEST_STREAMS; stream++) begin
      stream_count[stream] = COUNT_W'($urandom());
    end
    tick_stream = 0;
    arm_at_apply_link = -1;
    arm_cycle_due = -1;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    run_cycles(8);

    // An arm before the first start is judged against hop 0
    arm_now(2, random_set(30), 16'd5);
    command(0, CMD_START, 16'd100, 32'hACE0_0001, '1);
    command(1, CMD_START, $urandom(), $urandom(), '1);
    command(2, CMD_START, 16'd3, $urandom(), random_set(31));
    command(3, CMD_START, $urandom(), $urandom(), random_set(20));
    run_hops(0, 3);

    refusals();
    replacement();
    arms_at_apply();
    wrap();
    restarts();
    random_arms();
    run_cycles(2000);

    for (int link = 0; link < TEST_LINKS; link++) begin
      if (refusals_seen[link] != model[link].refused_count) begin
        fail($sformatf("link %0d: %0d refusals, model %0d", link, refusals_seen[link],
                       model[link].refused_count));
      end
      if (expected_retunes[link].size() != 0) begin
        fail($sformatf("link %0d: %0d retunes never sent", link, expected_retunes[link].size()));
      end
    end
    $display("%0d antennas: %0d retunes compared, refusals %p", NUM_ANTENNAS, retunes_checked,
             refusals_seen);
    if (retunes_checked < 200) fail("too few retunes compared");
    // The other build may still run, so this one's inputs go quiet
    @(posedge clk);
    #1;
    tick_valid   = 1'b0;
    cmd_valid    = 1'b0;
    arm_valid    = 1'b0;
    result_valid = 1'b0;
    passed = (errors == 0);
    done = 1'b1;
  end
endmodule
