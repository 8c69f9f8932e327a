// Acquisition pool testbench: both builds against a sync transmitter and channel model
module tb_acq_pool;
  import blx_pkg::*;
  import acq_tx_pkg::*;
  import blx_ref_pkg::*;

  localparam int BUILDS = 2;
  localparam int CLIENTS = NUM_ENGINES * MAX_ANTENNAS;
  localparam int RANDOM_SEARCHES = 2000;
  localparam int DIVERSITY_SEARCHES = 200;
  localparam real CFO_TOLERANCE_HZ = 10.0e3;
  localparam real CFO_ACCURACY_HZ = 500.0;
  localparam real SUBCARRIER_HZ = 48.0e3;
  localparam real CFO_MEAN_LIMIT_HZ = 30.0;
  localparam int SWEEP_STEPS = 41;
  localparam real SWEEP_SPAN_HZ = 40.0e3;
  localparam real DIRECTED_CFO_HZ[5] = '{-20.0e3, -7.0e3, 0.0, 7.0e3, 20.0e3};
  localparam int DEFAULT_THRESHOLD = 102;
  localparam real THRESHOLD_SCALE = 1024.0;
  localparam int BODY_ENERGY = 942;
  localparam int METRIC_FIELD_SHIFT = 19;

  // A timing is right when every path of the window lies at -1 to +2 samples from it
  localparam int PATH_EARLY_MAX = 1;
  localparam int PATH_LATE_MAX = 2;

  // Search times of the acquisition section, from the grant to the valid result
  localparam int WARM_CYCLES_MIN = 110;
  localparam int WARM_CYCLES_MAX = 113;
  localparam int COLD_CYCLES_MIN = 238;
  localparam int COLD_CYCLES_MAX = 241;

  // Residual CFO on the channels of the top-level CFO lines: flat, an echo of up to 0.5 one or
  // two samples late, and two equal paths 1 to 3 samples apart, each at a random phase. Without
  // noise the estimate must carry no bias, so only the CORDIC and the rounding remain.
  localparam int CHANNELS = 3;
  localparam int BIAS_SEARCHES = 41;
  localparam real BIAS_MEAN_LIMIT_HZ = 10.0;
  localparam real BIAS_WORST_LIMIT_HZ = 50.0;
  localparam int RESIDUAL_SEARCHES = 200;
  localparam real RESIDUAL_SNR_DB = 30.0;
  localparam real RESIDUAL_RMS_LIMIT_HZ = 300.0;
  localparam real ECHO_GAIN_MAX = 0.5;

  // Two equal paths miss at some phases even at 30 dB (the Threshold subsection's table), so one
  // miss in a group is allowed
  localparam int CHANNEL_MISSES_MAX = 1;

  // Two equal paths at 30 dB, paths 1, 2 and 3 samples apart
  localparam int EQUAL_PATH_SEARCHES = 200;
  localparam real EQUAL_PATH_SNR_DB = 30.0;

  // Echoes of 0.33 and 0.5 one and two samples late at 20 dB, and two equal paths at each end of
  // the search span at 30 dB
  localparam int ECHO_SEARCHES = 50;
  localparam real ECHO_GAIN[2] = '{0.33, 0.5};
  localparam int EDGE_SEARCHES = 50;

  // Cold searches at 30 dB with an echo of 0.3 to 0.5 two samples late, in each cold round.
  // Rounds 0 and 1 test hypothesis 0, which is the right one for every CFO within +-20 kHz.
  localparam int COLD_ECHO_SEARCHES = 300;
  localparam int COLD_ECHO_DELAY = 2;
  localparam real COLD_ECHO_GAIN_MIN = 0.3;
  localparam real COLD_ECHO_GAIN_MAX = 0.5;
  localparam int COLD_ROUNDS = 3;

  // Warm searches at 30 dB with a sidelobe planted 16 lags after or before the path, at the
  // small residual CFO that a warm search meets
  localparam int SIDELOBE_SEARCHES = 20;
  localparam real SIDELOBE_CFO_HZ = 3.0e3;

  // Noise-only windows at the signal's own level, so the metric field resolves the peak
  localparam int NOISE_SEARCHES = 2000;
  localparam int NOISE_COLD_SEARCHES = 1000;
  localparam int NOISE_DIVERSITY_SEARCHES = 500;
  localparam real NOISE_SNR_DB = 0.0;

  // False hits of the release on the same windows over seeds 1 to 3: none of 6,000 warm, one of
  // 3,000 cold and none of 1,500 in the diversity build. A run may not see more than that, except
  // one warm hit in its 2,000 windows. At the release's own warm rate, 5 in 100,000 paired windows
  // (noise_rates.mk), a limit of none fails about one run in ten by chance, and one fails one in
  // 200. The paired run gave the equal-halves search 2 warm hits in the same 100,000.
  localparam int FALSE_HITS_WARM_MAX = 1;
  localparam int FALSE_HITS_COLD_MAX = 1;
  localparam int FALSE_HITS_DIVERSITY_MAX = 0;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  // Warm searches on three copies of the reference 16 samples apart, whose windows tie on S
  localparam int TIED_SEARCHES = 12;
  localparam real TIED_BODY_SCALE = 200.0;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   init_busy = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  // Raised with +WATCHDOG=<cycles> for long noise runs. The plusarg is read in the main initial
  // block, because another initial block would change the seed of its thread and so every draw.
  longint watchdog_cycles = WATCHDOG_CYCLES;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", watchdog_cycles);
    end
  end

  // Quiet-miss levels per link and hop parity, drawn once per run
  logic [MAX_LINKS-1:0][1:0][7:0] floor_level;
  int quiet_results;

  initial begin
    for (int link = 0; link < MAX_LINKS; link++) begin
      for (int parity = 0; parity < 2; parity++) begin
        floor_level[link][parity] = ($urandom_range(0, 3) == 0) ? 8'd0 : 8'($urandom());
      end
    end
    quiet_results = 0;
  end

  // Two benches, single and diversity
  logic [BUILDS-1:0] grant_valid;
  blx_search_t [BUILDS-1:0] grant;
  logic [BUILDS-1:0] ready;
  logic [BUILDS-1:0] result_valid;
  blx_search_result_t [BUILDS-1:0] result;
  logic [BUILDS-1:0][MAX_ANTENNAS-1:0] wr_valid;
  logic [BUILDS-1:0][MAX_ANTENNAS-1:0][STREAM_W-1:0] wr_stream;
  logic [BUILDS-1:0][MAX_ANTENNAS-1:0][TILE_ADDR_W-1:0] wr_addr;
  logic [BUILDS-1:0][MAX_ANTENNAS-1:0][IQ_W-1:0] wr_data;
  // Sample counts as the ingest shows them: in the cycle sample n is written the count is n + 1
  logic [BUILDS-1:0][NUM_STREAMS-1:0][COUNT_W-1:0] stream_count;
  int collisions;

  for (genvar b = 0; b < BUILDS; b++) begin : g_bench
    logic [CLIENTS-1:0] rd_valid;
    blx_tile_req_t [CLIENTS-1:0] rd_req;
    logic [CLIENTS-1:0][IQ_W-1:0] rd_data;

    acq_tile_model u_tiles (
        .clk      (clk),
        .wr_valid (wr_valid[b]),
        .wr_stream(wr_stream[b]),
        .wr_addr  (wr_addr[b]),
        .wr_data  (wr_data[b]),
        .rd_valid (rd_valid),
        .rd_req   (rd_req),
        .rd_data  (rd_data)
    );

    blx_acq_pool #(
        .NUM_ANTENNAS(b + 1)
    ) u_pool (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .init_busy             (init_busy),
        .sched_pool_grant_valid(grant_valid[b]),
        .sched_pool_grant      (grant[b]),
        .regs_pool_floor_level (floor_level),
        .ingest_count          (stream_count[b]),
        .pool_sched_ready      (ready[b]),
        .acq_buf_rd_valid      (rd_valid),
        .acq_buf_rd_req        (rd_req),
        .buf_acq_rd_data       (rd_data),
        .pool_result_valid     (result_valid[b]),
        .pool_result           (result[b])
    );

    // No word is read in the cycle it is written
    always @(posedge clk) begin
      if (rst_n) begin
        for (int client = 0; client < CLIENTS; client++) begin
          for (int a = 0; a < MAX_ANTENNAS; a++) begin
            if (rd_valid[client] && wr_valid[b][a] && rd_req[client].stream == wr_stream[b][a]
                && rd_req[client].addr == wr_addr[b][a]) begin
              collisions++;
              failures++;
              if (collisions <= 10)
                $error("build %0d: client %0d read stream %0d address %0d in its write cycle", b,
                       client, rd_req[client].stream, rd_req[client].addr);
            end
          end
        end
      end
    end
  end

  // Scoreboard state
  acq_case pending[int];
  blx_search_t pending_grant[int];
  int pending_floor[int];
  int model_mismatches;
  int latency_failures;
  longint grant_cycle[int];
  int checked[BUILDS];
  int acquired[BUILDS];
  int failures;
  int max_warm_latency;
  int max_cold_latency;
  int min_warm_latency = 1 << 30;
  int min_cold_latency = 1 << 30;
  int group_checked;
  int group_acquired;
  real group_error_sum;
  real group_error_square_sum;
  real group_error_max;
  int group_hits;
  int group_misplaced;
  int group_first_early;
  int group_wrong_int;
  int group_wrong_cfo;
  real group_norm[$];
  bit expect_acquired;
  int last_int_cfo;
  bit last_hit;
  int last_offset;
  real last_cfo_error;
  bit last_unguarded_hit;
  int last_unguarded_offset;
  acq_sync_tx tx;
  int next_id;

  function automatic int freq_scale(int freq);
    real ratio;
    ratio = (2402.0e6 + 2.0e6 * freq) * 128.0 / SAMPLE_RATE;
    return int'($floor(ratio + 0.5));
  endfunction

  function automatic int cfo_norm_for(real hz, int freq);
    real carrier;
    carrier = 2402.0e6 + 2.0e6 * freq;
    return int'($floor(hz / carrier * 137438953472.0 + 0.5));
  endfunction

  // Total CFO the search reports, in Hz
  function automatic real reported_cfo(acq_case c, blx_search_result_t r);
    longint base;
    longint total;
    if (c.cold) begin
      base = longint'(r.int_cfo) <<< 19;
    end else begin
      base = (longint'(c.cfo_norm) * freq_scale(c.freq) + (longint'(1) <<< 19)) >>> 20;
    end
    total = base + longint'(r.residual_inc);
    return real'(total) * SAMPLE_RATE / 16777216.0;
  endfunction

  // Normalized strong-lag metric from the result's metric field and the window energy after the
  // gain. The field drops 19 bits, so we take the middle of its step.
  function automatic real normalized_metric(acq_case c, blx_search_result_t r);
    real energy;
    real scale;
    energy = 0.0;
    scale  = real'(c.gain) / 256.0;
    for (int a = 0; a < c.num_antennas; a++) begin
      for (int i = 0; i < WINDOW; i++) begin
        real re;
        real im;
        re = scale * real'($signed(c.window[a][i][11:0]));
        im = scale * real'($signed(c.window[a][i][23:12]));
        energy += re * re + im * im;
      end
    end
    if (energy <= 0.0) return 0.0;
    return (real'(r.metric) + 0.5) * (2.0 ** METRIC_FIELD_SHIFT) * 256.0 /
        (energy * real'(BODY_ENERGY));
  endfunction

  // Integer CFO hypothesis closest to the CFO sent
  function automatic int nearest_hypothesis(acq_case c);
    return int'($floor(c.cfo_hz / SUBCARRIER_HZ + 0.5));
  endfunction

  // Every path on every antenna within the window's reach of the timing
  function automatic bit offset_allowed(acq_case c, int offset);
    int first;
    int last;
    first = c.lag;
    last  = c.lag + (c.two_path ? c.path_delay : 0);
    if (c.num_antennas == 2) last += c.antenna_skew;
    return first >= offset - PATH_EARLY_MAX && last <= offset + PATH_LATE_MAX;
  endfunction

  // The result bit for bit against the reference model on the same window and grant
  task automatic check_model(acq_case c, blx_search_t grant, int floor, blx_search_result_t r);
    blx_ref_cint_t window[MAX_ANTENNAS][SYNC_WIN_LEN];
    blx_search_result_t expected;
    for (int a = 0; a < MAX_ANTENNAS; a++) begin
      for (int i = 0; i < SYNC_WIN_LEN; i++) begin
        window[a][i] = ref_unpack_iq(a < c.num_antennas ? c.window[a][i] : '0);
      end
    end
    expected = blx_ref_acq::search(grant, window, c.num_antennas, floor);
    if (r.quiet) quiet_results++;
    if (c.sidelobe != 0) begin
      blx_search_result_t unguarded;
      blx_ref_acq::guard_off = 1'b1;
      unguarded = blx_ref_acq::search(grant, window, c.num_antennas, floor);
      blx_ref_acq::guard_off = 1'b0;
      last_unguarded_hit = unguarded.hit;
      last_unguarded_offset = int'($signed(unguarded.offset));
    end
    if (r != expected) begin
      model_mismatches++;
      if (model_mismatches <= 10)
        $error(
            "search %0d: hit %0d offset %0d int %0d residual %0d metric %0d, the model gives hit %0d offset %0d int %0d residual %0d metric %0d",
            c.id,
            r.hit,
            int'(r.offset),
            int'(r.int_cfo),
            int'(r.residual_inc),
            r.metric,
            expected.hit,
            int'(expected.offset),
            int'(expected.int_cfo),
            int'(expected.residual_inc),
            expected.metric
        );
      failures++;
    end
  endtask

  task automatic check_result(int b, blx_search_result_t r);
    int key;
    acq_case c;
    int latency;
    real error;
    bit good;
    key = {b[0], 15'(r.hop)};
    if (!pending.exists(key)) begin
      $error("build %0d: result for hop %0d that was never granted", b, r.hop);
      failures++;
      return;
    end
    c = pending[key];
    latency = int'(cycle - grant_cycle[key]);
    pending.delete(key);
    // A rewritten window holds other samples than the case's, so only the miss is checked
    if (!c.rewritten) check_model(c, pending_grant[key], pending_floor[key], r);
    pending_grant.delete(key);
    pending_floor.delete(key);
    if (c.cold) begin
      if (latency > max_cold_latency) max_cold_latency = latency;
      if (latency < min_cold_latency) min_cold_latency = latency;
      if (latency < COLD_CYCLES_MIN || latency > COLD_CYCLES_MAX) begin
        latency_failures++;
        if (latency_failures <= 10)
          $error(
              "cold search %0d took %0d cycles, not %0d to %0d",
              c.id,
              latency,
              COLD_CYCLES_MIN,
              COLD_CYCLES_MAX
          );
        failures++;
      end
    end else begin
      if (latency > max_warm_latency) max_warm_latency = latency;
      if (latency < min_warm_latency) min_warm_latency = latency;
      if (latency < WARM_CYCLES_MIN || latency > WARM_CYCLES_MAX) begin
        latency_failures++;
        if (latency_failures <= 10)
          $error(
              "warm search %0d took %0d cycles, not %0d to %0d",
              c.id,
              latency,
              WARM_CYCLES_MIN,
              WARM_CYCLES_MAX
          );
        failures++;
      end
    end
    if (r.link != LINK_W'(c.link) || r.epoch != EPOCH_W'(c.id) || r.freq != FREQ_W'(c.freq) ||
        r.cold != c.cold) begin
      $error(
          "search %0d: result fields link %0d epoch %0d freq %0d cold %0d do not match the grant",
          c.id, r.link, r.epoch, r.freq, r.cold);
      failures++;
    end
    error = reported_cfo(c, r) - c.cfo_hz;
    good = r.hit && offset_allowed(c, int'(r.offset)) && error <= CFO_TOLERANCE_HZ &&
        error >= -CFO_TOLERANCE_HZ;
    last_hit = r.hit;
    last_offset = int'($signed(r.offset));
    last_int_cfo = int'(r.int_cfo);
    last_cfo_error = error;
    checked[b]++;
    group_checked++;
    if (r.hit) group_hits++;
    if (r.hit && !c.noise_only && !offset_allowed(c, int'($signed(r.offset)))) group_misplaced++;
    if (good && c.lag < 16 && int'($signed(r.offset)) != c.lag + 1) group_first_early++;
    if (r.hit && !c.noise_only && c.cold && int'($signed(r.int_cfo)) != nearest_hypothesis(c))
      group_wrong_int++;
    if (r.hit && !c.noise_only && (error > CFO_TOLERANCE_HZ || error < -CFO_TOLERANCE_HZ))
      group_wrong_cfo++;
    group_norm.push_back(normalized_metric(c, r));
    if (good) begin
      acquired[b]++;
      group_acquired++;
      group_error_sum += error;
      group_error_square_sum += error * error;
      if (error > group_error_max) group_error_max = error;
      if (-error > group_error_max) group_error_max = -error;
    end
    if (c.noise_only) begin
      if (r.hit)
        $display(
            "FALSE HIT search %0d build %0d: cold %0d round %0d -> offset %0d int %0d metric %0d",
            c.id,
            b,
            c.cold,
            c.cold_round,
            int'(r.offset),
            int'(r.int_cfo),
            r.metric
        );
    end else if (good != expect_acquired || (!good && c.snr_db < 10.0)) begin
      $display(
          "%s search %0d build %0d: lag %0d cfo %0.0f Hz snr %0.1f dB second path %0.2f at +%0d cold %0d round %0d -> hit %0d offset %0d int %0d cfo error %0.0f Hz metric %0d",
          good ? "UNEXPECTED HIT" : "MISS", c.id, b, c.lag, c.cfo_hz, c.snr_db,
          c.two_path ? c.path_gain : 0.0, c.two_path ? c.path_delay : 0, c.cold, c.cold_round,
          r.hit, int'(r.offset), int'(r.int_cfo), error, r.metric);
    end
  endtask

  for (genvar b = 0; b < BUILDS; b++) begin : g_monitor
    always @(posedge clk) begin
      if (rst_n && result_valid[b]) begin
        check_result(b, result[b]);
      end
    end
  end

  // Write the window into the tiles, then grant the search
  task automatic run_search(acq_case c, bit wait_grant = 1'b1);
    int b;
    b = c.build;
    tx.build(c);
    // An attenuated window, 18 dB down, so that its energy can lie below the quiet floor
    if (c.attenuated) begin
      for (int a = 0; a < c.num_antennas; a++) begin
        for (int i = 0; i < WINDOW; i++) begin
          c.window[a][i] = {12'($signed(c.window[a][i][23:12]) >>> 3),
                            12'($signed(c.window[a][i][11:0]) >>> 3)};
        end
      end
    end
    for (int i = 0; i < WINDOW; i++) begin
      @(negedge clk);
      for (int a = 0; a < MAX_ANTENNAS; a++) begin
        wr_valid[b][a]  = a < c.num_antennas;
        wr_stream[b][a] = STREAM_W'(c.num_antennas == 2 ? 2 * c.link + a : c.link);
        wr_addr[b][a]   = TILE_ADDR_W'(c.win_start + i);
        wr_data[b][a]   = c.window[a][i];
        if (a < c.num_antennas) stream_count[b][wr_stream[b][a]] = COUNT_W'(c.win_start + i + 1);
      end
    end
    @(negedge clk);
    wr_valid[b] = '0;
    if (wait_grant) begin
      grant_search(c);
    end
  endtask

  // Further samples on the case's streams after its window, one every 'period' cycles
  task automatic write_on(acq_case c, int period, int samples);
    int b;
    b = c.build;
    repeat (samples) begin
      @(negedge clk);
      for (int a = 0; a < MAX_ANTENNAS; a++) begin
        wr_valid[b][a] = a < c.num_antennas;
        wr_stream[b][a] = STREAM_W'(c.num_antennas == 2 ? 2 * c.link + a : c.link);
        if (a < c.num_antennas) begin
          wr_addr[b][a] = TILE_ADDR_W'(stream_count[b][wr_stream[b][a]]);
          wr_data[b][a] = IQ_W'($urandom());
          stream_count[b][wr_stream[b][a]] = stream_count[b][wr_stream[b][a]] + 1;
        end
      end
      repeat (period - 1) begin
        @(negedge clk);
        wr_valid[b] = '0;
      end
    end
    @(negedge clk);
    wr_valid[b] = '0;
  endtask

  function automatic blx_search_t grant_of(acq_case c);
    blx_search_t value;
    value = '0;
    value.link = LINK_W'(c.link);
    value.epoch = EPOCH_W'(c.id);
    value.hop = HOP_W'(c.id);
    value.freq = FREQ_W'(c.freq);
    value.cold = c.cold;
    value.cold_round = HYP_W'(c.cold_round);
    value.win_start_a = COUNT_W'(c.win_start);
    value.win_start_b = COUNT_W'(c.win_start);
    value.intact = !c.not_intact;
    value.gain_a = GAIN_W'(c.gain);
    value.gain_b = GAIN_W'(c.gain);
    value.threshold = 8'(c.threshold);
    value.cfo_norm = CFO_W'(c.cfo_norm);
    return value;
  endfunction

  // The largest floor level at which the model calls the case's window not quiet, which is its
  // energy in units of 2^12 when that lies below 255
  function automatic int quiet_edge(acq_case c);
    blx_ref_cint_t window[MAX_ANTENNAS][SYNC_WIN_LEN];
    blx_search_t value;
    int low;
    int high;
    for (int a = 0; a < MAX_ANTENNAS; a++) begin
      for (int i = 0; i < SYNC_WIN_LEN; i++) begin
        window[a][i] = ref_unpack_iq(a < c.num_antennas ? c.window[a][i] : '0);
      end
    end
    value = grant_of(c);
    low = 0;
    high = 255;
    while (low < high) begin
      int middle;
      blx_search_result_t expected;
      middle = (low + high + 1) / 2;
      expected = blx_ref_acq::search(value, window, c.num_antennas, middle);
      if (expected.quiet) high = middle - 1;
      else low = middle;
    end
    return low;
  endfunction

  task automatic grant_search(acq_case c);
    int b;
    int key;
    b   = c.build;
    key = {b[0], 15'(c.id)};
    while (!ready[b]) @(negedge clk);
    grant_valid[b] = 1'b1;
    grant[b] = grant_of(c);
    pending[key] = c;
    pending_grant[key] = grant[b];
    pending_floor[key] = int'(floor_level[c.link][c.id % 2]);
    grant_cycle[key] = cycle;
    @(negedge clk);
    grant_valid[b] = 1'b0;
  endtask

  function automatic acq_case new_case(int build, real snr_db, int lag, real cfo_hz);
    acq_case c;
    c = new();
    c.id = next_id++;
    c.build = build;
    c.num_antennas = build + 1;
    c.link = c.id % (MAX_LINKS / c.num_antennas);
    c.snr_db = snr_db;
    c.lag = lag;
    c.cfo_hz = cfo_hz;
    c.freq = $urandom_range(NUM_FREQS - 1);
    c.threshold = DEFAULT_THRESHOLD;
    c.gain = 256;
    c.amplitude = 700.0;
    c.win_start = $urandom;
    return c;
  endfunction

  function automatic string channel_name(int channel);
    string names[CHANNELS];
    names = '{"flat", "echo", "two equal paths"};
    return names[channel];
  endfunction

  // Lags that keep the second path inside the search span
  function automatic acq_case channel_case(int channel, real snr_db, real cfo_hz);
    acq_case c;
    c = new_case(0, snr_db, $urandom_range(29) - 16, cfo_hz);
    case (channel)
      1: begin
        c.two_path = 1'b1;
        c.path_delay = $urandom_range(2, 1);
        c.path_gain = uniform(0.0, ECHO_GAIN_MAX);
      end
      2: begin
        c.two_path = 1'b1;
        c.path_delay = $urandom_range(3, 1);
        c.path_gain = 1.0;
      end
      default: ;
    endcase
    return c;
  endfunction

  task automatic drain();
    while (pending.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic start_group();
    group_checked = 0;
    group_acquired = 0;
    group_error_sum = 0.0;
    group_error_square_sum = 0.0;
    group_error_max = 0.0;
    group_hits = 0;
    group_misplaced = 0;
    group_first_early = 0;
    group_wrong_int = 0;
    group_wrong_cfo = 0;
    group_norm.delete();
  endtask

  // Spread of the normalized peak metric over the group, against the threshold
  task automatic show_metric_spread(string name);
    real sorted[$];
    real sum;
    int  under;
    sorted = group_norm;
    sorted.sort();
    if (sorted.size() == 0) return;
    sum   = 0.0;
    under = 0;
    foreach (sorted[i]) begin
      sum += sorted[i];
      if (sorted[i] <= real'(DEFAULT_THRESHOLD) / THRESHOLD_SCALE) under++;
    end
    $display(
        "%s: normalized metric over %0d searches: mean %0.4f, min %0.4f, 1st percentile %0.4f, median %0.4f, 99th percentile %0.4f, max %0.4f, %0d at or under %0.4f",
        name, sorted.size(), sum / real'(sorted.size()), sorted[0], sorted[sorted.size()/100],
        sorted[sorted.size()/2], sorted[(sorted.size()*99)/100], sorted[$], under,
        real'(DEFAULT_THRESHOLD) / THRESHOLD_SCALE);
  endtask

  // Hits on windows of noise alone, warm or cold. With +NOISE_SEED=<n> each group reseeds the
  // bench's thread first and prints a checksum of its windows, so that two benches whose earlier
  // rows differ still draw the same noise and can be shown to.
  task automatic measure_false_hits(string name, int build, int searches, bit cold, int limit);
    acq_case c;
    int noise_seed;
    bit paired;
    logic [31:0] checksum;
    paired = $value$plusargs("NOISE_SEED=%d", noise_seed);
    if (paired) begin
      process::self().srandom(noise_seed + 2 * build + int'(cold));
      tx.srandom(noise_seed + 2 * build + int'(cold));
    end
    checksum = '0;
    start_group();
    expect_acquired = 1'b0;
    for (int i = 0; i < searches; i++) begin
      c = new_case(build, NOISE_SNR_DB, 0, 0.0);
      c.noise_only = 1'b1;
      c.cold = cold;
      c.cold_round = i % 3;
      run_search(c);
      for (int a = 0; a < c.num_antennas; a++) begin
        for (int n = 0; n < WINDOW; n++) begin
          checksum = {checksum[30:0], checksum[31]} ^ 32'(c.window[a][n]) ^ 32'(c.win_start);
        end
      end
    end
    drain();
    $display("%s: %0d false hits in %0d windows (%0.3f%%)", name, group_hits, group_checked,
             100.0 * real'(group_hits) / real'(group_checked));
    if (paired) $display("%s: window checksum %08h, seed %0d", name, checksum, noise_seed);
    show_metric_spread(name);
    if (group_hits > limit) begin
      $error("%s: %0d false hits, more than the limit of %0d", name, group_hits, limit);
      failures++;
    end
    expect_acquired = 1'b1;
  endtask

  task automatic expect_group(string name, int minimum);
    real mean;
    real rms;
    drain();
    mean = 0.0;
    rms  = 0.0;
    if (group_acquired != 0) begin
      mean = group_error_sum / real'(group_acquired);
      rms  = $sqrt(group_error_square_sum / real'(group_acquired));
    end
    $display(
        "%s: %0d of %0d acquired, %0d hits with a path outside -1 to +2, %0d acquired with the first path not at -1, CFO error mean %0.0f Hz, rms %0.0f Hz, largest %0.0f Hz",
        name, group_acquired, group_checked, group_misplaced, group_first_early, mean, rms,
        group_error_max);
    if (group_acquired < minimum) begin
      $error("%s: %0d acquired, at least %0d expected", name, group_acquired, minimum);
      failures++;
    end
  endtask

  initial begin
    acq_case c;
    int noise_warm_searches;
    int noise_cold_searches;
    int noise_diversity_searches;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    tx = new();
    next_id = 1;
    failures = 0;
    grant_valid = '0;
    grant = '0;
    wr_valid = '0;
    wr_stream = '0;
    wr_addr = '0;
    wr_data = '0;
    stream_count = '0;
    collisions = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    init_busy = 1'b0;

    // Lags at the edges and the centre
    expect_acquired = 1'b1;
    start_group();
    for (int lag = -16; lag <= 16; lag += 16) begin
      run_search(new_case(0, 20.0, lag, 0.0));
    end
    expect_group("lags -16, 0, +16", 3);

    // CFO at the ends of the warm range
    start_group();
    for (int sign = -1; sign <= 1; sign += 2) begin
      run_search(new_case(0, 20.0, $urandom_range(32) - 16, 20.0e3 * sign));
    end
    expect_group("CFO +-20 kHz", 2);

    // Noiseless CFO accuracy, warm from zero carried CFO and cold in round 0
    for (int cold = 0; cold <= 1; cold++) begin
      foreach (DIRECTED_CFO_HZ[i]) begin
        c = new_case(0, 20.0, $urandom_range(32) - 16, DIRECTED_CFO_HZ[i]);
        c.noiseless = 1'b1;
        c.cold = cold[0];
        start_group();
        run_search(c);
        drain();
        $display("noiseless %s %0.0f Hz: int %0d cfo error %0.0f Hz", cold ? "cold" : "warm",
                 DIRECTED_CFO_HZ[i], last_int_cfo, last_cfo_error);
        // A cold hit may take the hypothesis next to the nearest, because the angle test passes
        // residuals up to 36 kHz, so only the total CFO is held to the accuracy limit
        if (group_acquired != 1 || last_int_cfo > nearest_hypothesis(c) + 1 ||
            last_int_cfo < nearest_hypothesis(c) - 1 || (!c.cold && last_int_cfo != 0) ||
            last_cfo_error > CFO_ACCURACY_HZ || last_cfo_error < -CFO_ACCURACY_HZ) begin
          $error("noiseless %s %0.0f Hz: hit %0d int %0d cfo error %0.0f Hz, %0.0f Hz allowed",
                 cold ? "cold" : "warm", DIRECTED_CFO_HZ[i], last_hit, last_int_cfo,
                 last_cfo_error, CFO_ACCURACY_HZ);
          failures++;
        end
      end
    end

    // Mean CFO error of noise-free searches across +-20 kHz, warm and cold, against the CFO
    // that was sent
    for (int cold = 0; cold <= 1; cold++) begin
      real mean;
      start_group();
      for (int i = 0; i < SWEEP_STEPS; i++) begin
        real offset;
        offset = -SWEEP_SPAN_HZ / 2.0 + SWEEP_SPAN_HZ * real'(i) / real'(SWEEP_STEPS - 1);
        c = new_case(0, 20.0, $urandom_range(32) - 16, offset);
        c.noiseless = 1'b1;
        c.cold = cold[0];
        run_search(c);
      end
      expect_group(cold ? "noiseless sweep, cold" : "noiseless sweep, warm", SWEEP_STEPS);
      mean = group_acquired != 0 ? group_error_sum / real'(group_acquired) : 0.0;
      $display("noiseless sweep %s: mean CFO error %0.1f Hz", cold ? "cold" : "warm", mean);
      if (mean > CFO_MEAN_LIMIT_HZ || mean < -CFO_MEAN_LIMIT_HZ) begin
        $error("noiseless sweep %s: mean CFO error %0.1f Hz, %0.0f Hz allowed",
               cold ? "cold" : "warm", mean, CFO_MEAN_LIMIT_HZ);
        failures++;
      end
    end

    // Noise-free CFO error on the three channels over +-20 kHz, warm and cold in round 0
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int cold = 0; cold <= 1; cold++) begin
        string name;
        real mean;
        name = $sformatf("noiseless %s, %s", channel_name(channel), cold ? "cold" : "warm");
        start_group();
        for (int i = 0; i < BIAS_SEARCHES; i++) begin
          c = channel_case(channel, 30.0, -SWEEP_SPAN_HZ / 2.0 +
                                          SWEEP_SPAN_HZ * real'(i) / real'(BIAS_SEARCHES - 1));
          c.noiseless = 1'b1;
          c.cold = cold[0];
          run_search(c);
        end
        expect_group(name, BIAS_SEARCHES - CHANNEL_MISSES_MAX);
        mean = group_acquired != 0 ? group_error_sum / real'(group_acquired) : 0.0;
        $display("%s: mean CFO error %0.1f Hz, largest %0.1f Hz", name, mean, group_error_max);
        if (mean > BIAS_MEAN_LIMIT_HZ || mean < -BIAS_MEAN_LIMIT_HZ ||
            group_error_max > BIAS_WORST_LIMIT_HZ) begin
          $error("%s: mean CFO error %0.1f Hz and largest %0.1f Hz, %0.0f and %0.0f Hz allowed",
                 name, mean, group_error_max, BIAS_MEAN_LIMIT_HZ, BIAS_WORST_LIMIT_HZ);
          failures++;
        end
      end
    end

    // Residual CFO of warm searches at 30 dB on the three channels
    for (int channel = 0; channel < CHANNELS; channel++) begin
      string name;
      real rms;
      name = $sformatf("residual CFO at 30 dB, %s", channel_name(channel));
      start_group();
      for (int i = 0; i < RESIDUAL_SEARCHES; i++) begin
        c = channel_case(channel, RESIDUAL_SNR_DB, uniform(-20.0e3, 20.0e3));
        run_search(c);
      end
      expect_group(name, RESIDUAL_SEARCHES - CHANNEL_MISSES_MAX);
      rms = group_acquired != 0 ? $sqrt(group_error_square_sum / real'(group_acquired)) : 0.0;
      if (rms > RESIDUAL_RMS_LIMIT_HZ) begin
        $error("%s: %0.0f Hz rms, %0.0f Hz allowed", name, rms, RESIDUAL_RMS_LIMIT_HZ);
        failures++;
      end
    end

    // Sidelobes 16 lags late and early that outrank the path. The model without the guard must
    // peak on them with a hit, and the search must find the path.
    for (int side = -1; side <= 1; side += 2) begin
      string name;
      int planted;
      name = side > 0 ? "sidelobe 16 lags late" : "sidelobe 16 lags early";
      planted = 0;
      start_group();
      for (int i = 0; i < SIDELOBE_SEARCHES; i++) begin
        int path_lag;
        int sidelobe_lag;
        path_lag = side > 0 ? int'($urandom_range(12)) - 14 : int'($urandom_range(12)) + 2;
        c = new_case(0, 30.0, path_lag, uniform(-SIDELOBE_CFO_HZ, SIDELOBE_CFO_HZ));
        c.sidelobe = side;
        sidelobe_lag = c.lag + 16 * side;
        last_unguarded_hit = 1'b0;
        run_search(c);
        drain();
        if (last_unguarded_hit && sidelobe_lag >= last_unguarded_offset - PATH_EARLY_MAX &&
            sidelobe_lag <= last_unguarded_offset + PATH_LATE_MAX)
          planted++;
      end
      expect_group(name, SIDELOBE_SEARCHES);
      $display("%s: %0d of %0d searches hit the sidelobe without the guard", name, planted,
               SIDELOBE_SEARCHES);
      if (planted != SIDELOBE_SEARCHES) begin
        $error("%s: without the guard only %0d of %0d searches hit the sidelobe", name, planted,
               SIDELOBE_SEARCHES);
        failures++;
      end
    end

    // Carried CFO scaled to the hop frequency
    start_group();
    for (int i = 0; i < 8; i++) begin
      real carried;
      carried = (i % 2 == 0) ? 61.0e3 : -83.0e3;
      c = new_case(0, 20.0, $urandom_range(32) - 16, 0.0);
      c.cfo_norm = cfo_norm_for(carried, c.freq);
      c.cfo_hz = carried + uniform(-15.0e3, 15.0e3);
      run_search(c);
    end
    expect_group("carried CFO", 8);

    // Gain applied to a quiet stream
    start_group();
    c = new_case(0, 20.0, 5, 7.0e3);
    c.gain = 1024;
    run_search(c);
    expect_group("gain 4.0", 1);

    // Two-path channel
    start_group();
    for (int i = 0; i < 20; i++) begin
      c = new_case(0, 20.0, $urandom_range(32) - 16, uniform(-20.0e3, 20.0e3));
      c.two_path = 1'b1;
      c.path_delay = 1 + i % 2;
      run_search(c);
    end
    expect_group("two-path", 20);

    // Cold search over the rounds: a tested hypothesis must win, an untested one may only
    // give a hit with the right CFO
    for (int m = -2; m <= 2; m++) begin
      int found;
      found = 0;
      for (int round = 0; round < 3; round++) begin
        bit tested;
        tested = 1'b0;
        case (round)
          0: tested = m >= -1 && m <= 1;
          1: tested = m == -2 || m == 2 || m == 0;
          default: tested = m >= -2 && m <= 1 && m != 0;
        endcase
        c = new_case(0, 20.0, $urandom_range(32) - 16, 48.0e3 * m + uniform(-10.0e3, 10.0e3));
        c.cold = 1'b1;
        c.cold_round = round;
        c.cfo_norm = cfo_norm_for(30.0e3, c.freq);
        start_group();
        expect_acquired = tested;
        run_search(c);
        drain();
        if (tested && (!last_hit || last_int_cfo != m || group_acquired != 1)) begin
          $error("cold m=%0d round %0d: hit %0d int %0d cfo error %0.0f", m, round, last_hit,
                 last_int_cfo, last_cfo_error);
          failures++;
        end
        if (!tested && last_hit && group_acquired != 1) begin
          $error("cold m=%0d round %0d: untested hypothesis gave a wrong CFO (%0.0f Hz off)", m,
                 round, last_cfo_error);
          failures++;
        end
        found += group_acquired;
      end
      if (found == 0) begin
        $error("cold m=%0d not found within three rounds", m);
        failures++;
      end
    end
    expect_acquired = 1'b1;

    // Noise alone must not pass the threshold
    start_group();
    expect_acquired = 1'b0;
    for (int i = 0; i < 20; i++) begin
      c = new_case(0, 8.0, 0, 0.0);
      c.noise_only = 1'b1;
      run_search(c);
    end
    drain();
    if (group_hits != 0) begin
      $error("noise alone hit %0d times", group_hits);
      failures++;
    end
    $display("noise only: %0d hits in %0d searches", group_hits, group_checked);

    // A clean window granted as no longer intact must miss
    start_group();
    expect_acquired = 1'b0;
    for (int i = 0; i < 10; i++) begin
      c = new_case(0, 20.0, 0, 0.0);
      c.not_intact = 1'b1;
      run_search(c);
    end
    drain();
    if (group_acquired != 0) begin
      $error("window not intact acquired %0d times", group_acquired);
      failures++;
    end
    $display("not intact: %0d of %0d acquired", group_acquired, group_checked);
    expect_acquired = 1'b1;

    // Diversity build, antenna B one sample behind antenna A
    start_group();
    for (int i = 0; i < 10; i++) begin
      c = new_case(1, 15.0, $urandom_range(31) - 16, uniform(-20.0e3, 20.0e3));
      c.antenna_skew = 1;
      run_search(c);
    end
    expect_group("diversity, peaks one sample apart", 10);

    // Two results in the same cycle: a cold and a warm search timed to finish together
    start_group();
    begin
      acq_case cold_case;
      acq_case warm_case;
      cold_case = new_case(0, 20.0, 3, 2.0e3);
      cold_case.cold = 1'b1;
      warm_case = new_case(0, 20.0, -7, -3.0e3);
      run_search(cold_case, 1'b0);
      run_search(warm_case, 1'b0);
      fork
        grant_search(cold_case);
        begin
          repeat (max_cold_latency - max_warm_latency) @(negedge clk);
          grant_search(warm_case);
        end
      join
    end
    expect_group("simultaneous results", 2);

    // Low-SNR target, single build
    start_group();
    for (int i = 0; i < RANDOM_SEARCHES; i++) begin
      run_search(new_case(0, 8.0, $urandom_range(32) - 16, uniform(-20.0e3, 20.0e3)));
    end
    expect_group("8 dB, single build", (RANDOM_SEARCHES * 99 + 99) / 100);
    show_metric_spread("8 dB, single build");

    // Low-SNR target, diversity build
    start_group();
    for (int i = 0; i < DIVERSITY_SEARCHES; i++) begin
      run_search(new_case(1, 8.0, $urandom_range(32) - 16, uniform(-20.0e3, 20.0e3)));
    end
    expect_group("8 dB, diversity build", (DIVERSITY_SEARCHES * 99 + 99) / 100);
    show_metric_spread("8 dB, diversity build");

    // False hits on noise alone
    noise_warm_searches = NOISE_SEARCHES;
    noise_cold_searches = NOISE_COLD_SEARCHES;
    noise_diversity_searches = NOISE_DIVERSITY_SEARCHES;
    void'($value$plusargs("NOISE_WARM_SEARCHES=%d", noise_warm_searches));
    void'($value$plusargs("NOISE_COLD_SEARCHES=%d", noise_cold_searches));
    void'($value$plusargs("NOISE_DIVERSITY_SEARCHES=%d", noise_diversity_searches));
    measure_false_hits("noise only, warm, single build", 0, noise_warm_searches, 1'b0,
                       FALSE_HITS_WARM_MAX);
    measure_false_hits("noise only, cold, single build", 0, noise_cold_searches, 1'b1,
                       FALSE_HITS_COLD_MAX);
    measure_false_hits("noise only, warm, diversity build", 1, noise_diversity_searches, 1'b0,
                       FALSE_HITS_DIVERSITY_MAX);

    // Two equal paths, both inside the search span
    for (int delay = 1; delay <= 3; delay++) begin
      start_group();
      for (int i = 0; i < EQUAL_PATH_SEARCHES; i++) begin
        c = new_case(0, EQUAL_PATH_SNR_DB, $urandom_range(32 - delay) - 16,
                     uniform(-20.0e3, 20.0e3));
        c.two_path = 1'b1;
        c.path_delay = delay;
        c.path_gain = 1.0;
        run_search(c);
      end
      expect_group($sformatf("two equal paths %0d apart at 30 dB", delay),
                   (EQUAL_PATH_SEARCHES * 99 + 99) / 100);
    end

    // Echo of 0.33 or 0.5 one or two samples behind the main path
    start_group();
    foreach (ECHO_GAIN[g]) begin
      for (int delay = 1; delay <= 2; delay++) begin
        for (int i = 0; i < ECHO_SEARCHES; i++) begin
          c = new_case(0, 20.0, $urandom_range(32 - delay) - 16, uniform(-20.0e3, 20.0e3));
          c.two_path = 1'b1;
          c.path_delay = delay;
          c.path_gain = ECHO_GAIN[g];
          run_search(c);
        end
      end
    end
    expect_group("echo 0.33 and 0.5, 1 and 2 samples late", 4 * ECHO_SEARCHES);

    // Cold search with an echo two samples late, every round. A wrong hypothesis can gather the
    // echo's lag into its strong-lag sum and win over the right one. Rounds 0 and 1 must acquire
    // 99 %. Round 2 does not test hypothesis 0, so its searches may miss, but a hit must still
    // give the right total CFO.
    for (int round = 0; round < COLD_ROUNDS; round++) begin
      start_group();
      for (int i = 0; i < COLD_ECHO_SEARCHES; i++) begin
        c = new_case(0, EQUAL_PATH_SNR_DB, $urandom_range(32 - COLD_ECHO_DELAY) - 16,
                     uniform(-20.0e3, 20.0e3));
        c.cold = 1'b1;
        c.cold_round = round;
        c.two_path = 1'b1;
        c.path_delay = COLD_ECHO_DELAY;
        c.path_gain = uniform(COLD_ECHO_GAIN_MIN, COLD_ECHO_GAIN_MAX);
        run_search(c);
      end
      expect_group($sformatf("cold, echo 0.3 to 0.5 two samples late, round %0d", round),
                   round < 2 ? (COLD_ECHO_SEARCHES * 99 + 99) / 100 : 0);
      $display(
          "cold, echo two samples late, round %0d: %0d misses, %0d hits on an integer CFO other than the nearest, %0d hits with the CFO more than %0.0f Hz off",
          round, group_checked - group_hits, group_wrong_int, group_wrong_cfo, CFO_TOLERANCE_HZ);
      if (group_wrong_cfo != 0 || group_misplaced != 0) begin
        $error(
            "cold, echo two samples late, round %0d: %0d hits with a wrong CFO, %0d with a path outside -1 to +2",
            round, group_wrong_cfo, group_misplaced);
        failures++;
      end
    end

    // Two equal paths at -16 and -15, both searched, and at +16 and +17, where the second lies
    // past the span. A hit must hold both paths. The hops at the top may miss.
    for (int top = 0; top <= 1; top++) begin
      start_group();
      for (int i = 0; i < EDGE_SEARCHES; i++) begin
        c = new_case(0, EQUAL_PATH_SNR_DB, top ? 16 : -16, uniform(-20.0e3, 20.0e3));
        c.two_path = 1'b1;
        c.path_delay = 1;
        c.path_gain = 1.0;
        run_search(c);
      end
      expect_group(top ? "two equal paths at +16 and +17" : "two equal paths at -16 and -15",
                   top ? 0 : (EDGE_SEARCHES * 99 + 99) / 100);
      if (group_misplaced != 0) begin
        $error("two equal paths at %s: %0d hits leave a path outside -1 to +2",
               top ? "+16 and +17" : "-16 and -15", group_misplaced);
        failures++;
      end
    end

    // Reset in mid-search, then a grant in the first ready cycle
    for (int i = 0; i < 3; i++) begin
      run_search(new_case(0, 20.0, 0, 0.0));
    end
    @(negedge clk);
    rst_n = 1'b0;
    init_busy = 1'b1;
    pending.delete();
    pending_grant.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (ready[0] || ready[1]) begin
      $error("pool ready during the context clear");
      failures++;
    end
    init_busy = 1'b0;
    start_group();
    c = new_case(0, 20.0, -9, 11.0e3);
    run_search(c);
    expect_group("first grant after reset", 1);

    // Attenuated noise against random quiet floors, in both builds. This group runs last, so
    // that the random draws of the groups above stay as they were.
    start_group();
    expect_acquired = 1'b0;
    for (int i = 0; i < 40; i++) begin
      c = new_case(i % 2, 8.0, 0, 0.0);
      c.noise_only = 1'b1;
      c.attenuated = 1'b1;
      floor_level[c.link][c.id % 2] = ($urandom_range(0, 3) == 0) ? 8'd0 : 8'($urandom());
      run_search(c, i < 32);

      // The last eight sit on the edge: a floor level equal to the energy's units of 2^12 is
      // not quiet, and one more is
      if (i >= 32) begin
        floor_level[c.link][c.id % 2] = 8'(quiet_edge(c) + i % 2);
        grant_search(c);
      end
    end
    drain();
    $display("attenuated noise: %0d hits in %0d searches", group_hits, group_checked);

    // The ingest goes on writing while the engines read. At the rated input, a sample per 64
    // cycles, a window granted 40 samples after it closed is still read whole, and the result
    // is the model's.
    for (int build = 0; build < BUILDS; build++) begin
      start_group();
      expect_acquired = 1'b1;
      for (int i = 0; i < 8; i++) begin
        c = new_case(build, 20.0, 0, 0.0);
        c.cold = i % 2;
        run_search(c, 1'b0);
        write_on(c, 1, 40);
        grant_search(c);
        write_on(c, 64, 5);
        drain();
      end
      expect_group(build ? "rated input, diversity build" : "rated input, single build", 8);
    end

    // At half a sample per cycle a cold search's last pass meets the ingest in the window. The
    // engine must stop reading before any word is rewritten, and the search misses.
    for (int build = 0; build < BUILDS; build++) begin
      start_group();
      expect_acquired = 1'b0;
      for (int i = 0; i < 8; i++) begin
        c = new_case(build, 20.0, 0, 0.0);
        c.cold = 1'b1;
        c.rewritten = 1'b1;
        run_search(c, 1'b0);
        grant_search(c);
        repeat (i % 4) @(negedge clk);
        write_on(c, 2, 160);
        drain();
      end
      $display("rewritten during the search, build %0d: %0d hits in %0d searches", build,
               group_hits, group_checked);
      if (group_hits != 0) begin
        $error("rewritten during the search, build %0d: %0d hits", build, group_hits);
        failures++;
      end
    end

    // A search granted after its window was partly rewritten, with the ingest still writing,
    // reads nothing of it
    for (int build = 0; build < BUILDS; build++) begin
      start_group();
      expect_acquired = 1'b0;
      for (int i = 0; i < 8; i++) begin
        c = new_case(build, 20.0, 0, 0.0);
        c.cold = i % 2;
        c.not_intact = 1'b1;
        c.rewritten = 1'b1;
        run_search(c, 1'b0);
        write_on(c, 1, 76 + i % 4);
        grant_search(c);
        write_on(c, 2, 160);
        drain();
      end
      $display("rewritten before the grant, build %0d: %0d hits in %0d searches", build,
               group_hits, group_checked);
      if (group_hits != 0) begin
        $error("rewritten before the grant, build %0d: %0d hits", build, group_hits);
        failures++;
      end
    end

    // Windows that tie on S from lags 16 apart. The earliest window gives the timing lag + 1,
    // and a later one would give min(lag + 17, +16).
    for (int build = 0; build < BUILDS; build++) begin
      int late;
      late = 0;
      start_group();
      expect_acquired = 1'b1;
      for (int i = 0; i < TIED_SEARCHES; i++) begin
        c = new_case(build, 30.0, int'($urandom_range(13)) - 13, 0.0);
        c.noiseless = 1'b1;
        c.repeated_body = 1'b1;
        c.body_scale = TIED_BODY_SCALE;
        run_search(c);
        drain();
        if (!last_hit || last_offset != c.lag + 1) begin
          late++;
          $error("tied windows, build %0d, copies at lags %0d and %0d: hit %0d timing %0d, the earliest window gives timing %0d",
                 build, c.lag, c.lag + 16, last_hit, last_offset, c.lag + 1);
          failures++;
        end
      end
      expect_group(build ? "tied windows 16 lags apart, diversity build" :
                   "tied windows 16 lags apart, single build", TIED_SEARCHES);
      $display("tied windows 16 lags apart, build %0d: %0d of %0d searches off the earliest timing",
               build, late, TIED_SEARCHES);
    end

    $display("reads in a write cycle: %0d", collisions);

    $display("latency: warm %0d to %0d cycles, cold %0d to %0d cycles, %0d searches outside",
             min_warm_latency, max_warm_latency, min_cold_latency, max_cold_latency,
             latency_failures);
    $display("reference model: %0d of %0d results differ", model_mismatches,
             checked[0] + checked[1]);
    $display("quiet window energy: %0d results", quiet_results);
    if (quiet_results == 0 || quiet_results == checked[0] + checked[1]) begin
      $error("quiet set in %0d of %0d results, so the floor compare went untested", quiet_results,
             checked[0] + checked[1]);
      failures++;
    end
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d failures", failures);
    end
    $finish;
  end

endmodule
