// Decision-directed channel tracking at the top level: EVM with tracking off and on over the
// same samples, the float model, and what the state does across chain breaks

// The model's tracking flags of one link after one of its jobs
class blx_track_step;
  int hop;
  int symbol;
  bit first;
  int move;
  bit enable;
  bit follows;
  bit state_valid;
  bit blended;
  bit seeded;
  bit step_valid;
  bit burst;
  bit antennas_agree;

  function string describe();
    return $sformatf(
        "hop %0d symbol %0d (first %0b, move %0d, follows %0b, valid %0b, blended %0b, step %0b, burst %0b)",
        hop,
        symbol,
        first,
        move,
        follows,
        state_valid,
        blended,
        step_valid,
        burst
    );
  endfunction
endclass

// EVM sums of one class of links in one run
class blx_evm_sum;
  real error;
  real signal;
  real later_error;
  real later_signal;
  int  points;
  real float_error;
  real float_signal;
  real float_off_error;
  int  float_points;

  function real db();
    return blx_tracking_test::ratio_db(error, signal);
  endfunction

  function real later_db();
    return blx_tracking_test::ratio_db(later_error, later_signal);
  endfunction

  function real float_db();
    return blx_tracking_test::ratio_db(float_error, float_signal);
  endfunction

  function real float_off_db();
    return blx_tracking_test::ratio_db(float_off_error, float_signal);
  endfunction
endclass

class blx_tracking_test extends blx_erasure_test;
  localparam real GAIN_MIN_DB = 1.0;
  localparam real LOSS_MAX_DB = 0.2;
  localparam real FLOAT_MARGIN_DB = 0.5;
  localparam int EVM_POINTS_MIN = 10_000;
  localparam int SMOOTH_SHIFT = 2;

  // Chain breaks
  localparam int BREAK_SYMBOL = 6;
  localparam int MOVE_POS = 250;
  localparam int OVERFEED_FIRST = 150;
  localparam int OVERFEED_LAST = 600;
  localparam bit [GAIN_W-1:0] FAINT_GAIN = GAIN_W'(2);
  localparam int FAINT_RUN_MIN = 8;
  localparam int BREAKS_MIN = 4;

  // Model trace per link, from the start of the present run
  blx_track_step trace[MAX_LINKS][$];
  longint trace_key[MAX_LINKS];
  blx_ref_rx traced_reference;

  int blended_total;
  int jobs_total;
  int rule_failures;

  int sessions[MAX_LINKS];
  bit [HOP_W-1:0] first_hops[MAX_LINKS];
  bit [SEED_W-1:0] seeds[MAX_LINKS];

  function new(blx_env env);
    super.new(env);
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_tracking_test test;
    test = new(env);
    case (env.cfg.test_name)
      "track_evm": test.test_track_evm();
      default: test.test_track_breaks();
    endcase
    errors += test.errors;
  endtask

  static function real ratio_db(real error, real signal);
    if (error <= 0.0 || signal <= 0.0) return 100.0;
    return 10.0 * $log10(error / signal);
  endfunction

  function string plusarg_text(string name, string value);
    string given;
    if ($value$plusargs({name, "=%s"}, given)) return given;
    return value;
  endfunction

  // Model trace

  // One look per cycle is enough, because a link's jobs are at least 40 samples apart. A job of
  // symbol 0 is always first of its hop, so the key never matches the model's empty job.
  task watch_model();
    forever begin
      env.wait_cycles(1);
      if (env.reference == null) continue;
      if (env.reference != traced_reference) begin
        traced_reference = env.reference;
        foreach (trace_key[link]) trace_key[link] = 0;
        foreach (searches_followed[link]) searches_followed[link] = 0;
      end
      foreach (cfg.run_links[i]) take_step(cfg.run_links[i]);
    end
  endtask

  function void take_step(int link);
    blx_ref_ddt_stream stream;
    blx_fft_job_t job;
    longint key;
    blx_track_step step;
    stream = env.reference.eq_state[link*cfg.num_antennas].track;
    job = stream.job;
    key = {job.job.epoch, job.job.hop, job.job.symbol, job.job.first_of_hop};
    if (key == trace_key[link]) return;
    trace_key[link] = key;
    step = new();
    step.hop = int'(job.job.hop);
    step.symbol = int'(job.job.symbol);
    step.first = job.job.first_of_hop;
    step.move = int'($signed(job.shift_step));
    step.enable = stream.enable;
    step.follows = stream.follows;
    step.state_valid = stream.state_valid;
    step.blended = stream.blended;
    step.seeded = stream.seeded;
    step.step_valid = stream.step_valid;
    step.burst = stream.last_burst;
    step.antennas_agree = 1;
    for (int antenna = 1; antenna < cfg.num_antennas; antenna++) begin
      blx_ref_ddt_stream other;
      other = env.reference.eq_state[link*cfg.num_antennas+antenna].track;
      if (other.state_valid != stream.state_valid || other.blended != stream.blended ||
          other.seeded != stream.seeded || other.step_valid != stream.step_valid)
        step.antennas_agree = 0;
    end
    trace[link].push_back(step);
  endfunction

  // Only the first few breaks of the rule are printed, and every one counts
  function void rule_fail(string text);
    localparam int PRINTED = 20;
    rule_failures++;
    if (rule_failures <= PRINTED) fail(text);
    else errors++;
  endfunction

  // Runs

  function void draw_starts();
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      draw_start();
      sessions[link] = tx(link).session;
      first_hops[link] = start_draw.hop;
      seeds[link] = start_draw.seed;
    end
  endfunction

  // Every link on the boundary counted from reset, so each run after a reset sends the same
  // samples
  task start_all();
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      trace[link].delete();
      start_again(link, sessions[link], first_hops[link], seeds[link]);
    end
  endtask

  task end_all_and_reset();
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      env.scoreboard.end_session(link, 1'b1);
      tx(link).stop();
      env.scoreboard.equalized_log[link].delete();
      env.scoreboard.log[link].delete();
    end
    if (!env.reset_draw.randomize()) $fatal(1, "no reset timing");
    env.apply_reset(env.reset_draw.low_cycles);
    env.wait_ready();
    env.wait_cycles(4);
  endtask

  function int blended_count(int link, output int jobs);
    int total;
    total = 0;
    jobs  = trace[link].size();
    foreach (trace[link][s]) total += trace[link][s].blended;
    return total;
  endfunction

  // EVM of the design's own equalized bins on the usable symbols of a link
  function void measure(int link, blx_evm_sum sum);
    for (int s = 0; s < env.scoreboard.equalized_log[link].size(); s++) begin
      blx_eq_tap_pkg::blx_eq_symbol symbol;
      blx_tx_hop hop;
      symbol = env.scoreboard.equalized_log[link][s];
      if (!usable(tx(link), symbol, hop)) continue;
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        blx_cplx_t point;
        real re;
        real im;
        real error;
        real signal;
        point = sent_point(hop, int'(symbol.hdr.symbol), j);
        re = real'(symbol.values[j].re) / 4096.0 - point.re;
        im = real'(symbol.values[j].im) / 4096.0 - point.im;
        error = re * re + im * im;
        signal = point.re * point.re + point.im * point.im;
        sum.error += error;
        sum.signal += signal;
        sum.points++;
        if (symbol.hdr.symbol >= 2) begin
          sum.later_error += error;
          sum.later_signal += signal;
        end
      end
    end
  endfunction

  // The float model of tracking on the run's samples, off and on, over the design's points
  task float_tracking(int link, blx_evm_sum sum);
    string name;
    real error_power;
    real signal_power;
    int points;
    int status;
    int handle;
    string key;
    real value;
    real off_db;
    real on_db;
    int float_points;
    name = $sformatf("%s/track_link%0d", build_folder(), link);
    write_float_run(name, link, COUNT_W'(start_ahead), first_hops[link], seeds[link], error_power,
                    signal_power, points);
    status = $system(
        $sformatf(
            "python3 dv/model/float/blx_float_ddt.py --run %s_run.txt %s_float.txt --shift %0d",
            name,
            name,
            cfg.track_shift
        )
    );
    if (status != 0) begin
      fail($sformatf("the float model of tracking exited with %0d on %s", status, name));
      return;
    end
    handle = $fopen({name, "_float.txt"}, "r");
    if (handle == 0) begin
      fail($sformatf("no float model result for %s", name));
      return;
    end
    off_db = 100.0;
    on_db = 100.0;
    float_points = -1;
    while ($fscanf(
        handle, "%s %f", key, value
    ) == 2) begin
      if (key == "evm_off_db") off_db = value;
      if (key == "evm_on_db") on_db = value;
      if (key == "points") float_points = int'(value);
    end
    $fclose(handle);
    if (float_points != points || on_db >= 100.0 || off_db >= 100.0) begin
      fail($sformatf(
           "link %0d: the float model equalized %0d of the design's %0d bins (off %0.2f, on %0.2f dB)",
           link,
           float_points,
           points,
           off_db,
           on_db
           ));
      return;
    end
    $display(
        "[test] link %0d: design %0.2f dB, float model %0.2f dB with tracking, %0.2f dB without, %0d bins",
        link, ratio_db(error_power, signal_power), on_db, off_db, points);
    sum.float_error += signal_power * (10.0 ** (on_db / 10.0));
    sum.float_off_error += signal_power * (10.0 ** (off_db / 10.0));
    sum.float_signal += signal_power;
    sum.float_points += points;
  endtask

  // One run of every link, tracking off or on. Links of class 1 run with smoothing when
  // with_smoothing is set.
  task evm_run(bit track, bit with_smoothing, bit mod16, bit with_float,
               output blx_evm_sum sums[2]);
    cfg.track_links = track ? '1 : '0;
    foreach (sums[c]) sums[c] = new();
    foreach (cfg.run_links[i]) begin
      blx_link_cfg_t settings;
      int link;
      link = cfg.run_links[i];
      settings = tx(link).cfg_shadow;
      settings.mod16 = mod16;
      settings.smooth_en = with_smoothing && (i % 2 == 1);
      settings.smooth_shift = 3'(SMOOTH_SHIFT);
      write_shadow(link, settings);
    end
    start_all();
    env.drain(6000);
    foreach (cfg.run_links[i]) begin
      int link;
      int jobs;
      int blended;
      int group;
      link  = cfg.run_links[i];
      group = (with_smoothing && (i % 2 == 1)) ? 1 : 0;
      measure(link, sums[group]);
      if (with_float) float_tracking(link, sums[group]);
      blended = blended_count(link, jobs);
      if (!track && blended != 0)
        fail($sformatf("link %0d: the model blended %0d jobs with tracking off", link, blended));
      foreach (trace[link][s])
      if (trace[link][s].enable != track)
        rule_fail($sformatf(
                  "link %0d %s: the model's tracking is %0b in a run with tracking %0b",
                  link,
                  trace[link][s].describe(),
                  trace[link][s].enable,
                  track
                  ));
      if (track) blended_total += blended;
      jobs_total += jobs;
    end
    end_all_and_reset();
  endtask

  // EVM over the two-path channel with tracking off and then on, every link at once. The mode
  // picks the check: gain (smoothing off on half the links, at least 1 dB better, and smoothing
  // on the other half, reported), loss (at most 0.2 dB worse), float (the design within 0.5 dB of
  // the float model, tracking on only) or report.
  task test_track_evm();
    string mode;
    bit mod16;
    bit with_smoothing;
    blx_evm_sum off[2];
    blx_evm_sum on[2];
    string names[2];

    mode = plusarg_text("TRACK_CHECK", "report");
    mod16 = plusarg_int("MOD16", 1) != 0;
    second_gain = 0.5;
    void'($value$plusargs("SECOND_GAIN=%f", second_gain));
    shape_channel = 1;
    with_smoothing = mode == "gain";
    names = '{"smoothing off", "smoothing on"};
    if (mode != "gain" && mode != "loss" && mode != "float" && mode != "report")
      $fatal(1, "unknown TRACK_CHECK %s", mode);

    bring_up_keeping();
    env.scoreboard.record_equalized = 1;
    env.scoreboard.record = 1;
    watch_links();
    fork
      watch_model();
    join_none
    draw_starts();
    if (mode != "float") evm_run(1'b0, with_smoothing, mod16, 1'b0, off);
    blended_total = 0;
    jobs_total = 0;
    evm_run(1'b1, with_smoothing, mod16, mode == "float", on);

    for (int c = 0; c < (with_smoothing ? 2 : 1); c++) begin
      if (mode == "float") begin
        $display(
            "[test] EVM at %0.0f dB, %s, second path %0.2f at %0d to %0d, %s, tracking on: design %0.2f dB, float model %0.2f dB (%0.2f dB without tracking), %0d bins",
            cfg.snr_db, modulation_name(mod16), second_gain, cfg.delay_min, cfg.delay_max,
            names[c], on[c].db(), on[c].float_db(), on[c].float_off_db(), on[c].points);
        if (on[c].float_points != on[c].points)
          fail($sformatf(
               "the float model measured %0d of the design's %0d bins",
               on[c].float_points,
               on[c].points
               ));
        if (on[c].float_db() > FLOAT_EVM_MAX_DB)
          fail($sformatf("float model EVM %0.2f dB is above %0.1f dB, so it did not follow the link",
                         on[c].float_db(), FLOAT_EVM_MAX_DB));
        if (on[c].db() - on[c].float_db() > FLOAT_MARGIN_DB)
          fail($sformatf(
               "design EVM %0.2f dB with tracking is more than %0.1f dB worse than the float model's %0.2f dB",
               on[c].db(),
               FLOAT_MARGIN_DB,
               on[c].float_db()
               ));
      end else begin
        $display(
            "[test] EVM at %0.0f dB, %s, second path %0.2f at %0d to %0d, %s: tracking off %0.2f dB, on %0.2f dB, gain %0.2f dB; symbols 2 to 13: %0.2f and %0.2f dB; %0d and %0d bins",
            cfg.snr_db, modulation_name(mod16), second_gain, cfg.delay_min, cfg.delay_max,
            names[c], off[c].db(), on[c].db(), off[c].db() - on[c].db(), off[c].later_db(),
            on[c].later_db(), off[c].points, on[c].points);
        if (off[c].points != on[c].points)
          fail($sformatf(
               "%s: %0d bins measured with tracking off, %0d with it on",
               names[c],
               off[c].points,
               on[c].points
               ));
        if (mode == "gain" && c == 0 && off[c].db() - on[c].db() < GAIN_MIN_DB)
          fail($sformatf(
               "tracking gains %0.2f dB of EVM with smoothing off, less than %0.1f dB",
               off[c].db() - on[c].db(),
               GAIN_MIN_DB
               ));
        if (mode == "loss" && on[c].db() - off[c].db() > LOSS_MAX_DB)
          fail($sformatf(
               "tracking costs %0.2f dB of EVM, more than %0.1f dB",
               on[c].db() - off[c].db(),
               LOSS_MAX_DB
               ));
      end
      if (on[c].points < EVM_POINTS_MIN)
        fail($sformatf(
             "%s: only %0d equalized bins measured, the figure needs %0d",
             names[c],
             on[c].points,
             EVM_POINTS_MIN
             ));
    end
    $display("[test] the model blended %0d of %0d jobs with tracking on", blended_total,
             jobs_total);
    if (blended_total == 0) fail("the model never blended with tracking on");
  endtask

  // Chain breaks

  // Roles of the links after the first two, which are overfed so that they drop symbols
  localparam int ROLE_PLAIN = 0;
  localparam int ROLE_BURST = 1;
  localparam int ROLE_MOVE = 2;
  localparam int ROLE_FAINT = 3;
  localparam int OVERFED_LINKS = 2;

  function int role_of(int index);
    if (index < OVERFED_LINKS) return -1;
    return (index - OVERFED_LINKS) % 4;
  endfunction

  // Every link with tracking on at the fastest rate, hop-aligned, 16-QAM. The first two links are
  // fed at three cycles a sample for part of hops 1 and 2 and drop symbols. The others in turn
  // stay plain, carry a burst on symbol 6 of hops 1 and 2 with erasure on, move their signal one
  // sample earlier in hop 1 so that fine timing moves the window, or send hop 1 through a digital
  // gain of 2/256 so that no common phase step of the hop is valid. Every job's flags in the model
  // are held to the state rule of the specification, and the design's bins to the model's.
  task test_track_breaks();
    int role_count[4];
    int counts[string];
    bit mod16;
    mod16 = plusarg_int("MOD16", 1) != 0;
    cfg.track_links = '1;
    bring_up();
    env.scoreboard.record = 1;
    fork
      watch_model();
    join_none
    role_count = '{default: 0};
    foreach (cfg.run_links[i]) begin
      blx_link_cfg_t settings;
      int link;
      int role;
      link = cfg.run_links[i];
      role = role_of(i);
      settings = erase_settings(link, role == ROLE_BURST, mod16);
      if (role >= 0) role_count[role]++;
      if (role == ROLE_BURST)
        for (int h = 1; h <= 2; h++) begin
          blx_interference plan;
          plan = new();
          if (!plan.randomize() with {
                tone_on == 0;
                burst_on == 1;
                burst_db == 20;
                burst_first == BREAK_SYMBOL;
                burst_symbols == 1;
              })
            $fatal(1, "no burst");
          env.links[link].interference_plan[h] = plan;
        end
      // A faint hop decides at random, and a moved signal carries intersymbol interference until
      // fine timing follows it, so those links' signs are not held to the sanity bound
      if (role == ROLE_FAINT || role == ROLE_MOVE) env.links[link].check_signs = 0;
      if (role == ROLE_FAINT) env.links[link].expect_misses = 1;
      write_shadow(link, settings);
    end
    for (int i = 0; i < OVERFED_LINKS; i++)
      env.links[cfg.run_links[i]].drops_allowed = NUM_DATA_SYMBOLS * cfg.hops;
    $display("[test] links: %0d overfed, %0d plain, %0d with bursts, %0d moved, %0d faint",
             OVERFED_LINKS, role_count[ROLE_PLAIN], role_count[ROLE_BURST], role_count[ROLE_MOVE],
             role_count[ROLE_FAINT]);
    start_aligned(cfg.hops);

    foreach (cfg.run_links[i]) begin
      automatic int link = cfg.run_links[i];
      automatic int role = role_of(i);
      if (role == ROLE_MOVE)
        fork
          begin
            env.wait_position(link, 1, MOVE_POS);
            for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
            env.links[link].delta[antenna] = env.links[link].delta[antenna] - 1;
          end
        join_none
      if (role == ROLE_FAINT)
        fork
          begin
            blx_link_cfg_t settings;
            env.wait_position(link, 0, 200);
            settings = tx(link).cfg_shadow;
            settings.gain_a = FAINT_GAIN;
            settings.gain_b = FAINT_GAIN;
            write_shadow(link, settings);
            env.wait_position(link, 1, 200);
            settings = tx(link).cfg_shadow;
            settings.gain_a = GAIN_W'(12'h100);
            settings.gain_b = GAIN_W'(12'h100);
            write_shadow(link, settings);
          end
        join_none
    end

    for (int h = 1; h <= 2; h++) begin
      env.wait_position(cfg.run_links[0], h, OVERFEED_FIRST);
      overfeed(3);
      env.wait_position(cfg.run_links[0], h, OVERFEED_LAST);
      overfeed(MIN_CYCLES_PER_SAMPLE);
      $display(
          "[test] links %0d and %0d fed at 3 cycles a sample from position %0d to %0d of hop %0d",
          cfg.run_links[0], cfg.run_links[1], OVERFEED_FIRST, OVERFEED_LAST, h);
    end
    env.drain(6000);

    foreach (cfg.run_links[i]) check_chain(cfg.run_links[i], role_of(i), counts);
    check_planned_breaks(counts);
  endtask

  function void overfeed(int period);
    for (int i = 0; i < OVERFED_LINKS; i++)
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
    env.samples.set_period(tx(cfg.run_links[i]).stream(antenna), period);
  endfunction

  // The state rule of the specification on every job of a link, and a tally of each break
  function void check_chain(int link, int role, ref int counts[string]);
    blx_track_step previous;
    int faint_run;
    int longest_faint;
    int dropped;
    int after_drop;
    if (trace[link].size() == 0) begin
      rule_fail($sformatf("link %0d: no job of the model was traced", link));
      return;
    end
    dropped = 0;
    foreach (env.scoreboard.log[link][p]) dropped += env.scoreboard.log[link][p].user.dropped;
    previous = null;
    faint_run = 0;
    longest_faint = 0;
    after_drop = 0;
    for (int s = 0; s < trace[link].size(); s++) begin
      blx_track_step step;
      bit restart;
      bit kept;
      string event_name;
      step = trace[link][s];
      if (!step.enable)
        rule_fail($sformatf("link %0d %s: tracking off in the model", link, step.describe()));
      if (!step.antennas_agree)
        rule_fail($sformatf("link %0d %s: the antennas' flags differ", link, step.describe()));

      // What breaks the chain before this job
      event_name = "";
      restart = 1;
      if (step.first) event_name = "hop start";
      else if (previous == null) event_name = "first traced";
      else if (previous.hop != step.hop || previous.symbol + 1 != step.symbol)
        event_name = "dropped symbol";
      else if (previous.burst) event_name = "burst symbol";
      else restart = 0;
      if (event_name == "dropped symbol") after_drop++;

      kept = !restart && previous.seeded;
      if (step.follows != !restart)
        rule_fail($sformatf(
                  "link %0d %s: follows %0b after %s",
                  link,
                  step.describe(),
                  step.follows,
                  (event_name == "") ? "its predecessor" : event_name
                  ));
      if (step.state_valid != kept)
        rule_fail($sformatf(
                  "link %0d %s: state %s where the rule keeps %0b",
                  link,
                  step.describe(),
                  step.state_valid ? "kept" : "cleared",
                  kept
                  ));
      if (step.blended != (kept && previous.step_valid))
        rule_fail($sformatf(
                  "link %0d %s: blended %0b where the rule gives %0b",
                  link,
                  step.describe(),
                  step.blended,
                  kept && previous.step_valid
                  ));
      if (step.seeded != !step.burst)
        rule_fail($sformatf(
                  "link %0d %s: seeded %0b after a job with burst %0b",
                  link,
                  step.describe(),
                  step.seeded,
                  step.burst
                  ));
      if (restart && step.step_valid)
        rule_fail($sformatf("link %0d %s: a restarted job left a valid step", link, step.describe()
                  ));

      // The two jobs after a restart: the next one keeps without blending, the one after blends
      if (restart && event_name != "first traced") begin
        counts[{event_name, ": restarts"}]++;
        if (s + 2 < trace[link].size() && trace[link][s+1].hop == step.hop &&
            trace[link][s+1].symbol == step.symbol + 1 && !step.burst &&
            trace[link][s+2].symbol == step.symbol + 2 && trace[link][s+2].hop == step.hop) begin
          counts[{event_name, ": followed by two jobs"}]++;
          if (trace[link][s+1].state_valid && !trace[link][s+1].blended)
            counts[{event_name, ": next keeps without blending"}]++;
          if (trace[link][s+2].blended) counts[{event_name, ": the one after blends"}]++;
        end
      end
      if (!restart && step.move != 0) begin
        counts["window move: moves"]++;
        if (step.state_valid) counts["window move: state kept"]++;
        if (step.blended) counts["window move: blended"]++;
      end
      if (!restart && !previous.step_valid && kept) begin
        faint_run++;
        if (faint_run > longest_faint) longest_faint = faint_run;
      end else faint_run = 0;
      if (!restart && !previous.step_valid && kept && role == ROLE_FAINT)
        counts["unusable step: kept without blending"]++;
      previous = step;
    end
    if (role == ROLE_FAINT) begin
      counts["unusable step: links"]++;
      if (longest_faint >= FAINT_RUN_MIN) counts["unusable step: runs"]++;
      $display("[test] link %0d: longest run of jobs after an unusable step %0d", link,
               longest_faint);
    end
    if (after_drop > 0 || dropped > 0)
      $display(
          "[test] link %0d: %0d symbols dropped, %0d jobs restarted after a drop",
          link,
          dropped,
          after_drop
      );
    if ((dropped > 0) != (after_drop > 0))
      rule_fail($sformatf(
                "link %0d: %0d dropped packets but %0d restarts after a drop in the model",
                link,
                dropped,
                after_drop
                ));
  endfunction

  // Every planned break must have happened, and the state must have done what the rule says
  // after it
  function void check_planned_breaks(int counts[string]);
    string names[$];
    foreach (counts[name]) $display("[test] chain breaks, %s: %0d", name, counts[name]);
    names = '{"hop start", "dropped symbol", "burst symbol"};
    foreach (names[n]) begin
      string prefix;
      int followed;
      prefix = names[n];
      followed = counts.exists({prefix, ": followed by two jobs"}) ?
          counts[{prefix, ": followed by two jobs"}] : 0;
      if (followed == 0) fail($sformatf("no %s was followed by two jobs of its hop", prefix));
      if (!counts.exists(
              {prefix, ": next keeps without blending"}
          ) || counts[{prefix, ": next keeps without blending"}] != followed)
        fail($sformatf(
             "after a %s the next job did not keep the state without blending every time", prefix));
      if (!counts.exists({prefix, ": the one after blends"}))
        fail($sformatf("after a %s no third job blended", prefix));
    end
    if (!counts.exists("burst symbol: restarts") || counts["burst symbol: restarts"] < BREAKS_MIN)
      fail("too few bursts were followed by a job");
    if (!counts.exists("window move: moves")) fail("no window moved within a hop");
    else if (!counts.exists(
            "window move: blended"
        ) || counts["window move: state kept"] != counts["window move: moves"])
      fail("a window move did not keep the state, or none blended");
    if (!counts.exists(
            "unusable step: runs"
        ) || counts["unusable step: runs"] != counts["unusable step: links"])
      fail($sformatf(
           "not every faint hop gave a run of %0d jobs after unusable steps", FAINT_RUN_MIN));
  endfunction
endclass
