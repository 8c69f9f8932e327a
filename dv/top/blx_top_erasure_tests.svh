// Interference-aware LLR erasure at the top level: clean links, a narrow tone, a wideband burst,
// the enable at the hop boundary and load independence with erasure on
class blx_erasure_test extends blx_quality_test;
  localparam int FALSE_PER_MILLION = 1000;
  localparam int CLEAN_BINS_MIN = 10_000;
  localparam int CLEAN_SYMBOLS_MIN = 1_000;
  localparam int TONE_PER_MILLE = 990;
  localparam int TONE_SYMBOLS_MIN = 50;
  localparam int WRONG_RATIO = 10;
  localparam int WRONG_OFF_MIN = 10;
  localparam real CSI_TOLERANCE_DB = 1.0;

  // Interference drawn for the tests, narrowed inline by each
  blx_interference draw;

  function new(blx_env env);
    super.new(env);
    draw = new();
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_erasure_test test;
    test = new(env);
    case (env.cfg.test_name)
      "erase_clean": test.test_clean();
      "erase_tone": test.test_tone();
      "erase_burst": test.test_burst();
      "erase_enable": test.test_enable();
      default: test.test_erase_load();
    endcase
    errors += test.errors;
  endtask

  // Helpers

  // Erasure and modulation on the link's present settings. +ERASE_BIN_SHIFT and
  // +ERASE_BURST_SHIFT replace the reset shifts.
  function blx_link_cfg_t erase_settings(int link, bit erase_en, bit mod16);
    blx_link_cfg_t settings;
    settings = tx(link).cfg_shadow;
    settings.erase_en = erase_en;
    settings.mod16 = mod16;
    settings.erase_bin_shift = ERASE_SHIFT_W'(plusarg_int("ERASE_BIN_SHIFT",
                                                          settings.erase_bin_shift));
    settings.erase_burst_shift = ERASE_SHIFT_W'(plusarg_int("ERASE_BURST_SHIFT",
                                                            settings.erase_burst_shift));
    return settings;
  endfunction

  function int plusarg_int(string name, int value);
    int given;
    if ($value$plusargs({name, "=%d"}, given)) return given;
    return value;
  endfunction

  // A tone on every hop of the link, at a data bin or at a pilot
  function int plan_tone(int link, bit on_pilot, int tone_db);
    int bin;
    int index;
    bit coherent;
    coherent = plusarg_int("TONE_COHERENT", 0) != 0;
    index = on_pilot ? $urandom_range(NUM_PILOTS - 1, 0) : $urandom_range(NUM_DATA_BINS - 1, 0);
    bin = on_pilot ? PILOT_BIN[index] : DATA_BIN[index];
    bin = plusarg_int("TONE_BIN", bin);
    for (int h = 0; h < cfg.hops; h++) begin
      blx_interference plan;
      plan = new();
      if (!plan.randomize() with {
            tone_on == 1;
            burst_on == 0;
            tone_bin == bin;
            tone_db == local::tone_db;
            tone_coherent == coherent;
          })
        $fatal(1, "no tone on bin %0d", bin);
      env.links[link].interference_plan[h] = plan;
    end
    $display("[test] link %0d: %s on every hop", link, env.links[link].interference_plan[0].describe());
    return bin;
  endfunction

  static function int data_index(int bin);
    for (int j = 0; j < NUM_DATA_BINS; j++) if (DATA_BIN[j] == bin) return j;
    return -1;
  endfunction

  // Start a link on a boundary counted from reset, so a second run after a reset repeats it
  task start_again(int link, int session, bit [HOP_W-1:0] hop, bit [SEED_W-1:0] seed);
    env.links[link].session = session;
    start_link_with(link, cfg.hops, 1'b1, start_ahead, start_ahead, hop, seed);
  endtask

  // End a run of one link: its records, then a reset for the next run
  task end_run(int link, output blx_erase_record records[$]);
    env.drain(4000);
    env.scoreboard.end_session(link, 1'b1);
    records = env.scoreboard.erase_log[link];
    check_erase_registers(link, records);
    tx(link).stop();
    env.scoreboard.erase_log[link].delete();
    env.scoreboard.equalized_log[link].delete();
    if (!env.reset_draw.randomize()) $fatal(1, "no reset timing");
    env.apply_reset(env.reset_draw.low_cycles);
    env.wait_ready();
    env.wait_cycles(4);
  endtask

  // ERASE_COUNT and the burst cause of a link against the symbols of its present session, with
  // the burst verdict taken from the model
  task check_erase_registers(int link, blx_erase_record records[$]);
    int expected_bins;
    int expected_bursts;
    int erased;
    int bursts;
    bit [AXIL_DATA_W-1:0] status;
    bit [1:0] resp;
    expected_bins = 0;
    expected_bursts = 0;
    foreach (records[r]) begin
      if (records[r].model_burst) expected_bursts++;
      else expected_bins += records[r].count_erased();
    end
    if (expected_bins > 65535) expected_bins = 65535;
    if (expected_bursts > 65535) expected_bursts = 65535;
    regs.read_erase_count(link, erased, bursts, resp);
    check_resp(resp, "ERASE_COUNT read");
    env.axil.read(regs.link_reg(link, regs.IRQ_STATUS), status, resp);
    check_resp(resp, "IRQ_STATUS read");
    $display("[test] link %0d: ERASE_COUNT reads %0d erased bins and %0d bursts, burst cause %0b",
             link, erased, bursts, status[regs.IRQ_BURST]);
    if (erased != expected_bins || bursts != expected_bursts)
      fail($sformatf("link %0d: ERASE_COUNT reads %0d bins and %0d bursts, expected %0d and %0d",
                     link, erased, bursts, expected_bins, expected_bursts));
    if (status[regs.IRQ_BURST] != (expected_bursts > 0))
      fail($sformatf("link %0d: burst cause %0b after %0d bursts", link, status[regs.IRQ_BURST],
                     expected_bursts));
  endtask

  // The float model of the same algorithms on the run's samples. Bursts must agree, since a
  // 20 dB burst is far from the limit, and the erased bins of both are reported.
  task float_compare(int link, bit [HOP_W-1:0] hop, bit [SEED_W-1:0] seed,
                     blx_erase_record records[$]);
    string name;
    real error_power;
    real signal_power;
    int points;
    int status;
    int handle;
    string line;
    int float_bins;
    int float_bursts;
    int float_marks[string];
    bit float_burst[string];
    int both;
    int design_only;
    int float_only;
    int burst_differ;
    name = $sformatf("%s/erase_link%0d", build_folder(), link);
    write_float_run(name, link, COUNT_W'(start_ahead), hop, seed, error_power, signal_power,
                    points);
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
    float_bins = -1;
    float_bursts = -1;
    while ($fgets(line, handle)) begin
      string key;
      int values[4];
      // Each key is read with its own count of fields, because Verilator's $sscanf returns -1
      // where the line ends before the format does
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "erased_bins" && $sscanf(line, "%s %d", key, values[0]) == 2) begin
        float_bins = values[0];
      end
      if (key == "burst_symbols" && $sscanf(line, "%s %d", key, values[0]) == 2) begin
        float_bursts = values[0];
      end
      if (key == "erased" &&
          $sscanf(line, "%s %d %d %d %d", key, values[0], values[1], values[2], values[3]) == 5) begin
        float_marks[$sformatf("%0d/%0d", values[0], values[1])] = values[3];
        float_burst[$sformatf("%0d/%0d", values[0], values[1])] = values[2] != 0;
      end
    end
    $fclose(handle);
    if (float_bins < 0 || float_bursts < 0) begin
      fail($sformatf("the float model result of %s has no erasure counts", name));
      return;
    end

    both = 0;
    design_only = 0;
    float_only = 0;
    burst_differ = 0;
    foreach (records[r]) begin
      string where;
      int marks;
      bit burst;
      where = $sformatf("%0d/%0d", records[r].hop_index, records[r].symbol);
      marks = float_marks.exists(where) ? float_marks[where] : 0;
      burst = float_burst.exists(where) && float_burst[where];
      if (burst != records[r].model_burst) begin
        burst_differ++;
        fail($sformatf("hop %0d symbol %0d: burst %0b in the design, %0b in the float model",
                       records[r].hop_index, records[r].symbol, records[r].model_burst, burst));
      end
      if (burst || records[r].model_burst) continue;
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        if (records[r].erased[j] && marks[j]) both++;
        else if (records[r].erased[j]) design_only++;
        else if (marks[j]) float_only++;
      end
    end
    $display("[test] float model: %0d bins erased by the bin test and %0d bursts, design %0d bins in both, %0d only in the design, %0d only in the float model, %0d burst verdicts differ",
             float_bins, float_bursts, both, design_only, float_only, burst_differ);
  endtask

  function int wrong_total(blx_erase_record records[$]);
    int total;
    total = 0;
    foreach (records[r]) total += records[r].count_wrong();
    return total;
  endfunction

  function blx_erase_record find_record(blx_erase_record records[$], int hop_index, int symbol);
    foreach (records[r])
    if (records[r].hop_index == hop_index && records[r].symbol == symbol) return records[r];
    return null;
  endfunction

  // Timing and CFO of the hop of a clean symbol judged a burst. The CFO left is the one sent less
  // the symbol's NCO frequency, which tracking moves over the first symbols of a hop.
  function void report_burst(int link, blx_erase_record record);
    blx_link_tx sender;
    blx_tx_hop hop;
    longint increment;
    real nco_hz;
    real search_hz;
    int timing;
    sender = tx(link);
    hop = sender.find_hop(HOP_W'(record.hop));
    if (hop == null) return;
    search_hz = 0.0;
    timing = 0;
    if (env.reference != null) foreach (env.reference.searches[link][i]) begin
      if (env.reference.searches[link][i].grant.hop == HOP_W'(record.hop)) begin
        search_hz = env.reference.searches[link][i].cfo_hz;
        timing = int'(env.reference.searches[link][i].result.offset);
      end
    end
    increment = record.nco_inc;
    if (increment >= (longint'(1) << (PHASE_W - 1))) increment -= longint'(1) << PHASE_W;
    nco_hz = real'(increment) * SAMPLE_RATE_HZ / real'(longint'(1) << PHASE_W);
    $display("[test] link %0d hop %0d symbol %0d judged a burst: timing %0d (sent %0d, echo %0.2f at +%0d), CFO sent %0.0f Hz, search %0.0f Hz, left at this symbol %0.0f Hz",
             link, record.hop, record.symbol, timing, hop.offset, hop.path_gain[0],
             hop.path_delay[0], sender.hop_cfo_hz(hop), search_hz, sender.hop_cfo_hz(hop) - nco_hz);
  endfunction

  function string per_mille(longint part, longint whole);
    if (whole == 0) return "none measured";
    return $sformatf("%0d of %0d (%0.3f%%)", part, whole, 100.0 * real'(part) / real'(whole));
  endfunction

  // Clean links, default shifts, erasure on. Bins are counted by modulation, by first or later
  // symbol of the hop and, for 16-QAM, on the corner points.

  task test_clean();
    longint bin_count[2][2];
    longint erased[2][2];
    longint corner_bins;
    longint corner_erased;
    longint symbols[2];
    longint bursts[2];
    longint zero_bins;
    longint start_symbols;
    longint start_bursts;
    int start_hops;
    longint total_bins;
    longint total_erased;
    longint total_symbols;
    longint total_bursts;

    bring_up();
    env.scoreboard.record_erasure = 1;
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      write_shadow(link, erase_settings(link, 1'b1, i % 2));
      start_link(link, cfg.hops);
      if (!start_draw.randomize() with {delay_cycles inside {[100 : 3000]};})
        $fatal(1, "no start delay");
      env.wait_cycles(start_draw.delay_cycles);
    end
    env.drain(4000);
    foreach (cfg.run_links[i])
      check_erase_registers(cfg.run_links[i], env.scoreboard.erase_log[cfg.run_links[i]]);

    bin_count = '{default: 0};
    erased = '{default: 0};
    symbols = '{default: 0};
    bursts = '{default: 0};
    corner_bins = 0;
    corner_erased = 0;
    zero_bins = 0;
    start_symbols = 0;
    start_bursts = 0;
    start_hops = 0;
    foreach (cfg.run_links[i]) begin
      int link;
      bit start_seen;
      link = cfg.run_links[i];
      start_seen = 0;
      for (int r = 0; r < env.scoreboard.erase_log[link].size(); r++) begin
        blx_erase_record record;
        int later;
        record = env.scoreboard.erase_log[link][r];
        later = !record.first;
        symbols[later]++;
        if (record.count_erased() == NUM_DATA_BINS) bursts[later]++;
        // The session's first hop follows the start's cold search and has no carried estimate
        if (record.hop_index == 0) begin
          start_seen = 1;
          start_symbols++;
          if (record.count_erased() == NUM_DATA_BINS) start_bursts++;
        end
        if (record.model_burst) report_burst(link, record);
        for (int j = 0; j < NUM_DATA_BINS; j++) begin
          bin_count[record.mod16][later]++;
          erased[record.mod16][later] += record.erased[j];
          zero_bins += record.zero[j];
          if (record.corner[j]) begin
            corner_bins++;
            corner_erased += record.erased[j];
          end
        end
      end
      start_hops += start_seen;
    end

    $display("[test] erasure shifts t = %0d and b = %0d",
             tx(cfg.run_links[0]).cfg_shadow.erase_bin_shift,
             tx(cfg.run_links[0]).cfg_shadow.erase_burst_shift);
    for (int mod16 = 0; mod16 < 2; mod16++)
      for (int later = 0; later < 2; later++)
        $display("[test] clean at %0.0f dB, %s, %s symbols of the hop: %s bins erased", cfg.snr_db,
                 modulation_name(1'(mod16)), later ? "later" : "first",
                 per_mille(erased[mod16][later], bin_count[mod16][later]));
    $display("[test] clean at %0.0f dB, 16-QAM corner points: %s bins erased", cfg.snr_db,
             per_mille(corner_erased, corner_bins));
    $display("[test] clean at %0.0f dB: first symbols %s judged bursts, later symbols %s",
             cfg.snr_db, per_mille(bursts[0], symbols[0]), per_mille(bursts[1], symbols[1]));
    $display("[test] clean at %0.0f dB: %0d bins with every LLR zero at the output", cfg.snr_db,
             zero_bins);
    $display("[test] clean at %0.0f dB, first hops after a start on %0d links: %s symbols judged bursts",
             cfg.snr_db, start_hops, per_mille(start_bursts, start_symbols));

    // Targets, each on enough bins or symbols to resolve it
    total_symbols = symbols[0] + symbols[1];
    total_bursts  = bursts[0] + bursts[1];
    for (int mod16 = 0; mod16 < 2; mod16++) begin
      total_bins   = bin_count[mod16][0] + bin_count[mod16][1];
      total_erased = erased[mod16][0] + erased[mod16][1];
      if (total_bins < CLEAN_BINS_MIN)
        fail($sformatf("only %0d %s bins measured, the figure needs %0d", total_bins,
                       modulation_name(1'(mod16)), CLEAN_BINS_MIN));
      if (total_erased * 1_000_000 > total_bins * FALSE_PER_MILLION)
        fail($sformatf("%s: %s clean bins erased, over 0.1%%", modulation_name(1'(mod16)),
                       per_mille(total_erased, total_bins)));
    end
    if (corner_erased * 1_000_000 > corner_bins * FALSE_PER_MILLION)
      fail($sformatf("16-QAM corner points: %s erased, over 0.1%%",
                     per_mille(corner_erased, corner_bins)));
    if (total_symbols < CLEAN_SYMBOLS_MIN)
      fail($sformatf("only %0d symbols measured, the figure needs %0d", total_symbols,
                     CLEAN_SYMBOLS_MIN));
    if (start_hops < cfg.run_links.size())
      fail($sformatf("only %0d of %0d links had symbols of their first hop measured", start_hops,
                     cfg.run_links.size()));
    if (total_bursts * 1_000_000 > total_symbols * FALSE_PER_MILLION)
      fail($sformatf("%s clean symbols judged bursts, over 0.1%%",
                     per_mille(total_bursts, total_symbols)));
  endtask

  // A tone on one data bin (or with +TONE_ON_PILOT=1 on a pilot) for every hop. The link runs
  // with erasure off, then after a reset with erasure on and the same samples.

  task test_tone();
    int link;
    int session;
    bit on_pilot;
    bit mod16;
    int tone_db;
    int bin;
    int index;
    bit [HOP_W-1:0] hop;
    bit [SEED_W-1:0] seed;
    blx_erase_record off[$];
    blx_erase_record on[$];
    int wrong_off;
    int wrong_on;
    int wrong_bin_off;
    int wrong_bin_on;
    int later_symbols;
    int later_erased;
    int first_erased;
    int other_erased;
    int burst_symbols;
    int erased_by_bin[NUM_DATA_BINS];
    int unusable;

    link = cfg.run_links[0];

    // +SECOND_GAIN fixes the second path of every hop, 0 for a flat channel
    second_gain = -1.0;
    void'($value$plusargs("SECOND_GAIN=%f", second_gain));
    if (second_gain >= 0.0) begin
      shape_channel = 1;
      watch_links();
    end
    on_pilot = plusarg_int("TONE_ON_PILOT", 0) != 0;
    mod16 = plusarg_int("MOD16", 0) != 0;
    tone_db = plusarg_int("TONE_DB", 20);
    bin = plan_tone(link, on_pilot, tone_db);
    index = data_index(bin);
    draw_start();
    hop  = start_draw.hop;
    seed = start_draw.seed;

    bring_up_keeping();
    env.scoreboard.record_erasure = 1;
    env.scoreboard.record_equalized = 1;
    write_shadow(link, erase_settings(link, 1'b0, mod16));
    session = tx(link).session;
    start_again(link, session, hop, seed);
    end_run(link, off);
    write_shadow(link, erase_settings(link, 1'b1, mod16));
    start_again(link, session, hop, seed);
    env.drain(4000);
    on = env.scoreboard.erase_log[link];
    check_erase_registers(link, on);
    float_compare(link, hop, seed, on);

    wrong_off = wrong_total(off);
    wrong_on = wrong_total(on);
    wrong_bin_off = 0;
    wrong_bin_on = 0;
    later_symbols = 0;
    later_erased = 0;
    first_erased = 0;
    other_erased = 0;
    burst_symbols = 0;
    unusable = 0;
    erased_by_bin = '{default: 0};
    foreach (off[r]) if (index >= 0) wrong_bin_off += off[r].wrong[index];
    foreach (on[r]) begin
      if (index >= 0) wrong_bin_on += on[r].wrong[index];
      if (on[r].count_erased() == NUM_DATA_BINS) begin
        burst_symbols++;
        continue;
      end
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        erased_by_bin[j] += on[r].erased[j];
        if (j != index) other_erased += on[r].erased[j];
      end
      if (index < 0) continue;
      if (!on[r].whole) begin
        unusable++;
        continue;
      end
      if (on[r].first) first_erased += on[r].erased[index];
      else begin
        later_symbols++;
        later_erased += on[r].erased[index];
        if (!on[r].erased[index])
          $display("[test] tone's bin not erased on hop %0d symbol %0d", on[r].hop_index,
                   on[r].symbol);
      end
    end

    $display("[test] tone %0d dB over the noise on %s %0d, %s at %0.0f dB", tone_db,
             on_pilot ? "pilot" : "data bin", bin, modulation_name(mod16), cfg.snr_db);
    $display("[test] wrong-sign LLRs of magnitude %0d or more: %0d with erasure off, %0d on",
             blx_erase_record::WRONG_MIN, wrong_off, wrong_on);
    if (index >= 0) begin
      $display("[test] on the tone's bin: %0d wrong with erasure off, %0d on", wrong_bin_off,
               wrong_bin_on);
      $display("[test] tone's bin erased on %s later symbols of the hops, on %0d first symbols",
               per_mille(later_erased, later_symbols), first_erased);
      $display("[test] %0d symbols of hops not received whole or missed left out", unusable);
    end
    $display("[test] %0d other bins erased, %0d symbols erased whole, of %0d symbols",
             other_erased, burst_symbols, on.size());
    for (int j = 0; j < NUM_DATA_BINS; j++)
      if (erased_by_bin[j] > 0)
        $display("[test] data bin %0d erased on %0d symbols", DATA_BIN[j], erased_by_bin[j]);
    if (off.size() != on.size())
      fail($sformatf("%0d symbols with erasure off, %0d on", off.size(), on.size()));
    if (on_pilot) return;

    // The tone's bin erased after each hop's first symbol, and the wrong LLRs gone with it
    if (later_symbols < TONE_SYMBOLS_MIN)
      fail($sformatf("only %0d later symbols with the tone", later_symbols));
    if (later_erased * 1000 < later_symbols * TONE_PER_MILLE)
      fail($sformatf("tone's bin erased on %s later symbols, under 99%%",
                     per_mille(later_erased, later_symbols)));
    if (wrong_off < WRONG_OFF_MIN)
      fail($sformatf("only %0d wrong-sign LLRs with erasure off, too few to measure the gain",
                     wrong_off));
    if (wrong_on * WRONG_RATIO > wrong_off)
      fail($sformatf("%0d wrong-sign LLRs with erasure on, %0d off, not %0d times fewer",
                     wrong_on, wrong_off, WRONG_RATIO));
  endtask

  // Noise 20 dB over the floor for three symbols, mid-hop on hop 1 and from the first data
  // symbol of hop 2. The link runs without the bursts, then after a reset with them.

  task test_burst();
    int link;
    int session;
    bit mod16;
    int burst_db;
    int span;
    int mid_symbol;
    bit [HOP_W-1:0] hop;
    bit [SEED_W-1:0] seed;
    blx_erase_record clean[$];
    blx_erase_record hit[$];
    int burst_hops[2];
    int burst_first[2];
    int wrong_clean;
    int wrong_hit;
    int after;
    real worst_db;

    link = cfg.run_links[0];
    mod16 = plusarg_int("MOD16", 1) != 0;
    burst_db = plusarg_int("BURST_DB", 20);
    span = plusarg_int("BURST_SYMBOLS", 3);
    mid_symbol = plusarg_int("BURST_MID", 5);
    burst_hops = '{1, 2};
    burst_first = '{mid_symbol, 0};
    if (cfg.hops < 4) $fatal(1, "the burst test needs 4 hops");
    draw_start();
    hop  = start_draw.hop;
    seed = start_draw.seed;

    bring_up_keeping();
    env.scoreboard.record_erasure = 1;
    env.scoreboard.record_equalized = 1;
    write_shadow(link, erase_settings(link, 1'b1, mod16));
    session = tx(link).session;
    start_again(link, session, hop, seed);
    end_run(link, clean);

    for (int b = 0; b < 2; b++) begin
      blx_interference plan;
      plan = new();
      if (!plan.randomize() with {
            tone_on == 0;
            burst_on == 1;
            burst_db == local::burst_db;
            burst_first == local::burst_first[b];
            burst_symbols == local::span;
          })
        $fatal(1, "no burst");
      env.links[link].interference_plan[burst_hops[b]] = plan;
      $display("[test] hop %0d: %s", burst_hops[b], plan.describe());
    end
    write_shadow(link, erase_settings(link, 1'b1, mod16));
    start_again(link, session, hop, seed);
    env.drain(4000);
    hit = env.scoreboard.erase_log[link];
    check_erase_registers(link, hit);
    float_compare(link, hop, seed, hit);
    if (clean.size() != hit.size())
      fail($sformatf("%0d symbols without the bursts, %0d with them", clean.size(), hit.size()));

    // Every burst symbol erased whole
    for (int b = 0; b < 2; b++) begin
      for (int s = burst_first[b]; s < burst_first[b] + span; s++) begin
        blx_erase_record record;
        record = find_record(hit, burst_hops[b], s);
        if (record == null) begin
          fail($sformatf("no packet for hop %0d symbol %0d of the burst", burst_hops[b], s));
          continue;
        end
        $display("[test] hop %0d symbol %0d in the burst: %0d bins erased, %0d bins of zero LLRs, model burst %0b",
                 burst_hops[b], s, record.count_erased(), record.count_zero(), record.model_burst);
        if (record.count_erased() != NUM_DATA_BINS || record.count_zero() != NUM_DATA_BINS)
          fail($sformatf("hop %0d symbol %0d of the burst: %0d bins erased, %0d of zero LLRs",
                         burst_hops[b], s, record.count_erased(), record.count_zero()));
      end
    end

    // The clean symbols after each burst, to the end of the next hop, against the run without
    wrong_clean = 0;
    wrong_hit = 0;
    after = 0;
    worst_db = 0.0;
    foreach (hit[r]) begin
      blx_erase_record with_burst;
      blx_erase_record without;
      bit follows_burst;
      real difference;
      with_burst = hit[r];
      follows_burst = with_burst.hop_index == burst_hops[1] + 1;
      for (int b = 0; b < 2; b++)
        if (with_burst.hop_index == burst_hops[b] && with_burst.symbol >= burst_first[b] + span)
          follows_burst = 1;
      if (!follows_burst) continue;
      without = find_record(clean, with_burst.hop_index, with_burst.symbol);
      if (without == null) begin
        fail($sformatf("hop %0d symbol %0d came out only with the bursts", with_burst.hop_index,
                       with_burst.symbol));
        continue;
      end
      after++;
      $display("[test] hop %0d symbol %0d after the burst: CSI %0.2f dB against %0.2f dB, NCO increment %0d against %0d",
               with_burst.hop_index, with_burst.symbol, with_burst.csi_db, without.csi_db,
               with_burst.nco_inc, without.nco_inc);
      wrong_clean += without.count_wrong();
      wrong_hit += with_burst.count_wrong();
      difference = with_burst.csi_db - without.csi_db;
      if (difference < 0.0) difference = -difference;
      if (difference > worst_db) worst_db = difference;
      if (difference > CSI_TOLERANCE_DB)
        fail($sformatf("hop %0d symbol %0d after the burst: CSI %0.2f dB, %0.2f dB without it",
                       with_burst.hop_index, with_burst.symbol, with_burst.csi_db, without.csi_db));
    end
    $display("[test] %0d clean symbols after the bursts: CSI within %0.2f dB of the run without, %0d wrong-sign LLRs against %0d",
             after, worst_db, wrong_hit, wrong_clean);
    if (after == 0) fail("no clean symbol after a burst was compared");
    if (wrong_hit > wrong_clean)
      fail($sformatf("%0d wrong-sign LLRs after the bursts, %0d without them", wrong_hit,
                     wrong_clean));
  endtask

  // The enable written mid-hop 1 takes effect from hop 2, and cleared mid-hop 2 from hop 3. A
  // tone on one data bin makes the erasure visible.

  task test_enable();
    int link;
    int bin;
    int index;
    int erased_by_hop[int];
    int symbols_by_hop[int];
    bit expect_on[4];
    bit [AXIL_DATA_W-1:0] old_word;
    blx_link_cfg_t settings;

    link = cfg.run_links[0];
    if (cfg.hops < 4) $fatal(1, "the enable test needs 4 hops");
    bin = plan_tone(link, 1'b0, 20);
    index = data_index(bin);
    expect_on = '{0, 0, 1, 0};
    bring_up();
    env.scoreboard.record_erasure = 1;
    write_shadow(link, erase_settings(link, 1'b0, 1'b0));
    start_link(link, cfg.hops);

    for (int h = 1; h <= 2; h++) begin
      if (!landing.randomize() with {position inside {[200 : 450]};}) $fatal(1, "no position");
      env.wait_position(link, h, landing.position);
      old_word = regs.erase_word(tx(link).hops[h].cfg);
      settings = erase_settings(link, h == 1, 1'b0);
      write_shadow(link, settings);
      $display("[test] erasure %s written at position %0d of hop %0d", (h == 1) ? "on" : "off",
               env.position(link, h), h);
      check_active_at(regs.erase_reg(regs.ERASE_ACTIVE, link), "ERASE_ACTIVE", link, h, old_word,
                      regs.erase_word(settings));
      env.wait_position(link, h, tx(link).hops[h].slot.apply_pos());
      env.wait_cycles(APPLY_ALLOWANCE + 1);
      check_active_at(regs.erase_reg(regs.ERASE_ACTIVE, link), "ERASE_ACTIVE", link, h, old_word,
                      regs.erase_word(settings));
    end
    env.drain(4000);
    check_erase_registers(link, env.scoreboard.erase_log[link]);

    for (int r = 0; r < env.scoreboard.erase_log[link].size(); r++) begin
      blx_erase_record record;
      record = env.scoreboard.erase_log[link][r];
      symbols_by_hop[record.hop_index]++;
      erased_by_hop[record.hop_index] += record.count_erased();
      if (record.hop_index >= 0 && record.hop_index < 4 && !expect_on[record.hop_index] &&
          record.count_erased() != 0)
        fail($sformatf("hop %0d symbol %0d: %0d bins erased with erasure off", record.hop_index,
                       record.symbol, record.count_erased()));
    end
    for (int h = 0; h < 4; h++) begin
      if (!symbols_by_hop.exists(h)) begin
        fail($sformatf("no symbol of hop %0d came out", h));
        continue;
      end
      $display("[test] hop %0d, erasure %s: %0d bins erased over %0d symbols", h,
               expect_on[h] ? "on" : "off", erased_by_hop[h], symbols_by_hop[h]);
      if (expect_on[h] && erased_by_hop[h] < symbols_by_hop[h] - 1)
        fail($sformatf("hop %0d: only %0d bins erased with the tone on bin %0d and erasure on", h,
                       erased_by_hop[h], bin));
    end
    if (conclusive < 2) fail("too few CFG_ACTIVE reads fell clear of an apply point");
  endtask

  // Load independence with erasure on: the load test, with erasure on every link, a tone and a
  // burst on the target and tones and bursts drawn for the neighbours

  task test_erase_load();
    test_load();
  endtask

  virtual function void shape_load_link(int link, bit target, inout blx_link_cfg_t settings);
    settings.erase_en = 1'b1;
    for (int h = 0; h < cfg.hops; h++) begin
      blx_interference plan;
      plan = new();
      if (target) begin
        if (h == 0) continue;
        if (!plan.randomize() with {
              tone_on == (local::h != 2);
              tone_db inside {[15 : 25]};
              tone_bin inside {DATA_BIN};
              burst_on == (local::h >= 2);
              burst_db inside {[15 : 25]};
              local::h == 3 -> burst_first == 0;
              burst_symbols inside {[1 : 3]};
            })
          $fatal(1, "no interference for the target");
      end else begin
        // A neighbour's interference is drawn wider than the erasure's targets reach (a tone on a
        // pilot, or one that moves a point onto another and leaves a small decision error), so
        // the clean-link limit on wrong signs does not hold for it. Under Verilator's draws a
        // neighbour reached 18 of 3,424. Its packets are still checked against the model.
        env.links[link].check_signs = 0;
        if (!plan.randomize() with {
              tone_db inside {[10 : 25]};
              tone_bin inside {DATA_BIN, PILOT_BIN};
              burst_db inside {[10 : 25]};
              burst_symbols inside {[1 : 4]};
            })
          $fatal(1, "no interference for link %0d", link);
      end
      env.links[link].interference_plan[h] = plan;
      if (target) $display("[test] target link %0d hop %0d: %s", link, h, plan.describe());
    end
  endfunction
endclass
