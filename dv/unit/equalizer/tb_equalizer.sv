// Equalizer unit testbench: both builds side by side against the reference model
module tb_equalizer;
  import blx_pkg::*;
  import eq_model_pkg::*;
  import eq_env_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int LATENCY_LIMIT = 40;

  logic   clk = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  eq_if single_if (.clk(clk));
  eq_if diversity_if (.clk(clk));

  assign single_if.cycle    = cycle;
  assign diversity_if.cycle = cycle;

  blx_equalizer #(
      .NUM_ANTENNAS(1)
  ) u_dut_single (
      .clk              (clk),
      .rst_n            (single_if.rst_n),
      .init_busy        (single_if.init_busy),
      .init_clear_valid (single_if.init_clear_valid),
      .init_clear_index (single_if.init_clear_index),
      .fft_est_valid    (single_if.fft_est_valid),
      .fft_est_antenna  (single_if.fft_est_antenna),
      .fft_est_bin      (single_if.fft_est_bin),
      .fft_exp_valid    (single_if.fft_exp_valid),
      .fft_exp_antenna  (single_if.fft_exp_antenna),
      .fft_exp          (single_if.fft_exp),
      .fft_exp_job      (single_if.fft_exp_job),
      .fft_data_valid   (single_if.fft_data_valid),
      .fft_data_antenna (single_if.fft_data_antenna),
      .fft_data_bin     (single_if.fft_data_bin),
      .est_trk_cpe_valid(single_if.est_trk_cpe_valid),
      .est_trk_cpe      (single_if.est_trk_cpe),
      .est_stats_valid  (single_if.est_stats_valid),
      .est_stats_link   (single_if.est_stats_link),
      .est_stats_snr    (single_if.est_stats_snr),
      .eq_stats_erase_valid(single_if.eq_stats_erase_valid),
      .eq_stats_erase_link(single_if.eq_stats_erase_link),
      .eq_stats_erase_bins(single_if.eq_stats_erase_bins),
      .eq_stats_erase_burst(single_if.eq_stats_erase_burst),
      .mmse_demap_valid (single_if.mmse_demap_valid),
      .mmse_demap_first (single_if.mmse_demap_first),
      .mmse_demap_last  (single_if.mmse_demap_last),
      .mmse_demap_hdr   (single_if.mmse_demap_hdr),
      .mmse_demap_bin   (single_if.mmse_demap_bin)
  );

  blx_equalizer #(
      .NUM_ANTENNAS(2)
  ) u_dut_diversity (
      .clk              (clk),
      .rst_n            (diversity_if.rst_n),
      .init_busy        (diversity_if.init_busy),
      .init_clear_valid (diversity_if.init_clear_valid),
      .init_clear_index (diversity_if.init_clear_index),
      .fft_est_valid    (diversity_if.fft_est_valid),
      .fft_est_antenna  (diversity_if.fft_est_antenna),
      .fft_est_bin      (diversity_if.fft_est_bin),
      .fft_exp_valid    (diversity_if.fft_exp_valid),
      .fft_exp_antenna  (diversity_if.fft_exp_antenna),
      .fft_exp          (diversity_if.fft_exp),
      .fft_exp_job      (diversity_if.fft_exp_job),
      .fft_data_valid   (diversity_if.fft_data_valid),
      .fft_data_antenna (diversity_if.fft_data_antenna),
      .fft_data_bin     (diversity_if.fft_data_bin),
      .est_trk_cpe_valid(diversity_if.est_trk_cpe_valid),
      .est_trk_cpe      (diversity_if.est_trk_cpe),
      .est_stats_valid  (diversity_if.est_stats_valid),
      .est_stats_link   (diversity_if.est_stats_link),
      .est_stats_snr    (diversity_if.est_stats_snr),
      .eq_stats_erase_valid(diversity_if.eq_stats_erase_valid),
      .eq_stats_erase_link(diversity_if.eq_stats_erase_link),
      .eq_stats_erase_bins(diversity_if.eq_stats_erase_bins),
      .eq_stats_erase_burst(diversity_if.eq_stats_erase_burst),
      .mmse_demap_valid (diversity_if.mmse_demap_valid),
      .mmse_demap_first (diversity_if.mmse_demap_first),
      .mmse_demap_last  (diversity_if.mmse_demap_last),
      .mmse_demap_hdr   (diversity_if.mmse_demap_hdr),
      .mmse_demap_bin   (diversity_if.mmse_demap_bin)
  );

  eq_env env_single;
  eq_env env_diversity;

  // Reset, then the 32-cycle context clear
  task automatic reset_and_clear(virtual eq_if vif);
    @(negedge clk);
    vif.rst_n            <= 1'b0;
    vif.init_busy        <= 1'b0;
    vif.init_clear_valid <= 1'b0;
    vif.init_clear_index <= '0;
    vif.fft_est_valid    <= 1'b0;
    vif.fft_exp_valid    <= 1'b0;
    vif.fft_data_valid   <= 1'b0;
    repeat (4) @(negedge clk);
    vif.rst_n     <= 1'b1;
    vif.init_busy <= 1'b1;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      @(negedge clk);
      vif.init_clear_valid <= 1'b1;
      vif.init_clear_index <= LINK_W'(i);
    end
    @(negedge clk);
    vif.init_clear_valid <= 1'b0;
    vif.init_busy        <= 1'b0;
  endtask

  function automatic scenario_s scenario(string name, int jobs, int num_links, int hop_len,
                                         channel_e channel, real amplitude, real snr_db,
                                         real tolerance_db);
    scenario_s scen;
    scen.name         = name;
    scen.jobs         = jobs;
    scen.num_links    = num_links;
    scen.hop_len      = hop_len;
    scen.channel      = channel;
    scen.amplitude    = amplitude;
    scen.snr_db       = snr_db;
    scen.zero_noise   = 0;
    scen.zero_input   = 0;
    scen.smooth       = 0;
    scen.smooth_shift = 1;
    scen.moves        = 0;
    scen.mod16_random = 1;
    scen.exp_random   = 0;
    scen.idle_max     = 0;
    scen.phase_step   = 0.0;
    scen.tolerance_db = tolerance_db;
    scen.drops        = 0;
    scen.evm_limit_db = 0.0;
    scen.continue_links = 0;
    scen.erase = 0;
    scen.erase_bin_shift = 3;
    scen.erase_burst_shift = 2;
    scen.tone_bin = -1;
    scen.tone_db = 0.0;
    scen.burst_symbols = '0;
    scen.burst_db = 0.0;
    scen.burst_antennas = 2;
    scen.burst_odd_hops = 0;
    scen.check_bursts = 0;
    scen.expect_bursts = '0;
    scen.rise_symbols = '0;
    scen.rise_db = 0.0;
    scen.tone_erased_min = 0.0;
    scen.clean_erased_max = 0.0;
    scen.track = 0;
    scen.track_shift = 3;
    scen.nco_kicks = 0;
    scen.lost_symbols = '0;
    scen.lost_odd_hops = 0;
    return scen;
  endfunction

  task automatic run_both(scenario_s scen);
    fork
      env_single.run(scen);
      env_diversity.run(scen);
    join
  endtask

  // Reset in mid-traffic: whatever was in flight is lost, and the next jobs start from cleared state
  task automatic reset_in_traffic(eq_env env, virtual eq_if vif, scenario_s scen);
    longint start = cycle + 4;
    env.slot_base = start;
    for (int n = 0; n < 12; n++) begin
      env.schedule_job(env.make_job(n % 3, scen), 0);
    end
    fork
      env.drive(start);
    join_none
    repeat (150) @(negedge clk);
    disable fork;
    vif.rst_n <= 1'b0;
    @(negedge clk);
    env.clear_schedule();
    reset_and_clear(vif);
    env.model = new(env.num_antennas);
    for (int l = 0; l < MAX_LINKS; l++) env.links[l].symbol = 0;
  endtask

  // Reset without the context clear: the stream state in the RAM survives, the steps do not
  task automatic reset_only(eq_env env, virtual eq_if vif);
    @(negedge clk);
    vif.rst_n <= 1'b0;
    repeat (4) @(negedge clk);
    vif.rst_n <= 1'b1;
    env.model.reset_steps();
  endtask

  // Reset and context clear between scenarios, with every stream's state cleared in the model
  task automatic fresh_streams(eq_env env, virtual eq_if vif);
    reset_and_clear(vif);
    env.model = new(env.num_antennas);
    for (int l = 0; l < MAX_LINKS; l++) env.links[l].symbol = 0;
  endtask

  // Jobs with some lost, from cleared streams, then the same jobs without the lost ones
  task automatic lost_passes(eq_env env, virtual eq_if vif, scenario_s scen);
    fresh_streams(env, vif);
    env.plan(scen);
    env.run_planned(scen, 1, 1);
    fresh_streams(env, vif);
    env.run_planned(scen, 0, 2);
    env.compare_passes(scen.name, 1, 2);
  endtask

  task automatic run_lost_passes(scenario_s scen);
    fork
      lost_passes(env_single, single_if, scen);
      lost_passes(env_diversity, diversity_if, scen);
    join
  endtask

  initial begin
    scenario_s scen;
    scenario_s scenarios[$];
    string name;

    single_if.rst_n    = 1'b0;
    diversity_if.rst_n = 1'b0;
    env_single    = new(single_if, "single   ", 1);
    env_diversity = new(diversity_if, "diversity", 2);
    fork
      reset_and_clear(single_if);
      reset_and_clear(diversity_if);
    join
    fork
      env_single.monitor();
      env_diversity.monitor();
    join_none

    // Single path, no smoothing, QPSK and 16-QAM
    scenarios.push_back(scenario("single path", 28, 2, 14, CH_SINGLE, 2000.0, 30.0, -40.0));

    // Two paths inside the interpolation range
    scenarios.push_back(scenario("two paths", 28, 2, 14, CH_TWO_PATH, 2000.0, 30.0, -40.0));

    // A pilot at the bottom of a null
    scenarios.push_back(scenario("pilot in a null", 28, 2, 14, CH_PILOT_NULL, 2000.0, 30.0, -40.0));

    // No noise: the floor sets the reciprocal, and the CSI saturates
    scen = scenario("zero noise", 20, 2, 7, CH_RANDOM, 3000.0, 30.0, -40.0);
    scen.zero_noise = 1;
    scenarios.push_back(scen);

    // Full-scale bins, signal and noise
    scenarios.push_back(scenario("full-scale signal", 20, 2, 7, CH_RANDOM, 90000.0, 30.0, -40.0));
    scenarios.push_back(scenario("full-scale noise", 20, 2, 7, CH_RANDOM, 90000.0, 0.0, -40.0));

    // Smallest inputs, and nothing at all
    scenarios.push_back(scenario("smallest inputs", 20, 2, 7, CH_RANDOM, 2.0, 10.0, -10.0));
    scen = scenario("all-zero bins", 8, 2, 4, CH_SINGLE, 2.0, 10.0, 0.0);
    scen.zero_input = 1;
    scenarios.push_back(scen);

    // Smoothing on with each pole, then mixed
    for (int shift = 0; shift < 8; shift++) begin
      scen = scenario($sformatf("smoothing shift %0d", shift), 28, 2, 14, CH_RANDOM, 2000.0, 20.0,
                      -40.0);
      scen.smooth = 1;
      scen.smooth_shift = shift;
      scenarios.push_back(scen);
    end

    // Channel turning 0.2 rad a symbol with each pole, and window moves: the CPE must read the
    // turn against the previous symbol, not against the lagging smoothed pilots
    for (int shift = 0; shift < 8; shift++) begin
      name = $sformatf("phase drift, smoothing shift %0d", shift);
      scen = scenario(name, 28, 2, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
      scen.smooth = 1;
      scen.smooth_shift = shift;
      scen.moves = 1;
      scen.phase_step = 0.2;
      scenarios.push_back(scen);
    end

    // A steady turn of 0.34 rad a symbol, what a 2.1 kHz error leaves, with a heavy pole: the
    // smoothed pilots must follow the turn, so the EVM stays near the noise. A lag of 0.1 rad alone
    // would give -20 dB.
    scen = scenario("steady turn, smoothing shift 4", 42, 3, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.smooth = 1;
    scen.smooth_shift = 4;
    scen.phase_step = 0.34;
    scen.evm_limit_db = -20.0;
    scenarios.push_back(scen);

    // The same with window moves, dropped symbols and every pole
    scen = scenario("steady turn, moves and drops", 56, 3, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.smooth = 1;
    scen.smooth_shift = -1;
    scen.moves = 1;
    scen.drops = 1;
    scen.phase_step = 0.34;
    scen.evm_limit_db = -20.0;
    scenarios.push_back(scen);

    // Window moves with smoothing on
    scen = scenario("window moves, smoothing", 42, 3, 14, CH_SINGLE, 2000.0, 25.0, -40.0);
    scen.smooth = 1;
    scen.smooth_shift = 2;
    scen.moves = 1;
    scenarios.push_back(scen);

    // Short hops, so first_of_hop comes often
    scen = scenario("short hops", 30, 3, 3, CH_RANDOM, 2000.0, 25.0, -40.0);
    scen.smooth = 2;
    scenarios.push_back(scen);

    // Back-to-back jobs of many links
    scen = scenario("many links back to back", 64, 16, 14, CH_RANDOM, 1500.0, 25.0, -40.0);
    scen.smooth = 2;
    scen.smooth_shift = -1;
    scen.moves = 1;
    scenarios.push_back(scen);

    // Everything random, idle gaps, larger exponents than needed
    scen              = scenario("random", 60, 6, 5, CH_RANDOM, 3000.0, 15.0, -35.0);
    scen.smooth       = 2;
    scen.smooth_shift = -1;
    scen.moves        = 1;
    scen.exp_random   = 1;
    scen.idle_max     = 40;
    scenarios.push_back(scen);

    foreach (scenarios[i]) run_both(scenarios[i]);

    // Reset while jobs are in flight, then traffic from the first cycle after the clear
    fork
      reset_in_traffic(env_single, single_if, scenarios[0]);
      reset_in_traffic(env_diversity, diversity_if, scenarios[0]);
    join
    run_both(scenario("after reset", 16, 2, 14, CH_TWO_PATH, 2000.0, 30.0, -40.0));

    // A steady turn with smoothing on, a reset without the context clear, and the same links going
    // on in their hops. The reset must leave each link's step invalid with symbol index 0, so a
    // link's first job after it does not follow its predecessor, and neither it nor the link's next
    // two jobs are blended. A step of the last job before the reset that survived it would start
    // the blending two jobs early.
    scen = scenario("steady turn before a reset", 18, 3, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.smooth = 1;
    scen.smooth_shift = 2;
    scen.phase_step = 0.34;
    run_both(scen);
    fork
      reset_only(env_single, single_if);
      reset_only(env_diversity, diversity_if);
    join
    scen.name = "steady turn after a reset";
    scen.jobs = 24;
    scen.continue_links = 1;
    run_both(scen);

    // Erasure. A context clear first, so the first scenario's streams have no earlier estimate:
    // a burst on their first symbol is not judged, and the estimate starts at its level.
    fork
      fresh_streams(env_single, single_if);
      fresh_streams(env_diversity, diversity_if);
    join
    scen = scenario("erasure, no earlier estimate", 24, 2, 12, CH_SINGLE, 2000.0, 25.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0001;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    run_both(scen);

    // Off: interference, and nothing marked
    scen = scenario("erasure off, bursts and a tone", 48, 2, 12, CH_TWO_PATH, 2000.0, 25.0, -30.0);
    scen.tone_bin = 6;
    scen.tone_db = -6.0;
    scen.burst_symbols = 16'h0031;
    scen.burst_db = 10.0;
    scen.smooth = 2;
    scen.moves = 1;
    run_both(scen);

    // A tone on one QPSK data bin, 24 dB over the noise and below half the point spacing: caught
    // on nearly every symbol once the estimate rests on two, never on a hop's first symbol
    scen = scenario("erasure, tone on one bin", 84, 3, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.mod16_random = 0;
    scen.tone_bin = 7;
    scen.tone_db = -6.0;
    scen.tone_erased_min = 0.95;
    scen.clean_erased_max = 0.005;
    run_both(scen);

    // The same in both modulations with every bin shift and smoothing
    scen = scenario("erasure, tone, every shift", 84, 3, 14, CH_TWO_PATH, 2000.0, 25.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = -1;
    scen.erase_burst_shift = 3;
    scen.tone_bin = 12;
    scen.tone_db = -8.0;
    scen.smooth = 1;
    scen.smooth_shift = -1;
    scen.moves = 1;
    run_both(scen);

    // A burst in mid-hop, 35 dB over the noise
    scen = scenario("erasure, burst in mid-hop", 72, 3, 12, CH_SINGLE, 2000.0, 25.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0020;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0020;
    scen.smooth = 1;
    scen.smooth_shift = 2;
    run_both(scen);

    // A burst on the first symbol of every second hop, judged against the hop before
    scen = scenario("erasure, burst on a hop's first symbol", 64, 2, 8, CH_SINGLE, 2000.0, 25.0,
                    -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0001;
    scen.burst_odd_hops = 1;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0001;
    run_both(scen);

    // Two bursts in a row, both erased
    scen = scenario("erasure, two bursts in a row", 48, 2, 12, CH_TWO_PATH, 2000.0, 25.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0030;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0030;
    scen.smooth = 1;
    scen.smooth_shift = 1;
    run_both(scen);

    // Three bursts in a row and then clean symbols, which update the estimate from before the
    // run instead of restarting it
    scen = scenario("erasure, three bursts then clean", 48, 2, 12, CH_SINGLE, 2000.0, 25.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0070;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0070;
    run_both(scen);

    // A lasting rise from symbol 4 on every second hop: three symbols erased, the fourth starts a
    // new level, and the clean hop after it is not judged against the raised estimate
    scen = scenario("erasure, lasting rise", 96, 2, 12, CH_SINGLE, 2000.0, 25.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0FF0;
    scen.burst_odd_hops = 1;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0070;
    run_both(scen);

    // The same rise, and on the clean hops between a rise of symbol 1 to 20 dB over the noise. It
    // passes 8 times the first symbol's null power but not the estimate carried from the raised
    // hop, so it is no burst.
    scen = scenario("erasure, second symbol against the carried estimate", 144, 2, 12, CH_SINGLE,
                    2000.0, 25.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0FF0;
    scen.burst_odd_hops = 1;
    scen.burst_db = 10.0;
    scen.rise_symbols = 16'h0002;
    scen.rise_db = -5.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0070;
    run_both(scen);

    // A burst on antenna A alone marks the whole job
    scen = scenario("erasure, burst on one antenna", 48, 2, 12, CH_SINGLE, 2000.0, 25.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0040;
    scen.burst_antennas = 1;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0040;
    run_both(scen);

    // A steady turn with window moves, dropped symbols and smoothing, and bursts on symbols 5, 9
    // and 10: the CPE after a burst measures the turn since the last clean symbol, and the
    // smoothed pilots must still follow the turn on the clean symbols
    scen = scenario("erasure, steady turn with bursts", 84, 3, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0620;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0620;
    scen.smooth = 1;
    scen.smooth_shift = 4;
    scen.moves = 1;
    scen.phase_step = 0.34;
    scen.evm_limit_db = -20.0;
    run_both(scen);

    // Everything random: settings per job, bursts of every size, tones, moves, drops, gaps
    for (int round = 0; round < 3; round++) begin
      scen = scenario($sformatf("erasure, random %0d", round), 60, 6, 9, CH_RANDOM, 3000.0, 15.0,
                      -30.0);
      scen.erase = 2;
      scen.erase_bin_shift = -1;
      scen.erase_burst_shift = -1;
      scen.burst_symbols = 16'($urandom);
      scen.burst_db = real'($urandom_range(0, 20)) - 10.0;
      scen.burst_antennas = 1 + $urandom_range(1);
      scen.tone_bin = $urandom_range(NUM_DATA - 1);
      scen.tone_db = -3.0 - real'($urandom_range(0, 10));
      scen.smooth = 2;
      scen.smooth_shift = -1;
      scen.moves = 1;
      scen.drops = 1;
      scen.exp_random = 1;
      scen.idle_max = 40;
      run_both(scen);
    end

    // Channel tracking, from cleared streams. Each case is bit for bit against the model, which
    // also says which jobs blend. Where the channel turns, the EVM limit shows that the tracked
    // channel is turned to each symbol, since a state left one step behind would blend in an
    // error of about 0.17 rad at 0.34 rad a step, near -15 dB.
    fork
      fresh_streams(env_single, single_if);
      fresh_streams(env_diversity, diversity_if);
    join

    // Two paths, both modulations, hops of 14 symbols
    scen = scenario("tracking, two paths", 56, 2, 14, CH_TWO_PATH, 2000.0, 25.0, -30.0);
    scen.track = 1;
    run_both(scen);

    // Hop starts: every third job starts a hop, so the state restarts and blends from a hop's
    // third symbol only
    scen = scenario("tracking, short hops", 45, 3, 3, CH_RANDOM, 2000.0, 25.0, -30.0);
    scen.track = 1;
    scen.track_shift = -1;
    run_both(scen);

    // A steady turn with window moves: both turns carry the move, bin by bin
    scen = scenario("tracking, steady turn and window moves", 56, 2, 14, CH_SINGLE, 2000.0, 30.0,
                    -30.0);
    scen.track = 1;
    scen.moves = 1;
    scen.phase_step = 0.34;
    scen.evm_limit_db = -20.0;
    run_both(scen);

    // Dropped symbols: the chain breaks, and the state restarts from the next symbol
    scen = scenario("tracking, dropped symbols", 56, 2, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.track = 1;
    scen.track_shift = -1;
    scen.moves = 1;
    scen.drops = 1;
    scen.phase_step = 0.34;
    scen.evm_limit_db = -20.0;
    run_both(scen);

    // Bursts on symbols 5, 9 and 10: their bins are erased, the state restarts after each, and
    // smoothing runs beside tracking
    scen = scenario("tracking, bursts", 56, 2, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.track = 1;
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0620;
    scen.burst_db = 10.0;
    scen.check_bursts = 1;
    scen.expect_bursts = 16'h0620;
    scen.smooth = 1;
    scen.smooth_shift = 2;
    run_both(scen);

    // Kicks and increment changes of the phase loop, which the predicted turn must take out
    scen = scenario("tracking, phase loop kicks", 56, 2, 14, CH_TWO_PATH, 2000.0, 25.0, -30.0);
    scen.track = 1;
    scen.nco_kicks = 1;
    scen.moves = 1;
    run_both(scen);

    // Unusable steps and turns: inputs so small that the common phase step and the decisions'
    // correlation stay under the magnitude limit, so no job blends and R is no turn
    scen = scenario("tracking, unusable steps", 28, 2, 14, CH_RANDOM, 2.0, 10.0, -10.0);
    scen.track = 1;
    run_both(scen);

    // A tone erased on one bin, which the update leaves out
    scen = scenario("tracking, erased tone", 56, 2, 14, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.track = 1;
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.mod16_random = 0;
    scen.tone_bin = 7;
    scen.tone_db = -6.0;
    run_both(scen);

    // Many links back to back
    scen = scenario("tracking, many links", 64, 16, 14, CH_RANDOM, 1500.0, 25.0, -30.0);
    scen.track = 2;
    scen.track_shift = -1;
    scen.moves = 1;
    run_both(scen);

    // Everything random, tracking switched per hop
    for (int round = 0; round < 2; round++) begin
      scen = scenario($sformatf("tracking, random %0d", round), 60, 6, 9, CH_RANDOM, 3000.0, 15.0,
                      -30.0);
      scen.track = 2;
      scen.track_shift = -1;
      scen.nco_kicks = 1;
      scen.erase = 2;
      scen.erase_bin_shift = -1;
      scen.erase_burst_shift = -1;
      scen.burst_symbols = 16'($urandom);
      scen.burst_db = real'($urandom_range(0, 20)) - 10.0;
      scen.smooth = 2;
      scen.smooth_shift = -1;
      scen.moves = 1;
      scen.drops = 1;
      scen.exp_random = 1;
      scen.idle_max = 40;
      run_both(scen);
    end

    // Lost jobs: the first job of every second hop and a later one, right after a burst, with
    // smoothing, erasure and tracking on. The same jobs then run again from cleared streams without
    // the lost ones, and every other job must send exactly what it sent with them.
    scen = scenario("lost jobs", 120, 3, 10, CH_SINGLE, 2000.0, 30.0, -30.0);
    scen.track = 1;
    scen.erase = 1;
    scen.erase_bin_shift = 4;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0010;
    scen.burst_db = 10.0;
    scen.smooth = 1;
    scen.smooth_shift = 2;
    scen.moves = 1;
    scen.phase_step = 0.34;
    scen.lost_symbols = 16'h0021;
    scen.lost_odd_hops = 1;
    run_lost_passes(scen);

    // The same over a two-path channel with random settings, losses on every hop
    scen = scenario("lost jobs, random", 120, 4, 9, CH_TWO_PATH, 2000.0, 20.0, -30.0);
    scen.track = 2;
    scen.track_shift = -1;
    scen.erase = 2;
    scen.erase_bin_shift = -1;
    scen.erase_burst_shift = 3;
    scen.burst_symbols = 16'h0048;
    scen.burst_db = 10.0;
    scen.smooth = 2;
    scen.smooth_shift = -1;
    scen.moves = 1;
    scen.nco_kicks = 1;
    scen.lost_symbols = 16'h0081;
    run_lost_passes(scen);

    $display(
        "latency from the last data bin to the last equalized bin: single %0d..%0d, diversity %0d..%0d cycles",
        env_single.latency_all_min, env_single.latency_all_max, env_diversity.latency_all_min,
        env_diversity.latency_all_max);
    if (env_single.latency_all_max > LATENCY_LIMIT) begin
      $error("single build latency %0d above %0d", env_single.latency_all_max, LATENCY_LIMIT);
    end
    if (env_diversity.latency_all_max > LATENCY_LIMIT) begin
      $error("diversity build latency %0d above %0d", env_diversity.latency_all_max, LATENCY_LIMIT);
    end
    if (env_single.errors == 0 && env_diversity.errors == 0 && env_single.bins_checked > 0 &&
        env_diversity.bins_checked > 0 &&
        env_single.latency_all_max <= LATENCY_LIMIT &&
        env_diversity.latency_all_max <= LATENCY_LIMIT) begin
      $display("checked %0d + %0d jobs", env_single.jobs_checked, env_diversity.jobs_checked);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d + %0d mismatches", env_single.errors, env_diversity.errors);
    end
    $finish;
  end

endmodule
