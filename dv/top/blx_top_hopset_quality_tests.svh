// Hop-set blacklisting at the top level: interferers, proposals, returns and load independence

// Proposal snapshot of one link as PROPOSAL_LO and PROPOSAL_HI give it
typedef struct {
  blx_freq_set_t proposal;
  int size;
  int count;
} blx_proposal_t;

class blx_hopset_quality_test extends blx_hopset_test;
  // Short settings for the interferer lines. At the signal's power the interfered hops are
  // acquired with a badness of about 29,000, so k = 2 puts two of them at about 12,700, over
  // bad_level 0x2A00. A lone missed search on a clean frequency still takes it out.
  localparam int FAST_SHIFT = 2;
  localparam bit [31:0] FAST_LEVEL = 32'h1000_2A00;
  localparam bit [31:0] FAST_RETURN = 32'h1000_2000;
  // Return lines: k = 0 and a hold time of one pointer visit
  localparam bit [31:0] RETURN_LEVEL = 32'h2000_6000;
  localparam bit [31:0] RETURN_RETURN = 32'h1000_4000;
  // Uniformly bad links keep the reset k and margin, with bad_level low enough that every
  // ceiling hop passes it and only the margin keeps the frequency in
  localparam bit [31:0] UNIFORM_LEVEL = 32'h0200_0400;
  localparam int SEED_TRIES = 200_000;
  // SNR of the uniformly low link
  localparam int LOW_SNR_DB = 3;
  localparam int NUM_INTERFERED = 8;
  localparam int WARM_FROM = 2;
  // Interfered frequencies the load line's target visits, two more than the floor needs
  localparam int FLOOR_MARGIN = 22;

  blx_freq_set_t interfered[MAX_LINKS];
  blx_freq_set_t interfered_now[MAX_LINKS];
  bit interfered_once[MAX_LINKS];
  int once_index[MAX_LINKS];
  int interferer_db[MAX_LINKS];
  int visits_needed;
  bit [SEED_W-1:0] chosen_seed[MAX_LINKS];
  bit [HOP_W-1:0] first_hop;
  blx_proposal_t last_state[MAX_LINKS];
  int spans;
  int spans_changed;

  function new(blx_env env);
    super.new(env);
    foreach (interferer_db[l]) interferer_db[l] = int'(cfg.snr_db);
    visits_needed = 2;
    void'($value$plusargs("HS_VISITS=%d", visits_needed));
  endfunction

  task run_quality();
    case (cfg.test_name)
      "hopset_interferer": test_interferer();
      "hopset_return": test_return();
      default: test_hopset_load();
    endcase
  endtask

  // Frequencies of a link's first hops on all 40, from its start
  static function void predict(bit [SEED_W-1:0] seed, int count, output int freqs[]);
    blx_hopset_link twin;
    twin = new();
    twin.start('1, '0, seed);
    freqs = new[count];
    foreach (freqs[i]) begin
      twin.advance_to(HOP_W'(i));
      freqs[i] = twin.freq();
    end
  endfunction

  // Interference plan from the model: every hop not yet drawn whose frequency is in the link's
  // interfered set gets noise at the signal's power over its sync and data symbols
  function void plan_interference(int link);
    blx_hopset_link twin;
    blx_link_tx link_tx;
    link_tx = tx(link);
    twin = model[link].copy();
    for (int i = link_tx.hops.size(); i < link_tx.hops_planned; i++) begin
      bit [HOP_W-1:0] number;
      int freq;
      number = first_hop + HOP_W'(i);
      if (blx_hopset_link::distance(number, twin.hop) > (1 << 15)) continue;
      twin.advance_to(number);
      freq = twin.freq();
      link_tx.interference_plan.delete(i);
      if (interfered_now[link][freq] && (!interfered_once[link] || i == once_index[link]))
        link_tx.interference_plan[i] = wideband(interferer_db[link]);
    end
  endfunction

  static function blx_interference wideband(int db);
    blx_interference plan;
    plan = new();
    plan.tone_on = 0;
    plan.burst_on = 1;
    plan.burst_db = db;
    plan.burst_first = -1;
    plan.burst_symbols = NUM_DATA_SYMBOLS + 1;
    plan.burst_trim = 0;
    plan.antennas = 2'b11;
    return plan;
  endfunction

  // A seed whose first hops visit every interfered frequency often enough on warm hops, with
  // hops 0 and 1 clean
  function bit [SEED_W-1:0] seed_for(blx_freq_set_t set, int horizon, int visits, int distinct);
    int best;
    best = 0;
    for (int t = 0; t < SEED_TRIES; t++) begin
      bit [SEED_W-1:0] seed;
      int freqs[];
      int seen[NUM_FREQS];
      int good;
      seed = $urandom();
      predict(seed, horizon, freqs);
      if (set[freqs[0]] || set[freqs[1]]) continue;
      seen = '{default: 0};
      for (int i = WARM_FROM; i < horizon; i++) seen[freqs[i]]++;
      good = 0;
      for (int f = 0; f < NUM_FREQS; f++) if (set[f] && seen[f] >= visits) good++;
      if (good >= distinct) return seed;
      if (good > best) best = good;
    end
    $fatal(1, "no seed visits %0d interfered frequencies %0d times in %0d hops, at best %0d",
           distinct, visits, horizon, best);
  endfunction

  task write_all_quality(bit [31:0] cfg_value, bit [31:0] level, bit [31:0] return_value);
    foreach (cfg.run_links[i]) write_quality(cfg.run_links[i], cfg_value, level, return_value);
  endtask

  // Every run link on one boundary and hop counter, each with its chosen seed
  task start_chosen(int planned);
    draw_start();
    first_hop = start_draw.hop;
    common_boundary = COUNT_W'(count_of(cfg.run_links[0]) + start_ahead);
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      start_on_set(link, planned, common_boundary, first_hop, chosen_seed[link]);
      plan_interference(link);
    end
  endtask

  task read_proposal(int link, output blx_proposal_t state);
    bit [31:0] lo;
    bit [31:0] hi;
    read_word(page_reg(PROPOSAL_LO, link), lo, "PROPOSAL_LO read");
    read_word(page_reg(PROPOSAL_HI, link), hi, "PROPOSAL_HI read");
    state = unpack_proposal(link, lo, hi);
  endtask

  function blx_proposal_t unpack_proposal(int link, bit [31:0] lo, bit [31:0] hi);
    blx_proposal_t state;
    state.proposal = {hi[7:0], lo};
    state.size = int'(hi[13:8]);
    state.count = int'(hi[31:16]);
    if (blx_hopset_link::size_of(state.proposal) != state.size || state.size < 20 || hi[15:14] != 0)
      fail($sformatf("link %0d: snapshot %h %h is not one proposal", link, hi, lo));
    return state;
  endfunction

  // Proposal change cause against a change of the snapshot since the last poll
  task check_change_cause(int link, blx_proposal_t state, int hop_index);
    bit [31:0] irq;
    bit changed;
    changed = state.count != last_state[link].count;
    read_word(regs.link_reg(link, regs.IRQ_STATUS), irq, "IRQ_STATUS read");
    if (irq[IRQ_PROPOSAL_CHANGE] != changed)
      fail($sformatf("link %0d hop index %0d: proposal_change %0b, count %0d after %0d", link,
                     hop_index, irq[IRQ_PROPOSAL_CHANGE], state.count, last_state[link].count));
    if (!changed && state.proposal != last_state[link].proposal)
      fail($sformatf("link %0d: the proposal changed without its count", link));
    if (irq[IRQ_PROPOSAL_CHANGE])
      write_word(regs.link_reg(link, regs.IRQ_STATUS), 32'(1 << IRQ_PROPOSAL_CHANGE),
                 "IRQ_STATUS clear");
    last_state[link] = state;
  endtask

  // A wideband interferer at the signal's power on 8 frequencies of every link, its proposal
  // armed once every one of them is out, and the hops after the instant kept off them
  task test_interferer();
    blx_freq_set_t set;
    int out_at[MAX_LINKS];
    int horizon;
    int worst;
    int done;
    real mean;
    set = draw_set(NUM_INTERFERED);
    horizon = cfg.hops - 8;
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      interfered[link] = set;
      interfered_now[link] = set;
      chosen_seed[link] = seed_for(set, horizon, visits_needed, NUM_INTERFERED);
      tx(link).expect_misses = 1;
      out_at[link] = -1;
    end
    $display("[test] interferer %0d dB over the noise on frequencies %s", interferer_db[0],
             set_text(set));
    bring_up();
    write_all_quality(cfg_word(1'b1, FAST_SHIFT, 0, 3600), FAST_LEVEL, FAST_RETURN);
    foreach (cfg.run_links[i]) write_shadow(cfg.run_links[i], stay_warm(cfg.run_links[i]));
    foreach (cfg.run_links[i]) last_state[cfg.run_links[i]] = reset_state();
    start_chosen(cfg.hops);

    // Poll each link's proposal once a hop until the proposal is armed
    for (int j = 1; j < horizon + 1; j++) begin
      env.wait_position(cfg.run_links[0], j, 300);
      foreach (cfg.run_links[i]) begin
        int link;
        blx_proposal_t state;
        link = cfg.run_links[i];
        read_proposal(link, state);
        check_change_cause(link, state, j);
        if ((~state.proposal & ~set) != '0)
          fail($sformatf("link %0d: clean frequencies %s proposed out by hop index %0d", link,
                         set_text(~state.proposal & ~set), j));
        if (out_at[link] < 0 && (state.proposal & set) == '0) out_at[link] = j;
      end
    end

    worst = 0;
    mean = 0.0;
    done = 0;
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      if (out_at[link] < 0) begin
        fail($sformatf("link %0d: not every interfered frequency is out", link));
        report_entries(link, set & last_state[link].proposal);
        continue;
      end
      done++;
      if (out_at[link] > worst) worst = out_at[link];
      mean += real'(out_at[link]);
    end
    if (done > 0) mean = mean / real'(done);
    $display("[test] hops until all %0d interfered frequencies were out: mean %0.1f, most %0d, on %0d of %0d links (seeds chosen to visit each at least %0d times by hop %0d)",
             NUM_INTERFERED, mean, worst, done, cfg.run_links.size(), visits_needed, horizon);

    // Arm each link's proposal three hops ahead
    foreach (cfg.run_links[i]) begin
      int link;
      blx_arm_hook hook;
      link = cfg.run_links[i];
      arm(link, last_state[link].proposal, HOP_W'(counter_now(link) + 3), hook);
      if (hook.code != 0) fail($sformatf("link %0d: proposal armed with code %0d", link, hook.code));
      plan_interference(link);
      check_status(link, "after the proposal was armed");
    end
    env.drain(4000);
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      if (model[link].armed) fail($sformatf("link %0d never reached its instant", link));
      for (int f = 0; f < NUM_FREQS; f++)
        if (set[f] && model[link].active[f]) fail($sformatf("link %0d still hops on %0d", link, f));
    end
  endtask

  function blx_link_cfg_t stay_warm(int link);
    blx_link_cfg_t settings;
    settings = tx(link).cfg_shadow;
    settings.miss_limit = 4'd0;
    return settings;
  endfunction

  static function blx_proposal_t reset_state();
    blx_proposal_t state;
    state.proposal = '1;
    state.size = NUM_FREQS;
    state.count = 0;
    return state;
  endfunction

  static function string set_text(blx_freq_set_t set);
    string text;
    text = "";
    for (int f = 0; f < NUM_FREQS; f++) if (set[f]) text = {text, (text == "") ? "" : " ", $sformatf("%0d", f)};
    return (text == "") ? "none" : text;
  endfunction

  // Roles of the return line, by link
  localparam int ROLE_REMOVED = 0;
  localparam int ROLE_KEPT = 1;
  localparam int ROLE_OFF = 2;
  localparam int ROLE_LOW = 3;

  int role[MAX_LINKS];
  int probe_freq[MAX_LINKS];
  int leave_at[MAX_LINKS];
  int return_at[MAX_LINKS];
  int again_at[MAX_LINKS];

  // A seed and frequency whose first warm visit, return and next visit all fall inside the run
  function void choose_return(int link, int horizon);
    for (int t = 0; t < SEED_TRIES; t++) begin
      bit [SEED_W-1:0] seed;
      int freqs[];
      seed = $urandom();
      predict(seed, horizon, freqs);
      for (int f = 0; f < NUM_FREQS; f++) begin
        int first;
        int back;
        int next;
        if (freqs[0] == f || freqs[1] == f) continue;
        first = -1;
        for (int i = WARM_FROM; i < horizon && first < 0; i++) if (freqs[i] == f) first = i;
        if (first < 0) continue;
        back = first + 1;
        while (back % NUM_FREQS != f) back++;

        // A visit while the frequency is out would let it rejoin by its score
        for (int i = first + 1; i <= back && i < horizon; i++) if (freqs[i] == f) first = -1;
        if (first < 0) continue;
        next = -1;
        for (int i = back + 1; i < horizon - 1 && next < 0; i++) if (freqs[i] == f) next = i;
        if (next < 0) continue;
        chosen_seed[link] = seed;
        probe_freq[link] = f;
        leave_at[link] = first;
        return_at[link] = back;
        again_at[link] = next;
        return;
      end
    end
    $fatal(1, "no seed returns a frequency and visits it again within %0d hops", horizon);
  endfunction

  // Return after exactly the hold time with the interferer removed and kept, links with the
  // body pack off and at uniformly low SNR, and proposal snapshots that span a hop end
  task test_return();
    bit [31:0] captured_lo[MAX_LINKS];
    bit capture_open[MAX_LINKS];
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      role[link] = i % 4;
      interfered[link] = '0;
      interfered_now[link] = '0;
      tx(link).expect_misses = 1;
      if (role[link] == ROLE_REMOVED || role[link] == ROLE_KEPT) begin
        choose_return(link, cfg.hops);
        interfered[link][probe_freq[link]] = 1'b1;
        interfered_now[link] = interfered[link];
        interfered_once[link] = role[link] == ROLE_REMOVED;
        once_index[link] = leave_at[link];
        $display("[test] link %0d (%s): frequency %0d out at hop index %0d, back at %0d, visited again at %0d",
                 link, (role[link] == ROLE_REMOVED) ? "interferer removed" : "interferer kept",
                 probe_freq[link], leave_at[link], return_at[link], again_at[link]);
      end else begin
        chosen_seed[link] = $urandom();
        if (role[link] == ROLE_LOW) begin
          interfered_now[link] = '1;
          interferer_db[link] = int'(cfg.snr_db) - LOW_SNR_DB;
        end
      end
    end
    bring_up();
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      if (role[link] <= ROLE_KEPT)
        write_quality(link, cfg_word(1'b1, 0, 0, 1), RETURN_LEVEL, RETURN_RETURN);
      else write_quality(link, cfg_word(1'b1, 5, 0, 3600), UNIFORM_LEVEL, 32'h2000_5000);
      write_shadow(link, stay_warm(link));
      last_state[link] = reset_state();
      capture_open[link] = 0;
    end
    start_chosen(cfg.hops);

    for (int j = 1; j < cfg.hops; j++) begin
      env.wait_position(cfg.run_links[0], j, 300);
      foreach (cfg.run_links[i]) begin
        int link;
        blx_proposal_t state;
        blx_proposal_t previous;
        link = cfg.run_links[i];
        if (role[link] == ROLE_OFF && j == 3) tx(link).silent = 1;
        previous = last_state[link];

        // The high word of the capture made a hop ago belongs to that hop's snapshot
        if (capture_open[link]) begin
          bit [31:0] hi;
          blx_proposal_t spanned;
          read_word(page_reg(PROPOSAL_HI, link), hi, "PROPOSAL_HI read");
          spanned = unpack_proposal(link, captured_lo[link], hi);
          spans++;
          if (spanned.proposal != previous.proposal || spanned.count != previous.count)
            fail($sformatf("link %0d: snapshot across hop index %0d reads count %0d, captured at %0d",
                           link, j - 1, spanned.count, previous.count));
        end
        read_proposal(link, state);
        if (capture_open[link] && state.count != previous.count) spans_changed++;
        check_change_cause(link, state, j);
        read_word(page_reg(PROPOSAL_LO, link), captured_lo[link], "PROPOSAL_LO read");
        capture_open[link] = 1;

        if (role[link] >= ROLE_OFF && state.proposal != '1)
          fail($sformatf("link %0d (%s) proposes %s out by hop index %0d", link,
                         (role[link] == ROLE_OFF) ? "body pack off" : "uniformly low SNR",
                         set_text(~state.proposal), j));
        if (role[link] <= ROLE_KEPT) check_probe_freq(link, j, state);
      end
    end
    env.drain(4000);
    foreach (cfg.run_links[i]) report_scores(cfg.run_links[i]);
    $display("[test] %0d snapshots read across a hop end, %0d of them across a proposal change",
             spans, spans_changed);
    if (spans_changed == 0) fail("no snapshot was read across a proposal change");
  endtask

  // The probe frequency's membership after j hop ends, against the pointer rule. Other
  // frequencies are left to the link's own draws.
  function void check_probe_freq(int link, int j, blx_proposal_t state);
    int f;
    bit expected;
    f = probe_freq[link];
    if (j <= leave_at[link]) expected = 1;
    else if (j <= return_at[link]) expected = 0;
    else if (role[link] == ROLE_KEPT && j > again_at[link]) expected = 0;
    else expected = 1;
    if (state.proposal[f] != expected)
      fail($sformatf("link %0d: frequency %0d %s the proposal after %0d hop ends, expected %s",
                     link, f, state.proposal[f] ? "in" : "out of", j, expected ? "in" : "out"));
    else if (j == return_at[link] + 1)
      $display("[test] link %0d: frequency %0d back after %0d hop ends out, hold time 1", link, f,
               return_at[link] - leave_at[link]);
  endfunction

  task report_entries(int link, blx_freq_set_t set);
    for (int f = 0; f < NUM_FREQS; f++) begin
      bit [31:0] entry;
      if (!set[f]) continue;
      write_word(SCORE_SELECT, {18'h0, 6'(f), 3'h0, 5'(link)}, "SCORE_SELECT write");
      read_word(SCORE_DATA, entry, "SCORE_DATA read");
      $display("[test] link %0d frequency %0d: score %0d, hold %0d, member %0b", link, f,
               entry[15:0], entry[30:16], entry[31]);
    end
  endtask

  // Every score of a link, through the score window
  task read_scores(int link, output bit [31:0] entries[NUM_FREQS]);
    for (int f = 0; f < NUM_FREQS; f++) begin
      write_word(SCORE_SELECT, {18'h0, 6'(f), 3'h0, 5'(link)}, "SCORE_SELECT write");
      read_word(SCORE_DATA, entries[f], "SCORE_DATA read");
    end
  endtask

  // Scores of a uniformly bad link show the hops were booked, so its full proposal means the
  // margin held them
  task report_scores(int link);
    bit [31:0] entries[NUM_FREQS];
    int booked;
    int highest;
    read_scores(link, entries);
    booked = 0;
    highest = 0;
    foreach (entries[f]) begin
      if (entries[f][15:0] != 0) booked++;
      if (int'(entries[f][15:0]) > highest) highest = int'(entries[f][15:0]);
    end
    $display("[test] link %0d: %0d frequencies with a score, highest %0d", link, booked, highest);
    if (role[link] >= ROLE_OFF && highest <= int'(UNIFORM_LEVEL[15:0]))
      fail($sformatf("link %0d: no score above bad_level, so the margin was never tested", link));
  endtask

  // The receiver goes on hopping on noise after the transmitter's last hop, and would book those
  // hops, so the target is stopped at the same point of its last hop in both runs. That hop has
  // no hop end, because its symbol 13 never reaches the output.
  task stop_in_last_hop(int link);
    env.wait_position(link, cfg.hops - 1, 300);
    stop_link(link);
    wait_idle(link);
    finish_session(link);
  endtask

  // Load independence of the target's packets, requests, scores and proposal, with its proposal
  // driven to the floor of 20 by an interferer on 30 frequencies
  task test_hopset_load();
    int target;
    int noisy[$];
    int cold[$];
    blx_freq_set_t set;
    blx_llr_packet alone[$];
    bit [31:0] requests_alone[$];
    bit [31:0] scores_alone[NUM_FREQS];
    bit [31:0] scores_loaded[NUM_FREQS];
    blx_proposal_t proposal_alone;
    blx_proposal_t proposal_loaded;
    int session;
    int differ;
    target = cfg.run_links[0];
    set = draw_set(30);

    // The transmitter rolls each hop's guard noise from the thread's generator, so the roll of a
    // hop depends on how many links run. At the signal's power of interference that noise can
    // flip a search, so the line sends no guard noise.
    foreach (cfg.run_links[i]) tx(cfg.run_links[i]).hop_draw.guard_pct = 0;
    foreach (cfg.run_links[i]) begin
      interfered[cfg.run_links[i]] = set;
      interfered_now[cfg.run_links[i]] = set;
      tx(cfg.run_links[i]).expect_misses = 1;
      chosen_seed[cfg.run_links[i]] = $urandom();
    end
    chosen_seed[target] = seed_for(set, cfg.hops - 6, 1, FLOOR_MARGIN);
    request_log_on = 1;

    // Alone
    bring_up();
    env.scoreboard.record = 1;
    write_quality(target, cfg_word(1'b1, 0, 0, 3600), RETURN_LEVEL, RETURN_RETURN);
    write_shadow(target, stay_warm(target));
    session = tx(target).session;
    draw_start();
    first_hop = start_draw.hop;
    start_on_set(target, cfg.hops, start_ahead, first_hop, chosen_seed[target]);
    plan_interference(target);
    stop_in_last_hop(target);
    alone = env.scoreboard.log[target];
    env.scoreboard.log[target].delete();
    if (env.reference != null) report_searches(target);
    requests_alone = request_log[target];
    request_log[target].delete();
    read_scores(target, scores_alone);
    read_proposal(target, proposal_alone);
    $display("[test] alone: %0d packets, %0d requests, proposal of %0d (count %0d)", alone.size(),
             requests_alone.size(), proposal_alone.size, proposal_alone.count);
    if (proposal_alone.size != 20) fail("the lone run did not hold the proposal at its floor");

    // Beside 31 loaded neighbours, interfered on the same frequencies
    if (!env.reset_draw.randomize()) $fatal(1, "no reset timing");
    env.apply_reset(env.reset_draw.low_cycles);
    env.wait_ready();
    env.wait_cycles(4);
    foreach (model[l]) model[l] = new();
    make_neighbours(target, noisy, cold);

    // The neighbours carry the interferer at the signal's power on 30 frequencies until those
    // leave their proposals, so the sign bound, a sanity check of clean links, is left out for
    // them. The target keeps it, and every packet of every link is still checked bit-exact.
    foreach (cfg.run_links[i]) if (cfg.run_links[i] != target) tx(cfg.run_links[i]).bound_signs = 0;
    write_all_quality(cfg_word(1'b1, 0, 0, 3600), RETURN_LEVEL, RETURN_RETURN);
    write_shadow(target, stay_warm(target));
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      if (link == target) env.links[target].session = session;
      start_on_set(link, cfg.hops, start_ahead, first_hop, chosen_seed[link]);
      plan_interference(link);
    end
    foreach (cold[i]) begin
      automatic int link = cold[i];
      fork
        cold_every_hop(link);
      join_none
    end
    stop_in_last_hop(target);
    env.drain(6000);

    differ = 0;
    if (env.scoreboard.log[target].size() != alone.size())
      fail($sformatf("the target gave %0d packets alone and %0d under load", alone.size(),
                     env.scoreboard.log[target].size()));
    for (int p = 0; p < alone.size() && p < env.scoreboard.log[target].size(); p++) begin
      blx_llr_packet loaded;
      bit same;
      loaded = env.scoreboard.log[target][p];
      same = loaded.user == alone[p].user && loaded.beats.size() == alone[p].beats.size();
      for (int b = 0; same && b < loaded.beats.size(); b++)
        if (loaded.beats[b] != alone[p].beats[b]) same = 0;
      if (!same) begin
        differ++;
        if (differ <= 5)
          $display("[test] under load %s differs from the same symbol alone (%s)",
                   loaded.describe(), alone[p].describe());
      end
    end
    if (env.reference != null) report_searches(target);
    if (request_log[target] != requests_alone)
      fail($sformatf("the target's %0d retune requests under load differ from its %0d alone",
                     request_log[target].size(), requests_alone.size()));
    read_scores(target, scores_loaded);
    read_proposal(target, proposal_loaded);
    foreach (scores_loaded[f])
      if (scores_loaded[f] != scores_alone[f])
        fail($sformatf("entry of frequency %0d reads %h under load and %h alone", f,
                       scores_loaded[f], scores_alone[f]));
    if (proposal_loaded.proposal != proposal_alone.proposal ||
        proposal_loaded.size != proposal_alone.size || proposal_loaded.count != proposal_alone.count)
      fail($sformatf("proposal %h of %0d (count %0d) under load, %h of %0d (count %0d) alone",
                     proposal_loaded.proposal, proposal_loaded.size, proposal_loaded.count,
                     proposal_alone.proposal, proposal_alone.size, proposal_alone.count));
    $display("[test] target link %0d: %0d of %0d packets differ, proposal %s out, count %0d",
             target, differ, alone.size(), set_text(~proposal_loaded.proposal),
             proposal_loaded.count);
    if (differ > 0) fail($sformatf("%0d packets differ between the lone and the loaded run", differ));
  endtask
endclass
