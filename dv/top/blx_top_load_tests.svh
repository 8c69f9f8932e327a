typedef class blx_random_test;

// Top-level tests under load: independence, overflow, commands in flight and skew
class blx_load_test extends blx_top_test;
  int start_ahead = 160;
  localparam int IDLE_WAIT_CYCLES = 40000;

  bit [  HOP_W-1:0] common_hop;
  bit [COUNT_W-1:0] common_boundary;

  function new(blx_env env);
    super.new(env);
    void'($value$plusargs("START_AHEAD=%d", start_ahead));
  endfunction

  virtual task run();
    case (cfg.test_name)
      "load", "full_load", "overflow", "stall", "stop", "cold", "skew", "late_symbol", "acq": begin
        cfg.show();
        case (cfg.test_name)
          "load": test_load();
          "full_load": test_full_load();
          "overflow": test_overflow();
          "stall": test_stall();
          "stop": test_stop();
          "cold": test_cold();
          "skew": test_skew();
          "late_symbol": test_late_symbol();
          default: test_acq();
        endcase
        finish();
      end
      "random": begin
        blx_random_test random_test;
        cfg.show();
        random_test = new(env);
        random_test.test_random();
        errors += random_test.errors;
        finish();
      end
      default: super.run();
    endcase
  endtask

  // Helpers

  function blx_link_tx tx(int link);
    return env.links[link];
  endfunction

  function int count_of(int link);
    return int'(env.samples.count[tx(link).stream(0)]);
  endfunction

  // Every run link on one boundary and one hop counter, so their slots line up
  task start_aligned(int planned);
    draw_start();
    common_hop = start_draw.hop;
    common_boundary = COUNT_W'(count_of(cfg.run_links[0]) + start_ahead);
    foreach (cfg.run_links[i]) begin
      draw_start();
      start_link_with(cfg.run_links[i], planned, 1'b1, common_boundary, common_boundary, common_hop,
                      start_draw.seed);
    end
  endtask

  task set_modulation(int link, bit mod16);
    blx_link_cfg_t settings;
    settings = tx(link).cfg_shadow;
    settings.mod16 = mod16;
    write_shadow(link, settings);
  endtask

  // A stop or cold restart, handed to the transmitter and the model by its hook, which this
  // waits for
  task issue_command(int link, blx_cmd_e cmd, output blx_command_hook hook);
    bit [1:0] resp;
    hook = new(env, link, cmd);
    regs.command(link, cmd, resp, hook);
    check_resp(resp, (cmd == CMD_STOP) ? "stop command" : "cold restart command");
    while (!hook.done) env.wait_cycles(1);
  endtask

  task stop_link(int link);
    blx_command_hook hook;
    issue_command(link, CMD_STOP, hook);
    $display("[test] link %0d stopped at count %0d", link, tx(link).stop_count);
  endtask

  task cold_restart(int link);
    blx_command_hook hook;
    issue_command(link, CMD_COLD, hook);
  endtask

  // A start that must be refused. It is only conclusive while a packet of the link is still
  // owed, because the idle bit may rise as soon as the last one has left.
  task expect_start_refused(int link, string why);
    bit [1:0] resp;
    bit owed;
    regs.command(link, CMD_START, resp);
    owed = env.scoreboard.score[link].packets < env.scoreboard.expected_packets(tx(link));
    if (tx(link).running && !tx(link).stopped || owed) begin
      conclusive++;
      if (resp !== 2'b10)
        fail($sformatf("start of link %0d %s answered %b, not SLVERR", link, why, resp));
    end else begin
      $display("[test] start of link %0d %s answered %b after its last packet, not counted", link,
               why, resp);
    end
  endtask

  task read_word(bit [AXIL_ADDR_W-1:0] addr, output bit [AXIL_DATA_W-1:0] word, input string what);
    bit [1:0] resp;
    env.axil.read(addr, word, resp);
    check_resp(resp, what);
  endtask

  task wait_idle(int link);
    bit [AXIL_DATA_W-1:0] status;
    longint limit;
    limit = env.cycle + IDLE_WAIT_CYCLES;
    forever begin
      read_word(regs.link_reg(link, regs.STATUS), status, "STATUS read");
      if (status[regs.STATUS_IDLE]) break;
      if (env.cycle > limit) begin
        fail($sformatf(
             "link %0d not idle %0d cycles after it stopped, STATUS %h",
             link,
             IDLE_WAIT_CYCLES,
             status
             ));
        break;
      end
      env.wait_cycles(50);
    end
  endtask

  // Close a session once every packet it owes has come out, or fail after a while
  task finish_session(int link);
    longint limit;
    limit = env.cycle + IDLE_WAIT_CYCLES;
    while (env.scoreboard.score[link].packets < env.scoreboard.expected_packets(
        tx(link)
    ) && env.cycle < limit)
      env.wait_cycles(1);
    env.wait_cycles(200);
    env.scoreboard.end_session(link, 1'b1);
  endtask

  task check_event_counts();
    foreach (cfg.run_links[i]) begin
      int link;
      bit [AXIL_DATA_W-1:0] word;
      link = cfg.run_links[i];
      read_word(regs.link_reg(link, regs.EVENT_COUNT), word, "EVENT_COUNT read");
      if (int'(word[15:0]) != env.scoreboard.score[link].dropped)
        fail($sformatf(
             "link %0d: EVENT_COUNT shows %0d dropped symbols, %0d came out",
             link,
             word[15:0],
             env.scoreboard.score[link].dropped
             ));
      read_word(regs.link_reg(link, regs.IRQ_STATUS), word, "IRQ_STATUS read");
      if (word[regs.IRQ_DROPPED] != (env.scoreboard.score[link].dropped > 0))
        fail($sformatf(
             "link %0d: IRQ_STATUS %h with %0d dropped symbols",
             link,
             word,
             env.scoreboard.score[link].dropped
             ));
    end
  endtask

  // The model's search outcomes against the CFO the link was sent with
  function void report_searches(int link);
    for (int i = 0; i < env.reference.searches[link].size(); i++) begin
      blx_ref_search search;
      search = env.reference.searches[link][i];
      $display("[test] link %0d hop %0d: search %s, CFO %0.0f Hz in the model, %0.0f Hz sent",
               link, search.grant.hop, search.result.hit ? "hit" : "miss", search.cfo_hz, tx(link
               ).cfo_hz(int'(search.grant.freq)));
    end
  endfunction

  // Worst latency over every running link
  function void report_latency(output int worst, output int worst_link);
    worst = 0;
    worst_link = -1;
    foreach (cfg.run_links[i]) begin
      blx_link_score state;
      state = env.scoreboard.score[cfg.run_links[i]];
      if (state.latency_count > 0 && state.latency_max > worst) begin
        worst = state.latency_max;
        worst_link = cfg.run_links[i];
      end
    end
  endfunction

  // Settings and interference of a link in the load test, which a derived test may change
  virtual function void shape_load_link(int link, bit target, inout blx_link_cfg_t settings);
  endfunction

  // Neighbour roles for the load test: noise only, cold restarted every hop, or plain
  task make_neighbours(int target, output int noisy[$], output int cold[$]);
    int role;
    role = 0;
    foreach (cfg.run_links[i]) begin
      int link;
      blx_link_cfg_t settings;
      link = cfg.run_links[i];
      if (link == target) continue;
      settings = draw_modulation(link);
      if (cfg.num_antennas == 2) settings.mod16 = 1'b0;
      case (role % 3)
        0: begin
          // Noise alone, so every search misses and the link goes cold after each miss
          env.links[link].silent = 1;
          env.links[link].expect_misses = 1;
          settings.miss_limit = 4'd1;
          noisy.push_back(link);
        end
        1: begin
          // Cold rounds step through the integer hypotheses and round 2 leaves out 0, so such a
          // hop may miss or lock to a wrong subcarrier. The model still decides every LLR.
          env.links[link].expect_misses = 1;
          env.links[link].check_signs   = 0;
          cold.push_back(link);
        end
        default: ;
      endcase
      shape_load_link(link, 1'b0, settings);
      write_shadow(link, settings);
      role++;
    end
  endtask

  // LLR TREADY low for 1,000 to 2,000 cycles in the third hop, short enough that every window
  // is still read under full load
  task stall_output(int link, int pos);
    fork
      begin
        env.wait_position(link, 2, pos);
        env.llr.ready_pattern.stall_now(1000, 2000);
        $display("[test] LLR output stalled for %0d cycles at position %0d of hop 2",
                 env.llr.ready_pattern.stall_cycles, pos);
      end
    join_none
  endtask

  task cold_every_hop(int link);
    for (int h = 0; h < cfg.hops - 1; h++) begin
      env.wait_position(link, h, 300);
      cold_restart(link);
    end
  endtask

  // Load independence. The target link runs alone, then the block is reset and the target gets
  // the same start and the same samples beside every other link, hop-aligned at the fastest
  // rate. Its packets must be identical, and every link is also checked against the model.
  task test_load();
    int target;
    bit [HOP_W-1:0] hop;
    bit [SEED_W-1:0] seed;
    int session;
    int noisy[$];
    int cold[$];
    int finished;
    blx_llr_packet alone[$];
    blx_llr_packet loaded[$];
    int differ;
    blx_link_cfg_t target_settings;
    int stall_pos;

    target = cfg.run_links[0];
    draw_start();
    hop  = start_draw.hop;
    seed = start_draw.seed;
    settings_draw.follow(tx(target).cfg_shadow);
    settings_draw.keep_mod = 0;
    settings_draw.keep_smoothing = 0;
    if (!settings_draw.randomize() with {
          mod16 == 1;
          smooth_en == 1;
        })
      $fatal(1, "no target settings");
    target_settings = settings_draw.value();
    shape_load_link(target, 1'b1, target_settings);
    if (!landing.randomize() with {position inside {[100 : 500]};}) $fatal(1, "no stall position");
    stall_pos = landing.position;
    bring_up();
    env.scoreboard.record = 1;

    write_shadow(target, target_settings);
    session = tx(target).session;
    start_link_with(target, cfg.hops, 1'b1, start_ahead, start_ahead, hop, seed);
    stall_output(target, stall_pos);
    env.drain(4000);
    env.scoreboard.end_session(target, 1'b1);
    tx(target).stop();
    if (env.reference != null) report_searches(target);
    alone = env.scoreboard.log[target];
    env.scoreboard.log[target].delete();
    $display("[test] alone: link %0d gave %0d packets", target, alone.size());

    if (!env.reset_draw.randomize()) $fatal(1, "no reset timing");
    env.apply_reset(env.reset_draw.low_cycles);
    env.wait_ready();
    env.wait_cycles(4);
    make_neighbours(target, noisy, cold);
    write_shadow(target, target_settings);
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      if (link == target) begin
        env.links[target].session = session;
        start_link_with(target, cfg.hops, 1'b1, start_ahead, start_ahead, hop, seed);
      end else begin
        draw_start();
        start_link_with(link, cfg.hops, 1'b1, start_ahead, start_ahead, hop, start_draw.seed);
      end
    end
    $display("[test] loaded: %0d links, %0d fed noise, %0d cold restarted every hop",
             cfg.run_links.size(), noisy.size(), cold.size());
    stall_output(target, stall_pos);

    finished = 0;
    foreach (cold[i]) begin
      automatic int link = cold[i];
      fork
        begin
          cold_every_hop(link);
          finished++;
        end
      join_none
    end
    while (finished < cold.size()) env.wait_cycles(1);
    env.drain(6000);

    loaded = env.scoreboard.log[target];
    if (loaded.size() != alone.size())
      fail($sformatf(
           "link %0d gave %0d packets alone and %0d under load", target, alone.size(), loaded.size()
           ));
    differ = 0;
    for (int p = 0; p < loaded.size() && p < alone.size(); p++) begin
      bit same;
      same = loaded[p].user == alone[p].user && loaded[p].beats.size() == alone[p].beats.size();
      for (int b = 0; same && b < loaded[p].beats.size(); b++)
      if (loaded[p].beats[b] != alone[p].beats[b]) same = 0;
      if (!same) begin
        differ++;
        if (differ <= 5)
          fail($sformatf(
               "under load %s differs from the same symbol alone (%s)",
               loaded[p].describe(),
               alone[p].describe()
               ));
      end
    end
    $display("[test] link %0d: %0d of %0d packets differ between the lone and the loaded run",
             target, differ, loaded.size());
    if (loaded.size() == 0) fail("the target link gave no packets");
  endtask

  // All links finish every data symbol within one round of the input, and their sync windows
  // close together. Every first data symbol must be equalized, and every symbol must meet the
  // full-load latency target except a cold hop's first, which also waits for 32 cold searches.
  task test_full_load();
    int worst;
    int worst_link;
    int worst_first;
    int first_symbols;
    int hops;
    bring_up();
    foreach (cfg.run_links[i])
      set_modulation(cfg.run_links[i], (cfg.num_antennas == 1) && draw_modulation(
                     cfg.run_links[i]).mod16);
    start_aligned(cfg.hops);
    env.drain(6000);

    worst_first = 0;
    first_symbols = 0;
    hops = 0;
    foreach (cfg.run_links[i]) begin
      blx_link_tx link;
      link = tx(cfg.run_links[i]);
      hops += link.hops.size();
      foreach (link.hops[h]) begin
        if (!link.hops[h].outcome_seen) continue;
        first_symbols++;
        if (link.hops[h].acq_miss)
          fail($sformatf(
               "link %0d hop %0d: the first data symbol missed its search under full load",
               link.link,
               link.hops[h].slot.hop
               ));
      end
      if (env.scoreboard.score[link.link].latency_first_max > worst_first)
        worst_first = env.scoreboard.score[link.link].latency_first_max;
    end
    if (first_symbols != hops)
      fail($sformatf("%0d of %0d hops showed their first data symbol", first_symbols, hops));
    report_latency(worst, worst_link);
    $display(
        "[test] full load: %0d first data symbols, worst latency %0d (link %0d), %0d after the start",
        first_symbols, worst, worst_link, worst_first);
  endtask

  // One stream fed at three cycles a sample for most of a hop, while every other link closes its
  // symbols together at the fastest stated rate. Only that link may drop, and the drops follow
  // the model.
  // Every neighbour's symbols that close from the start of the overflow to the end of the run
  // must meet the full-load latency target as well.
  task test_overflow();
    localparam int FULL_LOAD_LATENCY = 1500;
    int fast;
    int stream;
    longint overflow_start;
    int worst;
    int worst_link;
    int checked;
    fast   = cfg.run_links[0];
    stream = tx(fast).stream(0);
    bring_up();
    env.scoreboard.record = 1;
    foreach (cfg.run_links[i]) set_modulation(cfg.run_links[i], 1'($urandom()));
    env.links[fast].drops_allowed = NUM_DATA_SYMBOLS * cfg.hops;
    start_aligned(cfg.hops);

    env.wait_position(fast, 1, 150);
    overflow_start = env.cycle;
    env.samples.set_period(stream, 3);
    env.wait_position(fast, 1, 620);
    env.samples.set_period(stream, MIN_CYCLES_PER_SAMPLE);
    $display("[test] link %0d fed at 3 cycles a sample from position 150 to 620 of its second hop",
             fast);
    env.drain(6000);

    if (env.scoreboard.score[fast].dropped == 0)
      fail($sformatf("link %0d was overfed but dropped nothing", fast));
    check_event_counts();
    $display("[test] overfed link %0d: %0d dropped, %0d processed and compared", fast,
             env.scoreboard.score[fast].dropped, env.scoreboard.score[fast].exact_packets);

    worst = 0;
    worst_link = -1;
    foreach (cfg.run_links[i]) begin
      int link;
      int during;
      link = cfg.run_links[i];
      if (link == fast) continue;
      during = 0;
      for (int p = 0; p < env.scoreboard.log[link].size(); p++) begin
        blx_llr_packet packet;
        blx_tx_hop hop;
        int close_pos;
        longint close_cycle;
        int latency;
        packet = env.scoreboard.log[link][p];
        hop = tx(link).find_hop(packet.user.hop);
        if (hop == null) continue;
        close_pos = DATA0_LAST_POS + SYMBOL_LEN * int'(packet.user.symbol) +
            tx(link).receiver_offset(hop);
        close_cycle = env.scoreboard.reach_cycle(tx(link), hop, close_pos);
        if (close_cycle < overflow_start) continue;
        during++;
        latency = int'(packet.last_cycle - close_cycle);
        if (latency > worst) begin
          worst = latency;
          worst_link = link;
        end
        if (latency > FULL_LOAD_LATENCY)
          fail($sformatf("neighbour %s took %0d cycles during the overflow", packet.describe(),
                         latency));
      end
      checked += during;
      if (during == 0) fail($sformatf("neighbour link %0d closed no symbol during the overflow", link));
    end
    $display("[test] neighbours during the overflow: %0d symbols, worst latency %0d cycles (link %0d)",
             checked, worst, worst_link);
    check_admissions(1'b0);
  endtask

  // LLR TREADY held low twice: once in one hop so that first data symbols are overwritten while
  // the second ones still can be read, then released slowly, and once for more than a slot.
  // Then the output runs at a tenth of its rate for most of a hop, and the bound admission
  // monitor must see the oldest job wait for credits while younger ones could have gone.
  task test_stall();
    int reference;
    int offset;
    int kept;
    int dropped;
    bit [COUNT_W-1:0] release_count;
    reference = cfg.run_links[0];
    bring_up();
    foreach (cfg.run_links[i]) begin
      set_modulation(cfg.run_links[i], 1'($urandom()));
      env.links[cfg.run_links[i]].drops_allowed = 1 << 20;
    end
    start_aligned(cfg.hops);

    // Short stall over data symbols 0 to 2 of the second hop
    env.wait_position(reference, 1, 100);
    env.llr.ready_pct = 0;
    offset = tx(reference).receiver_offset(env.links[reference].hops[1]);
    env.wait_position(reference, 1, 214 + offset);
    env.llr.ready_pct = 30;
    $display("[test] short stall from position 100 to %0d, released at 30%% ready", 214 + offset);
    env.wait_position(reference, 1, 400);
    env.llr.ready_pct = cfg.llr_ready_pct;

    // Long stall from the third hop, for one and a half slots
    env.wait_position(reference, 2, 100);
    env.llr.ready_pct = 0;
    release_count = env.samples.count[tx(reference).stream(0)] + COUNT_W'(SLOT_LEN + SLOT_LEN / 2);
    while ($signed(
        env.samples.count[tx(reference).stream(0)] - release_count
    ) < 0)
      env.wait_cycles(16);
    env.llr.ready_pct = cfg.llr_ready_pct;
    $display("[test] long stall of %0d samples released", SLOT_LEN + SLOT_LEN / 2);

    // Output held to a tenth of its rate, so credits come back slower than jobs could take
    // them and older 16-QAM jobs wait for credits beside younger QPSK ones
    env.wait_position(reference, 3, 500);
    env.llr.ready_pct = 10;
    env.wait_position(reference, 4, 300);
    env.llr.ready_pct = cfg.llr_ready_pct;
    $display("[test] output at 10%% ready from position 500 of the fourth hop to 300 of the fifth");
    env.drain(6000);

    kept = 0;
    dropped = 0;
    foreach (cfg.run_links[i]) begin
      kept += env.scoreboard.score[cfg.run_links[i]].first_dropped_then_kept;
      dropped += env.scoreboard.score[cfg.run_links[i]].dropped;
    end
    $display("[test] %0d dropped, %0d hops with data symbol 0 dropped and symbol 1 processed",
             dropped, kept);
    if (kept == 0) fail("no hop had its first data symbol dropped and its second processed");
    if (dropped < cfg.run_links.size() * NUM_DATA_SYMBOLS)
      fail($sformatf(
           "only %0d symbols dropped, the long stall should drop more than a slot's worth", dropped
           ));
    check_event_counts();
    check_admissions(1'b1);
  endtask

  // Admission order and the credit hold as the bound monitor judged them from the scheduler's
  // ports. With need_hold set, the oldest candidate must have lacked only credits at least once
  // while a younger one could have been served.
  function void check_admissions(bit need_hold);
    if (blx_probe_pkg::credit_monitors != 1) begin
      fail("the admission monitor is not bound to the scheduler");
      return;
    end
    $display("[test] admissions checked %0d, credit holds %0d, violations: %0d of the credit hold, %0d of the order",
             blx_probe_pkg::admissions_checked, blx_probe_pkg::credit_holds,
             blx_probe_pkg::credit_hold_violations, blx_probe_pkg::order_violations);
    foreach (blx_probe_pkg::violation_text[i])
      $display("[test] admission: %s", blx_probe_pkg::violation_text[i]);
    if (blx_probe_pkg::admissions_checked == 0) fail("the admission monitor saw no admission");
    if (blx_probe_pkg::credit_hold_violations > 0)
      fail("a younger data job was admitted while the oldest lacked only credits");
    if (blx_probe_pkg::order_violations > 0) fail("admissions broke the scheduler's order");
    if (need_hold && blx_probe_pkg::credit_holds == 0)
      fail("the oldest candidate never waited for credits while a younger one could go");
  endfunction

  // Stop with a search and a job in flight, refused starts, idle and restart
  task test_stop();
    int searching;
    int working;
    int running;
    bring_up();
    searching = cfg.run_links[0];
    working = cfg.run_links[1];
    running = cfg.run_links[2];
    env.links[searching].offset_force[0] = -MAX_OFFSET;
    start_aligned(cfg.hops);

    // Data symbol 0 ends at position 103, while most of the 32 cold searches still run
    env.wait_position(searching, 0, 104);
    stop_link(searching);
    expect_start_refused(searching, "with its first data symbol in flight");

    // The job of data symbol 5 waits behind the other links' jobs
    env.wait_position(working, 1, 200);
    env.wait_position(working, 1, DATA0_LAST_POS + 5 * SYMBOL_LEN + tx(working).receiver_offset(
                      env.links[working].hops[1]));
    stop_link(working);
    expect_start_refused(working, "with data symbol 5 in flight");
    expect_start_refused(running, "while it runs");

    foreach (cfg.run_links[i]) begin
      automatic int link = cfg.run_links[i];
      if (link != searching && link != working) continue;
      wait_idle(link);
      finish_session(link);
      start_link(link, 2);
      $display("[test] link %0d restarted after its stop", link);
    end
    env.drain(6000);
    if (conclusive < 1) fail("no refused start was conclusive");
  endtask

  // Cold restarts a little before the apply point, while every link's last symbols of the hop
  // are still queued behind each other
  task test_cold();
    int restarted[$];
    bit [AXIL_DATA_W-1:0] epoch_before[MAX_LINKS];
    bring_up();
    foreach (cfg.run_links[i]) write_shadow(cfg.run_links[i], draw_modulation(cfg.run_links[i]));
    start_aligned(cfg.hops);
    for (int i = 0; i < cfg.run_links.size(); i += 4) restarted.push_back(cfg.run_links[i]);

    env.wait_position(cfg.run_links[0], 1, 600);
    foreach (restarted[i]) begin
      read_word(regs.link_reg(restarted[i], regs.STATUS), epoch_before[restarted[i]],
                "STATUS read");
      cold_restart(restarted[i]);
    end
    $display("[test] %0d links cold restarted at position 600 of their second hop",
             restarted.size());
    env.wait_position(cfg.run_links[0], 2, 200);
    foreach (restarted[i]) begin
      bit [AXIL_DATA_W-1:0] after;
      read_word(regs.link_reg(restarted[i], regs.STATUS), after, "STATUS read");
      if (after[11:8] != epoch_before[restarted[i]][11:8] + 4'd1)
        fail($sformatf(
             "link %0d: epoch %0d before the cold restart and %0d after the apply point",
             restarted[i],
             epoch_before[restarted[i]][11:8],
             after[11:8]
             ));
    end
    env.drain(6000);
  endtask

  // Antenna B lags by LAG_B samples from the start, inside the bound or, past it, with B's
  // boundary moved by the lag. Later the target's B stream falls further behind, past the
  // bound, and the link must stop with a skew error until a start re-bases it.
  task test_skew();
    int target;
    int stream_b;
    int extra;
    int hop_index;
    bit [AXIL_DATA_W-1:0] word;
    bit [1:0] resp;
    blx_ref_timebase model;
    target = cfg.run_links[0];
    stream_b = tx(target).stream(1);
    bring_up();
    env.axil.write(regs.link_reg(target, regs.IRQ_ENABLE), 32'(1 << regs.IRQ_SKEW_ERROR), resp);
    check_resp(resp, "IRQ_ENABLE write");

    // A lag past the skew bound is started with antenna B's boundary moved by the lag, so the
    // two antennas share positions and only the later hold takes the link past the bound
    if (cfg.lag_b > SKEW_MAX) begin
      common_hop = HOP_W'($urandom());
      common_boundary = COUNT_W'(count_of(cfg.run_links[0]) + start_ahead);
      foreach (cfg.run_links[i])
        start_link_with(cfg.run_links[i], cfg.hops, 1'b1, common_boundary,
                        common_boundary - COUNT_W'(cfg.lag_b), common_hop, $urandom());
      extra = SKEW_MAX + 2;
    end else begin
      start_aligned(cfg.hops);
      extra = SKEW_MAX + 2 - cfg.lag_b;
    end

    hop_index = 2;
    env.wait_position(target, hop_index, 300);
    env.samples.hold(stream_b, extra);
    $display("[test] link %0d antenna B held back by %0d more samples", target, extra);
    model = env.reference.timebase[target];
    while (!model.skew_error) env.wait_cycles(1);
    tx(target).halt(longint'(env.links[target].hops[$].slot.base) + model.link_position + 1);
    $display("[test] skew error in the model at position %0d", model.link_position);

    finish_session(target);
    read_word(regs.link_reg(target, regs.STATUS), word, "STATUS read");
    if (!word[regs.STATUS_SKEW_ERROR] || word[regs.STATUS_RUNNING])
      fail($sformatf("STATUS %h after the skew error", word));
    read_word(regs.link_reg(target, regs.IRQ_STATUS), word, "IRQ_STATUS read");
    if (!word[regs.IRQ_SKEW_ERROR]) fail($sformatf("IRQ_STATUS %h after the skew error", word));
    if (env.ctrl_vif.irq !== 1'b1) fail("irq low after an enabled skew error");
    env.axil.write(regs.link_reg(target, regs.IRQ_STATUS), 32'(1 << regs.IRQ_SKEW_ERROR), resp);
    check_resp(resp, "IRQ_STATUS clear");

    // Restart with antenna B's boundary moved by the lag, so both streams share positions again
    wait_idle(target);
    begin
      bit [COUNT_W-1:0] boundary_a;
      int lag;
      lag = int'(env.samples.count[tx(target).stream(0)] - env.samples.count[stream_b]);
      boundary_a = env.samples.count[tx(target).stream(0)] + COUNT_W'(regs.start_margin());
      draw_start();
      start_link_with(target, 2, 1'b1, boundary_a, boundary_a - COUNT_W'(lag), start_draw.hop,
                      start_draw.seed);
      $display("[test] link %0d restarted with antenna B %0d samples behind", target, lag);
    end
    read_word(regs.link_reg(target, regs.STATUS), word, "STATUS read");
    if (word[regs.STATUS_SKEW_ERROR]) fail($sformatf("STATUS %h after the restart", word));
    env.drain(6000);
  endtask

  // Offset +16 on two hops with the front end retuning on acceptance, and a gain written in
  // the first of them. Data symbol 13 of each ends 15 samples into the next slot.
  task test_late_symbol();
    int link;
    blx_link_cfg_t settings;
    link = cfg.run_links[0];
    bring_up();
    env.scoreboard.record = 1;
    env.links[link].offset_force[1] = MAX_OFFSET;
    env.links[link].offset_force[2] = MAX_OFFSET;
    start_link(link, cfg.hops);
    env.wait_position(link, 1, 300);
    settings = tx(link).cfg_shadow;
    settings.gain_a = GAIN_W'(12'h0C0);
    write_shadow(link, settings);
    env.drain(4000);

    for (int h = 1; h <= 2; h++) begin
      blx_tx_hop hop;
      bit found;
      hop   = env.links[link].hops[h];
      found = 0;
      for (int p = 0; p < env.scoreboard.log[link].size(); p++) begin
        blx_llr_packet packet;
        int wrong;
        packet = env.scoreboard.log[link][p];
        if (packet.user.hop != hop.slot.hop || packet.user.symbol != NUM_DATA_SYMBOLS - 1) continue;
        found = 1;
        conclusive++;
        // The first path at +16 gives the timing +16, which also holds an echo at +17 or +18
        if (packet.user.dropped || packet.user.acq_miss || hop.slot.offset != MAX_OFFSET ||
            !tx(link).holds_paths(hop, hop.slot.offset))
          fail($sformatf(
               "hop %0d sent at +16 (echo %0.2f at +%0d), timing %0d: %s", hop.slot.hop,
               hop.path_gain[0], hop.path_delay[0], hop.slot.offset, packet.describe()));
        wrong = 0;
        for (int n = 0; n < bits_per_symbol(hop.cfg.mod16) && !packet.user.dropped; n++)
        if ((packet.llr(n) > 0) == hop.bit_of(NUM_DATA_SYMBOLS - 1, n) || packet.llr(n) == 0)
          wrong++;
        $display("[test] hop %0d, offset +16, timing %0d: last data symbol has %0d wrong signs",
                 hop.slot.hop, hop.slot.offset, wrong);
        if (wrong > 2)
          fail($sformatf(
               "%s: %0d wrong signs, the symbol was not received whole", packet.describe(), wrong));
      end
      if (!found) fail($sformatf("no packet for data symbol 13 of hop %0d", hop.slot.hop));
    end
  endtask

  // Acquisition over many hops at low SNR, all links at once. Every hop with a retune in time
  // counts, and the misses are listed.
  task test_acq();
    int  hops;
    int  misses;
    real rate;
    bring_up();
    if (env.reference == null) begin
      fail("the test needs the reference model to follow the search's timing, +BITEXACT=0 is not allowed");
      return;
    end
    start_aligned(cfg.hops);
    env.drain(6000);
    hops   = 0;
    misses = 0;
    foreach (cfg.run_links[i]) begin
      blx_link_tx link;
      link = tx(cfg.run_links[i]);
      foreach (link.hops[h]) begin
        if (!link.hops[h].outcome_seen || !link.hops[h].whole()) continue;
        hops++;
        if (link.hops[h].acq_miss) begin
          misses++;
          $display("[test] miss: link %0d hop %0d (index %0d), offset %0d, CFO %0.0f Hz",
                   link.link, link.hops[h].slot.hop, h, link.hops[h].offset, link.cfo_hz(
                   link.hops[h].slot.freq));
        end
      end
    end
    rate = (hops > 0) ? 100.0 * real'(hops - misses) / real'(hops) : 0.0;
    $display("[test] acquisition at %0.1f dB: %0d of %0d hops acquired (%0.2f%%), %0d missed",
             cfg.snr_db, hops - misses, hops, rate, misses);
    if (hops < cfg.acq_hops_min)
      fail($sformatf("only %0d hops were searched, the run needs %0d", hops, cfg.acq_hops_min));
    if (rate < 99.0) fail($sformatf("hit rate %0.2f%% is under 99%%", rate));
  endtask
endclass
