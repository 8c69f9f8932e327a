// Acquisition over two equal paths with a pilot in the null, every link at once
class blx_acq_test extends blx_quality_test;
  localparam real MISS_PERCENT_MAX = 1.0;
  localparam int SEARCHED_HOPS_MIN = 200;
  localparam real SUBCARRIER_HZ = 48.0e3;

  // Data symbols 0 to 2 are the hop's first symbols, 3 to 13 its later ones
  localparam int FIRST_SYMBOLS = 3;
  localparam real FIRST_EVM_MARGIN_DB = 1.0;

  // Error and signal power of the equalized bins, first and later symbols of each hop
  real first_error [MAX_LINKS][int];
  real first_signal[MAX_LINKS][int];
  real later_error [MAX_LINKS][int];
  real later_signal[MAX_LINKS][int];
  int  first_count [MAX_LINKS][int];
  int  later_count [MAX_LINKS][int];

  // CFO left by the search of each hop, by hop index
  real search_error[MAX_LINKS][int];

  function new(blx_env env);
    super.new(env);
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_acq_test test;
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
  // equalized bins
  task check_first_symbols();
    int hops;
    int over;
    int inside_hops;
    int inside_over;
    real worst;
    string worst_text;
    hops = 0;
    over = 0;
    inside_hops = 0;
    inside_over = 0;
    worst = -100.0;
    worst_text = "none";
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
        if (int'(symbol.hdr.symbol) < FIRST_SYMBOLS) begin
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
        blx_tx_hop hop;
        if (!first_count[link].exists(index) || !later_count[link].exists(index)) continue;
        hop = link_tx.hops[index];
        hops++;
        if (inside_span(hop)) inside_hops++;
        first_db = db(first_error[link][index], first_signal[link][index]);
        later_db = db(later_error[link][index], later_signal[link][index]);
        if (first_db - later_db > worst) begin
          worst = first_db - later_db;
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
        if (first_db - later_db > FIRST_EVM_MARGIN_DB) begin
          over++;
          if (inside_span(hop)) inside_over++;
          fail($sformatf(
               "link %0d hop %0d (offset %0d, search offset %0d, CFO left %0.0f Hz): EVM of data symbols 0 to %0d %0.2f dB, of the later ones %0.2f dB",
               link,
               hop.slot.hop,
               hop.offset,
               hop.slot.offset,
               search_error[link].exists(
                   index
               ) ? search_error[link][index] : 0.0,
               FIRST_SYMBOLS - 1,
               first_db,
               later_db
               ));
        end
      end
    end
    $display(
        "[test] first data symbols of %0d acquired hops against their later ones: %0d more than %0.1f dB worse, largest difference %0.2f dB (%s)",
        hops, over, FIRST_EVM_MARGIN_DB, worst, worst_text);
    $display(
        "[test] of them with both paths inside the search span: %0d of %0d more than %0.1f dB worse",
        inside_over, inside_hops, FIRST_EVM_MARGIN_DB);
    if (hops == 0) fail("no acquired hop had both first and later symbols equalized");
  endtask
endclass
