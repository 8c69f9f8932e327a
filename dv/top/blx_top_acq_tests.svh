// Acquisition over two equal paths with a pilot in the null, every link at once
class blx_acq_test extends blx_quality_test;
  localparam real MISS_PERCENT_MAX = 1.0;
  localparam int SEARCHED_HOPS_MIN = 200;
  localparam real SUBCARRIER_HZ = 48.0e3;

  // Data symbols 0 to 2 are the hop's first symbols, 3 to 13 its later ones
  localparam int FIRST_SYMBOLS = 3;
  localparam real FIRST_EVM_MEAN_MAX_DB = 0.5;
  localparam real FIRST_EVM_HOP_MAX_DB = 2.0;
  localparam real FIRST_EVM_WITHIN_PERCENT = 99.0;
  localparam real FIRST_EVM_REPORT_DB = 1.0;
  localparam int FIRST_BANDS = 5;

  // Error and signal power of the equalized bins, first and later symbols of each hop
  real first_error [MAX_LINKS][int];
  real first_signal[MAX_LINKS][int];
  real later_error [MAX_LINKS][int];
  real later_signal[MAX_LINKS][int];
  int  first_count [MAX_LINKS][int];
  int  later_count [MAX_LINKS][int];
  real symbol_db   [MAX_LINKS][int][int];

  // CFO left by the search of each hop, by hop index
  real search_error[MAX_LINKS][int];

  function new(blx_env env);
    super.new(env);
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_acq_test test;
    blx_acq_cfo_test cfo_test;
    if (env.cfg.test_name == "acq_cfo") begin
      cfo_test = new(env);
      cfo_test.test_acq_cfo();
      errors += cfo_test.errors;
      return;
    end
    test = new(env);
    test.test_acq_multipath();
    errors += test.errors;
  endtask

  task test_acq_multipath();
    null_on_pilot = 1;
    shape_channel = 1;
    bring_up();
    if (env.reference == null) begin
      fail("the test needs the reference model, +BITEXACT=0 is not allowed");
      return;
    end
    env.scoreboard.record_equalized = 1;
    watch_links();
    foreach (cfg.run_links[i]) begin
      env.links[cfg.run_links[i]].expect_misses = 1;
      set_modulation(cfg.run_links[i], 1'(i % 2));
    end
    start_aligned(cfg.hops);
    env.drain(6000);

    count_misses();
    check_searches();
    check_first_symbols();
  endtask

  // The second path of a hop at offset +16 lies past the last lag searched
  function bit inside_span(blx_tx_hop hop);
    return hop.offset + hop.path_delay[0] <= MAX_OFFSET;
  endfunction

  // Misses over the hops whose retune landed before the sync window, each one listed
  task count_misses();
    int  hops;
    int  misses;
    int  inside_hops;
    int  inside_misses;
    real percent;
    hops = 0;
    misses = 0;
    inside_hops = 0;
    inside_misses = 0;
    foreach (cfg.run_links[i]) begin
      blx_link_tx link;
      link = tx(cfg.run_links[i]);
      foreach (link.hops[h]) begin
        blx_tx_hop hop;
        hop = link.hops[h];
        if (!hop.outcome_seen || !hop.whole()) continue;
        hops++;
        if (inside_span(hop)) inside_hops++;
        if (hop.acq_miss) begin
          misses++;
          if (inside_span(hop)) inside_misses++;
          $display(
              "[test] miss: link %0d hop %0d (index %0d), offset %0d, CFO %0.0f Hz, null on pilot %0d",
              link.link, hop.slot.hop, h, hop.offset, link.hop_cfo_hz(hop),
              null_pilot[link.link][hop.index]);
        end
      end
    end
    $display("[test] hops with both paths inside the search span: %0d of %0d acquired",
             inside_hops - inside_misses, inside_hops);
    percent = (hops > 0) ? 100.0 * real'(misses) / real'(hops) : 100.0;
    $display("[test] two equal paths at %0.1f dB: %0d of %0d hops acquired, %0d missed (%0.2f%%)",
             cfg.snr_db, hops - misses, hops, misses, percent);
    if (hops < SEARCHED_HOPS_MIN)
      fail($sformatf("only %0d hops were searched, the run needs %0d", hops, SEARCHED_HOPS_MIN));
    if (percent > MISS_PERCENT_MAX)
      fail($sformatf(
           "%0.2f%% of the hops missed, at most %0.1f%% allowed", percent, MISS_PERCENT_MAX));
  endtask

  // The CFO each hit leaves against the CFO the hop was sent with. A cold hit must land on the
  // right subcarrier, so its error must stay under half a subcarrier.
  task check_searches();
    real worst;
    real worst_cold;
    string worst_text;
    int hits;
    int colds;
    worst = 0.0;
    worst_cold = 0.0;
    worst_text = "none";
    hits = 0;
    colds = 0;
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      for (int s = 0; s < env.reference.searches[link].size(); s++) begin
        blx_ref_search search;
        blx_tx_hop hop;
        real error;
        search = env.reference.searches[link][s];
        hop = tx(link).find_hop(search.grant.hop);
        if (hop == null) begin
          fail($sformatf("link %0d: search of hop %0d, which was never sent", link, search.grant.hop
               ));
          continue;
        end
        if (!search.result.hit) begin
          $display("[test] link %0d hop %0d: %s search missed, metric %0d", link, search.grant.hop,
                   search.grant.cold ? "cold" : "warm", search.result.metric);
          continue;
        end
        hits++;
        error = search.cfo_hz - tx(link).hop_cfo_hz(hop);
        search_error[link][hop.index] = error;
        $display(
            "[test] link %0d hop %0d: %s hit, offset %0d (sent %0d), int_cfo %0d, residual CFO %0.0f Hz",
            link, search.grant.hop, search.grant.cold ? "cold" : "warm", int'($signed
            (search.result.offset)), hop.offset, int'($signed(search.result.int_cfo)), error);
        if (abs_real(error) > abs_real(worst)) begin
          worst = error;
          worst_text = $sformatf("link %0d hop %0d", link, search.grant.hop);
        end
        if (search.grant.cold) begin
          colds++;
          if (abs_real(error) > abs_real(worst_cold)) worst_cold = error;
          if (abs_real(error) >= SUBCARRIER_HZ / 2.0)
            fail($sformatf(
                 "link %0d hop %0d: cold hit with int_cfo %0d is %0.0f Hz off, a wrong subcarrier",
                 link,
                 search.grant.hop,
                 int'($signed(
                     search.result.int_cfo
                 )),
                 error
                 ));
        end
      end
    end
    $display(
        "[test] residual CFO over %0d hits: worst %0.0f Hz (%s), worst of %0d cold hits %0.0f Hz",
        hits, worst, worst_text, colds, worst_cold);
    if (hits == 0) fail("no search hit");
  endtask

  // EVM of each acquired hop's first data symbols against its later ones, from the design's own
  // equalized bins. Three symbols vary by about 0.6 dB rms at 30 dB, so single hops are held
  // only to the wider per-hop limit and the mean carries the tight one.
  task check_first_symbols();
    int hops;
    int hops_within;
    int over_one;
    int inside_hops;
    int inside_over;
    real difference_sum;
    real mean;
    real percent;
    real worst;
    string worst_text;
    int band_hops[FIRST_BANDS];
    int band_over[FIRST_BANDS];
    real band_sum[FIRST_BANDS];
    hops = 0;
    hops_within = 0;
    over_one = 0;
    inside_hops = 0;
    inside_over = 0;
    difference_sum = 0.0;
    worst = -100.0;
    worst_text = "none";
    band_hops = '{default: 0};
    band_over = '{default: 0};
    band_sum = '{default: 0.0};
    foreach (cfg.run_links[i]) begin
      int link;
      blx_link_tx link_tx;
      link = cfg.run_links[i];
      link_tx = tx(link);
      for (int s = 0; s < env.scoreboard.equalized_log[link].size(); s++) begin
        blx_eq_tap_pkg::blx_eq_symbol symbol;
        blx_tx_hop hop;
        real error;
        real signal;
        int index;
        symbol = env.scoreboard.equalized_log[link][s];
        if (!usable(link_tx, symbol, hop)) continue;
        error  = 0.0;
        signal = 0.0;
        for (int j = 0; j < NUM_DATA_BINS; j++) begin
          blx_cplx_t point;
          real re;
          real im;
          point = sent_point(hop, int'(symbol.hdr.symbol), j);
          re = real'(symbol.values[j].re) / 4096.0 - point.re;
          im = real'(symbol.values[j].im) / 4096.0 - point.im;
          error += re * re + im * im;
          signal += point.re * point.re + point.im * point.im;
        end
        index = int'(symbol.hdr.symbol);
        symbol_db[link][hop.index][index] = db(error, signal);
        if (index < FIRST_SYMBOLS) begin
          first_error[link][hop.index] += error;
          first_signal[link][hop.index] += signal;
          first_count[link][hop.index]++;
        end else begin
          later_error[link][hop.index] += error;
          later_signal[link][hop.index] += signal;
          later_count[link][hop.index]++;
        end
      end

      for (int index = 0; index < link_tx.hops.size(); index++) begin
        real first_db;
        real later_db;
        real difference;
        real left;
        int band;
        blx_tx_hop hop;
        if (!first_count[link].exists(index) || !later_count[link].exists(index)) continue;
        hop = link_tx.hops[index];
        hops++;
        if (inside_span(hop)) inside_hops++;
        first_db = db(first_error[link][index], first_signal[link][index]);
        later_db = db(later_error[link][index], later_signal[link][index]);
        difference = first_db - later_db;
        difference_sum += difference;
        left = search_error[link].exists(index) ? search_error[link][index] : 0.0;
        band = cfo_band(left);
        band_hops[band]++;
        band_sum[band] += difference;
        if (difference <= FIRST_EVM_HOP_MAX_DB) hops_within++;
        if (difference > worst) begin
          worst = difference;
          worst_text = $sformatf(
              "link %0d hop %0d, %0.2f dB over %0d symbols against %0.2f dB over %0d",
              link,
              hop.slot.hop,
              first_db,
              first_count[link][index],
              later_db,
              later_count[link][index]
          );
        end
        if (difference > FIRST_EVM_REPORT_DB) begin
          over_one++;
          band_over[band]++;
          if (inside_span(hop)) inside_over++;
        end
        // Hops whose search left little CFO and whose first symbols are still worse
        if (difference > FIRST_EVM_REPORT_DB && band == 0)
          $display(
              "[test] link %0d hop %0d (offset %0d, timing %0d, null on pilot %0d, CFO left %0.0f Hz): data symbols 0 to %0d %0.2f dB worse, symbols 0 to 3 at %0.1f %0.1f %0.1f %0.1f dB, later %0.2f dB",
              link, hop.slot.hop, hop.offset, hop.slot.offset,
              null_pilot[link].exists(index) ? null_pilot[link][index] : 0, left,
              FIRST_SYMBOLS - 1, difference, symbol_level(link, index, 0),
              symbol_level(link, index, 1), symbol_level(link, index, 2),
              symbol_level(link, index, 3), later_db);
      end
    end
    mean = (hops > 0) ? difference_sum / real'(hops) : 0.0;
    percent = (hops > 0) ? 100.0 * real'(hops_within) / real'(hops) : 0.0;
    for (int band = 0; band < FIRST_BANDS; band++)
      $display("[test] CFO left %s: %0d hops, mean difference %0.2f dB, %0d more than %0.1f dB worse",
               band_name(band), band_hops[band],
               (band_hops[band] > 0) ? band_sum[band] / real'(band_hops[band]) : 0.0,
               band_over[band], FIRST_EVM_REPORT_DB);
    $display(
        "[test] first data symbols of %0d acquired hops against their later ones: mean difference %0.2f dB (at most %0.1f), %0d within %0.1f dB (%0.2f%%, at least %0.0f%%), largest %0.2f dB (%s)",
        hops, mean, FIRST_EVM_MEAN_MAX_DB, hops_within, FIRST_EVM_HOP_MAX_DB, percent,
        FIRST_EVM_WITHIN_PERCENT, worst, worst_text);
    $display(
        "[test] %0d hops more than %0.1f dB worse, %0d of the %0d with both paths inside the search span",
        over_one, FIRST_EVM_REPORT_DB, inside_over, inside_hops);
    if (hops == 0) fail("no acquired hop had both first and later symbols equalized");
    if (mean > FIRST_EVM_MEAN_MAX_DB)
      fail($sformatf("first data symbols are %0.2f dB worse on average, over %0.1f dB", mean,
                     FIRST_EVM_MEAN_MAX_DB));
    if (percent < FIRST_EVM_WITHIN_PERCENT)
      fail($sformatf("only %0.2f%% of the hops have their first data symbols within %0.1f dB",
                     percent, FIRST_EVM_HOP_MAX_DB));
  endtask

  function real symbol_level(int link, int index, int symbol);
    if (!symbol_db[link].exists(index) || !symbol_db[link][index].exists(symbol)) return 0.0;
    return symbol_db[link][index][symbol];
  endfunction

  static function int cfo_band(real error);
    real size;
    size = abs_real(error);
    if (size < 300.0) return 0;
    if (size < 700.0) return 1;
    if (size < 1000.0) return 2;
    if (size < 1500.0) return 3;
    return 4;
  endfunction

  static function string band_name(int band);
    string names[FIRST_BANDS];
    names = '{"under 300 Hz", "300 to 700 Hz", "700 to 1,000 Hz", "1,000 to 1,500 Hz",
              "1,500 Hz or more"};
    return names[band];
  endfunction
endclass

// Residual CFO of every search over three channels spread across the links, warm hops and cold
// restarts every fourth hop
class blx_acq_cfo_test extends blx_acq_test;
  localparam int NUM_CHANNELS = 3;
  localparam int NUM_KINDS = NUM_CHANNELS + 1;
  localparam int COLD_KIND = NUM_CHANNELS;
  localparam int COLD_EVERY = 4;
  localparam int RESTART_POSITION = 300;
  localparam int HITS_MIN = 200;
  localparam int EQUAL_DELAY_MAX = 3;
  localparam real RMS_MAX_HZ = 300.0;

  typedef enum int {
    FLAT  = 0,
    ECHO  = 1,
    EQUAL = 2
  } channel_e;

  channel_e channel_of[MAX_LINKS];
  int restarts;

  function new(blx_env env);
    super.new(env);
  endfunction

  static function string kind_name(int kind);
    string names[NUM_KINDS];
    names = '{"flat", "echo", "two equal paths", "cold"};
    return names[kind];
  endfunction

  // Limits of the 8 dB lines come from the release's figures, given by plusarg
  static function real rms_limit(int kind);
    string names[NUM_KINDS];
    int value;
    names = '{"FLAT", "ECHO", "PATHS", "COLD"};
    if ($value$plusargs({"CFO_RMS_MAX_", names[kind], "_HZ=%d"}, value)) return real'(value);
    return RMS_MAX_HZ;
  endfunction

  // Flat, the testbench's drawn echo, or a second path of the same amplitude 1 to 3 samples late
  // at the drawn phase
  virtual function void shape_hop(int link, blx_tx_hop hop);
    for (int antenna = 0; antenna < MAX_ANTENNAS; antenna++)
    case (channel_of[link])
      FLAT: hop.path_gain[antenna] = 0.0;
      EQUAL: begin
        hop.path_gain[antenna]  = 1.0;
        hop.path_delay[antenna] = 1 + (hop.index + link) % EQUAL_DELAY_MAX;
      end
      default: ;
    endcase
  endfunction

  task test_acq_cfo();
    shape_channel = 1;
    bring_up();
    if (env.reference == null) begin
      fail("the test needs the reference model, +BITEXACT=0 is not allowed");
      return;
    end
    watch_links();
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      channel_of[link] = channel_e'(i % NUM_CHANNELS);
      env.links[link].expect_misses = channel_of[link] == EQUAL;
      set_modulation(link, 1'(i % 2));
    end
    start_aligned(cfg.hops);
    restart_every_link();
    env.drain(6000);
    report_cfo();
  endtask

  // The hop after each restart is cold, in round 0 because the hop before it was warm
  task restart_every_link();
    restarts = 0;
    for (int h = 0; h < cfg.hops - 1; h++) begin
      if ((h + 1) % COLD_EVERY != 0) continue;
      foreach (cfg.run_links[i]) begin
        env.wait_position(cfg.run_links[i], h, RESTART_POSITION);
        cold_restart(cfg.run_links[i]);
        restarts++;
      end
    end
    $display("[test] %0d cold restarts, every link before hops %0d, %0d, ...", restarts,
             COLD_EVERY, 2 * COLD_EVERY);
  endtask

  function void report_cfo();
    int  hits   [NUM_KINDS];
    int  misses [NUM_KINDS];
    real sum    [NUM_KINDS];
    real square [NUM_KINDS];
    real worst  [NUM_KINDS];
    string worst_text[NUM_KINDS];
    int  cold_hits  [NUM_CHANNELS];
    real cold_square[NUM_CHANNELS];
    real sent_lo;
    real sent_hi;
    hits = '{default: 0};
    misses = '{default: 0};
    sum = '{default: 0.0};
    square = '{default: 0.0};
    worst = '{default: 0.0};
    worst_text = '{default: "none"};
    cold_hits = '{default: 0};
    cold_square = '{default: 0.0};
    sent_lo = 0.0;
    sent_hi = 0.0;
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      foreach (env.reference.searches[link][s]) begin
        blx_ref_search search;
        blx_tx_hop hop;
        real error;
        real sent;
        int kind;
        search = env.reference.searches[link][s];
        hop = tx(link).find_hop(search.grant.hop);
        if (hop == null) begin
          fail($sformatf("link %0d: search of hop %0d, which was never sent", link,
                         search.grant.hop));
          continue;
        end
        kind = search.grant.cold ? COLD_KIND : int'(channel_of[link]);
        if (!search.result.hit) begin
          misses[kind]++;
          continue;
        end
        sent = tx(link).hop_cfo_hz(hop);
        error = search.cfo_hz - sent;
        if (search.grant.cold && abs_real(error) >= SUBCARRIER_HZ / 2.0) begin
          fail($sformatf("link %0d hop %0d: cold hit with int_cfo %0d is %0.0f Hz off", link,
                         search.grant.hop, int'($signed(search.result.int_cfo)), error));
          continue;
        end
        hits[kind]++;
        sum[kind] += error;
        square[kind] += error * error;
        if (abs_real(error) > abs_real(worst[kind])) begin
          worst[kind] = error;
          worst_text[kind] = $sformatf("link %0d hop %0d, sent %0.0f Hz", link, search.grant.hop,
                                       sent);
        end
        if (search.grant.cold) begin
          cold_hits[channel_of[link]]++;
          cold_square[channel_of[link]] += error * error;
          if (sent < sent_lo) sent_lo = sent;
          if (sent > sent_hi) sent_hi = sent;
        end
      end
    end

    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      real rms;
      real limit;
      rms = (hits[kind] > 0) ? $sqrt(square[kind] / real'(hits[kind])) : 0.0;
      limit = rms_limit(kind);
      $display(
          "[test] residual CFO at %0.0f dB, %s: %0d hits, %0d missed, rms %0.1f Hz (at most %0.0f), mean %0.1f Hz, worst %0.0f Hz (%s)",
          cfg.snr_db, kind_name(kind), hits[kind], misses[kind], rms, limit,
          (hits[kind] > 0) ? sum[kind] / real'(hits[kind]) : 0.0, worst[kind], worst_text[kind]);
      if (hits[kind] < HITS_MIN)
        fail($sformatf("%s: only %0d hits, the figure needs %0d", kind_name(kind), hits[kind],
                       HITS_MIN));
      else if (rms > limit)
        fail($sformatf("%s: residual CFO of %0.1f Hz rms, over %0.0f Hz", kind_name(kind), rms,
                       limit));
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++)
      $display("[test] residual CFO at %0.0f dB, cold hits on %s: %0d, rms %0.1f Hz", cfg.snr_db,
               kind_name(channel), cold_hits[channel],
               (cold_hits[channel] > 0) ? $sqrt(cold_square[channel] / real'(cold_hits[channel])) :
               0.0);
    $display("[test] cold hits with CFOs sent from %0.0f to %0.0f Hz", sent_lo, sent_hi);
  endfunction
endclass
