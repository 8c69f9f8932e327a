// Restarts that bring back the hop and epoch of a link's last job, and stops written next to an
// apply sample or a sync window's closing sample

class blx_restart_test extends blx_hopset_test;
  localparam real CFO_OLD_HZ = 9000.0;
  localparam real CFO_NEW_HZ = -9000.0;
  localparam int OLD_RUN_PACKETS = 3;
  // Epoch steps from the old run's start to the new one's, which bring the 4-bit epoch back
  localparam int EPOCH_STEPS = 16;
  localparam int RETUNE_EARLIEST = 6;
  localparam int RETUNE_LATEST = 16;
  localparam int HOLD_CYCLES = 160;

  function new(blx_env env);
    super.new(env);
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_restart_test test;
    test = new(env);
    case (env.cfg.test_name)
      "restart_epoch": test.test_restart_epoch();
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
  // is accepted in cycle T, and write a stop with write cycle T + lag. In the diversity build
  // antenna A is let past the sample first, so that B's sample is the link's. The stop goes on
  // the bus without drawn gaps, so a write handed over at the falling edge after cycle n commits
  // in n + 2.
  task stop_on_sample(int link, int hop_index, int pos, int lag, output longint accept_cycle);
    blx_link_tx link_tx;
    blx_tx_hop hop;
    int last;
    bit [COUNT_W-1:0] last_count;
    bit [COUNT_W-1:0] held[MAX_ANTENNAS];
    longint release_cycle;
    blx_command_hook hook;
    blx_axil_txn txn;
    blx_axil_txn finished;
    link_tx = tx(link);
    hop = link_tx.hops[hop_index];
    last = cfg.num_antennas - 1;
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
      held[antenna] = hop.slot.count_at(pos) + link_tx.delta[antenna] +
          COUNT_W'(antenna < last ? 1 : 0);
      if ($signed(env.samples.count[link_tx.stream(antenna)] - held[antenna]) > 0)
        $fatal(1, "link %0d antenna %0d is already past position %0d", link, antenna, pos);
      env.samples.pause(link_tx.stream(antenna), held[antenna]);
    end
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
      while (env.samples.count[link_tx.stream(antenna)] != held[antenna]) env.wait_cycles(1);
    env.wait_cycles(HOLD_CYCLES);
    last_count = held[last];

    @(negedge env.ctrl_vif.clk);
    release_cycle = env.cycle;
    env.samples.resume(link_tx.stream(last));
    repeat (lag) @(negedge env.ctrl_vif.clk);
    hook = new(env, link, CMD_STOP);
    txn = new(1'b1, regs.link_reg(link, regs.COMMAND), 32'(CMD_STOP));
    txn.hook = hook;
    env.axil.write_queue.put(txn);
    for (int antenna = 0; antenna < last; antenna++) env.samples.resume(link_tx.stream(antenna));
    txn.done.get(finished);
    check_resp(finished.resp, "stop command");
    while (!hook.done) env.wait_cycles(1);

    accept_cycle = env.samples.cycle_of(link_tx.stream(last), last_count);
    $display("[test] link %0d: position %0d of hop %0d accepted in cycle %0d, stop written in cycle %0d (T + %0d)",
             link, pos, hop.slot.hop, accept_cycle, hook.write_cycle,
             hook.write_cycle - accept_cycle);
    if (accept_cycle != release_cycle + 2 || hook.write_cycle != accept_cycle + lag)
      $fatal(1, "the testbench placed the sample in cycle %0d and the stop in cycle %0d, not %0d and %0d",
             accept_cycle, hook.write_cycle, release_cycle + 2, release_cycle + 2 + lag);
  endtask

  // One link per lag for the apply point and one per lag for the sync window, each alone on the
  // input at one sample per 64 cycles with no gaps
  task test_stop_edges();
    int lags[3];
    lags = '{1, 2, 3};
    if (cfg.period_min != MIN_CYCLES_PER_SAMPLE || cfg.period_max != MIN_CYCLES_PER_SAMPLE ||
        cfg.gap_pct != 0 || cfg.idle_streams_noise || cfg.run_links.size() < 6)
      $fatal(1, "the test needs +PERIOD_MIN=64 +PERIOD_MAX=64 +GAP_PCT=0 +IDLE_NOISE=0 +LINKS=6");
    bring_up();
    foreach (lags[i]) stop_at_apply(cfg.run_links[i], lags[i]);
    foreach (lags[i]) stop_at_sync(cfg.run_links[3+i], lags[i]);
    env.drain(4000);
    $display("[test] %0d checks after the stops", conclusive);
  endtask

  // An armed change and new settings wait for the apply point that ends the second hop, and the
  // stop is written lag cycles after that point's apply sample. From T + 2 on the apply point
  // takes place.
  task stop_at_apply(int link, int lag);
    blx_link_tx link_tx;
    blx_arm_hook hook;
    blx_freq_set_t new_set;
    blx_link_cfg_t old_settings;
    blx_link_cfg_t new_settings;
    blx_tx_hop hop;
    blx_tx_hop next;
    bit applied;
    int apply_pos;
    longint accept_cycle;
    bit [AXIL_DATA_W-1:0] word;
    bit [AXIL_DATA_W-1:0] low;
    string what;
    link_tx = tx(link);
    applied = lag >= 2;
    what = $sformatf("link %0d, stop at T + %0d of the apply sample", link, lag);
    new_set = draw_set(24);
    start_link(link, 4);

    env.wait_position(link, 0, 300);
    arm(link, new_set, HOP_W'(link_tx.hops[0].slot.hop + 2), hook);
    if (hook.code != 0) fail($sformatf("%s: the arm was refused with code %0d", what, hook.code));
    env.wait_position(link, 1, 300);
    old_settings = link_tx.cfg_shadow;
    new_settings = old_settings;
    new_settings.mod16 = !old_settings.mod16;
    write_shadow(link, new_settings);

    env.wait_position(link, 1, 560);
    hop = link_tx.hops[1];
    if (!hop.slot.outcome_known) $fatal(1, "%s: hop %0d has no search outcome yet", what, hop.slot.hop);
    apply_pos = hop.slot.apply_pos();
    stop_on_sample(link, 1, apply_pos, lag, accept_cycle);
    wait_idle(link);
    finish_session(link);
    link_tx.stop();

    // Hop counter, settings, armed change and retune request of the apply point
    next = link_tx.hops[2];
    conclusive++;
    read_word(regs.link_reg(link, regs.STATUS), word, "STATUS read");
    if (word[31:16] != (applied ? next.slot.hop : hop.slot.hop))
      fail($sformatf("%s: STATUS reads %h, hop %0d expected", what, word,
                     applied ? next.slot.hop : hop.slot.hop));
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
    if (applied && !next.request_seen)
      fail($sformatf("%s: no retune request for hop %0d", what, next.slot.hop));
    else if (applied && (next.request_cycle - accept_cycle < RETUNE_EARLIEST ||
                         next.request_cycle - accept_cycle > RETUNE_LATEST))
      fail($sformatf("%s: retune request for hop %0d shown %0d cycles after its apply sample",
                     what, next.slot.hop, next.request_cycle - accept_cycle));
    if (!applied && next.request_seen)
      fail($sformatf("%s: retune request for hop %0d after the stop", what, next.slot.hop));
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
