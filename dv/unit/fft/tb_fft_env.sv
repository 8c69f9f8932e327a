// One FFT unit with its tiles, a scheduler and tracking stand-in, and scoreboards
module tb_fft_env
  import blx_pkg::*;
  import tb_fft_model_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1,
    parameter int NUM_JOBS = 200
) (
    input  logic clk,
    output bit   done,
    output int   errors
);

  localparam int NUM_LINKS = NUM_STREAMS / NUM_ANTENNAS;
  localparam int JOB_LEN = FFT_LEN * NUM_ANTENNAS;
  localparam int GRANT_LATENCY_MAX = 4;
  localparam int LONE_LATENCY = 102 + FFT_LEN * (NUM_ANTENNAS - 1);
  localparam int EST_BEATS = NUM_NULLS + NUM_PILOTS;
  localparam int RECENT_LINKS = 3;
  // Jobs admitted with their window one sample inside the scheduler's limit, while their streams
  // go on at a sample per cycle
  localparam int LOST_JOBS = 4;
  localparam int LOST_ADMIT_COUNT = 100;
  localparam int LOST_SAMPLES = 120;
  // Jobs whose window the ingest reaches only during the CP reads of their final pass, about 12
  // reads in, after every read of the main lane
  localparam int LATE_LOST_JOBS = 2;
  localparam int LATE_LOST_READS = 12;
  localparam int WATCH_LIMIT = TILE_DEPTH - 1 - (10 - FFT_BACKOFF);

  // Job kinds
  localparam int KIND_RANDOM = 0;
  localparam int KIND_TONE = 1;
  localparam int KIND_IMPULSE = 2;
  localparam int KIND_SQUARE = 3;
  localparam int NUM_KINDS = 4;

  logic rst_n = 1'b0;
  logic init_busy = 1'b1;

  logic trk_fft_job_valid = 1'b0;
  blx_fft_job_t trk_fft_job;
  logic fft_sched_ready;
  logic [1:0] fft_buf_rd_valid;
  blx_tile_req_t [1:0] fft_buf_rd_req;
  logic [1:0][IQ_W-1:0] buf_fft_rd_data;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count;
  logic fft_trk_cp_valid;
  blx_cp_beat_t fft_trk_cp;
  logic fft_est_valid;
  logic fft_est_antenna;
  blx_raw_bin_t fft_est_bin;
  logic fft_exp_valid;
  logic fft_exp_antenna;
  logic [EXP_W-1:0] fft_exp;
  blx_fft_job_t fft_exp_job;
  logic fft_data_valid;
  logic fft_data_antenna;
  blx_bin_t fft_data_bin;

  blx_fft #(
      .NUM_ANTENNAS     (NUM_ANTENNAS),
      .GRANT_LATENCY_MAX(GRANT_LATENCY_MAX)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (init_busy),
      .trk_fft_job_valid(trk_fft_job_valid),
      .trk_fft_job      (trk_fft_job),
      .fft_sched_ready  (fft_sched_ready),
      .fft_buf_rd_valid (fft_buf_rd_valid),
      .fft_buf_rd_req   (fft_buf_rd_req),
      .buf_fft_rd_data  (buf_fft_rd_data),
      .ingest_count     (ingest_count),
      .fft_trk_cp_valid (fft_trk_cp_valid),
      .fft_trk_cp       (fft_trk_cp),
      .fft_est_valid    (fft_est_valid),
      .fft_est_antenna  (fft_est_antenna),
      .fft_est_bin      (fft_est_bin),
      .fft_exp_valid    (fft_exp_valid),
      .fft_exp_antenna  (fft_exp_antenna),
      .fft_exp          (fft_exp),
      .fft_exp_job      (fft_exp_job),
      .fft_data_valid   (fft_data_valid),
      .fft_data_antenna (fft_data_antenna),
      .fft_data_bin     (fft_data_bin)
  );

  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $error("[%0d antenna build, cycle %0d] %s", NUM_ANTENNAS, cycle, message);
    errors++;
  endfunction

  // Tiles, read data two cycles after the request
  logic [IQ_W-1:0] tile[NUM_STREAMS][TILE_DEPTH];
  logic [1:0][IQ_W-1:0] read_stage;

  // Ingest writes after a job's grant, for the jobs that lose their window. The write of a
  // cycle is shown with the count it brings, and lands at the end of the cycle.
  int written_at[NUM_STREAMS][TILE_DEPTH];
  int granted_at[NUM_STREAMS];
  int rewrite_left = 0;
  int lost_link = 0;
  int lost_reads = 0;
  logic [NUM_ANTENNAS-1:0] write_valid = '0;
  logic [NUM_ANTENNAS-1:0][STREAM_W-1:0] write_stream;
  logic [NUM_ANTENNAS-1:0][TILE_ADDR_W-1:0] write_addr;

  function automatic logic [STREAM_W-1:0] transit_stream(int antenna);
    return STREAM_W'(lost_link * NUM_ANTENNAS + antenna);
  endfunction

  initial begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      granted_at[stream] = 1 << 30;
      for (int addr = 0; addr < TILE_DEPTH; addr++) written_at[stream][addr] = -1;
    end
  end

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && fft_buf_rd_valid[lane]) begin
        automatic logic [STREAM_W-1:0] stream = fft_buf_rd_req[lane].stream;
        automatic logic [TILE_ADDR_W-1:0] addr = fft_buf_rd_req[lane].addr;
        for (int a = 0; a < NUM_ANTENNAS; a++) begin
          if (write_valid[a] && write_stream[a] == stream && write_addr[a] == addr)
            fail($sformatf("lane %0d read stream %0d address %0d in its write cycle", lane,
                           stream, addr));
        end
        if (written_at[stream][addr] >= granted_at[stream])
          fail($sformatf("lane %0d read stream %0d address %0d, rewritten after the grant", lane,
                         stream, addr));
        if (granted_at[stream] < (1 << 30)) lost_reads++;
      end
    end
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      if (write_valid[a]) begin
        tile[write_stream[a]][write_addr[a]] = '0;
        written_at[write_stream[a]][write_addr[a]] = cycle;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      read_stage[lane] <= fft_buf_rd_valid[lane] ?
          tile[fft_buf_rd_req[lane].stream][fft_buf_rd_req[lane].addr] : 'x;
    end
    buf_fft_rd_data <= read_stage;
    if (rst_n && fft_buf_rd_valid == 2'b11 &&
        fft_buf_rd_req[0].stream == fft_buf_rd_req[1].stream) begin
      fail("both lanes read one tile");
    end
  end

  function automatic logic [STREAM_W-1:0] stream_of(int link, int antenna);
    return STREAM_W'(link * NUM_ANTENNAS + antenna);
  endfunction

  // Planned jobs
  typedef struct {
    blx_fft_job_t job;
    int kind;
    int tone_bin[2];
    int level_shift;
    int amplitude;
    bit follower;
    bit lost;
    int lost_admit;
  } plan_t;

  typedef struct {
    blx_fft_job_t job;
    int due;
    bit follower;
  } transit_t;

  typedef struct {
    bit antenna;
    logic [BIN_IDX_W-1:0] bin;
    longint re;
    longint im;
  } bin_beat_t;

  typedef struct {
    int exponent;
    bit antenna;
    blx_fft_job_t job;
  } exp_beat_t;

  typedef struct {
    int arrival;
    int expected_last;
  } timing_t;

  plan_t backlog[$];
  transit_t transit[$];
  bin_beat_t est_q[$];
  exp_beat_t exp_q[$];
  bin_beat_t data_q[$];
  blx_cp_beat_t cp_q[$];
  bit cp_job_lost = 1'b0;
  timing_t timing_q[$];
  int recent_links[$];

  int grant_latency;
  int lane_free = 0;
  int tone_counter = 0;
  int impulse_counter = 0;
  int granted = 0;
  int exp_seen[8];
  int shift_seen[5];
  int kind_seen[NUM_KINDS];
  int followers = 0;
  int lone_jobs = 0;
  int min_latency = 1 << 30;
  int max_latency = 0;
  int data_beats_of_job = 0;
  bit reset_done = 1'b0;
  bit first_offer_checked = 1'b0;
  bit grant_wait = 1'b0;

  function automatic plan_t make_plan(bit follower);
    plan_t plan;
    int link;
    int offset;
    do begin
      link = $urandom_range(0, NUM_LINKS - 1);
    end while (link inside {recent_links});
    recent_links.push_back(link);
    if (recent_links.size() > RECENT_LINKS) void'(recent_links.pop_front());

    plan.follower = follower;
    plan.lost = 1'b0;
    plan.kind = $urandom_range(0, NUM_KINDS - 1);
    plan.level_shift = $urandom_range(0, 11);
    plan.amplitude = ($urandom_range(0, 2) == 0) ? 2047 : $urandom_range(100, 2047);
    plan.tone_bin[0] = tone_counter % 32;
    plan.tone_bin[1] = (tone_counter + 11) % 32;
    if (plan.kind == KIND_TONE || plan.kind == KIND_SQUARE) tone_counter++;

    plan.job.job.link = LINK_W'(link);
    plan.job.job.epoch = EPOCH_W'($urandom());
    plan.job.job.hop = HOP_W'($urandom());
    plan.job.job.symbol = SYMBOL_W'($urandom_range(0, NUM_DATA_SYMBOLS - 1));
    plan.job.job.freq = FREQ_W'($urandom_range(0, NUM_FREQS - 1));
    plan.job.job.first_of_hop = 1'($urandom());
    plan.job.lost = 1'b0;
    plan.lost = 1'b0;
    plan.lost_admit = LOST_ADMIT_COUNT;
    plan.job.job.acq_miss = 1'($urandom());
    plan.job.job.cfg = blx_link_cfg_t'({$urandom(), $urandom()});
    case ($urandom_range(
        0, 3
    ))
      0: plan.job.job.win_start_a = 32'hffff_ffc0 + 32'($urandom_range(0, 127));
      default: plan.job.job.win_start_a = $urandom();
    endcase
    offset = $urandom_range(0, 16) - 8;
    plan.job.job.win_start_b = (NUM_ANTENNAS == 2) ? plan.job.job.win_start_a + 32'(offset)
                                                   : $urandom();
    plan.job.shift = SHIFT_W'($urandom_range(0, 4) - 2);
    plan.job.shift_step = 2'($urandom_range(0, 2) - 1);
    plan.job.nco_phase = PHASE_W'($urandom());
    case ($urandom_range(
        0, 2
    ))
      0: plan.job.nco_inc = PHASE_W'($urandom_range(0, 4000));
      1: plan.job.nco_inc = PHASE_W'(-$urandom_range(0, 4000));
      default: plan.job.nco_inc = PHASE_W'($urandom());
    endcase
    case ($urandom_range(
        0, 3
    ))
      0: plan.job.job.cfg.gain_a = 12'hfff;
      1: plan.job.job.cfg.gain_a = 12'($urandom());
      default: plan.job.job.cfg.gain_a = 12'($urandom_range(200, 320));
    endcase
    plan.job.job.cfg.gain_b = ($urandom_range(0, 1) == 0) ? plan.job.job.cfg.gain_a :
        12'($urandom());

    // Directed kinds run at unity gain and without derotation
    if (plan.kind != KIND_RANDOM) begin
      plan.job.job.cfg.gain_a = 12'd256;
      plan.job.job.cfg.gain_b = 12'd256;
      plan.job.nco_phase = '0;
      plan.job.nco_inc = '0;
    end
    return plan;
  endfunction

  // Window sample n of a directed kind
  function automatic logic [IQ_W-1:0] window_sample(plan_t plan, int antenna, int n);
    real angle = 2.0 * PI * real'(plan.tone_bin[antenna] * n) / 32.0;
    longint re, im;
    case (plan.kind)
      KIND_TONE: begin
        re = saturate(round_half_up(real'(plan.amplitude) * $cos(angle)), 12);
        im = saturate(round_half_up(real'(plan.amplitude) * $sin(angle)), 12);
      end
      KIND_IMPULSE: begin
        re = (n == (impulse_counter + antenna) % 32) ? -2048 : 0;
        im = (n == (impulse_counter + antenna) % 32) ? 2047 : 0;
      end
      KIND_SQUARE: begin
        re = ($cos(angle) >= 0.0) ? 2047 : -2048;
        im = ($sin(angle) >= 0.0) ? 2047 : -2048;
      end
      default: begin
        re = longint'($signed(12'($urandom()))) >>> plan.level_shift;
        im = longint'($signed(12'($urandom()))) >>> plan.level_shift;
      end
    endcase
    return {12'(im), 12'(re)};
  endfunction

  // Tile contents, sample counts and every expected beat of a granted job
  function automatic void prepare(plan_t plan);
    blx_fft_job_t job = plan.job;
    int shift = int'($signed(job.shift));
    vec_t x_re, x_im;
    spectrum_t spectrum;
    bin_beat_t beat;
    exp_beat_t exp_beat;
    blx_cp_beat_t cp;
    logic [COUNT_W-1:0] start;
    logic [COUNT_W-1:0] count;
    logic [IQ_W-1:0] rotated;
    logic [STREAM_W-1:0] stream;
    longint gain;

    kind_seen[plan.kind]++;
    shift_seen[shift+2]++;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      stream = stream_of(int'(job.job.link), antenna);
      start  = antenna ? job.job.win_start_b : job.job.win_start_a;
      gain   = antenna ? longint'(job.job.cfg.gain_b) : longint'(job.job.cfg.gain_a);

      // The window, its prefix and tail, and the count of the sample that closed it
      for (int n = -CP_LEN - 2 - shift; n < FFT_LEN + 4 - shift; n++) begin
        count = start + COUNT_W'(shift + n);
        tile[stream][count[TILE_ADDR_W-1:0]] = (n >= 0 && n < FFT_LEN) ?
            window_sample(plan, antenna, n) : IQ_W'($urandom());
      end
      ingest_count[stream] = start + COUNT_W'(FFT_BACKOFF + FFT_LEN);

      // A zero window, so the model holds whichever reads the feed leaves out
      if (plan.lost) begin
        for (int n = -CP_LEN - 2 - shift; n < FFT_LEN + 4 - shift; n++) begin
          count = start + COUNT_W'(shift + n);
          tile[stream][count[TILE_ADDR_W-1:0]] = '0;
        end
        ingest_count[stream] = start + COUNT_W'(plan.lost_admit);
        granted_at[stream] = cycle;
        rewrite_left = LOST_SAMPLES;
      end

      for (int n = 0; n < FFT_LEN; n++) begin
        count = start + COUNT_W'(shift + n);
        rotated = gain_derotate(
            tile[stream][count[TILE_ADDR_W-1:0]],
            gain,
            (longint'(job.nco_phase) + longint'(n) * longint'(job.nco_inc))
                                % (longint'(1) << PHASE_W)
        );
        x_re[n] = longint'($signed(rotated[11:0]));
        x_im[n] = longint'($signed(rotated[23:12]));
      end
      spectrum = fft(x_re, x_im);

      for (int position = 0; position < FFT_LEN; position++) begin
        automatic int k = bit_reverse(position);
        if (is_null(k) || is_pilot(k)) begin
          beat.antenna = 1'(antenna);
          beat.bin = BIN_IDX_W'(k);
          beat.re = spectrum.re[k];
          beat.im = spectrum.im[k];
          est_q.push_back(beat);
        end
      end

      exp_beat.exponent = block_exponent(spectrum);
      exp_beat.antenna = 1'(antenna);
      exp_beat.job = job;
      exp_beat.job.lost = plan.lost && (antenna == NUM_ANTENNAS - 1);
      exp_q.push_back(exp_beat);

      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        automatic int k = data_index(j);
        beat.antenna = 1'(antenna);
        beat.bin = BIN_IDX_W'(k);
        beat.re = mantissa(spectrum.re[k], exp_beat.exponent);
        beat.im = mantissa(spectrum.im[k], exp_beat.exponent);
        data_q.push_back(beat);
      end

      for (int index = 0; index < 20; index++) begin
        count = start + COUNT_W'((index < 10) ? index - 8 : index + 14);
        cp.link = job.job.link;
        cp.epoch = job.job.epoch;
        cp.hop = job.job.hop;
        cp.antenna = 1'(antenna);
        cp.index = 5'(index);
        cp.sample = tile[stream][count[TILE_ADDR_W-1:0]];
        cp.last = (index == 19) && (antenna == NUM_ANTENNAS - 1);
        // A lost job's beats are marked from the first failed check on, which the model does not
        // time, but its last beat always carries the loss
        cp.lost = plan.lost ? (cp.last ? 1'b1 : 1'bx) : 1'b0;
        cp_q.push_back(cp);
      end
    end
    if (plan.kind == KIND_IMPULSE) impulse_counter++;
  endfunction

  function automatic void clear_flight();
    transit.delete();
    est_q.delete();
    exp_q.delete();
    data_q.delete();
    cp_q.delete();
    cp_job_lost = 1'b0;
    timing_q.delete();
    lane_free = 0;
    data_beats_of_job = 0;
    grant_wait = 1'b0;
  endfunction

  // Scheduler and tracking stand-in
  always @(posedge clk) begin
    plan_t plan;
    transit_t item;
    timing_t timing;
    int first_read;
    if (!rst_n) begin
      clear_flight();
      trk_fft_job_valid <= 1'b0;
    end else begin
      if (fft_sched_ready && init_busy) fail("offer during the context clear");
      if (!init_busy && $past(init_busy) && !first_offer_checked) begin
        if (!fft_sched_ready) fail("no offer in the first cycle after the context clear");
        first_offer_checked = 1'b1;
      end
      // One grant per offer, as the scheduler does: after a grant, wait for the offer to drop
      if (!fft_sched_ready) grant_wait = 1'b0;
      if (fft_sched_ready && !grant_wait && backlog.size() > 0) begin
        grant_wait = 1'b1;
        plan = backlog.pop_front();
        prepare(plan);
        item.job = plan.job;
        item.due = cycle + grant_latency;
        item.follower = plan.follower;
        transit.push_back(item);
        granted++;
      end
      if (transit.size() > 0 && transit[0].due == cycle + 1) begin
        item = transit.pop_front();
        trk_fft_job_valid <= 1'b1;
        trk_fft_job <= item.job;
        first_read = (cycle + 2 > lane_free) ? cycle + 2 : lane_free;
        if (item.follower) begin
          followers++;
          if (first_read != lane_free) fail("gap between back-to-back jobs");
        end else if (first_read == cycle + 2) begin
          lone_jobs++;
        end
        timing.arrival = cycle + 1;
        timing.expected_last = first_read + LONE_LATENCY - 1;
        timing_q.push_back(timing);
        lane_free = first_read + JOB_LEN;
      end else begin
        trk_fft_job_valid <= 1'b0;
      end
    end
  end

  // The lost job's streams go on at a sample per cycle
  always @(posedge clk) begin
    if (rewrite_left > 0) begin
      rewrite_left <= rewrite_left - 1;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        automatic logic [STREAM_W-1:0] stream = transit_stream(a);
        write_valid[a]  <= 1'b1;
        write_stream[a] <= stream;
        write_addr[a]   <= TILE_ADDR_W'(ingest_count[stream]);
        ingest_count[stream] <= ingest_count[stream] + 1;
      end
    end else begin
      write_valid <= '0;
    end
  end

  // Scoreboards
  always @(posedge clk) begin
    bin_beat_t beat;
    exp_beat_t exp_beat;
    blx_cp_beat_t cp;
    timing_t timing;
    if (rst_n) begin
      if (fft_est_valid) begin
        if (est_q.size() == 0) begin
          fail("unexpected estimation beat");
        end else begin
          beat = est_q.pop_front();
          if (fft_est_antenna !== beat.antenna || fft_est_bin.bin !== beat.bin ||
              longint'(fft_est_bin.re) != beat.re || longint'(fft_est_bin.im) != beat.im) begin
            fail($sformatf(
                 "estimation beat: antenna %0d bin %0d (%0d, %0d), model %0d %0d (%0d, %0d)",
                 fft_est_antenna,
                 $signed(
                     fft_est_bin.bin
                 ),
                 fft_est_bin.re,
                 fft_est_bin.im,
                 beat.antenna,
                 $signed(
                     beat.bin
                 ),
                 beat.re,
                 beat.im
                 ));
          end
        end
      end

      if (fft_exp_valid) begin
        if (exp_q.size() == 0) begin
          fail("unexpected exponent beat");
        end else begin
          exp_beat = exp_q.pop_front();
          exp_seen[exp_beat.exponent]++;
          if (int'(fft_exp) != exp_beat.exponent || fft_exp_antenna !== exp_beat.antenna) begin
            fail($sformatf(
                 "exponent %0d antenna %0d, model %0d antenna %0d",
                 fft_exp,
                 fft_exp_antenna,
                 exp_beat.exponent,
                 exp_beat.antenna
                 ));
          end
          if (fft_exp_job !== exp_beat.job) fail("descriptor on the exponent beat differs");
        end
      end

      if (fft_data_valid) begin
        if (data_q.size() == 0) begin
          fail("unexpected data beat");
        end else begin
          beat = data_q.pop_front();
          if (fft_data_antenna !== beat.antenna || fft_data_bin.bin !== beat.bin ||
              longint'(fft_data_bin.re) != beat.re || longint'(fft_data_bin.im) != beat.im) begin
            fail($sformatf(
                 "data beat: antenna %0d bin %0d (%0d, %0d), model %0d %0d (%0d, %0d)",
                 fft_data_antenna,
                 $signed(
                     fft_data_bin.bin
                 ),
                 fft_data_bin.re,
                 fft_data_bin.im,
                 beat.antenna,
                 $signed(
                     beat.bin
                 ),
                 beat.re,
                 beat.im
                 ));
          end
          data_beats_of_job++;
          if (data_beats_of_job == NUM_DATA_BINS * NUM_ANTENNAS) begin
            data_beats_of_job = 0;
            timing = timing_q.pop_front();
            if (cycle != timing.expected_last) begin
              fail($sformatf(
                   "last data beat in cycle %0d, expected %0d", cycle, timing.expected_last));
            end
            if (cycle - timing.arrival < min_latency) min_latency = cycle - timing.arrival;
            if (cycle - timing.arrival > max_latency) max_latency = cycle - timing.arrival;
          end
        end
      end

      if (fft_trk_cp_valid) begin
        if (cp_q.size() == 0) begin
          fail("unexpected CP beat");
        end else begin
          cp = cp_q.pop_front();
          if (cp_job_lost && !fft_trk_cp.lost) fail("CP beat unmarked after a marked one");
          cp_job_lost = fft_trk_cp.lost && !fft_trk_cp.last;
          if (cp.lost === 1'bx) cp.lost = fft_trk_cp.lost;
          if (fft_trk_cp !== cp) begin
            fail($sformatf(
                 "CP beat %0d of link %0d antenna %0d: sample %h last %0d lost %0d, model %h %0d %0d",
                 fft_trk_cp.index,
                 fft_trk_cp.link,
                 fft_trk_cp.antenna,
                 fft_trk_cp.sample,
                 fft_trk_cp.last,
                 fft_trk_cp.lost,
                 cp.sample,
                 cp.last,
                 cp.lost
                 ));
          end
        end
      end
    end
  end

  // Job stream: lone jobs and bursts, with idle gaps
  initial begin
    grant_latency = $urandom_range(1, GRANT_LATENCY_MAX);
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      ingest_count[stream] = $urandom();
      for (int addr = 0; addr < TILE_DEPTH; addr++) tile[stream][addr] = IQ_W'($urandom());
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (6) @(posedge clk);
    init_busy <= 1'b0;

    while (granted + backlog.size() < NUM_JOBS) begin
      automatic int burst = ($urandom_range(0, 2) == 0) ? 1 : $urandom_range(2, 8);
      wait (backlog.size() == 0);
      repeat ($urandom_range(0, 120)) @(posedge clk);
      for (int b = 0; b < burst && granted + backlog.size() < NUM_JOBS; b++) begin
        backlog.push_back(make_plan(b > 0));
      end
    end

    wait (backlog.size() == 0 && transit.size() == 0);
    repeat (JOB_LEN + 200) @(posedge clk);

    // Lone jobs whose window the ingest reaches during the reads. The feed must leave out every
    // read from there on, and pass zeros, which the zero windows let the model follow.
    for (int j = 0; j < LOST_JOBS + LATE_LOST_JOBS; j++) begin
      automatic plan_t plan = make_plan(1'b0);
      plan.lost = 1'b1;
      if (j >= LOST_JOBS) begin
        plan.lost_admit = WATCH_LIMIT - grant_latency - JOB_LEN - LATE_LOST_READS;
      end
      lost_link = int'(plan.job.job.link);
      lost_reads = 0;
      backlog.push_back(plan);
      wait (backlog.size() == 0 && transit.size() == 0);
      repeat (JOB_LEN + 200) @(posedge clk);
      $display("  lost window %0d: %0d of %0d reads made", j, lost_reads,
               NUM_ANTENNAS * (FFT_LEN + 20));
      if (lost_reads >= NUM_ANTENNAS * (FFT_LEN + 20)) fail("the ingest never stopped the reads");
      if (j >= LOST_JOBS && lost_reads < NUM_ANTENNAS * (FFT_LEN + 20) - 20)
        fail("the late job lost its window before its final CP reads");
      for (int a = 0; a < NUM_ANTENNAS; a++) granted_at[stream_of(lost_link, a)] = 1 << 30;
    end

    if (est_q.size() + exp_q.size() + data_q.size() + cp_q.size() != 0) begin
      fail($sformatf(
           "beats never came: %0d estimation, %0d exponent, %0d data, %0d CP",
           est_q.size(),
           exp_q.size(),
           data_q.size(),
           cp_q.size()
           ));
    end
    for (int e = 0; e < 3; e++) begin
      if (exp_seen[e] == 0) fail($sformatf("no pass with exponent %0d", e));
    end
    for (int s = 0; s < 5; s++) begin
      if (shift_seen[s] == 0) fail($sformatf("no job with shift %0d", s - 2));
    end
    if (followers == 0 || lone_jobs == 0) fail("no back-to-back or no lone jobs");
    if (!reset_done) fail("the mid-traffic reset never ran");
    $display("%0d-antenna build: %0d jobs, %0d lone, %0d back to back, grant latency %0d",
             NUM_ANTENNAS, granted, lone_jobs, followers, grant_latency);
    $display("  job to last data beat %0d to %0d cycles, exponents 0/1/2: %0d/%0d/%0d",
             min_latency, max_latency, exp_seen[0], exp_seen[1], exp_seen[2]);
    done = 1'b1;
  end

  // Reset in mid-traffic, then an offer taken in the first cycle after the clear
  initial begin
    wait (granted > NUM_JOBS / 3);
    @(posedge clk iff fft_buf_rd_valid[0]);
    repeat ($urandom_range(0, 40)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    init_busy <= 1'b1;
    rst_n <= 1'b1;
    first_offer_checked = 1'b0;
    if (backlog.size() == 0) backlog.push_back(make_plan(1'b0));
    backlog[0].follower = 1'b0;
    repeat (5) @(posedge clk);
    init_busy <= 1'b0;
    reset_done = 1'b1;
  end

endmodule
