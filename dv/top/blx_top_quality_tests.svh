// Receiver quality at the top level: the equalizer's own EVM, a pilot in a channel null, and
// smoothing after a cold search
class blx_quality_test extends blx_load_test;
  localparam real EVM_MARGIN_DB = 0.5;
  localparam int EVM_BINS_MIN = 10_000;

  // Pilot null: second path of nearly the first one's amplitude, one sample later
  localparam real NULL_GAIN = 0.99;
  localparam int NULL_DELAY = 1;
  localparam real NULL_DEPTH_MIN_DB = 30.0;
  localparam real CSI_BOUND_FACTOR = 4.0;
  localparam real CSI_FAR_RATIO_MIN = 4.0;
  localparam int FAR_DISTANCE = 8;
  localparam int NULL_SYMBOLS_MIN = 100;

  // Cold search that leaves about 2 kHz of CFO
  localparam real COLD_ERROR_MIN_HZ = 1700.0;
  localparam real COLD_ERROR_MAX_HZ = 2500.0;
  localparam int COLD_SEEDS_MAX = 20_000;

  // Channel per hop index, forced on the transmitter before the hop's first active sample
  bit shape_channel;
  real second_gain;
  bit null_on_pilot;
  int null_pilot[MAX_LINKS][int];
  int searches_followed[MAX_LINKS];

  function new(blx_env env);
    super.new(env);
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_quality_test test;
    test = new(env);
    case (env.cfg.test_name)
      "evm": test.test_evm();
      "pilot_null": test.test_pilot_null();
      default: test.test_smooth_cold();
    endcase
    errors += test.errors;
  endtask

  // Helpers

  // The model keeps every sample from reset on, for the float model
  task bring_up_keeping();
    env.wait_cycles(2);
    if (env.reference == null) begin
      fail("the test needs the reference model, +BITEXACT=0 is not allowed");
      return;
    end
    env.reference.keep_samples = 1;
    bring_up();
  endtask

  // A start with the same boundary on both antennas, as the float model takes it
  task start_even(int link, output bit [COUNT_W-1:0] boundary, output bit [HOP_W-1:0] hop,
                  output bit [SEED_W-1:0] seed);
    bit [COUNT_W-1:0] latest;
    latest = '0;
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
    if (env.samples.count[tx(link).stream(antenna)] > latest)
      latest = env.samples.count[tx(link).stream(antenna)];
    boundary = latest + COUNT_W'(regs.start_margin());
    hop = HOP_W'($urandom());
    seed = $urandom();
    start_link_with(link, cfg.hops, 1'b1, boundary, boundary, hop, seed);
  endtask

  // Channel of a new hop: a fixed second-path gain, or a null on one pilot
  virtual function void shape_hop(int link, blx_tx_hop hop);
    if (null_on_pilot) begin
      int pilot;
      pilot = PILOT_BIN[(hop.index + link) % NUM_PILOTS];
      null_pilot[link][hop.index] = pilot;
      for (int antenna = 0; antenna < MAX_ANTENNAS; antenna++) begin
        hop.path_gain[antenna]  = NULL_GAIN;
        hop.path_delay[antenna] = NULL_DELAY;
        hop.path_phase[antenna] = PI + 2.0 * PI * pilot * NULL_DELAY / FFT_LEN;
      end
    end else begin
      for (int antenna = 0; antenna < MAX_ANTENNAS; antenna++) hop.path_gain[antenna] = second_gain;
    end
  endfunction

  // Squared magnitude of a hop's channel at bin k on one antenna
  function real channel_power(blx_tx_hop hop, int antenna, int k);
    real angle;
    real re;
    real im;
    angle = hop.path_phase[antenna] - 2.0 * PI * k * hop.path_delay[antenna] / FFT_LEN;
    re = 1.0 + hop.path_gain[antenna] * $cos(angle);
    im = hop.path_gain[antenna] * $sin(angle);
    return re * re + im * im;
  endfunction

  // The transmitter's slots follow the searches the model made. With two paths of nearly equal
  // amplitude the search may lock to the second one, and the drift filter must see that offset.
  task watch_link(int link);
    int shaped;
    shaped = 0;
    forever begin
      env.wait_cycles(1);
      if (!tx(link).running) continue;
      if (tx(link).hops.size() < shaped) shaped = 0;
      while (shape_channel && shaped < tx(link).hops.size()) begin
        shape_hop(link, tx(link).hops[shaped]);
        shaped++;
      end
      if (env.reference == null) continue;
      while (searches_followed[link] < env.reference.searches[link].size()) begin
        blx_ref_search search;
        blx_tx_hop hop;
        search = env.reference.searches[link][searches_followed[link]];
        searches_followed[link]++;
        hop = tx(link).find_hop(search.grant.hop);
        if (hop != null && !hop.slot.outcome_known)
          tx(link).timebase.set_outcome(hop.slot, search.result.hit,
                                        int'($signed(search.result.offset)));
      end
    end
  endtask

  task watch_links();
    foreach (cfg.run_links[i]) begin
      automatic int link = cfg.run_links[i];
      fork
        watch_link(link);
      join_none
    end
  endtask

  function blx_cplx_t sent_point(blx_tx_hop hop, int symbol, int j);
    bit symbol_bits[];
    symbol_bits = new[bits_per_symbol(hop.cfg.mod16)];
    foreach (symbol_bits[n]) symbol_bits[n] = hop.bit_of(symbol, n);
    return map_bin(hop.cfg.mod16, symbol_bits, j);
  endfunction

  // Symbols whose hop was received whole and acquired
  function bit usable(blx_link_tx link, blx_eq_tap_pkg::blx_eq_symbol symbol, output blx_tx_hop hop);
    hop = link.find_hop(symbol.hdr.hop);
    return hop != null && hop.whole() && !symbol.hdr.acq_miss && hop.slot.outcome_known &&
        hop.slot.hit;
  endfunction

  // EVM of the design's own equalized bins, and the float model on the same samples

  task test_evm();
    real error_power;
    real signal_power;
    real float_error;
    real float_signal;
    int points;
    int float_points;
    bit [COUNT_W-1:0] boundary[MAX_LINKS];
    bit [HOP_W-1:0] first_hop[MAX_LINKS];
    bit [SEED_W-1:0] seed[MAX_LINKS];
    real design_db;
    real float_db;

    second_gain = 0.5;
    void'($value$plusargs("SECOND_GAIN=%f", second_gain));
    shape_channel = 1;
    bring_up_keeping();
    env.scoreboard.record_equalized = 1;
    watch_links();
    foreach (cfg.run_links[i]) begin
      blx_link_cfg_t settings;
      int link;
      link = cfg.run_links[i];
      settings = tx(link).cfg_shadow;
      settings.mod16 = i % 2;
      write_shadow(link, settings);
      start_even(link, boundary[link], first_hop[link], seed[link]);
    end
    env.drain(4000);

    error_power = 0.0;
    signal_power = 0.0;
    float_error = 0.0;
    float_signal = 0.0;
    points = 0;
    float_points = 0;
    foreach (cfg.run_links[i]) begin
      int link;
      real link_error;
      real link_signal;
      int link_points;
      real link_float_error;
      real link_float_signal;
      int link_float_points;
      string name;
      link = cfg.run_links[i];
      name = $sformatf("%s/evm_link%0d", build_folder(), link);
      write_float_run(name, link, boundary[link], first_hop[link], seed[link], link_error,
                      link_signal, link_points);
      run_float_model(name, link_float_error, link_float_signal, link_float_points);
      $display("[test] link %0d: %0d bins, EVM %0.2f dB, float model %0.2f dB over %0d bins", link,
               link_points, db(link_error, link_signal), db(link_float_error, link_float_signal),
               link_float_points);
      if (link_float_points != link_points)
        fail($sformatf(
             "link %0d: the float model equalized %0d of the design's %0d bins",
             link,
             link_float_points,
             link_points
             ));
      error_power += link_error;
      signal_power += link_signal;
      points += link_points;
      float_error += link_float_error;
      float_signal += link_float_signal;
      float_points += link_float_points;
    end

    design_db = db(error_power, signal_power);
    float_db  = db(float_error, float_signal);
    $display(
        "[test] EVM of the equalized bins at %0.0f dB, second path %0.2f: design %0.2f dB, float model %0.2f dB, %0d bins",
        cfg.snr_db, second_gain, design_db, float_db, points);
    if (points < EVM_BINS_MIN)
      fail($sformatf("only %0d equalized bins measured, the figure needs %0d", points, EVM_BINS_MIN));
    if (design_db - float_db > EVM_MARGIN_DB)
      fail($sformatf(
           "design EVM %0.2f dB is more than %0.1f dB worse than the float model's %0.2f dB",
           design_db,
           EVM_MARGIN_DB,
           float_db
           ));
  endtask

  function real db(real error, real signal);
    if (error <= 0.0 || signal <= 0.0) return 100.0;
    return 10.0 * $log10(error / signal);
  endfunction

  // Runs of different seeds may share the build folder, so each run writes into its own
  function string build_folder();
    string folder;
    folder = $sformatf("build/quality/%s_%0d_%08x", cfg.test_name, cfg.num_antennas, $urandom());
    if ($system({"mkdir -p ", folder}) != 0) fail($sformatf("cannot make %s", folder));
    return folder;
  endfunction

  // Run, sample and point files of one link, and the design's own error over the same points
  function void write_float_run(string name, int link, bit [COUNT_W-1:0] boundary,
                                bit [HOP_W-1:0] first_hop, bit [SEED_W-1:0] seed,
                                output real error_power, output real signal_power,
                                output int points);
    int handle;
    int length;
    blx_link_tx link_tx;
    blx_link_cfg_t settings;
    link_tx = tx(link);
    settings = link_tx.hops[0].cfg;

    handle = $fopen({name, "_run.txt"}, "w");
    $fdisplay(handle, "link %0d", link);
    $fdisplay(handle, "antennas %0d", cfg.num_antennas);
    $fdisplay(handle, "start %0d %0d %0d", boundary, first_hop, seed);
    $fdisplay(handle, "config 0 %0d %0d %0d %0d %0d %0d %0d %0d %0d", settings.mod16,
              settings.smooth_en, settings.smooth_shift, settings.acq_threshold,
              settings.miss_limit, settings.gain_a, settings.erase_en, settings.erase_bin_shift,
              settings.erase_burst_shift);
    $fdisplay(handle, "samples %s_samples.txt", name);
    $fdisplay(handle, "points %s_points.txt", name);
    $fclose(handle);

    length = env.reference.kept[link_tx.stream(0)].size();
    for (int antenna = 1; antenna < cfg.num_antennas; antenna++)
    if (env.reference.kept[link_tx.stream(antenna)].size() < length)
      length = env.reference.kept[link_tx.stream(antenna)].size();
    handle = $fopen({name, "_samples.txt"}, "w");
    for (int n = 0; n < length; n++) begin
      string line;
      line = "";
      for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
        blx_ref_cint_t value;
        value = ref_unpack_iq(env.reference.kept[link_tx.stream(antenna)][n]);
        line  = {line, $sformatf("%0d %0d ", value.re, value.im)};
      end
      $fdisplay(handle, "%s", line);
    end
    $fclose(handle);

    error_power = 0.0;
    signal_power = 0.0;
    points = 0;
    handle = $fopen({name, "_points.txt"}, "w");
    for (int s = 0; s < env.scoreboard.equalized_log[link].size(); s++) begin
      blx_eq_tap_pkg::blx_eq_symbol symbol;
      blx_tx_hop hop;
      symbol = env.scoreboard.equalized_log[link][s];
      if (!usable(link_tx, symbol, hop)) continue;
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        blx_cplx_t point;
        real re;
        real im;
        point = sent_point(hop, int'(symbol.hdr.symbol), j);
        re = real'(symbol.values[j].re) / 4096.0 - point.re;
        im = real'(symbol.values[j].im) / 4096.0 - point.im;
        error_power += re * re + im * im;
        signal_power += point.re * point.re + point.im * point.im;
        points++;
        $fdisplay(handle, "%0d %0d %0d %.9f %.9f", hop.index, symbol.hdr.symbol, j, point.re,
                  point.im);
      end
    end
    $fclose(handle);
  endfunction

  // The float model's error over the points it equalized, or a failure
  task run_float_model(string name, output real error_power, output real signal_power,
                       output int points);
    int status;
    int handle;
    string key;
    real value;
    error_power = 0.0;
    signal_power = 0.0;
    points = 0;
    status = $system({"python3 dv/model/float/blx_float_rx.py ", name, "_run.txt ", name,
                      "_float.txt"});
    if (status != 0) begin
      fail($sformatf("float model exited with %0d on %s", status, name));
      return;
    end
    handle = $fopen({name, "_float.txt"}, "r");
    if (handle == 0) begin
      fail($sformatf("no float model result for %s", name));
      return;
    end
    while ($fscanf(handle, "%s %f", key, value) == 2) begin
      if (key == "error_power") error_power = value;
      if (key == "signal_power") signal_power = value;
      if (key == "points") points = int'(value);
    end
    $fclose(handle);
    if (signal_power <= 0.0) fail($sformatf("float model result of %s has no signal power", name));
  endtask

  // A pilot in a deep channel null

  task test_pilot_null();
    real snr_bin;
    real near_sum;
    real far_sum;
    int near_count;
    int far_count;
    int over_bound;
    real worst_ratio;
    real predicted_sum;
    int symbols;
    int hops;
    int misses;
    null_on_pilot = 1;
    shape_channel = 1;
    bring_up();
    env.scoreboard.record_equalized = 1;
    watch_links();
    foreach (cfg.run_links[i]) begin
      blx_link_cfg_t settings;
      bit [COUNT_W-1:0] boundary;
      bit [HOP_W-1:0] hop;
      bit [SEED_W-1:0] seed;
      settings = tx(cfg.run_links[i]).cfg_shadow;
      settings.mod16 = 1'b1;
      write_shadow(cfg.run_links[i], settings);
      start_even(cfg.run_links[i], boundary, hop, seed);
    end
    env.drain(4000);

    // |H|^2 / s2 per unit channel power on one antenna: the bin carries 32 rms / sqrt(24) in FFT
    // units and the noise 32 rms^2 / snr per bin
    snr_bin = (real'(FFT_LEN) / real'(NUM_USED)) * (10.0 ** (cfg.snr_db / 10.0));
    near_sum = 0.0;
    far_sum = 0.0;
    near_count = 0;
    far_count = 0;
    over_bound = 0;
    worst_ratio = 0.0;
    predicted_sum = 0.0;
    symbols = 0;
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      for (int s = 0; s < env.scoreboard.equalized_log[link].size(); s++) begin
        blx_eq_tap_pkg::blx_eq_symbol symbol;
        blx_tx_hop hop;
        int pilot;
        real depth_db;
        symbol = env.scoreboard.equalized_log[link][s];
        if (!usable(tx(link), symbol, hop)) continue;
        pilot = null_pilot[link][hop.index];
        for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
          depth_db = -10.0 * $log10(channel_power(hop, antenna, pilot) /
                                    (1.0 + hop.path_gain[antenna] ** 2));
          if (depth_db < NULL_DEPTH_MIN_DB)
            fail($sformatf("hop %0d: the null at bin %0d is only %0.1f dB deep", hop.slot.hop,
                           pilot, depth_db));
        end
        symbols++;
        for (int j = 0; j < NUM_DATA_BINS; j++) begin
          int distance;
          real predicted;
          real bound;
          real csi;
          distance = DATA_BIN[j] - pilot;
          if (distance < 0) distance = -distance;
          csi = real'(symbol.values[j].csi);
          predicted = 0.0;
          for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
          predicted += 64.0 * (snr_bin * channel_power(hop, antenna, DATA_BIN[j]) +
                               interpolation_gain(j));
          if (distance == 1) begin
            bound = CSI_BOUND_FACTOR * predicted;
            near_sum += csi;
            predicted_sum += predicted;
            near_count++;
            if (csi / predicted > worst_ratio) worst_ratio = csi / predicted;
            if (csi > bound) begin
              over_bound++;
              if (over_bound <= 5)
                fail($sformatf(
                     "%s bin %0d next to the null at pilot %0d: CSI %0.0f over its bound %0.0f",
                     symbol.describe(),
                     DATA_BIN[j],
                     pilot,
                     csi,
                     bound
                     ));
            end
          end else if (distance >= FAR_DISTANCE) begin
            far_sum += csi;
            far_count++;
          end
        end
      end
    end

    hops = 0;
    misses = 0;
    foreach (cfg.run_links[i]) report_searches(cfg.run_links[i]);
    foreach (cfg.run_links[i]) begin
      blx_link_tx link;
      link = tx(cfg.run_links[i]);
      foreach (link.hops[h]) begin
        blx_tx_hop hop;
        hop = link.hops[h];
        if (!hop.outcome_seen || !hop.whole()) continue;
        hops++;
        if (hop.acq_miss) begin
          misses++;
          $display("[test] miss: link %0d hop %0d (index %0d), offset %0d, null on pilot %0d",
                   link.link, hop.slot.hop, h, hop.offset, null_pilot[link.link][hop.index]);
        end
      end
    end
    $display("[test] %0d symbols with a pilot in a %0.1f dB null, per-bin SNR %0.0f, %0d of %0d hops missed their search",
             symbols, -10.0 * $log10((1.0 - NULL_GAIN) ** 2 / (1.0 + NULL_GAIN * NULL_GAIN)),
             snr_bin, misses, hops);
    if (near_count > 0 && far_count > 0) begin
      $display(
          "[test] CSI next to the null: mean %0.0f over %0d bins (predicted %0.0f), at most %0.2f of the prediction; bins %0d or more away: mean %0.0f, %0.1f dB above",
          near_sum / near_count, near_count, predicted_sum / near_count, worst_ratio, FAR_DISTANCE,
          far_sum / far_count,
          10.0 * $log10((far_sum / far_count) / (near_sum / near_count)));
      if (far_sum / far_count < CSI_FAR_RATIO_MIN * near_sum / near_count)
        fail($sformatf(
             "CSI next to the null (mean %0.0f) is not %0.0f times under the far bins' (%0.0f)",
             near_sum / near_count,
             CSI_FAR_RATIO_MIN,
             far_sum / far_count
             ));
    end
    if (symbols < NULL_SYMBOLS_MIN)
      fail($sformatf("only %0d symbols with a pilot in a null were acquired whole, the figure needs %0d",
                     symbols, NULL_SYMBOLS_MIN));
    if (over_bound > 5) fail($sformatf("%0d bins next to the null over their bound", over_bound));
    if (misses > 0) fail($sformatf("%0d of %0d hops missed their search", misses, hops));
  endtask

  // Noise the interpolation carries from four pilots into data bin j, over s2
  function real interpolation_gain(int j);
    real total;
    if (!blx_ref_eq::built) blx_ref_eq::build();
    total = 0.0;
    for (int p = 0; p < NUM_PILOTS; p++)
    total += (real'(blx_ref_eq::interp[j][p].re) ** 2 + real'(blx_ref_eq::interp[j][p].im) ** 2) /
        (2.0 ** 28);
    return total;
  endfunction

  // Smoothing after a cold search that left about 2 kHz of CFO

  task test_smooth_cold();
    int link;
    int session;
    bit [HOP_W-1:0] hop;
    bit [SEED_W-1:0] seed;
    real error_hz;
    int shifts[3];
    int wrong[3][NUM_DATA_SYMBOLS];
    bit [COUNT_W-1:0] boundary;

    link = cfg.run_links[0];
    cfg.hops = 2;
    shifts = '{0, 4, 7};
    boundary = COUNT_W'(start_ahead);
    session = tx(link).session;
    hop = HOP_W'($urandom());
    if (!pick_cold_stimulus(link, session, boundary, hop, seed, error_hz)) begin
      fail("no stimulus found whose cold search leaves 1.7 to 2.5 kHz");
      return;
    end

    for (int run = 0; run < 3; run++) begin
      blx_link_cfg_t settings;
      if (run == 0) bring_up();
      else begin
        env.apply_reset($urandom_range(20, 2));
        env.wait_ready();
        env.wait_cycles(4);
      end
      env.scoreboard.record = 1;
      env.scoreboard.log[link].delete();
      settings = tx(link).cfg_shadow;
      settings.mod16 = 1'b1;
      settings.smooth_en = shifts[run] > 0;
      settings.smooth_shift = 3'(shifts[run]);
      write_shadow(link, settings);
      env.links[link].session = session;
      start_link_with(link, cfg.hops, 1'b1, boundary, boundary, hop, seed);
      env.drain(4000);
      env.scoreboard.end_session(link, 1'b1);
      tx(link).stop();
      check_cold_search(link, error_hz);
      count_cold_wrong(link, wrong[run]);
    end

    for (int symbol = 0; symbol < NUM_DATA_SYMBOLS; symbol++) begin
      $display("[test] cold hop, data symbol %0d: %0d wrong signs without smoothing, %0d at shift 4, %0d at shift 7",
               symbol, wrong[0][symbol], wrong[1][symbol], wrong[2][symbol]);
      for (int run = 1; run < 3; run++)
      if (wrong[run][symbol] > wrong[0][symbol])
        fail($sformatf(
             "cold hop, data symbol %0d: %0d wrong signs at smooth_shift %0d, %0d without smoothing",
             symbol,
             wrong[run][symbol],
             shifts[run],
             wrong[0][symbol]
             ));
    end
  endtask

  // Draw seeds until the model's cold search on the first hop leaves an error in range. The
  // samples come from a spare transmitter with the link's number and next session, so the real
  // start with that seed sends the same ones.
  function bit pick_cold_stimulus(int link, int session, bit [COUNT_W-1:0] boundary,
                                  bit [HOP_W-1:0] hop, output bit [SEED_W-1:0] seed,
                                  output real error_hz);
    blx_link_tx spare;
    blx_channel channels[MAX_ANTENNAS];
    spare = new(link, cfg.num_antennas, cfg);
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
      channels[antenna] = new(spare.stream(antenna), antenna, spare, cfg);
      channels[antenna].draw();
    end
    for (int attempt = 0; attempt < COLD_SEEDS_MAX; attempt++) begin
      blx_search_t grant;
      blx_search_result_t result;
      blx_ref_cint_t window[MAX_ANTENNAS][SYNC_WIN_LEN];
      longint cfo_norm;
      int freq;
      seed = $urandom();
      spare.session = session;
      spare.start(boundary, boundary, hop, seed, cfg.hops);
      freq = spare.hops[0].slot.freq;
      spare.tuned_freq = freq;
      for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
      for (int i = 0; i < SYNC_WIN_LEN; i++) begin
        bit [31:0] word;
        word = channels[antenna].word(boundary + COUNT_W'(SYNC_WIN_FIRST_POS + i));
        window[antenna][i] = ref_unpack_iq({word[27:16], word[11:0]});
      end
      grant = '0;
      grant.link = LINK_W'(link);
      grant.hop = hop;
      grant.freq = FREQ_W'(freq);
      grant.cold = 1'b1;
      grant.gain_a = GAIN_W'(12'h100);
      grant.gain_b = GAIN_W'(12'h100);
      grant.threshold = 8'(cfg.acq_threshold);
      grant.intact = 1'b1;
      result = blx_ref_acq::search(grant, window, cfg.num_antennas);
      if (!result.hit || !spare.holds_paths(spare.hops[0], int'($signed(result.offset)))) continue;
      cfo_norm = blx_ref_freq::fold(result, 0);
      error_hz = blx_ref_freq::cfo_hz(cfo_norm, freq) - spare.hop_cfo_hz(spare.hops[0]);
      if (abs_real(error_hz) >= COLD_ERROR_MIN_HZ && abs_real(error_hz) <= COLD_ERROR_MAX_HZ) begin
        $display("[test] seed %h after %0d draws: cold search leaves %0.0f Hz, offset %0d, path %0.2f at %0d",
                 seed, attempt + 1, error_hz, spare.hops[0].offset, spare.hops[0].path_gain[0],
                 spare.hops[0].path_delay[0]);
        return 1;
      end
    end
    return 0;
  endfunction

  // The real cold search must leave an error in the picked range. It is not held to the picked
  // value itself, because the real start and the spare transmitter can differ in draws that move
  // the estimate by about 150 Hz, and the test needs only a cold hop that starts 1.7 to 2.5 kHz off.
  function void check_cold_search(int link, real error_hz);
    blx_ref_search search;
    real seen_hz;
    if (env.reference == null || env.reference.searches[link].size() == 0) begin
      fail("the model made no search for the cold hop");
      return;
    end
    search = env.reference.searches[link][0];
    seen_hz = search.cfo_hz - tx(link).hop_cfo_hz(tx(link).hops[0]);
    $display("[test] cold search leaves %0.0f Hz, the picked stimulus %0.0f Hz", seen_hz, error_hz);
    if (!search.grant.cold || !search.result.hit || abs_real(seen_hz) < COLD_ERROR_MIN_HZ ||
        abs_real(seen_hz) > COLD_ERROR_MAX_HZ)
      fail($sformatf(
           "first hop: cold %0b hit %0b, CFO error %0.0f Hz, outside the picked range (stimulus %0.0f Hz)",
           search.grant.cold,
           search.result.hit,
           seen_hz,
           error_hz
           ));
  endfunction

  function void count_cold_wrong(int link, output int wrong[NUM_DATA_SYMBOLS]);
    blx_tx_hop hop;
    int seen;
    hop = tx(link).hops[0];
    seen = 0;
    foreach (wrong[symbol]) wrong[symbol] = 0;
    for (int p = 0; p < env.scoreboard.log[link].size(); p++) begin
      blx_llr_packet packet;
      packet = env.scoreboard.log[link][p];
      if (packet.user.hop != hop.slot.hop || packet.user.dropped || packet.user.acq_miss) continue;
      seen++;
      for (int n = 0; n < bits_per_symbol(hop.cfg.mod16); n++)
      if ((packet.llr(n) > 0) == hop.bit_of(packet.user.symbol, n) || packet.llr(n) == 0)
        wrong[packet.user.symbol]++;
    end
    if (seen != NUM_DATA_SYMBOLS)
      fail($sformatf("cold hop %0d gave %0d processed symbols", hop.slot.hop, seen));
  endfunction
endclass
