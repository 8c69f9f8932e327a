// Restarts that bring back the hop and epoch of a link's last job, and stops and cold restarts
// written next to an apply sample or a sync window's closing sample

class blx_restart_test extends blx_hopset_test;
  localparam real CFO_OLD_HZ = 9000.0;
  localparam real CFO_NEW_HZ = -9000.0;
  localparam int OLD_RUN_PACKETS = 3;
  // Epoch steps from the old run's start to the new one's, which bring the 4-bit epoch back
  localparam int EPOCH_STEPS = 16;
  localparam int RETUNE_EARLIEST = 6;
  localparam int RETUNE_LATEST = 16;
  localparam int HOLD_CYCLES = 160;
  localparam int COLD_LEAD_MIN = 3;
  localparam int COLD_LEAD_MAX = 14;

  function new(blx_env env);
    super.new(env);
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_restart_test test;
    test = new(env);
    case (env.cfg.test_name)
      "restart_epoch": test.test_restart_epoch();
      "stop_apply_gather": test.test_stop_apply_gather();
      "stop_cold_edge": test.test_stop_cold_edge();
      default: test.test_stop_edges();
    endcase
    errors += test.errors;
  endtask

  // Start on given arguments with the far end's oscillator set to a CFO at the top frequency.
  // The boundary lies 160 samples ahead, so no sample of the slot has been made yet.
  task start_at(int link, int planned, bit [HOP_W-1:0] hop, bit [SEED_W-1:0] seed, real cfo_hz);
    bit [COUNT_W-1:0] boundary[MAX_ANTENNAS];
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
      boundary[antenna] = env.samples.count[tx(link).stream(antenna)] + COUNT_W'(start_ahead);
    start_link_with(link, planned, 1'b1, boundary[0], boundary[cfg.num_antennas-1], hop, seed);
    tx(link).cfo_ppm = cfo_hz / freq_mhz(NUM_FREQS - 1);
  endtask

  task read_epoch(int link, output int epoch);
    bit [AXIL_DATA_W-1:0] status;
    read_word(regs.link_reg(link, regs.STATUS), status, "STATUS read");
    epoch = int'(status[11:8]);
  endtask

  // Hard decisions of one hop's processed packets against the sent bits. A zero LLR counts as
  // wrong.
  function void count_decisions(int link, blx_tx_hop hop, output int wrong, output int decisions,
                                output int packets, output int missed);
    wrong = 0;
    decisions = 0;
    packets = 0;
    missed = 0;
    foreach (env.scoreboard.log[link][p]) begin
      blx_llr_packet packet;
      packet = env.scoreboard.log[link][p];
      if (packet.user.hop != hop.slot.hop || packet.user.dropped) continue;
      packets++;
      if (packet.user.acq_miss) begin
        missed++;
        continue;
      end
      for (int n = 0; n < bits_per_symbol(hop.cfg.mod16); n++) begin
        int value;
        value = packet.llr(n);
        decisions++;
        if (value == 0 || (value > 0) == hop.bit_of(int'(packet.user.symbol), n)) wrong++;
      end
    end
  endfunction

  // A run of a few packets at +9 kHz, then sixteen epoch steps with no job, and a start at the
  // same hop and seed at -9 kHz. The steps are start and stop pairs, each stopped before its sync
  // window closes, or with +EPOCH_BY_STOPS stops of the idle link. The new run's first job must
  // take its own search, and every hard decision at 30 dB must be right.
  task test_restart_epoch();
    int link;
    bit by_stops;
    bit [HOP_W-1:0] first_hop;
    bit [SEED_W-1:0] seed;
    int old_epoch;
    int new_epoch;
    int close_pos;
    int checked;
    string route;
    blx_link_tx link_tx;
    link = cfg.run_links[0];
    link_tx = tx(link);
    by_stops = $test$plusargs("EPOCH_BY_STOPS");
    route = "start and stop pairs";
    if (by_stops) route = "stops of the idle link";
    bring_up();
    env.scoreboard.record = 1;
    set_modulation(link, 1'b1);
    draw_start();
    first_hop = start_draw.hop;
    seed = start_draw.seed;

    // Old run
    start_at(link, 2, first_hop, seed, CFO_OLD_HZ);
    read_epoch(link, old_epoch);
    env.wait_position(link, 0, 200);
    close_pos = DATA0_LAST_POS + SYMBOL_LEN * (OLD_RUN_PACKETS - 1) +
        tx(link).receiver_offset(tx(link).hops[0]);
    env.wait_position(link, 0, close_pos + 4);
    stop_link(link);
    wait_idle(link);
    finish_session(link);
    if (env.scoreboard.score[link].packets != OLD_RUN_PACKETS)
      fail($sformatf("the old run gave %0d packets, the case needs %0d",
                     env.scoreboard.score[link].packets, OLD_RUN_PACKETS));

    // Epoch steps with no job
    if (by_stops) begin
      for (int i = 0; i < EPOCH_STEPS - 2; i++) begin
        stop_link(link);
        wait_idle(link);
      end
    end else begin
      for (int i = 0; i < (EPOCH_STEPS - 2) / 2; i++) begin
        start_at(link, 1, first_hop, seed, CFO_OLD_HZ);
        stop_link(link);
        wait_idle(link);
        finish_session(link);
      end
    end

    // New run
    env.scoreboard.log[link].delete();
    start_at(link, cfg.hops, first_hop, seed, CFO_NEW_HZ);
    read_epoch(link, new_epoch);
    $display("[test] link %0d restarted at hop %0d after %0d epoch steps by %s: epoch %0d, the old run's %0d",
             link, first_hop, EPOCH_STEPS, route, new_epoch, old_epoch);
    env.drain(4000);
    if (env.reference != null) report_searches(link);

    checked = 0;
    foreach (link_tx.hops[h]) begin
      blx_tx_hop hop;
      int wrong;
      int decisions;
      int packets;
      int missed;
      hop = link_tx.hops[h];
      count_decisions(link, hop, wrong, decisions, packets, missed);
      $display("[test] new run hop %0d (%s): %0d packets, %0d with acq_miss, %0d of %0d hard decisions wrong",
               hop.slot.hop, modulation_name(hop.cfg.mod16), packets, missed, wrong, decisions);
      if (!hop.whole()) continue;
      checked++;
      if (h == 0 && (packets != NUM_DATA_SYMBOLS || missed > 0))
        fail($sformatf("new run's first hop %0d: %0d packets, %0d missed its search at %0.1f dB",
                       hop.slot.hop, packets, missed, cfg.snr_db));
      if (wrong > 0)
        fail($sformatf("new run hop %0d: %0d of %0d hard decisions wrong at %0.1f dB",
                       hop.slot.hop, wrong, decisions, cfg.snr_db));
    end
    if (checked == 0 || !link_tx.hops[0].whole())
      fail("the new run's first hop was not received whole, its decisions are unchecked");
  endtask

  // Expected ACTIVE_SET_HI of a set with its armed bit and no refusal
  static function bit [31:0] set_status(blx_freq_set_t set, bit armed);
    bit [31:0] word;
    word = '0;
    word[7:0] = set[NUM_FREQS-1:32];
    word[13:8] = 6'(blx_hopset_link::size_of(set));
    word[16] = armed;
    return word;
  endfunction

  // Hold the link's streams in front of one sample of a hop, let the sample through so that it
  // is accepted in cycle T, and write a stop with write cycle T + lag. In the diversity build the
  // other antenna is let past the sample first, so that the later antenna's sample (B's unless
  // given) is the link's. With cold_lead above 0 a cold restart is written in cycle
  // T - cold_lead. Both commands go on the bus without drawn gaps, so a write handed over at the
  // falling edge after cycle n commits in n + 2.
  task stop_on_sample(int link, int hop_index, int pos, int lag, output longint accept_cycle,
                      input int cold_lead = 0, input int later = -1);
    blx_link_tx link_tx;
    blx_tx_hop hop;
    bit [COUNT_W-1:0] last_count;
    bit [COUNT_W-1:0] held[MAX_ANTENNAS];
    longint release_cycle;
    blx_command_hook hook;
    blx_command_hook cold_hook;
    blx_axil_txn txn;
    blx_axil_txn cold_txn;
    blx_axil_txn finished;
    link_tx = tx(link);
    hop = link_tx.hops[hop_index];
    if (later < 0) later = cfg.num_antennas - 1;
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
      held[antenna] = hop.slot.count_at(pos) + link_tx.delta[antenna] +
          COUNT_W'(antenna != later ? 1 : 0);
      if ($signed(env.samples.count[link_tx.stream(antenna)] - held[antenna]) > 0)
        $fatal(1, "link %0d antenna %0d is already past position %0d", link, antenna, pos);
      env.samples.pause(link_tx.stream(antenna), held[antenna]);
    end
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
      while (env.samples.count[link_tx.stream(antenna)] != held[antenna]) env.wait_cycles(1);
    env.wait_cycles(HOLD_CYCLES);
    last_count = held[later];

    // Cold restart
    if (cold_lead > 0) begin
      @(negedge env.ctrl_vif.clk);
      cold_hook = new(env, link, CMD_COLD);
      cold_txn = new(1'b1, regs.link_reg(link, regs.COMMAND), 32'(CMD_COLD));
      cold_txn.hook = cold_hook;
      env.axil.write_queue.put(cold_txn);
      repeat (cold_lead - 1) @(negedge env.ctrl_vif.clk);
    end

    // Apply sample, then the stop
    @(negedge env.ctrl_vif.clk);
    release_cycle = env.cycle;
    env.samples.resume(link_tx.stream(later));
    repeat (lag) @(negedge env.ctrl_vif.clk);
    hook = new(env, link, CMD_STOP);
    txn = new(1'b1, regs.link_reg(link, regs.COMMAND), 32'(CMD_STOP));
    txn.hook = hook;
    env.axil.write_queue.put(txn);
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
      if (antenna != later) env.samples.resume(link_tx.stream(antenna));
    if (cold_lead > 0) begin
      cold_txn.done.get(finished);
      check_resp(finished.resp, "cold restart command");
    end
    txn.done.get(finished);
    check_resp(finished.resp, "stop command");
    while (!hook.done || (cold_lead > 0 && !cold_hook.done)) env.wait_cycles(1);

    accept_cycle = env.samples.cycle_of(link_tx.stream(later), last_count);
    if (cold_lead > 0)
      $display("[test] link %0d: cold restart written in cycle %0d (T - %0d)", link,
               cold_hook.write_cycle, accept_cycle - cold_hook.write_cycle);
    $display("[test] link %0d: position %0d of hop %0d accepted in cycle %0d, stop written in cycle %0d (T + %0d)",
             link, pos, hop.slot.hop, accept_cycle, hook.write_cycle,
             hook.write_cycle - accept_cycle);
    if (accept_cycle != release_cycle + 2 || hook.write_cycle != accept_cycle + lag)
      $fatal(1, "the testbench placed the sample in cycle %0d and the stop in cycle %0d, not %0d and %0d",
             accept_cycle, hook.write_cycle, release_cycle + 2, release_cycle + 2 + lag);
    if (cold_lead > 0 && cold_hook.write_cycle != accept_cycle - cold_lead)
      $fatal(1, "the testbench placed the cold restart in cycle %0d, not %0d",
             cold_hook.write_cycle, accept_cycle - cold_lead);
  endtask

  // STATUS as the model's timebase and tracking leave an idle link
  function bit [AXIL_DATA_W-1:0] model_status(int link);
    blx_ref_timebase timebase;
    bit [AXIL_DATA_W-1:0] word;
    timebase = env.reference.timebase[link];
    word = '0;
    word[0] = 1'b1;
    word[1] = timebase.running;
    word[2] = timebase.locked();
    word[3] = timebase.cold_mode;
    word[4] = timebase.skew_error;
    word[5] = env.reference.tracking[link].locked;
    word[11:8] = timebase.epoch;
    word[31:16] = timebase.hop;
    return word;
  endfunction

  // The STATUS fields in which two words differ
  static function string status_diff(bit [AXIL_DATA_W-1:0] seen, bit [AXIL_DATA_W-1:0] expected);
    string names[7] = '{"idle", "running", "locked", "cold", "skew_error", "trk_locked", "busy"};
    string text;
    text = "";
    foreach (names[i])
      if (seen[i] != expected[i])
        text = {text, $sformatf(" %s %0b not %0b", names[i], seen[i], expected[i])};
    if (seen[11:8] != expected[11:8])
      text = {text, $sformatf(" epoch %0d not %0d", seen[11:8], expected[11:8])};
    if (seen[31:16] != expected[31:16])
      text = {text, $sformatf(" hop %0d not %0d", seen[31:16], expected[31:16])};
    if (seen[15:12] != 0 || seen[7] != 0) text = {text, " reserved bits set"};
    return text;
  endfunction

  // STATUS of an idle link against the model, which must agree with what the case expects
  task check_idle_status(int link, bit [AXIL_DATA_W-1:0] expected, string what);
    bit [AXIL_DATA_W-1:0] word;
    if (model_status(link) != expected)
      $fatal(1, "%s: the reference model's STATUS %h is not the case's %h (%s)", what,
             model_status(link), expected, status_diff(model_status(link), expected));
    conclusive++;
    read_word(regs.link_reg(link, regs.STATUS), word, "STATUS read");
    if (word != expected)
      fail($sformatf("%s: STATUS reads %h, expected %h:%s", what, word, expected,
                     status_diff(word, expected)));
  endtask

  // The model's search of a hop, null if it made none
  function blx_ref_search model_search(int link, bit [HOP_W-1:0] hop);
    foreach (env.reference.searches[link][i])
      if (env.reference.searches[link][i].grant.hop == hop) return env.reference.searches[link][i];
    return null;
  endfunction

  function void check_edge_knobs(int links);
    if (cfg.period_min != MIN_CYCLES_PER_SAMPLE || cfg.period_max != MIN_CYCLES_PER_SAMPLE ||
        cfg.gap_pct != 0 || cfg.idle_streams_noise || cfg.run_links.size() < links ||
        !cfg.bit_exact)
      $fatal(1, "the test needs the model and +PERIOD_MIN=64 +PERIOD_MAX=64 +GAP_PCT=0 +IDLE_NOISE=0 +LINKS=%0d",
             links);
  endfunction

  // One link per lag for the apply point and one per lag for the sync window, each alone on the
  // input at one sample per 64 cycles with no gaps
  task test_stop_edges();
    int lags[3];
    lags = '{1, 2, 3};
    check_edge_knobs(6);
    bring_up();
    foreach (lags[i]) stop_at_apply(cfg.run_links[i], lags[i]);
    foreach (lags[i]) stop_at_sync(cfg.run_links[3+i], lags[i]);
    env.drain(4000);
    $display("[test] %0d checks after the stops", conclusive);
  endtask

  // An armed change and new settings wait for the apply point that ends the second hop, and the
  // stop is written lag cycles after that point's apply sample. From T + 2 on the apply point
  // takes place.
  task stop_at_apply(int link, int lag, int later = -1);
    blx_link_tx link_tx;
    blx_arm_hook hook;
    blx_freq_set_t new_set;
    blx_link_cfg_t old_settings;
    blx_link_cfg_t new_settings;
    blx_tx_hop hop;
    blx_tx_hop next;
    bit applied;
    int start_epoch;
    longint accept_cycle;
    bit [AXIL_DATA_W-1:0] word;
    bit [AXIL_DATA_W-1:0] low;
    string what;
    link_tx = tx(link);
    applied = lag >= 2;
    what = $sformatf("link %0d, stop at T + %0d of the apply sample", link, lag);
    new_set = draw_set(24);
    start_link(link, 4);
    read_epoch(link, start_epoch);

    env.wait_position(link, 0, 300);
    arm(link, new_set, HOP_W'(link_tx.hops[0].slot.hop + 2), hook);
    if (hook.code != 0) fail($sformatf("%s: the arm was refused with code %0d", what, hook.code));
    env.wait_position(link, 1, 300);
    old_settings = link_tx.cfg_shadow;
    new_settings = old_settings;
    new_settings.mod16 = !old_settings.mod16;
    write_shadow(link, new_settings);

    wait_apply_known(link, what, hop);
    stop_on_sample(link, 1, hop.slot.apply_pos(), lag, accept_cycle, 0, later);
    wait_idle(link);
    finish_session(link);
    link_tx.stop();

    // Settings and armed change of the apply point, then STATUS and the retune request
    next = link_tx.hops[2];
    read_word(regs.link_reg(link, regs.CFG_ACTIVE), word, "CFG_ACTIVE read");
    if (word != regs.cfg_word(applied ? new_settings : old_settings))
      fail($sformatf("%s: CFG_ACTIVE reads %h, expected %h", what, word,
                     regs.cfg_word(applied ? new_settings : old_settings)));
    read_word(page_reg(ACTIVE_SET_LO, link), low, "ACTIVE_SET_LO read");
    read_word(page_reg(ACTIVE_SET_HI, link), word, "ACTIVE_SET_HI read");
    if (applied && (low != new_set[31:0] || word != set_status(new_set, 1'b0)))
      fail($sformatf("%s: ACTIVE_SET reads %h %h, the change due at hop %0d was not switched (%h %h expected)",
                     what, word, low, next.slot.hop, set_status(new_set, 1'b0), new_set[31:0]));
    if (!applied && (low != '1 || word != set_status('1, 1'b1)))
      fail($sformatf("%s: ACTIVE_SET reads %h %h, expected the old set with the change armed (%h %h)",
                     what, word, low, set_status('1, 1'b1), 32'hFFFF_FFFF));
    check_apply_outcome(link, applied, 1'b0, start_epoch, accept_cycle, what);
  endtask

  // The second hop once its search outcome is known, shortly before its apply sample
  task wait_apply_known(int link, string what, output blx_tx_hop hop);
    env.wait_position(link, 1, 560);
    hop = tx(link).hops[1];
    if (!hop.slot.outcome_known)
      $fatal(1, "%s: hop %0d has no search outcome yet", what, hop.slot.hop);
  endtask

  // STATUS and the retune request once the link is idle after a stop lag cycles past the apply
  // sample that ends its second hop. The epoch steps at the start, at the stop, and at that
  // apply point when it takes a cold restart.
  task check_apply_outcome(int link, bit applied, bit cold_taken, int start_epoch,
                           longint accept_cycle, string what);
    blx_tx_hop hop;
    blx_tx_hop next;
    blx_ref_search search;
    blx_ref_retune request;
    bit [HOP_W-1:0] last_hop;
    bit [AXIL_DATA_W-1:0] expected;
    hop = tx(link).hops[1];
    next = tx(link).hops[2];
    search = model_search(link, hop.slot.hop);
    if (search == null || search.grant.cold) begin
      fail($sformatf("%s: hop %0d had no warm search in the model, which the case needs", what,
                     hop.slot.hop));
      return;
    end
    last_hop = applied ? next.slot.hop : hop.slot.hop;
    expected = '0;
    expected[0] = 1'b1;
    expected[2] = search.result.hit && !cold_taken;
    expected[3] = cold_taken;
    expected[5] = search.result.hit;
    expected[11:8] = 4'(start_epoch + (cold_taken ? 2 : 1));
    expected[31:16] = last_hop;
    check_idle_status(link, expected, what);

    request = env.reference.retunes[link][$];
    if (request.hop != int'(last_hop) || (applied && request.freq != next.slot.freq))
      $fatal(1, "%s: the reference model's last retune request is for hop %0d on %0d", what,
             request.hop, request.freq);
    if (applied && !next.request_seen)
      fail($sformatf("%s: no retune request for hop %0d", what, next.slot.hop));
    else if (applied && (next.request_cycle - accept_cycle < RETUNE_EARLIEST ||
                         next.request_cycle - accept_cycle > RETUNE_LATEST))
      fail($sformatf("%s: retune request for hop %0d shown %0d cycles after its apply sample",
                     what, next.slot.hop, next.request_cycle - accept_cycle));
    if (!applied && next.request_seen)
      fail($sformatf("%s: retune request for hop %0d after the stop", what, next.slot.hop));
  endtask

  // The stop at T + 2 of the apply sample that ends a link's second hop on four links, with the
  // quality update on and off in turn, then at T + 1 and T + 3 with it on. In the diversity
  // build antenna A's sample is the link's on every other link. Every hop that ended must end
  // once at the table with its own inputs, and every entry and proposal must match the model.
  task test_stop_apply_gather();
    int lags[6];
    bit quality_on[6];
    lags = '{2, 2, 2, 2, 1, 3};
    quality_on = '{1, 0, 1, 0, 1, 1};
    check_edge_knobs(6);
    bring_up();
    env.scoreboard.record = 1;
    foreach (lags[i]) begin
      int link;
      bit [AXIL_DATA_W-1:0] settings;
      link = cfg.run_links[i];
      settings = {QUALITY_CFG_WORD[31:1], quality_on[i]};
      write_quality(link, settings, QUALITY_LEVEL_WORD, QUALITY_RETURN_WORD);
      env.reference.set_quality_config(link, settings, QUALITY_LEVEL_WORD, QUALITY_RETURN_WORD);
      stop_at_apply(link, lags[i], (i % 2 == 0) ? cfg.num_antennas - 1 : 0);
    end
    env.drain(4000);

    foreach (lags[i]) begin
      int link;
      link = cfg.run_links[i];
      check_bookings(link);
      if (lags[i] == 2) check_ended_hop(link, quality_on[i]);
    end
    check_quality();
    $display("[test] %0d checks after the stops", conclusive);
  endtask

  // The model must have ended the hop that the apply point closed with all its symbols, and
  // booked it when the quality update is on, or the comparison says nothing about that hop
  function void check_ended_hop(int link, bit quality_on);
    blx_tx_hop hop;
    bit found;
    hop = tx(link).hops[1];
    found = 0;
    foreach (env.reference.quality_ends[link][i]) begin
      blx_ref_hop_end_t ended;
      ended = env.reference.quality_ends[link][i];
      if (ended.freq != hop.slot.freq || !ended.warm ||
          ended.clean_count + ended.burst_count != NUM_DATA_SYMBOLS)
        continue;
      if (env.reference.quality_updates[link][i].booked == quality_on) found = 1;
    end
    if (!found)
      fail($sformatf("link %0d: the model has no %s end of hop %0d with its %0d symbols", link,
                     quality_on ? "booked" : "unbooked", hop.slot.hop, NUM_DATA_SYMBOLS));
  endfunction

  // A cold restart written 3 to 14 cycles (drawn) before the apply sample that ends a warm
  // link's second hop, and a stop 2 cycles after that sample on two links, then 1 and 3 cycles
  // after it. The second link takes the cold restart at exactly 3 cycles. In the diversity build
  // antenna A's sample is the link's on the second and fourth link.
  task test_stop_cold_edge();
    int lags[4];
    lags = '{2, 2, 1, 3};
    check_edge_knobs(4);
    bring_up();
    foreach (lags[i])
      stop_cold_at_apply(cfg.run_links[i], lags[i],
                         (i == 1) ? COLD_LEAD_MIN : $urandom_range(COLD_LEAD_MAX, COLD_LEAD_MIN),
                         (i % 2 == 0) ? cfg.num_antennas - 1 : 0);
    env.drain(4000);
    $display("[test] %0d checks after the stops", conclusive);
  endtask

  // The cold restart reaches the apply point, which the stop at T + 2 or later leaves in place,
  // so the new hop is cold and the epoch steps twice after the start
  task stop_cold_at_apply(int link, int lag, int lead, int later);
    blx_link_tx link_tx;
    blx_tx_hop hop;
    bit applied;
    int start_epoch;
    longint accept_cycle;
    string what;
    link_tx = tx(link);
    applied = lag >= 2;
    what = $sformatf("link %0d, cold restart at T - %0d and stop at T + %0d of the apply sample",
                     link, lead, lag);
    start_link(link, 4);
    read_epoch(link, start_epoch);
    wait_apply_known(link, what, hop);
    stop_on_sample(link, 1, hop.slot.apply_pos(), lag, accept_cycle, lead, later);
    wait_idle(link);
    finish_session(link);
    link_tx.stop();
    check_apply_outcome(link, applied, applied, start_epoch, accept_cycle, what);
  endtask

  // The stop is written lag cycles after the sample that closes the first hop's sync window.
  // From T + 2 on the window is searched, and its outcome is counted after the stop.
  task stop_at_sync(int link, int lag);
    blx_link_tx link_tx;
    blx_tx_hop hop;
    bit searched;
    bit model_searched;
    bit model_hit;
    longint accept_cycle;
    bit [AXIL_DATA_W-1:0] word;
    bit [AXIL_DATA_W-1:0] expected;
    string what;
    link_tx = tx(link);
    searched = lag >= 2;
    what = $sformatf("link %0d, stop at T + %0d of the sync window's closing sample", link, lag);
    start_link(link, 2);
    env.wait_position(link, 0, 40);
    hop = link_tx.hops[0];
    stop_on_sample(link, 0, SYNC_WIN_LAST_POS, lag, accept_cycle);
    wait_idle(link);
    finish_session(link);
    link_tx.stop();

    model_searched = 0;
    model_hit = 0;
    if (env.reference != null)
      foreach (env.reference.searches[link][i])
        if (env.reference.searches[link][i].grant.hop == hop.slot.hop) begin
          model_searched = 1;
          model_hit = env.reference.searches[link][i].result.hit;
        end
    if (env.reference == null || model_searched != searched)
      $fatal(1, "%s: the reference model's search (%0b) does not follow the stop's timing", what,
             model_searched);
    expected = !searched ? 32'h0 : model_hit ? 32'h0000_0001 : 32'h0001_0000;
    conclusive++;
    read_word(regs.link_reg(link, regs.SEARCH_COUNT), word, "SEARCH_COUNT read");
    if (word != expected)
      fail($sformatf("%s: SEARCH_COUNT reads %h, expected %h", what, word, expected));
  endtask
endclass
