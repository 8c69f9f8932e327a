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

  // QUALITY of the watched link is read every STATS_PERIOD cycles. STATS_SLACK covers the few
  // cycles from a last beat's acceptance to the register view of its statistics.
  localparam int STATS_PERIOD = 500;
  localparam int STATS_SLACK = 16;

  // The dropped cause of the watched link is cleared as each of its jobs is admitted and read as
  // each of its packets leaves, with LLR TREADY held high. A job's window cannot be lost before
  // 18 samples more have come in after its admission, which takes longer than CLEAR_LIMIT cycles
  // at these rates. A dropped packet's cause comes at most DROP_REPORT_SPAN cycles before its
  // first beat.
  localparam int CLEAR_LIMIT = 12;
  localparam int DROP_REPORT_SPAN = 300;

  typedef struct {
    longint read_cycle;
    bit [AXIL_DATA_W-1:0] word;
  } stats_read_t;

  typedef struct {
    longint admitted;
    longint clear_from;
    longint clear_by;
    bit [HOP_W-1:0] hop;
    int symbol;
  } cause_clear_t;

  typedef struct {
    int packet;
    longint read_cycle;
    bit raised;
  } cause_read_t;

  int stats_link = -1;
  bit watching;
  bit watch_cause;
  stats_read_t quality_reads[$];
  cause_clear_t cause_clears[$];
  cause_read_t cause_reads[$];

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
      "lost_symbols": test.test_lost_symbols();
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

  // Drop statistics

  task start_stats_watch(int link, bit with_cause);
    stats_link = link;
    watch_cause = with_cause;
    watching = 1;
    fork
      while (watching) begin
        env.wait_cycles(STATS_PERIOD);
        if (watching) read_quality();
      end
    join_none
    if (with_cause)
      fork
        watch_dropped_cause(link);
      join_none
  endtask

  task read_quality();
    bit [AXIL_DATA_W-1:0] word;
    bit [1:0] resp;
    longint read_cycle;
    env.axil.read_at(regs.link_reg(stats_link, regs.QUALITY), word, resp, read_cycle);
    check_resp(resp, "QUALITY read");
    quality_reads.push_back('{read_cycle: read_cycle, word: word});
  endtask

  // Packets are served before admissions. A read that still came after the next job's clear
  // decides nothing.
  task watch_dropped_cause(int link);
    int jobs_seen;
    int packets_seen;
    jobs_seen = blx_probe_pkg::jobs.size();
    packets_seen = env.scoreboard.log[link].size();
    while (watching) begin
      env.wait_cycles(1);
      while (packets_seen < env.scoreboard.log[link].size()) begin
        bit [AXIL_DATA_W-1:0] word;
        bit [1:0] resp;
        longint read_cycle;
        env.axil.read_at(regs.link_reg(link, regs.IRQ_STATUS), word, resp, read_cycle, 1'b0);
        check_resp(resp, "IRQ_STATUS read");
        cause_reads.push_back('{packet: packets_seen, read_cycle: read_cycle,
                                raised: word[regs.IRQ_DROPPED]});
        packets_seen++;
      end
      while (jobs_seen < blx_probe_pkg::jobs.size()) begin
        blx_probe_pkg::blx_probe_job_t job;
        bit [1:0] resp;
        longint from;
        job = blx_probe_pkg::jobs[jobs_seen];
        jobs_seen++;
        if (job.link != link) continue;
        from = env.cycle;
        env.axil.write(regs.link_reg(link, regs.IRQ_STATUS), 32'(1 << regs.IRQ_DROPPED), resp,
                       null, 1'b0);
        check_resp(resp, "IRQ_STATUS clear");
        cause_clears.push_back('{admitted: job.cycle, clear_from: from, clear_by: env.cycle,
                                 hop: job.hop, symbol: job.symbol});
      end
    end
  endtask

  task stop_stats_watch();
    watching = 0;
    env.wait_cycles(STATS_PERIOD + 200);
  endtask

  // Whether a dropped packet of the link belongs to a job the scheduler admitted, that is a
  // symbol lost during the FFT feed's reads rather than dropped at admission
  function bit was_admitted(int link, blx_llr_packet packet);
    foreach (blx_probe_pkg::jobs[i])
    if (blx_probe_pkg::jobs[i].link == link && blx_probe_pkg::jobs[i].hop == packet.user.hop &&
        blx_probe_pkg::jobs[i].symbol == int'(packet.user.symbol))
      return 1;
    return 0;
  endfunction

  // Lost symbols of a link, and those of them followed by a processed symbol of their hop, which
  // the equalizer must treat as if the lost one had never been admitted
  function void count_lost(int link, output int lost, output int followed);
    blx_llr_packet packets[$];
    packets = env.scoreboard.log[link];
    lost = 0;
    followed = 0;
    if (blx_probe_pkg::sched_probes != 1) begin
      fail("the scheduler probe is not bound, so lost symbols cannot be told from drops");
      return;
    end
    foreach (packets[p]) begin
      int next;
      if (!packets[p].user.dropped || !was_admitted(link, packets[p])) continue;
      lost++;
      next = -1;
      for (int q = p + 1; q < packets.size() && packets[q].user.hop == packets[p].user.hop; q++)
      if (!packets[q].user.dropped) begin
        next = q;
        break;
      end
      if (next >= 0) followed++;
      $display("[test] link %0d: %s was admitted and lost during the FFT feed's reads%s", link,
               packets[p].describe(), (next >= 0) ? $sformatf(", symbol %0d of its hop processed next",
               packets[next].user.symbol) : "");
    end
  endfunction

  // With +LOST_MIN=n the run must lose n symbols during the feed's reads, and at least one of
  // them must be followed by a processed symbol of its hop
  function void require_lost(int link);
    int lost_min;
    int lost;
    int followed;
    lost_min = 0;
    void'($value$plusargs("LOST_MIN=%d", lost_min));
    count_lost(link, lost, followed);
    $display("[test] link %0d: %0d symbols lost during the FFT feed's reads, %0d followed by a processed symbol",
             link, lost, followed);
    if (lost < lost_min)
      fail($sformatf("link %0d: %0d symbols lost during the FFT feed's reads, the line needs %0d",
                     link, lost, lost_min));
    if (lost_min > 0 && followed == 0)
      fail($sformatf("link %0d: no lost symbol was followed by a processed symbol of its hop", link));
  endfunction

  // EVENT_COUNT and the dropped cause of every link against its dropped packets, and the watched
  // link's QUALITY and cause samples against the packets around them
  task check_drop_stats();
    bit [AXIL_DATA_W-1:0] word;
    bit [1:0] resp;
    if (stats_link >= 0) read_quality();
    foreach (cfg.run_links[i]) begin
      int link;
      int dropped;
      int counted;
      link = cfg.run_links[i];
      dropped = 0;
      foreach (env.scoreboard.log[link][p]) if (env.scoreboard.log[link][p].user.dropped) dropped++;
      read_word(regs.link_reg(link, regs.EVENT_COUNT), word, "EVENT_COUNT read");
      counted = int'(word[15:0]);
      $display("[test] link %0d: EVENT_COUNT shows %0d dropped symbols, %0d dropped packets came out",
               link, counted, dropped);
      if (counted != ((dropped > 'hFFFF) ? 'hFFFF : dropped))
        fail($sformatf("link %0d: EVENT_COUNT shows %0d dropped symbols, %0d dropped packets came out",
                       link, counted, dropped));
      if (link != stats_link || !watch_cause) begin
        read_word(regs.link_reg(link, regs.IRQ_STATUS), word, "IRQ_STATUS read");
        if (word[regs.IRQ_DROPPED] != (dropped > 0))
          fail($sformatf("link %0d: IRQ_STATUS %h after %0d dropped packets", link, word,
                         dropped));
      end
      clear_dropped_cause(link);
    end
    if (stats_link < 0) return;
    if (watch_cause) judge_cause_reads(stats_link);
    judge_quality_reads(stats_link);
  endtask

  // A W1C write of the dropped bit, which must leave it clear once the link has gone quiet
  task clear_dropped_cause(int link);
    bit [AXIL_DATA_W-1:0] word;
    bit [1:0] resp;
    env.axil.write(regs.link_reg(link, regs.IRQ_STATUS), 32'(1 << regs.IRQ_DROPPED), resp);
    check_resp(resp, "IRQ_STATUS clear");
    read_word(regs.link_reg(link, regs.IRQ_STATUS), word, "IRQ_STATUS read after clear");
    if (word[regs.IRQ_DROPPED])
      fail($sformatf("link %0d: IRQ_STATUS %h, the dropped bit still set after its clear", link,
                     word));
  endtask

  // A job's packet must show the dropped cause when it is a dropped packet, since nothing else
  // of the link could report one between the job's admission and its packet. After a processed
  // packet the bit must be clear when no dropped packet of the link left near that span.
  function void judge_cause_reads(int link);
    blx_llr_packet packets[$];
    int read_of[int];
    int judged_lost;
    int judged_kept;
    int missing;
    packets = env.scoreboard.log[link];
    foreach (cause_reads[r]) read_of[cause_reads[r].packet] = r;
    judged_lost = 0;
    judged_kept = 0;
    missing = 0;
    foreach (cause_clears[c]) begin
      cause_clear_t clear;
      cause_read_t sample;
      int p;
      clear = cause_clears[c];
      p = -1;
      foreach (packets[i])
      if (packets[i].user.hop == clear.hop && int'(packets[i].user.symbol) == clear.symbol) p = i;
      if (p < 0 || !read_of.exists(p) || clear.clear_by > clear.admitted + CLEAR_LIMIT) continue;
      sample = cause_reads[read_of[p]];
      if (sample.read_cycle < packets[p].last_cycle + 2) continue;
      if (c + 1 < cause_clears.size() && cause_clears[c+1].clear_from <= sample.read_cycle) continue;
      if (packets[p].user.dropped) begin
        judged_lost++;
        if (!sample.raised) begin
          missing++;
          if (missing <= 5)
            fail($sformatf("link %0d: IRQ_STATUS read in cycle %0d shows no dropped symbol after %s, admitted in cycle %0d with the cause cleared by cycle %0d",
                           link, sample.read_cycle, packets[p].describe(), clear.admitted,
                           clear.clear_by));
        end
      end else begin
        bit near;
        near = 0;
        foreach (packets[i])
        if (packets[i].user.dropped && packets[i].first_cycle + DROP_REPORT_SPAN >= clear.clear_from &&
            packets[i].first_cycle - DROP_REPORT_SPAN <= sample.read_cycle)
          near = 1;
        if (near) continue;
        judged_kept++;
        if (sample.raised)
          fail($sformatf("link %0d: IRQ_STATUS read in cycle %0d shows a dropped symbol after %s, with no dropped packet near",
                         link, sample.read_cycle, packets[p].describe()));
      end
    end
    $display("[test] link %0d: dropped cause judged after %0d lost and %0d processed jobs, %0d lost ones without it",
             link, judged_lost, judged_kept, missing);
    if (missing > 5) fail($sformatf("link %0d: %0d lost symbols showed no dropped cause", link, missing));
  endfunction

  // The model's SNR and EVM estimate after each processed packet of the link. The SNR field is
  // that of the last job the equalizer reported, so a read may show the packet that has left
  // or the next processed one. Dropped and lost symbols report neither.
  function void judge_quality_reads(int link);
    blx_ref_link_stats stats;
    longint snr[$];
    longint evm[$];
    longint left[$];
    int mismatches;
    stats = new();
    stats.clear();
    snr.push_back(stats.snr);
    evm.push_back(stats.evm());
    foreach (env.scoreboard.log[link][p]) begin
      blx_llr_packet packet;
      packet = env.scoreboard.log[link][p];
      if (packet.user.dropped) continue;
      if (p >= env.scoreboard.model_log[link].size() ||
          env.scoreboard.model_log[link][p] == null) begin
        fail($sformatf("link %0d: no model packet beside %s, QUALITY unchecked", link,
                       packet.describe()));
        return;
      end
      stats.report(env.scoreboard.model_log[link][p]);
      snr.push_back(stats.snr);
      evm.push_back(stats.evm());
      left.push_back(packet.last_cycle);
    end
    mismatches = 0;
    foreach (quality_reads[r]) begin
      int settled;
      int reached;
      bit snr_fits;
      bit evm_fits;
      settled = 0;
      reached = 0;
      foreach (left[i]) begin
        if (left[i] < quality_reads[r].read_cycle - STATS_SLACK) settled = i + 1;
        if (left[i] <= quality_reads[r].read_cycle + STATS_SLACK) reached = i + 1;
      end
      snr_fits = 0;
      for (int i = settled; i <= settled + 1 && i < snr.size(); i++)
      if (longint'(quality_reads[r].word[15:0]) == snr[i]) snr_fits = 1;
      evm_fits = 0;
      for (int i = settled; i <= reached && i < evm.size(); i++)
      if (longint'(quality_reads[r].word[31:16]) == evm[i]) evm_fits = 1;
      if (snr_fits && evm_fits) continue;
      mismatches++;
      if (mismatches <= 5) begin
        string last;
        last = "no packet";
        foreach (env.scoreboard.log[link][p])
        if (env.scoreboard.log[link][p].last_cycle < quality_reads[r].read_cycle)
          last = env.scoreboard.log[link][p].describe();
        fail($sformatf("link %0d: QUALITY reads %h in cycle %0d after %0d processed packets, the model gives SNR %0d%s and EVM %0d%s, last packet out %s",
                       link, quality_reads[r].word, quality_reads[r].read_cycle, settled,
                       snr[settled], (settled + 1 < snr.size()) ? $sformatf(" or %0d", snr[settled+1]) : "",
                       evm[settled], (reached > settled) ? $sformatf(" to %0d", evm[reached]) : "",
                       last));
      end
    end
    $display("[test] link %0d: %0d QUALITY reads over %0d processed packets, %0d differ from the model",
             link, quality_reads.size(), left.size(), mismatches);
    if (mismatches > 5) fail($sformatf("link %0d: %0d QUALITY reads differ from the model", link, mismatches));
  endfunction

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
    start_stats_watch(link, 1'b1);
    for (int h = 0; h < cfg.hops - 1; h++) begin
      env.wait_position(link, h, 300);
      cold_restart(link);
    end
    env.drain(6000);
    stop_stats_watch();
    check_overrun_misses(link, 0, cfg.hops - 1, 0, judged);
    if (judged < cfg.hops - 1)
      fail($sformatf("only %0d hops had their window rewritten during a cold search", judged));
    feed_exposures(link, exposed, exposed_dropped);
    if (exposed + exposed_dropped == 0)
      fail("no data window was passed by the ingest before its packet left");
    check_link_runs(link);
    check_drop_stats();
    require_lost(link);
  endtask

  // A rate from 0.25 to 0.67 samples per cycle, in steps of a thousandth
  function real draw_rate(real lowest);
    return lowest + (0.67 - lowest) * real'($urandom_range(0, 1000)) / 1000.0;
  endfunction

  // One link in 16-QAM with smoothing shift 1 to 3, and with tracking or erasure on in some
  // runs, at a rate drawn anew every three symbols. Each hop's sync window comes at 0.45 or more
  // up to its rewrite, so every cold search misses late and several data windows close behind
  // it, some of them admitted near the end of their window and lost during the reads. A cold
  // restart in every hop keeps every search cold. The last hop runs at its sync window's rate.
  // +TRACK=1 or +ERASE=1 fixes the choice that is drawn otherwise.
  task test_lost_symbols();
    int link;
    int extra;
    int judged;
    blx_link_cfg_t settings;
    link = cfg.run_links[0];
    if (cfg.track_links[link]) extra = 1;
    else if (cfg.erase_on) extra = 2;
    else begin
      extra = $urandom_range(0, 2);
      if (extra == 1) cfg.track_links[link] = 1'b1;
      if (extra == 2) cfg.erase_on = 1;
    end
    bring_up();
    env.scoreboard.record = 1;
    tx(link).drops_allowed = 1 << 20;
    tx(link).expect_misses = 1;
    tx(link).check_signs = 0;
    env.reference.window_overrun[link] = 1;
    settings = tx(link).cfg_shadow;
    settings.mod16 = 1'b1;
    settings.smooth_en = 1'b1;
    settings.smooth_shift = 3'($urandom_range(1, 3));
    write_shadow(link, settings);
    $display("[test] link %0d in 16-QAM, smoothing shift %0d, tracking %0b, erasure %0b", link,
             settings.smooth_shift, extra == 1, extra == 2);
    set_link_rate(link, draw_rate(0.45));
    start_at(link, cfg.hops, HOP_W'($urandom()), SEED_W'($urandom()));
    start_stats_watch(link, 1'b1);
    for (int h = 0; h < cfg.hops; h++) begin
      if (h > 0) begin
        env.wait_position(link, h, SYNC_WIN_FIRST_POS - 8);
        set_link_rate(link, draw_rate(0.45));
      end
      if (h == cfg.hops - 1) break;
      for (int pos = SYNC_WIN_FIRST_POS + TILE_DEPTH; pos < NOMINAL_SLOT_LEN - SYMBOL_LEN;
           pos += 3 * SYMBOL_LEN) begin
        env.wait_position(link, h, pos);
        set_link_rate(link, draw_rate(0.25));
        if (pos < 300 && pos + 3 * SYMBOL_LEN >= 300) begin
          env.wait_position(link, h, 300);
          cold_restart(link);
        end
      end
    end
    env.drain(6000);
    stop_stats_watch();
    check_overrun_misses(link, 0, cfg.hops - 1, 0, judged);
    if (judged < cfg.hops - 1)
      fail($sformatf("only %0d hops had their window rewritten during a cold search", judged));
    check_link_runs(link);
    check_drop_stats();
    require_lost(link);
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
    start_stats_watch(target, 1'b1);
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
    stop_stats_watch();

    check_overrun_misses(target, 0, 0, wait_min, judged);
    if (judged != 1) fail("the target's first window was not rewritten while its search waited");
    check_link_runs(target);
    check_drop_stats();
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

    // The stall leaves many jobs reported ahead of their packets, so QUALITY is read only at
    // the end
    stats_link = target;
    watch_cause = 0;
    check_drop_stats();
  endtask
endclass
