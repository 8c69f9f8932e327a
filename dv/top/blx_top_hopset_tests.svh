// Hop-set blacklisting at the top level: sets, arms, starts and the frequency of every request

typedef bit [NUM_FREQS-1:0] blx_freq_set_t;
typedef class blx_hopset_quality_test;

// Active set, armed change and hop generator of one link, as the hop-set section states them
class blx_hopset_link;
  localparam int FLOOR_SIZE = 20;
  localparam int AHEAD_MIN = 2;
  localparam int AHEAD_MAX = (1 << 15) - 1;
  localparam int REFUSED_SIZE = 1;
  localparam int REFUSED_INSTANT = 2;
  localparam int REFUSED_START = 3;

  blx_freq_set_t active;
  bit armed;
  blx_freq_set_t armed_set;
  bit [HOP_W-1:0] instant;
  int refusal;
  bit refused_cause;

  // Generator state of the newest hop seen, with its number
  bit running;
  bit [31:0] state;
  bit [HOP_W-1:0] hop;
  int requests[NUM_FREQS];

  function new();
    active = '1;
    armed_set = '1;
  endfunction

  function blx_hopset_link copy();
    blx_hopset_link twin;
    twin = new();
    twin.active = active;
    twin.armed = armed;
    twin.armed_set = armed_set;
    twin.instant = instant;
    twin.state = state;
    twin.hop = hop;
    return twin;
  endfunction

  static function int distance(bit [HOP_W-1:0] to, bit [HOP_W-1:0] from);
    bit [HOP_W-1:0] d;
    d = to - from;
    return int'(d);
  endfunction

  static function int size_of(blx_freq_set_t set);
    return blx_ref_hop_set::count(set);
  endfunction

  // Arm with the hop counter as it stands after the write cycle's apply point
  function int arm(blx_freq_set_t set, bit [HOP_W-1:0] at_instant, bit [HOP_W-1:0] counter);
    int d;
    d = distance(at_instant, counter);
    if (size_of(set) < FLOOR_SIZE) refusal = REFUSED_SIZE;
    else if (d < AHEAD_MIN || d > AHEAD_MAX) refusal = REFUSED_INSTANT;
    else begin
      armed = 1;
      armed_set = set;
      instant = at_instant;
      refusal = 0;
      return 0;
    end
    refused_cause = 1;
    return refusal;
  endfunction

  function void start(blx_freq_set_t start_set, bit [HOP_W-1:0] start_hop, bit [SEED_W-1:0] seed);
    int d;
    active = start_set;
    if (size_of(start_set) < FLOOR_SIZE) begin
      active = '1;
      refusal = REFUSED_START;
      refused_cause = 1;
    end
    d = distance(instant, start_hop);
    if (armed && (d < 1 || d > AHEAD_MAX)) armed = 0;
    state = (seed == 0) ? 32'd1 : seed;
    step();
    hop = start_hop;
    running = 1;
  endfunction

  function void step();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
  endfunction

  // Move on to a later hop, switching sets at the instant
  function void advance_to(bit [HOP_W-1:0] target);
    while (hop != target) begin
      hop++;
      step();
      if (armed && hop == instant) begin
        active = armed_set;
        armed = 0;
      end
    end
  endfunction

  function int freq();
    return blx_ref_hop_set::freq(state, active);
  endfunction

  // ACTIVE_SET_HI as the register section lays it out
  function bit [31:0] status_word();
    bit [31:0] word;
    word = '0;
    word[7:0] = active[NUM_FREQS-1:32];
    word[13:8] = 6'(size_of(active));
    word[16] = armed;
    word[18:17] = 2'(refusal);
    return word;
  endfunction
endclass

// An arm reaches the models once the apply strobe of its write cycle is known
class blx_arm_hook extends blx_write_hook;
  blx_hopset_test test;
  int link;
  blx_freq_set_t set;
  bit [HOP_W-1:0] instant;
  bit [HOP_W-1:0] counter;
  int code;
  bit done;

  function new(blx_hopset_test test, int link, blx_freq_set_t set, bit [HOP_W-1:0] instant);
    this.test = test;
    this.link = link;
    this.set = set;
    this.instant = instant;
    delay = test.ARM_SEES_APPLY;
  endfunction

  // Two cycles after the write cycle every apply strobe the arm sees is known, and the reference
  // model has taken exactly the samples accepted before those strobes
  virtual function void landed();
    counter = test.counter_at(link, write_cycle);
    code = test.model[link].arm(set, instant, counter);
    if (code == 0) test.follow_arm(link, set, instant);
    if (test.env.reference != null) test.env.reference.arm(link, set, instant);
    done = 1;
  endfunction
endclass

class blx_hopset_test extends blx_load_test;
  // Hop-set page and the score window
  localparam bit [AXIL_ADDR_W-1:0] SCORE_SELECT = 12'h020;
  localparam bit [AXIL_ADDR_W-1:0] SCORE_DATA = 12'h024;
  localparam bit [AXIL_ADDR_W-1:0] HOPSET_CFG = 12'hA00;
  localparam bit [AXIL_ADDR_W-1:0] HOPSET_LEVEL = 12'hA80;
  localparam bit [AXIL_ADDR_W-1:0] HOPSET_RETURN = 12'hB00;
  localparam bit [AXIL_ADDR_W-1:0] NEXT_SET_LO = 12'hB80;
  localparam bit [AXIL_ADDR_W-1:0] NEXT_SET_ARM = 12'hC00;
  localparam bit [AXIL_ADDR_W-1:0] START_SET_LO = 12'hC80;
  localparam bit [AXIL_ADDR_W-1:0] START_SET_HI = 12'hD00;
  localparam bit [AXIL_ADDR_W-1:0] ACTIVE_SET_LO = 12'hD80;
  localparam bit [AXIL_ADDR_W-1:0] ACTIVE_SET_HI = 12'hE00;
  localparam bit [AXIL_ADDR_W-1:0] PROPOSAL_LO = 12'hE80;
  localparam bit [AXIL_ADDR_W-1:0] PROPOSAL_HI = 12'hF00;
  localparam int IRQ_SET_REFUSED = 6;
  localparam int IRQ_PROPOSAL_CHANGE = 7;
  localparam int ARM_SEES_APPLY = 2;

  // Chi-square at 1 % for 19 and 31 degrees of freedom
  localparam real CHI2_1PCT_19 = 36.191;
  localparam real CHI2_1PCT_31 = 52.191;

  blx_hopset_link model[MAX_LINKS];
  blx_freq_set_t start_set[MAX_LINKS];
  int requests_checked;
  bit [31:0] last_shown[MAX_LINKS];
  bit request_log_on;
  bit [31:0] request_log[MAX_LINKS][$];

  function new(blx_env env);
    super.new(env);
    for (int l = 0; l < MAX_LINKS; l++) begin
      model[l] = new();
      start_set[l] = '1;
    end
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_hopset_test test;
    blx_hopset_quality_test quality;
    case (env.cfg.test_name)
      "hopset_edges", "hopset_restart", "hopset_spread": begin
        test = new(env);
        fork
          test.watch_requests();
        join_none
        case (env.cfg.test_name)
          "hopset_edges": test.test_edges();
          "hopset_restart": test.test_restart();
          default: test.test_spread();
        endcase
        test.report_requests();
        errors += test.errors;
      end
      default: begin
        quality = new(env);
        fork
          quality.watch_requests();
        join_none
        quality.run_quality();
        quality.report_requests();
        errors += quality.errors;
      end
    endcase
  endtask

  // Quality update on every link with the other settings at reset, for the +HOPSET=1 lines
  static task switch_on(blx_env env, blx_regs regs, inout int errors);
    bit [1:0] resp;
    for (int link = 0; link < env.cfg.num_links; link++) begin
      env.axil.write(page_reg(HOPSET_CFG, link), cfg_word(1'b1, 5, 0, 3600), resp);
      if (resp !== 2'b00) begin
        errors++;
        $error("HOPSET_CFG write of link %0d answered %b", link, resp);
      end
    end
    $display("[test] quality update on for every link");
  endtask

  // Registers

  static function bit [AXIL_ADDR_W-1:0] page_reg(bit [AXIL_ADDR_W-1:0] array, int link);
    return array + AXIL_ADDR_W'(4 * link);
  endfunction

  static function bit [31:0] arm_word(blx_freq_set_t set, bit [HOP_W-1:0] instant);
    return {instant, 8'h00, set[NUM_FREQS-1:32]};
  endfunction

  static function bit [31:0] cfg_word(bit quality_en, int shift, int floor_level, int hold_time);
    bit [31:0] word;
    word = '0;
    word[0] = quality_en;
    word[7:4] = 4'(shift);
    word[15:8] = 8'(floor_level);
    word[30:16] = 15'(hold_time);
    return word;
  endfunction

  task write_word(bit [AXIL_ADDR_W-1:0] addr, bit [31:0] word, string what);
    bit [1:0] resp;
    env.axil.write(addr, word, resp);
    check_resp(resp, what);
  endtask

  task write_quality(int link, bit [31:0] cfg_value, bit [31:0] level, bit [31:0] return_value);
    write_word(page_reg(HOPSET_CFG, link), cfg_value, "HOPSET_CFG write");
    write_word(page_reg(HOPSET_LEVEL, link), level, "HOPSET_LEVEL write");
    write_word(page_reg(HOPSET_RETURN, link), return_value, "HOPSET_RETURN write");
  endtask

  task write_start_set(int link, blx_freq_set_t set);
    write_word(page_reg(START_SET_LO, link), set[31:0], "START_SET_LO write");
    write_word(page_reg(START_SET_HI, link), 32'(set[NUM_FREQS-1:32]), "START_SET_HI write");
    start_set[link] = set;
  endtask

  // An arm, handed to the model once its write cycle's hop counter is known
  task arm(int link, blx_freq_set_t set, bit [HOP_W-1:0] instant, output blx_arm_hook hook);
    bit [1:0] resp;
    write_word(page_reg(NEXT_SET_LO, link), set[31:0], "NEXT_SET_LO write");
    hook = new(this, link, set, instant);
    env.axil.write(page_reg(NEXT_SET_ARM, link), arm_word(set, instant), resp, hook);
    check_resp(resp, "NEXT_SET_ARM write");
    while (!hook.done) env.wait_cycles(1);
  endtask

  // An arm whose code is checked against the model's, with the status it leaves
  task arm_expect(int link, blx_freq_set_t set, int ahead, int code, string what);
    blx_arm_hook hook;
    bit [HOP_W-1:0] instant;
    instant = HOP_W'(int'(counter_now(link)) + ahead);
    arm(link, set, instant, hook);
    $display("[test] link %0d: arm of %0d frequencies for hop %0d at counter %0d (%s): code %0d",
             link, blx_hopset_link::size_of(set), instant, hook.counter, what, hook.code);
    if (hook.code != code)
      fail($sformatf("%s: the model gives code %0d, the case was built for %0d", what, hook.code,
                     code));
    check_status(link, what);
  endtask

  task check_status(int link, string what);
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] irq;
    read_word(page_reg(ACTIVE_SET_LO, link), lo, "ACTIVE_SET_LO read");
    read_word(page_reg(ACTIVE_SET_HI, link), hi, "ACTIVE_SET_HI read");
    read_word(regs.link_reg(link, regs.IRQ_STATUS), irq, "IRQ_STATUS read");
    conclusive++;
    if (lo != model[link].active[31:0] || hi != model[link].status_word())
      fail($sformatf("%s: link %0d ACTIVE_SET reads %h %h, expected %h %h", what, link, hi, lo,
                     model[link].status_word(), model[link].active[31:0]));
    if (irq[IRQ_SET_REFUSED] != model[link].refused_cause)
      fail($sformatf("%s: link %0d IRQ_STATUS %h, set_refused expected %0b", what, link, irq,
                     model[link].refused_cause));
  endtask

  task clear_refused(int link);
    write_word(regs.link_reg(link, regs.IRQ_STATUS), 32'(1 << IRQ_SET_REFUSED),
               "IRQ_STATUS clear");
    model[link].refused_cause = 0;
  endtask

  // Hop counter that an arm written in a given cycle is judged against. The arm reaches the
  // timebase in the cycle after its write cycle, so a write from two cycles before an apply
  // cycle on sees the new counter. A stopped link keeps the counter of its last apply point.
  function bit [HOP_W-1:0] counter_at(int link, longint cycle);
    blx_link_tx link_tx;
    int last;
    link_tx = tx(link);
    if (link_tx.hops.size() == 0) return '0;
    last = link_tx.stopped ? link_tx.stop_hop_index : link_tx.hops.size() - 1;
    for (int i = last; i >= 1; i--) begin
      longint strobe;
      strobe = env.strobe_cycle(link_tx, i);
      if (strobe >= 0 && strobe <= cycle + ARM_SEES_APPLY) return link_tx.hops[i].slot.hop;
    end
    return link_tx.hops[0].slot.hop;
  endfunction

  function bit [HOP_W-1:0] counter_now(int link);
    return counter_at(link, env.cycle);
  endfunction

  // An accepted arm is agreed with the body pack, so the transmitter and the RF model take it
  // too. The reference model judges the arm itself against its own hop counter.
  function void follow_arm(int link, blx_freq_set_t set, bit [HOP_W-1:0] instant);
    tx(link).timebase.hop_set.agree(set, instant);
    env.rf.agree_set(link, set, instant);
  endfunction

  // Start with the start set, which the transmitter, the RF model and the reference take as the
  // start loads it
  task start_on_set(int link, int planned, bit [COUNT_W-1:0] boundary, bit [HOP_W-1:0] hop,
                    bit [SEED_W-1:0] seed);
    blx_link_tx link_tx;
    bit [1:0] resp;
    bit [AXIL_DATA_W-1:0] status;
    blx_link_cfg_t settings;
    link_tx = tx(link);
    settings = link_tx.cfg_shadow;
    settings.acq_threshold = 8'(cfg.acq_threshold);
    write_shadow(link, settings);
    regs.read_status(link, status, resp);
    check_resp(resp, "STATUS read");
    if (!status[regs.STATUS_IDLE]) fail($sformatf("link %0d is not idle before its start", link));
    model[link].start(start_set[link], hop, seed);
    last_shown[link] = '1;
    link_tx.start(boundary, boundary, hop, seed, planned, model[link].active);
    env.rf.session_started(link, seed, hop, model[link].active);
    env.scoreboard.session_started(link);
    regs.start(link, boundary, boundary, hop, seed, resp);
    check_resp(resp, "start command");
    if (env.reference != null) begin
      blx_cmd_t command;
      command = '0;
      command.link = LINK_W'(link);
      command.cmd = CMD_START;
      command.boundary_a = boundary;
      command.boundary_b = boundary;
      command.hop = hop;
      command.seed = seed;
      env.reference.command(command, start_set[link]);
    end
    $display("[test] link %0d started on %0d frequencies, boundary %0d, hop %0d, seed %h", link,
             blx_hopset_link::size_of(model[link].active), boundary, hop, seed);
  endtask

  // Every request shown on the retune port against the link's set and generator
  task watch_requests();
    forever begin
      blx_retune_t request;
      int link;
      int expected;
      @(posedge env.ctrl_vif.clk);
      if (env.ctrl_vif.rst_n !== 1'b1 || env.retune_vif.tvalid !== 1'b1) continue;
      request = env.retune_vif.tdata;
      link = int'(request.link);
      if (link >= cfg.num_links || env.retune_vif.tdata === last_shown[link]) continue;
      last_shown[link] = env.retune_vif.tdata;
      if (!model[link].running) begin
        fail($sformatf("request %h for link %0d, which the test has not started", request, link));
        continue;
      end
      if (blx_hopset_link::distance(request.hop, model[link].hop) > 1000) begin
        fail($sformatf("link %0d: request for hop %0d behind hop %0d", link, request.hop,
                       model[link].hop));
        continue;
      end
      model[link].advance_to(request.hop);
      expected = model[link].freq();
      requests_checked++;
      model[link].requests[request.freq]++;
      if (request_log_on) request_log[link].push_back(env.retune_vif.tdata);
      if (int'(request.freq) != expected || !model[link].active[request.freq])
        fail($sformatf("link %0d hop %0d: request for frequency %0d, the set of %0d gives %0d",
                       link, request.hop, request.freq,
                       blx_hopset_link::size_of(model[link].active), expected));
    end
  endtask

  function void report_requests();
    $display("[test] %0d retune requests checked against the hop-set model", requests_checked);
    if (requests_checked == 0) fail("no retune request was checked");
  endfunction

  // A set of the given size drawn from the 40
  function blx_freq_set_t draw_set(int size);
    blx_freq_set_t set;
    int order[NUM_FREQS];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    set = '0;
    for (int i = 0; i < size; i++) set[order[i]] = 1'b1;
    return set;
  endfunction

  // A write committed in the apply cycle that ends a hop (lead 0) or a number of cycles before
  // it. The apply cycle is known once the later antenna's apply sample is accepted, 5 cycles
  // ahead. A write handed to the bus driver before cycle n is presented in n and committed in
  // n + 1.
  task write_at_apply(int link, int hop_index, int lead, bit [AXIL_ADDR_W-1:0] addr,
                      bit [31:0] word, blx_write_hook hook, output longint apply_cycle);
    blx_axil_txn txn;
    blx_axil_txn finished;
    apply_cycle = -1;
    while (apply_cycle < 0) begin
      env.wait_cycles(1);
      apply_cycle = env.strobe_cycle(tx(link), hop_index + 1);
    end
    while (env.cycle < apply_cycle - lead - 2) env.wait_cycles(1);
    @(negedge env.ctrl_vif.clk);
    if (env.cycle != apply_cycle - lead - 2)
      fail($sformatf("hop index %0d: too late to place the write, cycle %0d", hop_index,
                     env.cycle));
    txn = new(1'b1, addr, word);
    txn.hook = hook;
    env.axil.write_queue.put(txn);
    txn.done.get(finished);
    check_resp(finished.resp, "write at the apply point");
  endtask

  // Refusals and edges on one link, from a hop counter just short of its wrap
  task test_edges();
    int link;
    blx_freq_set_t small_set;
    blx_freq_set_t first_set;
    blx_freq_set_t second_set;
    blx_freq_set_t edge_set;
    blx_freq_set_t kept_set;
    blx_arm_hook hook;
    longint apply_cycle;
    int h;
    int edge_leads[3];
    edge_leads = '{0, ARM_SEES_APPLY, ARM_SEES_APPLY + 1};
    link = cfg.run_links[0];
    bring_up();
    check_reset_values(link);
    if (cfg.num_antennas == 2) check_absent_link(cfg.num_links);

    small_set = draw_set(19);
    first_set = draw_set(24);
    second_set = draw_set(30);
    edge_set = draw_set(20);
    kept_set = draw_set(36);
    draw_start();
    start_on_set(link, cfg.hops, COUNT_W'(count_of(link) + start_ahead), 16'hFFFB,
                 start_draw.seed);

    // Refusals, then an arm at the far edge and one that replaces it across the wrap
    env.wait_position(link, 1, 200);
    arm_expect(link, small_set, 4, 1, "set of 19");
    clear_refused(link);
    check_status(link, "after the set_refused clear");
    arm_expect(link, small_set, 0, 1, "set of 19 with the instant passed");
    arm_expect(link, first_set, 0, 2, "instant equal to the counter");
    arm_expect(link, first_set, -1, 2, "instant passed");
    arm_expect(link, first_set, 1, 2, "instant 1 ahead");
    arm_expect(link, first_set, 1 << 15, 2, "instant 2^15 ahead");
    clear_refused(link);
    arm_expect(link, first_set, (1 << 15) - 1, 0, "instant 2^15 - 1 ahead");
    arm_expect(link, small_set, 3, 1, "set of 19 with an arm waiting");
    arm_expect(link, first_set, 1, 2, "instant 1 ahead with an arm waiting");
    clear_refused(link);
    arm_expect(link, second_set, 5, 0, "second arm across the wrap");
    if (model[link].instant > 16'h0010) fail("the second arm's instant does not lie past the wrap");

    // The switch, read on both sides
    h = 1 + 5;
    env.wait_position(link, h - 1, 300);
    check_status(link, "one hop before the instant");
    env.wait_position(link, h, 300);
    check_status(link, "on the instant's hop");

    // An arm committed from two cycles before the apply cycle on sees the new counter, so an
    // instant 2 past the old one is refused. Committed three cycles before, it is accepted.
    foreach (edge_leads[e]) begin
      h = h + 1;
      env.wait_position(link, h, 500);
      hook = new(this, link, edge_set, HOP_W'(tx(link).hops[h].slot.hop + 2));
      write_word(page_reg(NEXT_SET_LO, link), edge_set[31:0], "NEXT_SET_LO write");
      write_at_apply(link, h, edge_leads[e], page_reg(NEXT_SET_ARM, link),
                     arm_word(edge_set, hook.instant), hook, apply_cycle);
      while (!hook.done) env.wait_cycles(1);
      report_edge(hook, apply_cycle, (edge_leads[e] > ARM_SEES_APPLY) ? 0 : 2,
                  $sformatf("arm %0d cycles before the apply cycle", edge_leads[e]));
      check_status(link, $sformatf("after an arm %0d cycles before the apply cycle",
                                   edge_leads[e]));
      clear_refused(link);
    end

    // Shadow settings written in the apply cycle leave the set and the arm alone
    h = h + 1;
    env.wait_position(link, h, 500);
    write_at_apply(link, h, 0, page_reg(HOPSET_CFG, link), cfg_word(1'b1, 3, 0, 2), null,
                   apply_cycle);
    env.wait_cycles(APPLY_ALLOWANCE);
    expect_read(page_reg(HOPSET_CFG, link), cfg_word(1'b1, 3, 0, 2), "HOPSET_CFG");
    check_status(link, "after a shadow write in the apply cycle");

    // A cold restart keeps the armed change, which still switches at its instant
    h = h + 1;
    env.wait_position(link, h, 200);
    arm_expect(link, kept_set, 3, 0, "arm before a cold restart");
    cold_restart(link);
    env.wait_cycles(50);
    check_status(link, "after a cold restart");
    env.wait_position(link, h + 3, 300);
    check_status(link, "after the instant that followed a cold restart");

    // A stop keeps the set and the arm, and a start past the instant cancels it
    h = h + 4;
    env.wait_position(link, h, 200);
    arm_expect(link, first_set, 6, 0, "arm before a stop");
    stop_link(link);
    wait_idle(link);
    finish_session(link);
    check_status(link, "after a stop");
    write_start_set(link, first_set);
    draw_start();
    start_on_set(link, 3, COUNT_W'(count_of(link) + start_ahead),
                 HOP_W'(model[link].instant + 1), start_draw.seed);
    check_status(link, "after a start past the instant");

    // A start set of 19 is refused and the link starts on all 40
    env.wait_position(link, 1, 300);
    stop_link(link);
    wait_idle(link);
    finish_session(link);
    clear_refused(link);
    write_start_set(link, small_set);
    draw_start();
    start_on_set(link, 3, COUNT_W'(count_of(link) + start_ahead), start_draw.hop,
                 start_draw.seed);
    check_status(link, "after a start on a set of 19");
    env.drain(4000);
    $display("[test] %0d status reads checked", conclusive);
  endtask

  function void report_edge(blx_arm_hook hook, longint apply_cycle, int code, string what);
    $display("[test] %s: committed in cycle %0d, apply strobe %0d, counter %0d, instant %0d, code %0d",
             what, hook.write_cycle, apply_cycle, hook.counter, hook.instant, hook.code);
    if (hook.code != code)
      fail($sformatf("%s: code %0d in the model, the case was built for %0d", what, hook.code,
                     code));
  endfunction

  task check_reset_values(int link);
    expect_read(page_reg(HOPSET_CFG, link), 32'h0E10_0050, "HOPSET_CFG after reset");
    expect_read(page_reg(HOPSET_LEVEL, link), 32'h4000_8000, "HOPSET_LEVEL after reset");
    expect_read(page_reg(HOPSET_RETURN, link), 32'h2000_5000, "HOPSET_RETURN after reset");
    expect_read(page_reg(NEXT_SET_LO, link), 32'hFFFF_FFFF, "NEXT_SET_LO after reset");
    expect_read(page_reg(NEXT_SET_ARM, link), 32'h0000_00FF, "NEXT_SET_ARM after reset");
    expect_read(page_reg(START_SET_LO, link), 32'hFFFF_FFFF, "START_SET_LO after reset");
    expect_read(page_reg(START_SET_HI, link), 32'h0000_00FF, "START_SET_HI after reset");
    expect_read(page_reg(ACTIVE_SET_LO, link), 32'hFFFF_FFFF, "ACTIVE_SET_LO after reset");
    expect_read(page_reg(ACTIVE_SET_HI, link), 32'h0000_28FF, "ACTIVE_SET_HI after reset");
    expect_read(page_reg(PROPOSAL_LO, link), 32'hFFFF_FFFF, "PROPOSAL_LO after reset");
    expect_read(page_reg(PROPOSAL_HI, link), 32'h0000_28FF, "PROPOSAL_HI after reset");
  endtask

  // In the diversity build the words of links 16 to 31 are unmapped
  task check_absent_link(int link);
    bit [31:0] word;
    bit [1:0] resp;
    env.axil.read(page_reg(ACTIVE_SET_HI, link), word, resp);
    if (resp !== 2'b10 || word !== '0)
      fail($sformatf("ACTIVE_SET_HI of absent link %0d answered %b with %h", link, resp, word));
    env.axil.write(page_reg(NEXT_SET_ARM, link), 32'h0010_00FF, resp);
    if (resp !== 2'b10)
      fail($sformatf("NEXT_SET_ARM of absent link %0d answered %b", link, resp));
  endtask

  // Restarts many hops and one hop before an armed instant, at it and after it. The link and its
  // transmitter agree on each set and instant, and every session must come back on the
  // transmitter's set. Each session arms the change that the next restart is judged against.
  task test_restart();
    int link;
    blx_freq_set_t agreed[4];
    blx_freq_set_t old_set;
    bit [HOP_W-1:0] instant;
    int offsets[4];
    string names[4];
    link = cfg.run_links[0];
    bring_up();
    foreach (agreed[i]) agreed[i] = draw_set(21 + 5 * i);
    offsets = '{-300, -1, 0, 5};
    names = '{"300 hops before the instant", "one hop before the instant", "at the instant",
              "5 hops after the instant"};
    draw_start();
    start_on_set(link, 3, COUNT_W'(count_of(link) + start_ahead), start_draw.hop,
                 start_draw.seed);
    old_set = '1;
    instant = '0;
    foreach (offsets[i]) begin
      blx_arm_hook hook;
      bit [HOP_W-1:0] start_hop;
      int planned;

      // A new agreement, unless the one before still waits for its instant
      env.wait_position(link, 1, 300);
      if (!model[link].armed) begin
        old_set = model[link].active;
        instant = HOP_W'(counter_now(link) + 8);
        arm(link, agreed[i], instant, hook);
        if (hook.code != 0) fail($sformatf("agreed arm refused with code %0d", hook.code));
      end
      stop_link(link);
      wait_idle(link);
      finish_session(link);
      check_status(link, {"stopped, to restart ", names[i]});

      start_hop = HOP_W'(int'(instant) + offsets[i]);
      write_start_set(link, (offsets[i] < 0) ? old_set : model[link].armed_set);
      planned = (offsets[i] == -1) ? 4 : 3;
      draw_start();
      start_on_set(link, planned, COUNT_W'(count_of(link) + start_ahead), start_hop,
                   start_draw.seed);
      $display("[test] link %0d restarted %s (hop %0d, instant %0d), armed %0b", link, names[i],
               start_hop, instant, model[link].armed);
      if (model[link].armed != (offsets[i] < 0))
        fail($sformatf("the model kept the arm %0b on a restart %s", model[link].armed, names[i]));
      check_status(link, {"restarted ", names[i]});
      env.wait_position(link, planned - 1, 300);
      check_status(link, {"last hop after a restart ", names[i]});
    end
    env.wait_position(link, 2, 300);
    stop_link(link);
    wait_idle(link);
    finish_session(link);
    env.drain(4000);
  endtask

  // Sets of 20 and 32 armed on alternate links, the uses of each frequency counted from the
  // instant on, and a chi-square test of the counts of each set at 1 %
  task test_spread();
    blx_freq_set_t sets[2];
    int sizes[2];
    int counts[2][NUM_FREQS];
    int hops_after[2];
    bit [HOP_W-1:0] instant;
    sizes = '{20, 32};
    foreach (sets[i]) sets[i] = draw_set(sizes[i]);
    foreach (cfg.run_links[i]) tx(cfg.run_links[i]).expect_misses = 1;
    bring_up();
    draw_start();
    common_hop = start_draw.hop;
    common_boundary = COUNT_W'(count_of(cfg.run_links[0]) + start_ahead);
    foreach (cfg.run_links[i]) begin
      draw_start();
      start_on_set(cfg.run_links[i], cfg.hops, common_boundary, common_hop, start_draw.seed);
    end
    env.wait_position(cfg.run_links[0], 0, 300);
    instant = HOP_W'(common_hop + 3);
    foreach (cfg.run_links[i]) begin
      blx_arm_hook hook;
      int link;
      link = cfg.run_links[i];
      arm(link, sets[link%2], instant, hook);
      if (hook.code != 0) fail($sformatf("link %0d: arm refused with code %0d", link, hook.code));
    end
    env.wait_position(cfg.run_links[0], 2, 300);
    foreach (cfg.run_links[i]) model[cfg.run_links[i]].requests = '{default: 0};
    env.drain(4000);

    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      for (int f = 0; f < NUM_FREQS; f++) begin
        counts[link%2][f] += model[link].requests[f];
        hops_after[link%2] += model[link].requests[f];
      end
    end
    foreach (sets[s]) begin
      real expected;
      real chi2;
      real limit;
      int unused;
      expected = real'(hops_after[s]) / real'(sizes[s]);
      chi2 = 0.0;
      unused = 0;
      for (int f = 0; f < NUM_FREQS; f++) begin
        if (!sets[s][f]) begin
          if (counts[s][f] != 0)
            fail($sformatf("frequency %0d, outside the set of %0d, used %0d times", f, sizes[s],
                           counts[s][f]));
          continue;
        end
        if (counts[s][f] == 0) unused++;
        chi2 += (real'(counts[s][f]) - expected) ** 2 / expected;
      end
      limit = (sizes[s] == 20) ? CHI2_1PCT_19 : CHI2_1PCT_31;
      $display("[test] set of %0d: %0d hops from the instant on, %0.1f a frequency expected, chi-square %0.2f against %0.3f at 1 %%, %0d frequencies unused",
               sizes[s], hops_after[s], expected, chi2, limit, unused);
      if (hops_after[s] < 2000)
        fail($sformatf("only %0d hops on the set of %0d", hops_after[s], sizes[s]));
      if (unused > 0) fail($sformatf("%0d frequencies of the set of %0d never used", unused,
                                     sizes[s]));
      if (chi2 > limit) fail($sformatf("chi-square %0.2f over %0.3f", chi2, limit));
    end
  endtask
endclass
