// Long output stalls and input above the rated rate at the top level

class blx_stall_test extends blx_load_test;
  localparam int IRQ_PROPOSAL_CHANGE = 7;
  // Quality on with k = 1, floor_level 0 and the reset hold time, levels and margin
  localparam bit [AXIL_DATA_W-1:0] STALL_QUALITY_CFG = 32'h0E10_0011;
  localparam bit [AXIL_DATA_W-1:0] RESET_LEVEL = 32'h4000_8000;
  localparam bit [AXIL_DATA_W-1:0] RESET_RETURN = 32'h2000_5000;
  localparam int STALL_HOPS = 8;
  localparam int SILENT_EXTRA = 12;
  localparam int SEED_TRIES = 100_000;
  localparam int COLD_SEARCH_MIN = 238;
  localparam int ENGINES = 4;
  localparam int RUN_COUNT_STALL_HOPS = 300;
  localparam int RUN_COUNT_AFTER_HOPS = 3;

  function new(blx_env env);
    super.new(env);
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_stall_test test;
    test = new(env);
    case (env.cfg.test_name)
      "hopset_stall": test.test_hopset_stall();
      "fast_input": test.test_fast_input();
      "fast_input_wait": test.test_fast_input_wait();
      default: test.test_run_count();
    endcase
    errors += test.errors;
  endtask

  // Stream rate of a link in samples per cycle, split over its antennas
  task set_link_rate(int link, real per_stream);
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
    env.samples.set_rate(tx(link).stream(antenna), per_stream);
  endtask

  task set_link_rated(int link);
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
    env.samples.set_period(tx(link).stream(antenna), MIN_CYCLES_PER_SAMPLE);
  endtask

  task start_at(int link, int planned, bit [HOP_W-1:0] hop, bit [SEED_W-1:0] seed);
    bit [COUNT_W-1:0] boundary[MAX_ANTENNAS];
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
    boundary[antenna] = env.samples.count[tx(link).stream(antenna)] + regs.start_margin();
    start_link_with(link, planned, 1'b1, boundary[0], boundary[cfg.num_antennas-1], hop, seed);
  endtask

  task write_miss_limit(int link, int limit);
    blx_link_cfg_t settings;
    settings = tx(link).cfg_shadow;
    settings.miss_limit = 4'(limit);
    write_shadow(link, settings);
  endtask

  // Hop-set bookings after a long stall

  // Hop indices 0 to 3 clean and on frequencies other than that of hop 4, which is silent
  function bit [SEED_W-1:0] stall_seed(output int freqs[]);
    for (int t = 0; t < SEED_TRIES; t++) begin
      bit [SEED_W-1:0] seed;
      bit clash;
      seed = $urandom();
      blx_hopset_quality_test::predict(seed, STALL_HOPS, freqs);
      clash = 0;
      for (int i = 0; i < 4; i++) if (freqs[i] == freqs[4]) clash = 1;
      if (!clash) return seed;
    end
    $fatal(1, "no seed puts hop 4 on a frequency of its own");
    return '0;
  endfunction

  // TREADY low from data symbol 10 of hop index 1 (h) to a drawn position of hop index 4
  // (h + 3), released before or after that hop's search result with +RELEASE_SIDE=0 or 1
  task test_hopset_stall();
    int link;
    int freqs[];
    int release_side;
    int release_pos;
    int offset;
    bit [SEED_W-1:0] seed;
    bit [NUM_FREQS-1:0] silent;
    bit [1:0] resp;
    int order[NUM_FREQS];
    int added;

    link = cfg.run_links[0];
    release_side = 0;
    void'($value$plusargs("RELEASE_SIDE=%d", release_side));
    release_pos = release_side ? $urandom_range(140, 320) : $urandom_range(5, 80);
    bring_up();
    env.scoreboard.record = 1;

    seed = stall_seed(freqs);
    silent = '0;
    silent[freqs[4]] = 1'b1;
    foreach (order[i]) order[i] = i;
    order.shuffle();
    added = 0;
    foreach (order[i]) begin
      bit used;
      used = 0;
      for (int j = 0; j < 4; j++) if (freqs[j] == order[i]) used = 1;
      if (used || silent[order[i]] || added == SILENT_EXTRA) continue;
      silent[order[i]] = 1'b1;
      added++;
    end
    tx(link).silent_freqs = silent;
    tx(link).expect_misses = 1;
    tx(link).drops_allowed = 1 << 20;
    $display("[test] link %0d seed %h, hop frequencies %p, silent on %0d frequencies", link, seed,
             freqs, added + 1);

    write_miss_limit(link, 0);
    env.axil.write(HOPSET_CFG + AXIL_ADDR_W'(4 * link), STALL_QUALITY_CFG, resp);
    check_resp(resp, "HOPSET_CFG write");
    env.reference.set_quality_config(link, STALL_QUALITY_CFG, RESET_LEVEL, RESET_RETURN);
    start_at(link, STALL_HOPS, '0, seed);

    env.wait_position(link, 1, DATA0_LAST_POS);
    offset = tx(link).receiver_offset(tx(link).hops[1]);
    env.wait_position(link, 1, DATA0_LAST_POS + 10 * SYMBOL_LEN + offset);
    env.llr.ready_pct = 0;
    $display("[test] LLR TREADY low from data symbol 10 of hop %0d", tx(link).hops[1].slot.hop);
    env.wait_position(link, 4, release_pos);
    env.llr.ready_pct = 100;
    $display("[test] LLR TREADY high at position %0d of hop %0d, %s its search result",
             release_pos, tx(link).hops[4].slot.hop, release_side ? "after" : "before");
    env.drain(6000);

    check_quality();
    check_proposal_cause(link);
    check_bookings(link);
  endtask

  task check_proposal_cause(int link);
    bit [AXIL_DATA_W-1:0] word;
    bit expected;
    read_word(regs.link_reg(link, regs.IRQ_STATUS), word, "IRQ_STATUS read");
    expected = env.reference.quality.change_count[link] != 0;
    if (word[IRQ_PROPOSAL_CHANGE] != expected)
      fail($sformatf("link %0d: IRQ_STATUS %h, proposal_change should be %0b after %0d changes",
                     link, word, expected, env.reference.quality.change_count[link]));
  endtask

  // Input above the rated rate

  // Sample acceptance cycles that place a cold search's window: the close of the sync window and
  // the first sample that rewrites it, the later antenna of each
  function void window_timing(int link, int hop_index, output longint closed,
                              output longint rewritten);
    blx_tx_hop hop;
    hop = tx(link).hops[hop_index];
    closed = env.scoreboard.reach_cycle(tx(link), hop, SYNC_WIN_FIRST_POS + SYNC_WIN_LEN - 1);
    rewritten = -1;
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
      longint cycle;
      cycle = env.samples.cycle_of(tx(link).stream(antenna), hop.slot.count_at(
                                   SYNC_WIN_FIRST_POS + TILE_DEPTH) + tx(link).delta[antenna]);
      if (cycle >= 0 && (rewritten < 0 || cycle < rewritten)) rewritten = cycle;
    end
  endfunction

  // Hops whose search cannot have read its window before a sample rewrote it must show acq_miss.
  // A cold search reads three passes of 64 samples no earlier than the cycle after the close,
  // and waits at least its rounds behind older cold searches.
  task check_overrun_misses(int link, int first_hop, int last_hop, int wait_min,
                            output int judged);
    judged = 0;
    for (int h = first_hop; h <= last_hop && h < tx(link).hops.size(); h++) begin
      longint closed;
      longint rewritten;
      blx_tx_hop hop;
      int processed;
      int misses;
      hop = tx(link).hops[h];
      window_timing(link, h, closed, rewritten);
      if (closed < 0 || rewritten < 0) begin
        fail($sformatf("link %0d hop %0d: the sample timing of its sync window is not known",
                       link, hop.slot.hop));
        continue;
      end
      processed = 0;
      misses = 0;
      foreach (env.scoreboard.log[link][p]) begin
        blx_llr_packet packet;
        packet = env.scoreboard.log[link][p];
        if (packet.user.hop != hop.slot.hop || packet.user.dropped) continue;
        processed++;
        if (packet.user.acq_miss) misses++;
      end
      $display("[test] link %0d hop %0d: window closed in cycle %0d, rewritten from %0d, %0d processed packets, %0d with acq_miss",
               link, hop.slot.hop, closed, rewritten, processed, misses);
      if (rewritten > closed + wait_min + 3 * SYNC_WIN_LEN) continue;
      judged++;
      if (misses != processed)
        fail($sformatf("link %0d hop %0d: window rewritten %0d cycles after its close, during any cold search of it, yet %0d of %0d packets show a hit",
                       link, hop.slot.hop, rewritten - closed, processed - misses, processed));
    end
  endtask

  // Sample acceptance cycle of a hop's slot position, the earlier antenna's
  function longint first_reach(int link, blx_tx_hop hop, int pos);
    longint first;
    first = -1;
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
      longint cycle;
      cycle = env.samples.cycle_of(tx(link).stream(antenna),
                                   hop.slot.count_at(pos) + tx(link).delta[antenna]);
      if (cycle < 0) return -1;
      if (first < 0 || cycle < first) first = cycle;
    end
    return first;
  endfunction

  // The engine's watch ends a search once a count two cycles old passes win_start + 126, and a
  // cold search's last read comes no earlier than 192 cycles after the close. Two more cycles
  // cover the count's register.
  function bit cold_search_lost(int link, int hop_index, output longint closed,
                                output longint lost);
    blx_tx_hop hop;
    hop = tx(link).hops[hop_index];
    closed = env.scoreboard.reach_cycle(tx(link), hop, SYNC_WIN_FIRST_POS + SYNC_WIN_LEN - 1);
    lost = first_reach(link, hop, SYNC_WIN_FIRST_POS + TILE_DEPTH - 2);
    return closed >= 0 && lost >= 0 && lost + 4 < closed + 3 * SYNC_WIN_LEN;
  endfunction

  // Packets of a link whose data window the ingest had passed win_start + 119, the limit of the
  // feed's read check, before the packet's first beat left. Only these may be dropped by the
  // read check, and the scoreboard's readability test already lets each of them be dropped.
  function void feed_exposures(int link, output int processed, output int dropped);
    processed = 0;
    dropped = 0;
    foreach (env.scoreboard.log[link][p]) begin
      blx_llr_packet packet;
      blx_tx_hop hop;
      longint reached;
      packet = env.scoreboard.log[link][p];
      hop = tx(link).find_hop(packet.user.hop);
      if (hop == null) continue;
      reached = first_reach(link, hop, 86 + SYMBOL_LEN * int'(packet.user.symbol) +
                            tx(link).placed_offset(hop) + 119);
      if (reached < 0 || reached >= packet.first_cycle) continue;
      if (packet.user.dropped) dropped++;
      else processed++;
    end
    $display("[test] link %0d: %0d processed and %0d dropped packets left after the ingest passed their window's read limit",
             link, processed, dropped);
  endfunction

  task check_link_runs(int link);
    bit [AXIL_DATA_W-1:0] status;
    int last;
    read_word(regs.link_reg(link, regs.STATUS), status, "STATUS read");
    if (!status[regs.STATUS_RUNNING])
      fail($sformatf("link %0d no longer runs, STATUS %h", link, status));
    last = 0;
    foreach (env.scoreboard.log[link][p])
    if (env.scoreboard.log[link][p].user.hop == tx(link).hops[tx(link).hops.size()-2].slot.hop)
      last++;
    if (last != NUM_DATA_SYMBOLS)
      fail($sformatf("link %0d: %0d packets of its last whole hop", link, last));
  endtask

  // Half a sample per cycle on every stream of one link, a cold restart in every hop. A data
  // window that the ingest reaches during the feed's reads must leave as a dropped symbol, which
  // the model skips like a drop before admission. The admission is not seen at the ports, so any
  // symbol may leave either dropped or processed and exact, and the scoreboard fails a drop only
  // while the window was still readable when its packet left.
  task test_fast_input();
    int link;
    int judged;
    int exposed;
    int exposed_dropped;
    link = cfg.run_links[0];
    bring_up();
    env.scoreboard.record = 1;
    tx(link).drops_allowed = 1 << 20;
    tx(link).expect_misses = 1;
    tx(link).check_signs = 0;
    env.reference.window_overrun[link] = 1;
    set_link_rate(link, 0.5);
    start_at(link, cfg.hops, HOP_W'($urandom()), SEED_W'($urandom()));
    for (int h = 0; h < cfg.hops - 1; h++) begin
      env.wait_position(link, h, 300);
      cold_restart(link);
    end
    env.drain(6000);
    check_overrun_misses(link, 0, cfg.hops - 1, 0, judged);
    if (judged < cfg.hops - 1)
      fail($sformatf("only %0d hops had their window rewritten during a cold search", judged));
    feed_exposures(link, exposed, exposed_dropped);
    if (exposed + exposed_dropped == 0)
      fail("no data window was passed by the ingest before its packet left");
    check_link_runs(link);
  endtask

  // Every link cold after its start on one boundary, and the target's sync window closing two
  // samples behind the others', so its search waits behind every other cold search. The target
  // delivers 0.45 samples per cycle (0.225 per antenna in the diversity build) until the latest
  // cycle its reads can end, from a cycle chosen so that its window is rewritten before the
  // earliest its reads can end. Its next apply point must still come after the search result,
  // so the fast span starts no earlier than that.
  task test_fast_input_wait();
    int target;
    int judged;
    int wait_min;
    int fast_from;
    longint closed;
    real per_stream;
    target = cfg.run_links[0];
    bring_up();
    env.scoreboard.record = 1;
    foreach (cfg.run_links[i]) begin
      env.links[cfg.run_links[i]].drops_allowed = 1 << 20;
      env.links[cfg.run_links[i]].expect_misses = 1;
    end
    tx(target).check_signs = 0;
    start_aligned(cfg.hops);
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
    env.samples.hold(tx(target).stream(antenna), 2);

    foreach (cfg.run_links[i])
    if (cfg.run_links[i] != target)
      env.wait_position(cfg.run_links[i], 0, SYNC_WIN_FIRST_POS + SYNC_WIN_LEN - 1);
    if (env.position(target, 0) > SYNC_WIN_FIRST_POS + SYNC_WIN_LEN - 1)
      fail("the target's sync window closed before the others'");
    env.reference.window_overrun[target] = 1;
    env.wait_position(target, 0, SYNC_WIN_FIRST_POS + SYNC_WIN_LEN - 1);
    closed = env.cycle;

    // The others closed at most two sample periods earlier, so the earliest grant is counted
    // from there
    wait_min = ((cfg.run_links.size() - 1) / ENGINES) * COLD_SEARCH_MIN - 2 * MIN_CYCLES_PER_SAMPLE;
    per_stream = 0.45 / real'(cfg.num_antennas);
    fast_from = wait_min + 3 * SYNC_WIN_LEN - int'($ceil(80.0 / per_stream));
    if (fast_from < 0) fast_from = 0;
    while (env.cycle < closed + fast_from) env.wait_cycles(1);
    set_link_rate(target, per_stream);
    while (env.cycle < closed + 16) env.wait_cycles(1);
    env.reference.window_overrun[target] = 0;
    while (env.cycle < closed + search_wait_bound() + 300) env.wait_cycles(1);
    set_link_rated(target);
    $display("[test] link %0d at %0.3f samples per cycle per stream from cycle %0d to %0d, its sync window closed in %0d",
             target, per_stream, closed + fast_from, env.cycle, closed);
    env.drain(6000);

    check_overrun_misses(target, 0, 0, wait_min, judged);
    if (judged != 1) fail("the target's first window was not rewritten while its search waited");
    check_link_runs(target);
  endtask

  function int search_wait_bound();
    return ((cfg.num_links - 1 + ENGINES - 1) / ENGINES) * 300 + 4;
  endfunction

  // Run count

  // Link j in 16-QAM fills the output FIFO and is stopped, then link k runs at one sample per
  // cycle, where every search of it misses, with LLR TREADY low for 300 hops
  task test_run_count();
    int filler;
    int target;
    int closed;
    int out;
    int lost_at;
    int hop_index;
    int symbol;
    int lost;
    int searched;
    filler = cfg.run_links[0];
    target = cfg.run_links[1];
    bring_up();
    env.scoreboard.record = 1;
    tx(filler).drops_allowed = 1 << 20;
    tx(target).drops_allowed = 1 << 20;
    env.llr.ready_pct = 0;

    // Symbols 0 to 7 fill the 64 beats, and the stop comes before symbol 8 closes, so nothing of
    // the filler waits for credits and it can go idle
    set_modulation(filler, 1'b1);
    start_at(filler, 2, HOP_W'($urandom()), SEED_W'($urandom()));
    env.wait_position(filler, 0, DATA0_LAST_POS + 7 * SYMBOL_LEN +
                      tx(filler).receiver_offset(tx(filler).hops[0]) + 8);
    stop_link(filler);
    wait_idle(filler);

    // At this rate the watch ends every cold search of the target during its reads. The start's
    // hop is cold and a cold miss keeps the link cold, so the model answers every search with a
    // miss, and each hop's loss is checked below from the sample timing.
    write_miss_limit(target, 0);
    set_link_rate(target, 1.0 / real'(cfg.num_antennas));
    env.reference.window_overrun[target] = 1;
    tx(target).expect_misses = 1;
    tx(target).check_signs = 0;
    start_at(target, RUN_COUNT_STALL_HOPS + RUN_COUNT_AFTER_HOPS, HOP_W'($urandom()),
             SEED_W'($urandom()));
    lost = 0;
    for (int h = 0; h < RUN_COUNT_STALL_HOPS; h++) begin
      longint sync_closed;
      longint sync_lost;
      env.wait_position(target, h, SYNC_WIN_FIRST_POS + TILE_DEPTH);
      if (cold_search_lost(target, h, sync_closed, sync_lost)) lost++;
      else if (lost == h)
        fail($sformatf("link %0d hop %0d: sync window closed in cycle %0d and lost in %0d, after the reads of a cold search",
                       target, tx(target).hops[h].slot.hop, sync_closed, sync_lost));
    end
    env.wait_position(target, RUN_COUNT_STALL_HOPS, 0);
    env.llr.ready_pct = 100;
    $display("[test] LLR TREADY high after %0d hops of link %0d, cycle %0d", RUN_COUNT_STALL_HOPS,
             target, env.cycle);
    env.drain(20000);

    // The hops after the stall, whose samples are still in the driver's record
    searched = RUN_COUNT_STALL_HOPS;
    for (int h = RUN_COUNT_STALL_HOPS; h < tx(target).hops.size(); h++) begin
      longint sync_closed;
      longint sync_lost;
      if (env.scoreboard.reach_cycle(tx(target), tx(target).hops[h],
                                     SYNC_WIN_FIRST_POS + TILE_DEPTH) < 0) continue;
      searched++;
      if (cold_search_lost(target, h, sync_closed, sync_lost)) lost++;
    end
    $display("[test] link %0d: %0d of %0d sync windows lost during any cold search", target, lost,
             searched);
    if (lost != searched)
      fail($sformatf("link %0d: %0d of %0d sync windows lost during any cold search", target, lost,
                     searched));

    // Each closed window once and in order
    closed = env.scoreboard.expected_packets(tx(target));
    out = env.scoreboard.log[target].size();
    lost_at = -1;
    hop_index = 0;
    symbol = 0;
    foreach (env.scoreboard.log[target][p]) begin
      blx_llr_packet packet;
      packet = env.scoreboard.log[target][p];
      if (lost_at < 0 && (packet.user.hop != tx(target).hops[hop_index].slot.hop ||
                          int'(packet.user.symbol) != symbol))
        lost_at = p;
      symbol++;
      if (symbol == NUM_DATA_SYMBOLS) begin
        symbol = 0;
        if (hop_index < tx(target).hops.size() - 1) hop_index++;
      end
    end
    $display("[test] link %0d: %0d windows closed, %0d packets out, %0d dropped", target, closed,
             out, env.scoreboard.score[target].dropped);
    if (out != closed)
      fail($sformatf("link %0d: %0d packets for %0d closed windows", target, out, closed));
    if (lost_at >= 0)
      fail($sformatf("link %0d: packet %0d is %s, out of window order", target, lost_at,
                     env.scoreboard.log[target][lost_at].describe()));
    if (env.scoreboard.score[target].dropped < 4096)
      fail($sformatf("link %0d: %0d dropped packets, where a stall of %0d hops drops more than 4,095",
                     target, env.scoreboard.score[target].dropped, RUN_COUNT_STALL_HOPS));
  endtask
endclass
