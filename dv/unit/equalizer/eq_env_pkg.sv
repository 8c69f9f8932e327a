// Stimulus, driver and scoreboard of the equalizer testbench
package eq_env_pkg;
  import blx_pkg::*;
  import eq_model_pkg::*;
  import dec_model_pkg::*;

  // Output times after the exponent beat of a job's last antenna
  localparam int CPE_LATENCY = 24;
  localparam int STATS_LATENCY = 26;
  // Share of a tone's tested symbols that the diversity build must catch
  localparam real TONE_ERASED_MIN_DIVERSITY = 0.8;

  // The erasure report follows a job's last equalized bin by one cycle
  localparam int ERASE_AFTER_LAST_BIN = 1;

  // Largest CPE angle error against the stimulus's phase step, in radians
  localparam real CPE_ANGLE_TOLERANCE = 0.1;

  typedef enum int {
    CH_SINGLE,
    CH_TWO_PATH,
    CH_PILOT_NULL,
    CH_RANDOM
  } channel_e;

  typedef struct {
    string name;
    int jobs;
    int num_links;
    int hop_len;
    channel_e channel;
    real amplitude;
    real snr_db;
    bit zero_noise;
    bit zero_input;
    int smooth;  // 0 off, 1 on, 2 random
    int smooth_shift;  // -1 random
    bit moves;
    bit mod16_random;
    bit exp_random;
    int idle_max;  // idle cycles between antenna symbols, 0 for back to back
    real phase_step;  // common phase turn of the channel per symbol, in radians
    real tolerance_db;  // float model deviation allowed
    bit drops;  // now and then a symbol of a hop is skipped, as if dropped
    real evm_limit_db;  // EVM against the sent symbols from a hop's third symbol on, 0 for none
    bit continue_links;  // the links go on with the hop and symbol where the last scenario left them
    int erase;  // 0 off, 1 on, 2 random per job
    int erase_bin_shift;  // -1 random per job
    int erase_burst_shift;  // -1 random per job
    int tone_bin;  // data bin index hit by a narrow interferer on every symbol, -1 for none
    real tone_db;  // its power over the signal's
    bit [15:0] burst_symbols;  // symbol indices of every hop that carry a wideband burst
    real burst_db;  // burst power over the signal's, per bin
    int burst_antennas;  // 1: antenna A only, 2: both
    bit burst_odd_hops;  // bursts only on every second hop of a link, so the hops between are clean
    bit check_bursts;  // every job of a hop with bursts must be judged as expect_bursts says
    bit [15:0] expect_bursts;  // symbol indices judged a burst on hops with bursts
    bit [15:0] rise_symbols;  // with burst_odd_hops, symbol indices of the clean hops after the
                              // first whose noise rises by rise_db
    real rise_db;  // that rise's power over the signal's, per bin
    real tone_erased_min;  // share of tested symbols whose tone bin must be erased, 0 for no check
    real clean_erased_max;  // share of the other tested bins that may be erased, 0 for no check
    int track;  // channel tracking 0 off, 1 on, 2 random per hop
    int track_shift;  // its averaging shift, -1 random per hop from 1 to 7
    bit nco_kicks;  // the NCO's phase and increment change between symbols, as tracking's loop does
    bit [15:0] lost_symbols;  // symbol indices of every hop whose job the FFT feed loses
    bit lost_odd_hops;  // losses only on every second hop of a link
  } scenario_s;

  typedef struct {
    int k;
    int re;
    int im;
    bit antenna;
  } est_beat_s;

  typedef struct {
    int           job_index;
    bit           antenna;
    int           bin_exp;
    blx_fft_job_t job;
  } exp_beat_s;

  typedef struct {
    int job_index;
    bit antenna;
    int k;
    int re;
    int im;
  } data_beat_s;

  function automatic real gaussian();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int clamp_int(real value, int low, int high);
    longint rounded = longint'($floor(value + 0.5));
    if (rounded < low) return low;
    if (rounded > high) return high;
    return int'(rounded);
  endfunction

  function automatic int bit_reverse5(int value);
    int result = 0;
    for (int b = 0; b < 5; b++) result |= ((value >> b) & 1) << (4 - b);
    return result;
  endfunction

  // A link's jobs come at least this many cycles apart, which leaves time for the tracking update
  localparam int MIN_LINK_SPACING = 128;

  // Per-link state of the stimulus
  class eq_link_state;
    int hop;
    int symbol;
    int epoch;
    int window_shift;
    bit skipped;  // a symbol was skipped since the last job
    int hop_index;  // hops of the link since the scenario started
    real tap_re[2][8];
    real tap_im[2][8];
    real noise_sigma[2];
    longint nco_phase;
    longint nco_inc;
    bit track_en;
    int track_shift;
    longint last_exp;
    bit restart_hop;  // the hop's first job was lost, so its next job starts the hop
  endclass

  // Outputs of one job as text, to compare two passes of the same jobs
  class eq_seen;
    string bin_text;
    string cpe_text;
    string stats_text;
    string erase_text;
  endclass

  class eq_env;
    virtual eq_if vif;
    string        label;
    int           num_antennas;
    eq_model      model;
    factor_table_t erase_factor;
    eq_link_state links                [MAX_LINKS];
    real          turn_pending         [MAX_LINKS];

    // Schedule by cycle
    est_beat_s    est_at[longint];
    exp_beat_s    exp_at[longint];
    data_beat_s   data_at[longint];
    longint       schedule_end;
    longint       slot_base;
    longint       last_exp_cycle;

    // Expected results, in job order
    eq_job        pending_bins         [        $];
    eq_job        pending_cpe          [        $];
    eq_job        pending_stats        [        $];
    eq_job        pending_erase        [        $];
    longint       last_bin_cycle       [        $];
    longint       last_data_cycle[int];
    longint       last_exp_of_job      [        $];
    longint       last_exp_for_stats   [        $];
    eq_job        jobs_by_index[int];
    int           next_job_index;

    // Results
    int           errors;
    int           bins_checked;
    int           jobs_checked;
    int           latency_min;
    int           latency_max;
    int           latency_all_min;
    int           latency_all_max;
    real          deviation_power;
    real          reference_power;
    real          csi_worst;
    real          evm_error_power;
    real          evm_sent_power;

    // Erasure seen at the outputs, against the stimulus
    int           tone_tested;
    int           tone_erased;
    int           clean_tested;
    int           clean_erased;
    int           first_erased;
    int           bursts_seen;
    int           blind_seen;
    int           erased_seen;

    // Channel tracking: jobs with tracking on, and those blended with the tracked channel
    int           tracked_jobs;
    int           blended_jobs;

    // Jobs made ahead for two passes, and the outputs seen in each pass
    eq_job        planned              [        $];
    int           record_pass;
    eq_seen       seen[string];

    function new(virtual eq_if vif, string label, int num_antennas);
      this.vif          = vif;
      this.label        = label;
      this.num_antennas = num_antennas;
      model             = new(num_antennas);
      erase_factor      = factor_table(model.coefs);
      for (int l = 0; l < MAX_LINKS; l++) links[l] = new();
      errors          = 0;
      bins_checked    = 0;
      jobs_checked    = 0;
      latency_min     = 1 << 30;
      latency_max     = 0;
      latency_all_min = 1 << 30;
      latency_all_max = 0;
      next_job_index  = 0;
      slot_base       = 0;
      schedule_end    = 0;
      last_exp_cycle  = 0;
      record_pass     = 0;
    endfunction

    function int link_count();
      return (num_antennas == 2) ? MAX_LINKS / 2 : MAX_LINKS;
    endfunction

    // Channel of one hop
    function void new_channel(eq_link_state state, scenario_s scen);
      for (int a = 0; a < 2; a++) begin
        real phase = 2.0 * PI * ($urandom % 1024) / 1024.0;
        real power = 0.0;
        for (int d = 0; d < 8; d++) begin
          state.tap_re[a][d] = 0.0;
          state.tap_im[a][d] = 0.0;
        end
        case (scen.channel)
          CH_SINGLE: begin
            state.tap_re[a][2] = $cos(phase);
            state.tap_im[a][2] = $sin(phase);
          end
          CH_TWO_PATH: begin
            real second = 2.0 * PI * ($urandom % 1024) / 1024.0;
            state.tap_re[a][2] = 0.8 * $cos(phase);
            state.tap_im[a][2] = 0.8 * $sin(phase);
            state.tap_re[a][4] = 0.6 * $cos(second);
            state.tap_im[a][4] = 0.6 * $sin(second);
          end
          CH_PILOT_NULL: begin
            // Equal taps at delays 2 and 3 that cancel exactly at bin 4
            real r = 1.0 / $sqrt(2.0);
            state.tap_re[a][2] = r * $cos(phase);
            state.tap_im[a][2] = r * $sin(phase);
            state.tap_re[a][3] = -r * $cos(phase + PI / 4.0);
            state.tap_im[a][3] = -r * $sin(phase + PI / 4.0);
          end
          default: begin
            for (int d = 1; d <= 4; d++) begin
              state.tap_re[a][d] = gaussian();
              state.tap_im[a][d] = gaussian();
              power += state.tap_re[a][d] ** 2 + state.tap_im[a][d] ** 2;
            end
            for (int d = 1; d <= 4; d++) begin
              state.tap_re[a][d] /= $sqrt(power);
              state.tap_im[a][d] /= $sqrt(power);
            end
          end
        endcase
        state.noise_sigma[a] = scen.zero_noise ? 0.0 : scen.amplitude /
            $sqrt(10.0 ** (scen.snr_db / 10.0)) * (0.7 + 0.6 * ($urandom % 100) / 100.0);
      end
      state.window_shift = 0;
    endfunction

    // Bins of one antenna symbol as the FFT would deliver them
    // Antenna B sends what antenna A sent when the scenario checks the EVM against the sent symbols
    // or judges the decisions
    function eq_antenna_symbol make_symbol(eq_link_state state, int antenna, bit mod16,
                                           scenario_s scen, bit burst, real burst_db, int tone,
                                           eq_antenna_symbol same_as = null);
      eq_antenna_symbol sym = new();
      real y_re[32];
      real y_im[32];
      int data_index = 0;
      int est_index = 0;
      int bin_exp;
      bit fits;

      for (int k = -16; k < 16; k++) begin
        real x_re = 0.0;
        real x_im = 0.0;
        real h_re = 0.0;
        real h_im = 0.0;
        foreach (PilotBins[p]) begin
          if (k == PilotBins[p]) x_re = PilotSign[p];
        end
        foreach (DataBins[j]) begin
          if (k == DataBins[j]) begin
            if (same_as != null) begin
              x_re = same_as.tx_re[j];
              x_im = same_as.tx_im[j];
            end else if (mod16) begin
              x_re = real'(2 * int'($urandom % 4) - 3) / $sqrt(10.0);
              x_im = real'(2 * int'($urandom % 4) - 3) / $sqrt(10.0);
            end else begin
              x_re = (($urandom % 2) ? 1.0 : -1.0) / $sqrt(2.0);
              x_im = (($urandom % 2) ? 1.0 : -1.0) / $sqrt(2.0);
            end
            sym.tx_re[j] = x_re;
            sym.tx_im[j] = x_im;
          end
        end
        // A later window by s samples moves every tap s samples earlier
        for (int d = 0; d < 8; d++) begin
          real angle = -2.0 * PI * k * (d - state.window_shift) / 32.0;
          h_re += state.tap_re[antenna][d] * $cos(angle) - state.tap_im[antenna][d] * $sin(angle);
          h_im += state.tap_re[antenna][d] * $sin(angle) + state.tap_im[antenna][d] * $cos(angle);
        end
        y_re[k+16] = scen.amplitude * (h_re * x_re - h_im * x_im) +
                     state.noise_sigma[antenna] / $sqrt(2.0) * gaussian();
        y_im[k+16] = scen.amplitude * (h_re * x_im + h_im * x_re) +
                     state.noise_sigma[antenna] / $sqrt(2.0) * gaussian();
        // Interference: a burst covers every bin, a tone one data bin with a random phase
        if (burst) begin
          real sigma = scen.amplitude * $sqrt(10.0 ** (burst_db / 10.0) / 2.0);
          y_re[k+16] += sigma * gaussian();
          y_im[k+16] += sigma * gaussian();
        end
        if (tone >= 0 && k == DataBins[tone]) begin
          real tone_amplitude = scen.amplitude * $sqrt(10.0 ** (scen.tone_db / 10.0));
          real tone_phase = 2.0 * PI * real'($urandom) / 4294967296.0;
          y_re[k+16] += tone_amplitude * $cos(tone_phase);
          y_im[k+16] += tone_amplitude * $sin(tone_phase);
        end
        if (scen.zero_input) begin
          y_re[k+16] = 0.0;
          y_im[k+16] = 0.0;
        end
      end

      // Estimation bins in core output order
      for (int c = 0; c < 32; c++) begin
        int index = bit_reverse5(c);
        int k = (index < 16) ? index : index - 32;
        bit wanted = 0;
        foreach (PilotBins[p]) if (k == PilotBins[p]) wanted = 1;
        foreach (NullBins[n]) if (k == NullBins[n]) wanted = 1;
        if (wanted) begin
          sym.est_bin[est_index] = k;
          sym.est_re[est_index]  = clamp_int(y_re[k+16], -131072, 131071);
          sym.est_im[est_index]  = clamp_int(y_im[k+16], -131072, 131071);
          est_index++;
        end
      end

      // Data bins with the smallest exponent that fits, or a larger one
      bin_exp = 0;
      do begin
        fits = 1;
        foreach (DataBins[j]) begin
          real scale = 2.0 ** bin_exp;
          int  k = DataBins[j];
          if ($floor(
                  y_re[k+16] / scale + 0.5
              ) > 32767.0 || $floor(
                  y_re[k+16] / scale + 0.5
              ) < -32768.0 || $floor(
                  y_im[k+16] / scale + 0.5
              ) > 32767.0 || $floor(
                  y_im[k+16] / scale + 0.5
              ) < -32768.0)
            fits = 0;
        end
        if (!fits) bin_exp++;
      end while (!fits && bin_exp < 7);
      if (scen.exp_random) begin
        bin_exp += $urandom % 3;
        if (bin_exp > 7) bin_exp = 7;
      end
      sym.bin_exp = bin_exp;
      foreach (DataBins[j]) begin
        real scale = 2.0 ** bin_exp;
        int  k = DataBins[j];
        sym.data_re[j] = clamp_int(y_re[k+16] / scale, -32768, 32767);
        sym.data_im[j] = clamp_int(y_im[k+16] / scale, -32768, 32767);
      end
      return sym;
    endfunction

    // Next job of a link: hop and symbol counting, settings, window moves
    function eq_job make_job(int link, scenario_s scen);
      eq_job        job = new();
      eq_link_state state = links[link];
      bit           first = (state.symbol == 0);
      bit           rise;

      if (first) begin
        new_channel(state, scen);
        state.track_en = (scen.track == 2) ? $urandom % 2 : scen.track;
        state.track_shift = (scen.track_shift < 0) ? 1 + $urandom % 7 : scen.track_shift;
        state.nco_inc = longint'($urandom % 65536) - 32768;
        state.nco_phase = longint'($urandom % (1 << 24));
      end else if (scen.phase_step != 0.0) begin
        for (int a = 0; a < 2; a++) begin
          for (int d = 0; d < 8; d++) begin
            real tap_re = state.tap_re[a][d];
            real tap_im = state.tap_im[a][d];
            state.tap_re[a][d] = tap_re * $cos(scen.phase_step) - tap_im * $sin(scen.phase_step);
            state.tap_im[a][d] = tap_re * $sin(scen.phase_step) + tap_im * $cos(scen.phase_step);
          end
        end
      end
      // Across a skipped symbol the channel turned twice
      job.phase_step   = state.skipped ? 2.0 * scen.phase_step : scen.phase_step;
      state.skipped    = 0;
      job.link         = link;
      job.epoch        = state.epoch;
      job.hop          = state.hop;
      job.symbol       = state.symbol;
      job.first_of_hop = first;
      job.acq_miss     = ($urandom % 8) == 0;
      job.mod16        = scen.mod16_random ? $urandom % 2 : 0;
      job.smooth_en    = (scen.smooth == 2) ? $urandom % 2 : scen.smooth;
      job.smooth_shift = (scen.smooth_shift < 0) ? $urandom % 8 : scen.smooth_shift;
      job.shift_step   = 0;
      job.erase_en     = (scen.erase == 2) ? $urandom % 2 : scen.erase;
      job.erase_bin_shift = (scen.erase_bin_shift < 0) ? $urandom % 8 : scen.erase_bin_shift;
      job.erase_burst_shift = (scen.erase_burst_shift < 0) ? $urandom % 8 : scen.erase_burst_shift;
      job.hit_burst    = scen.burst_symbols[job.symbol] &&
          (!scen.burst_odd_hops || state.hop_index % 2 == 1);
      rise = scen.burst_odd_hops && state.hop_index % 2 == 0 && state.hop_index > 0 &&
          scen.rise_symbols[job.symbol];
      job.hit_tone     = scen.tone_bin;
      job.burst_known  = scen.check_bursts && job.erase_en;
      job.burst_expected = scen.expect_bursts[job.symbol] &&
          (!scen.burst_odd_hops || state.hop_index % 2 == 1);
      // After a lost first job tracking hands the hop start to the link's next job. A lost job's
      // bins are zeros, as the FFT reads them once its window is gone. Its window does not move,
      // because the next job's shift step would then leave that move out and its CPE would differ
      // from the turn of the stimulus.
      if (state.restart_hop) begin
        job.first_of_hop  = 1;
        state.restart_hop = 0;
      end
      job.lost = scen.lost_symbols[job.symbol] && (!scen.lost_odd_hops || state.hop_index % 2 == 1);
      if (job.lost && job.first_of_hop) state.restart_hop = 1;
      if (scen.moves && ($urandom % 3) == 0 && !job.lost) begin
        int step = ($urandom % 2) ? 1 : -1;
        if (state.window_shift + step > 1 || state.window_shift + step < -1) step = -step;
        job.shift_step = step;
        if (!first) state.window_shift += step;
      end
      // The NCO moves on by the distance to this window at the last increment, plus the loop's kick
      // and change of increment when the scenario has them
      if (!first) begin
        state.nco_phase += (40 + job.shift_step) * state.nco_inc;
        if (scen.nco_kicks && ($urandom % 2) == 0) begin
          state.nco_phase += longint'($urandom % 4097) - 2048;
          state.nco_inc += longint'($urandom % 33) - 16;
        end
        state.nco_phase &= (longint'(1) << 24) - 1;
      end
      job.track_en    = state.track_en;
      job.track_shift = state.track_shift;
      job.nco_phase   = state.nco_phase;
      job.nco_inc     = state.nco_inc & ((longint'(1) << 24) - 1);
      for (int a = 0; a < num_antennas; a++) begin
        scenario_s lost_scen = scen;
        lost_scen.zero_input = scen.zero_input || job.lost;
        job.antenna[a] = make_symbol(state, a, job.mod16, lost_scen,
                                     (job.hit_burst || rise) &&
                                         (a == 0 || scen.burst_antennas == 2),
                                     rise ? scen.rise_db : scen.burst_db, job.hit_tone,
                                     (a > 0 && (scen.evm_limit_db != 0.0 || scen.erase != 0)) ?
                                         job.antenna[0] : null);
      end
      state.symbol++;
      // A dropped symbol leaves a gap in the symbol indices, and the channel turns on across it
      if (scen.drops && !first && state.symbol < scen.hop_len - 1 && ($urandom % 4) == 0) begin
        state.symbol++;
        state.skipped = 1;
        if (scen.phase_step != 0.0) begin
          for (int a = 0; a < 2; a++) begin
            for (int d = 0; d < 8; d++) begin
              real tap_re = state.tap_re[a][d];
              real tap_im = state.tap_im[a][d];
              state.tap_re[a][d] = tap_re * $cos(scen.phase_step) - tap_im * $sin(scen.phase_step);
              state.tap_im[a][d] = tap_re * $sin(scen.phase_step) + tap_im * $cos(scen.phase_step);
            end
          end
        end
      end
      if (state.symbol == scen.hop_len) begin
        state.symbol = 0;
        state.hop    = (state.hop + 1) % 65536;
        state.hop_index++;
      end
      return job;
    endfunction

    // Place one job's beats on the schedule
    function void schedule_job(eq_job job, int idle_max);
      int index = next_job_index++;
      eq_model saved;
      jobs_by_index[index] = job;
      for (int a = 0; a < num_antennas; a++) begin
        eq_antenna_symbol sym = job.antenna[a];
        longint base;
        longint exp_cycle;
        longint data_cycle;
        exp_beat_s exp_beat;
        int est_index = 0;

        // The link's previous job must be out of the tracking update
        if (a == 0 && slot_base + 32 < links[job.link].last_exp + MIN_LINK_SPACING)
          slot_base = links[job.link].last_exp + MIN_LINK_SPACING - 32;
        base = slot_base;
        exp_cycle = base + 32 + $urandom % 3;

        // The exponent beat may trail the next symbol's first estimation beats, never the next exponent
        if (exp_cycle < last_exp_cycle + 32) exp_cycle = last_exp_cycle + 32;
        last_exp_cycle = exp_cycle;
        links[job.link].last_exp = exp_cycle;
        data_cycle = exp_cycle + 1 + $urandom % 4;
        for (int c = 0; c < 32; c++) begin
          int bin_index = bit_reverse5(c);
          int k = (bin_index < 16) ? bin_index : bin_index - 32;
          if (est_index < NUM_EST && sym.est_bin[est_index] == k) begin
            est_at[base+c] = '{
                k: k,
                re: sym.est_re[est_index],
                im: sym.est_im[est_index],
                antenna: a[0]
            };
            est_index++;
          end
        end
        exp_beat.job_index                = index;
        exp_beat.antenna                  = a[0];
        exp_beat.bin_exp                  = sym.bin_exp;
        exp_beat.job                      = '0;
        exp_beat.job.job.link             = LINK_W'(job.link);
        exp_beat.job.job.epoch            = EPOCH_W'(job.epoch);
        exp_beat.job.job.hop              = HOP_W'(job.hop);
        exp_beat.job.job.symbol           = SYMBOL_W'(job.symbol);
        exp_beat.job.job.first_of_hop     = job.first_of_hop;
        exp_beat.job.job.acq_miss         = job.acq_miss;
        exp_beat.job.job.cfg.mod16        = job.mod16;
        exp_beat.job.job.cfg.smooth_en    = job.smooth_en;
        exp_beat.job.job.cfg.smooth_shift = 3'(job.smooth_shift);
        exp_beat.job.job.cfg.erase_en     = job.erase_en;
        exp_beat.job.job.cfg.erase_bin_shift = ERASE_SHIFT_W'(job.erase_bin_shift);
        exp_beat.job.job.cfg.erase_burst_shift = ERASE_SHIFT_W'(job.erase_burst_shift);
        exp_beat.job.job.cfg.track_en     = job.track_en;
        exp_beat.job.job.cfg.track_shift  = TRACK_SHIFT_W'(job.track_shift);
        exp_beat.job.nco_phase            = PHASE_W'(job.nco_phase);
        exp_beat.job.nco_inc              = PHASE_W'(job.nco_inc);
        exp_beat.job.job.freq             = FREQ_W'($urandom % 40);
        exp_beat.job.shift_step           = 2'(job.shift_step);
        exp_beat.job.shift                = 3'($urandom % 5 - 2);
        // Only the final pass carries the lost bit
        exp_beat.job.lost                 = job.lost && (a == num_antennas - 1);
        exp_at[exp_cycle]                 = exp_beat;
        for (int j = 0; j < NUM_DATA; j++) begin
          data_at[data_cycle+j] = '{
              job_index: index,
              antenna: a[0],
              k: DataBins[j],
              re: sym.data_re[j],
              im: sym.data_im[j]
          };
        end
        if (a == num_antennas - 1) begin
          last_data_cycle[index] = data_cycle + NUM_DATA - 1;
          last_exp_of_job.push_back(exp_cycle);
          if (!job.lost) last_exp_for_stats.push_back(exp_cycle);
        end
        schedule_end = data_cycle + NUM_DATA;
        slot_base += 32 + ((idle_max > 0) ? $urandom % (idle_max + 1) : 0);
      end
      // A lost job is equalized like any other, and the model then goes back to the state it had
      // before the job, as if the job had never come
      if (job.lost) saved = new model;
      model.run_job(job);
      erasure_of(job);
      if (job.lost) model = saved;
      // A burst symbol's LS values are not kept, and a lost job keeps nothing, so the next CPE
      // measures the turn since the last clean symbol
      job.expected_turn = job.first_of_hop ? 0.0 : turn_pending[job.link] + job.phase_step;
      turn_pending[job.link] = ((job.burst || job.lost) && !job.first_of_hop) ?
          job.expected_turn : 0.0;
      pending_bins.push_back(job);
      pending_cpe.push_back(job);
      // A lost job reports no pilot SNR and no erasure
      if (!job.lost) begin
        pending_stats.push_back(job);
        pending_erase.push_back(job);
      end
    endfunction

    // Bin test of every bin on the combined terms, and the marks that follow from it
    // The same decisions update the tracked channel
    function void erasure_of(eq_job job);
      bit re_negative[NUM_DATA];
      bit re_outer[NUM_DATA];
      bit im_negative[NUM_DATA];
      bit im_outer[NUM_DATA];
      job.erase_bins = 0;
      for (int j = 0; j < NUM_DATA; j++) begin
        dec_result_s r = decide(erase_factor, job.comb_csi[j], job.comb_re[j], job.comb_im[j],
                                job.mod16, j, job.test_on, job.erase_bin_shift);
        job.erased[j] = job.burst || r.over;
        if (r.over && !job.burst) job.erase_bins++;
        re_negative[j] = r.re_negative;
        re_outer[j] = r.re_outer;
        im_negative[j] = r.im_negative;
        im_outer[j] = r.im_outer;
      end
      model.track_update(job, re_negative, re_outer, im_negative, im_outer);
      if (job.blended) blended_jobs++;
      if (job.track_en) tracked_jobs++;
    endfunction

    function void check(bit condition, string what);
      if (!condition) begin
        errors++;
        $error("%s: %s", label, what);
      end
    endfunction

    // Drive the schedule from the negative edge
    task drive(longint from_cycle);
      while (vif.cycle <= schedule_end || vif.cycle < from_cycle) begin
        @(negedge vif.clk);
        vif.fft_est_valid  <= 1'b0;
        vif.fft_exp_valid  <= 1'b0;
        vif.fft_data_valid <= 1'b0;
        if (est_at.exists(vif.cycle)) begin
          est_beat_s beat = est_at[vif.cycle];
          vif.fft_est_valid   <= 1'b1;
          vif.fft_est_antenna <= beat.antenna;
          vif.fft_est_bin.bin <= 5'(beat.k);
          vif.fft_est_bin.re  <= 18'(beat.re);
          vif.fft_est_bin.im  <= 18'(beat.im);
          est_at.delete(vif.cycle);
        end else begin
          vif.fft_est_bin <= blx_raw_bin_t'($urandom);
        end
        if (exp_at.exists(vif.cycle)) begin
          exp_beat_s beat = exp_at[vif.cycle];
          vif.fft_exp_valid   <= 1'b1;
          vif.fft_exp_antenna <= beat.antenna;
          vif.fft_exp         <= 3'(beat.bin_exp);
          vif.fft_exp_job     <= beat.job;
          exp_at.delete(vif.cycle);
        end
        if (data_at.exists(vif.cycle)) begin
          data_beat_s beat = data_at[vif.cycle];
          vif.fft_data_valid   <= 1'b1;
          vif.fft_data_antenna <= beat.antenna;
          vif.fft_data_bin.bin <= 5'(beat.k);
          vif.fft_data_bin.re  <= 16'(beat.re);
          vif.fft_data_bin.im  <= 16'(beat.im);
          data_at.delete(vif.cycle);
        end else begin
          vif.fft_data_bin <= blx_bin_t'($urandom);
        end
      end
      @(negedge vif.clk);
      vif.fft_est_valid  <= 1'b0;
      vif.fft_exp_valid  <= 1'b0;
      vif.fft_data_valid <= 1'b0;
    endtask

    function void clear_schedule();
      est_at.delete();
      exp_at.delete();
      data_at.delete();
      pending_bins.delete();
      pending_cpe.delete();
      pending_stats.delete();
      pending_erase.delete();
      last_exp_of_job.delete();
      last_exp_for_stats.delete();
      last_bin_cycle.delete();
      last_exp_cycle = 0;
    endfunction

    // What a job sent out, as seen on the outputs of a numbered pass. Other runs keep nothing.
    function eq_seen seen_of(eq_job job);
      string key = $sformatf("%0d:%0d/%0d/%0d", record_pass, job.link, job.hop, job.symbol);
      eq_seen scratch;
      if (record_pass == 0) begin
        scratch = new();
        return scratch;
      end
      if (!seen.exists(key)) seen[key] = new();
      return seen[key];
    endfunction

    // Compare outputs as they come
    task monitor();
      int     bin_index = 0;
      longint previous_cycle = 0;
      string  seen_bins = "";
      eq_seen seen_entry;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          bin_index = 0;
          seen_bins = "";
          continue;
        end
        if (vif.mmse_demap_valid) begin
          if (pending_bins.size() == 0) begin
            check(0, "equalized bin with no job pending");
          end else begin
            eq_job job = pending_bins[0];
            real z_re = real'($signed(vif.mmse_demap_bin.re)) / 4096.0;
            real z_im = real'($signed(vif.mmse_demap_bin.im)) / 4096.0;
            real zf_re = (job.zf_re[bin_index] > 7.9997) ? 7.9997 :
                         (job.zf_re[bin_index] < -8.0) ? -8.0 : job.zf_re[bin_index];
            real zf_im = (job.zf_im[bin_index] > 7.9997) ? 7.9997 :
                         (job.zf_im[bin_index] < -8.0) ? -8.0 : job.zf_im[bin_index];
            real csif = (job.csif[bin_index] > 1023.98) ? 1023.98 : job.csif[bin_index];
            real csi_error = (real'(vif.mmse_demap_bin.csi) / 64.0 - csif);
            if (csi_error < 0) csi_error = -csi_error;
            csi_error = csi_error / (csif + 1.0);
            if (csi_error > csi_worst && !job.track_en) csi_worst = csi_error;
            check(vif.mmse_demap_first == (bin_index == 0), $sformatf(
                  "first flag on bin %0d", bin_index));
            check(vif.mmse_demap_last == (bin_index == NUM_DATA - 1), $sformatf(
                  "last flag on bin %0d", bin_index));
            check(bin_index == 0 || vif.cycle == previous_cycle + 1, "gap inside a symbol");
            check(
                vif.mmse_demap_hdr.link == LINK_W'(job.link) &&
                  vif.mmse_demap_hdr.epoch == EPOCH_W'(job.epoch) &&
                  vif.mmse_demap_hdr.hop == HOP_W'(job.hop) &&
                  vif.mmse_demap_hdr.symbol == SYMBOL_W'(job.symbol) &&
                  vif.mmse_demap_hdr.mod16 == job.mod16 &&
                  vif.mmse_demap_hdr.acq_miss == job.acq_miss &&
                  vif.mmse_demap_hdr.lost == job.lost,
                $sformatf("header of link %0d symbol %0d", job.link, job.symbol));
            check(vif.mmse_demap_bin.erased === job.erased[bin_index], $sformatf(
                  "link %0d hop %0d symbol %0d bin %0d: erased %b, expected %b (burst %0b, test %0b)",
                  job.link, job.hop, job.symbol, bin_index, vif.mmse_demap_bin.erased,
                  job.erased[bin_index], job.burst, job.test_on));
            if (vif.mmse_demap_bin.erased === 1'b1) erased_seen++;
            // Against the stimulus: the tone bin and the others on symbols with the test on, and
            // no bin erased by the bin test on a hop's first symbol
            if (job.erase_en && !job.burst && job.test_on) begin
              if (bin_index == job.hit_tone) begin
                tone_tested++;
                if (vif.mmse_demap_bin.erased === 1'b1) tone_erased++;
              end else begin
                clean_tested++;
                if (vif.mmse_demap_bin.erased === 1'b1) clean_erased++;
              end
            end
            if (job.first_of_hop && !job.burst && vif.mmse_demap_bin.erased !== 1'b0) first_erased++;
            check($signed(vif.mmse_demap_bin.re) == job.z_re[bin_index] && $signed(
                  vif.mmse_demap_bin.im
                  ) == job.z_im[bin_index] && vif.mmse_demap_bin.csi == 16'(job.csi[bin_index]),
                  $sformatf(
                  "link %0d hop %0d symbol %0d bin %0d: got z %0d %0d csi %0d, expected %0d %0d csi %0d",
                  job.link,
                  job.hop,
                  job.symbol,
                  bin_index,
                  int'($signed(
                      vif.mmse_demap_bin.re
                  )),
                  int'($signed(
                      vif.mmse_demap_bin.im
                  )),
                  vif.mmse_demap_bin.csi,
                  job.z_re[bin_index],
                  job.z_im[bin_index],
                  job.csi[bin_index]
                  ));
            // The float model has no channel tracking, so a hop with tracking on is left out of the
            // float comparison. Its bins are checked bit for bit above.
            if (!job.track_en) begin
              deviation_power += (z_re - zf_re) ** 2 + (z_im - zf_im) ** 2;
              reference_power += zf_re ** 2 + zf_im ** 2;
            end
            if (job.symbol >= 2 && !job.burst) begin
              real sent_re = job.antenna[0].tx_re[bin_index];
              real sent_im = job.antenna[0].tx_im[bin_index];
              evm_error_power += (z_re - sent_re) ** 2 + (z_im - sent_im) ** 2;
              evm_sent_power += sent_re ** 2 + sent_im ** 2;
            end
            seen_bins = {seen_bins, $sformatf(
                         "%0d %0d %0d %b, ",
                         int'($signed(vif.mmse_demap_bin.re)),
                         int'($signed(vif.mmse_demap_bin.im)),
                         vif.mmse_demap_bin.csi,
                         vif.mmse_demap_bin.erased
                         )};
            bins_checked++;
            previous_cycle = vif.cycle;
            if (bin_index == NUM_DATA - 1) begin
              int index = -1;
              foreach (jobs_by_index[i]) if (jobs_by_index[i] == job) index = i;
              if (index >= 0) begin
                int latency = int'(vif.cycle - last_data_cycle[index]);
                if (latency < latency_min) latency_min = latency;
                if (latency > latency_max) latency_max = latency;
                if (latency < latency_all_min) latency_all_min = latency;
                if (latency > latency_all_max) latency_all_max = latency;
                jobs_by_index.delete(index);
                last_data_cycle.delete(index);
              end
              void'(pending_bins.pop_front());
              if (!job.lost) last_bin_cycle.push_back(vif.cycle);
              seen_entry = seen_of(job);
              seen_entry.bin_text = seen_bins;
              seen_bins = "";
              jobs_checked++;
              bin_index = 0;
            end else begin
              bin_index++;
            end
          end
        end
        if (vif.est_trk_cpe_valid) begin
          if (pending_cpe.size() == 0) begin
            check(0, "CPE with no job pending");
          end else begin
            eq_job  job = pending_cpe.pop_front();
            longint exp_cycle = last_exp_of_job.pop_front();
            check(vif.cycle == exp_cycle + CPE_LATENCY, $sformatf(
                  "CPE %0d cycles after the exponent beat", vif.cycle - exp_cycle));
            check(
                vif.est_trk_cpe.link == LINK_W'(job.link) &&
                  vif.est_trk_cpe.epoch == EPOCH_W'(job.epoch) &&
                  vif.est_trk_cpe.hop == HOP_W'(job.hop) &&
                  vif.est_trk_cpe.symbol == SYMBOL_W'(job.symbol) &&
                  vif.est_trk_cpe.first_of_hop == job.first_of_hop,
                "CPE header");
            check(vif.est_trk_cpe.burst === job.cpe_burst, $sformatf(
                  "CPE of link %0d hop %0d symbol %0d: burst %b, expected %b (blind %0b)",
                  job.link, job.hop, job.symbol, vif.est_trk_cpe.burst, job.cpe_burst,
                  job.blind));
            if (vif.est_trk_cpe.burst === 1'b1 && job.blind && !job.burst) blind_seen++;
            check($signed(vif.est_trk_cpe.corr_re) == job.cpe_re && $signed(vif.est_trk_cpe.corr_im
                  ) == job.cpe_im, $sformatf(
                  "CPE of link %0d symbol %0d: got %0d %0d, expected %0d %0d",
                  job.link,
                  job.symbol,
                  int'($signed(
                      vif.est_trk_cpe.corr_re
                  )),
                  int'($signed(
                      vif.est_trk_cpe.corr_im
                  )),
                  job.cpe_re,
                  job.cpe_im
                  ));
            seen_entry = seen_of(job);
            seen_entry.cpe_text = $sformatf(
                "%0d %0d %b %b",
                int'($signed(vif.est_trk_cpe.corr_re)),
                int'($signed(vif.est_trk_cpe.corr_im)),
                vif.est_trk_cpe.burst,
                vif.est_trk_cpe.first_of_hop
            );
            // Against the stimulus: the angle to the previous symbol is the channel's phase step,
            // whatever the smoothing. A lost job's bins are zeros.
            if (job.phase_step != 0.0 && !job.first_of_hop && !job.cpe_burst && !job.lost) begin
              real angle = $atan2(
                  real'($signed(vif.est_trk_cpe.corr_im)), real'($signed(vif.est_trk_cpe.corr_re))
              );
              real angle_error = angle - job.expected_turn;
              if (angle_error < 0.0) angle_error = -angle_error;
              check(angle_error <= CPE_ANGLE_TOLERANCE, $sformatf(
                    "CPE angle of link %0d symbol %0d is %.3f rad, the channel turned %.3f",
                    job.link,
                    job.symbol,
                    angle,
                    job.expected_turn
                    ));
            end
          end
        end
        if (vif.eq_stats_erase_valid) begin
          if (pending_erase.size() == 0) begin
            check(0, "erasure report with no job pending");
          end else begin
            eq_job  job = pending_erase.pop_front();
            longint last_cycle = (last_bin_cycle.size() > 0) ? last_bin_cycle.pop_front() : -1;
            if (vif.eq_stats_erase_burst === 1'b1) bursts_seen++;
            seen_entry = seen_of(job);
            seen_entry.erase_text = $sformatf("%0d %b %0d", vif.eq_stats_erase_link,
                                           vif.eq_stats_erase_burst, vif.eq_stats_erase_bins);
            if (job.burst_known) begin
              check(vif.eq_stats_erase_burst === job.burst_expected, $sformatf(
                    "link %0d hop %0d symbol %0d: burst %b, the scenario expects %b", job.link,
                    job.hop, job.symbol, vif.eq_stats_erase_burst, job.burst_expected));
            end
            check(vif.cycle == last_cycle + ERASE_AFTER_LAST_BIN, $sformatf(
                  "erasure report of link %0d symbol %0d %0d cycles after its last bin, expected %0d",
                  job.link, job.symbol, vif.cycle - last_cycle, ERASE_AFTER_LAST_BIN));
            check(
                vif.eq_stats_erase_link == LINK_W'(job.link) &&
                  int'(vif.eq_stats_erase_bins) == job.erase_bins &&
                  vif.eq_stats_erase_burst === job.burst,
                $sformatf(
                "erasure report of link %0d symbol %0d: link %0d bins %0d burst %b, expected %0d %0b",
                job.link, job.symbol, vif.eq_stats_erase_link, vif.eq_stats_erase_bins,
                vif.eq_stats_erase_burst, job.erase_bins, job.burst
                ));
          end
        end
        if (vif.est_stats_valid) begin
          if (pending_stats.size() == 0) begin
            check(0, "statistics with no job pending");
          end else begin
            eq_job  job = pending_stats.pop_front();
            longint exp_cycle = last_exp_for_stats.pop_front();
            seen_entry = seen_of(job);
            seen_entry.stats_text = $sformatf("%0d %0d", vif.est_stats_link, vif.est_stats_snr);
            check(vif.cycle == exp_cycle + STATS_LATENCY, $sformatf(
                  "statistics %0d cycles after the exponent beat", vif.cycle - exp_cycle));
            check(
                vif.est_stats_link == LINK_W'(job.link) && vif.est_stats_snr == 16'(job.snr),
                $sformatf(
                "pilot SNR of link %0d: got %0d, expected %0d", job.link, vif.est_stats_snr, job.snr
                ));
          end
        end
      end
    endtask

    // Counters of one scenario
    function void clear_counts();
      deviation_power = 0.0;
      reference_power = 0.0;
      tone_tested     = 0;
      tone_erased     = 0;
      clean_tested    = 0;
      clean_erased    = 0;
      first_erased    = 0;
      bursts_seen     = 0;
      blind_seen      = 0;
      erased_seen     = 0;
      tracked_jobs    = 0;
      blended_jobs    = 0;
      csi_worst       = 0.0;
      evm_error_power = 0.0;
      evm_sent_power  = 0.0;
      latency_min     = 1 << 30;
      latency_max     = 0;
    endfunction

    // The scenario's links, in the order their jobs rotate
    function void start_links(scenario_s scen, ref int link_order[$]);
      for (int l = 0; l < scen.num_links; l++) begin
        int link = (l * 7 + 3) % link_count();
        if (!scen.continue_links) begin
          links[link].symbol = 0;
          links[link].hop    = $urandom % 65536;
          links[link].epoch  = $urandom % 16;
          links[link].hop_index = 0;
        end
        link_order.push_back(link);
      end
    endfunction

    // One scenario: jobs of rotating links, then wait until every result is out
    task run(scenario_s scen);
      int errors_before = errors;
      int jobs_before = jobs_checked;
      int link_order[$];
      longint start;

      clear_counts();
      start_links(scen, link_order);
      start = vif.cycle + 4;
      slot_base = start;
      for (int n = 0; n < scen.jobs; n++) begin
        schedule_job(make_job(link_order[n%scen.num_links], scen), scen.idle_max);
      end
      drive(start);
      finish(scen, errors_before, jobs_before);
    endtask

    // Jobs of a scenario made ahead, so that two passes can feed the same jobs
    function void plan(scenario_s scen);
      int link_order[$];
      planned.delete();
      start_links(scen, link_order);
      for (int n = 0; n < scen.jobs; n++) planned.push_back(make_job(link_order[n%scen.num_links], scen));
    endfunction

    // One pass over the planned jobs, with or without the lost ones, its outputs kept as pass
    task run_planned(scenario_s scen, bit with_lost, int pass);
      int errors_before = errors;
      int jobs_before = jobs_checked;
      longint start;

      clear_counts();
      record_pass = pass;
      foreach (planned[n]) begin
        string key = $sformatf("%0d:%0d/%0d/%0d", pass, planned[n].link, planned[n].hop,
                               planned[n].symbol);
        if (seen.exists(key)) seen.delete(key);
      end
      start = vif.cycle + 4;
      slot_base = start;
      // A lost job left out still took its turn of the channel, which the next CPE measures
      foreach (planned[n]) begin
        eq_job job = planned[n];
        if (with_lost || !job.lost) schedule_job(job, scen.idle_max);
        else if (!job.first_of_hop) turn_pending[job.link] += job.phase_step;
      end
      drive(start);
      finish(scen, errors_before, jobs_before);
      record_pass = 0;
    endtask

    // Every job that was not lost must send the same in both passes: the lost jobs of the first pass
    // must have left no trace in the jobs after them
    function void compare_passes(string name, int pass_with, int pass_without);
      int compared = 0;
      int lost = 0;
      foreach (planned[n]) begin
        eq_job job = planned[n];
        string with_key = $sformatf("%0d:%0d/%0d/%0d", pass_with, job.link, job.hop, job.symbol);
        string without_key = $sformatf("%0d:%0d/%0d/%0d", pass_without, job.link, job.hop,
                                       job.symbol);
        if (job.lost) begin
          lost++;
          check(seen.exists(with_key) && seen[with_key].bin_text != "",
                $sformatf("%s: no bins of lost job of link %0d hop %0d symbol %0d", name, job.link,
                          job.hop, job.symbol));
          continue;
        end
        if (!seen.exists(with_key) || !seen.exists(without_key)) begin
          check(0, $sformatf("%s: link %0d hop %0d symbol %0d missing from a pass", name, job.link,
                             job.hop, job.symbol));
          continue;
        end
        check(seen[with_key].bin_text == seen[without_key].bin_text && seen[with_key].bin_text != "",
              $sformatf("%s: bins of link %0d hop %0d symbol %0d differ after a lost job", name,
                        job.link, job.hop, job.symbol));
        check(seen[with_key].cpe_text == seen[without_key].cpe_text && seen[with_key].cpe_text != "",
              $sformatf("%s: CPE of link %0d hop %0d symbol %0d differs after a lost job: %s, without %s",
                        name, job.link, job.hop, job.symbol, seen[with_key].cpe_text,
                        seen[without_key].cpe_text));
        check(seen[with_key].stats_text == seen[without_key].stats_text && seen[with_key].stats_text != "",
              $sformatf("%s: pilot SNR of link %0d hop %0d symbol %0d differs after a lost job: %s, without %s",
                        name, job.link, job.hop, job.symbol, seen[with_key].stats_text,
                        seen[without_key].stats_text));
        check(seen[with_key].erase_text == seen[without_key].erase_text && seen[with_key].erase_text != "",
              $sformatf("%s: erasure report of link %0d hop %0d symbol %0d differs after a lost job: %s, without %s",
                        name, job.link, job.hop, job.symbol, seen[with_key].erase_text,
                        seen[without_key].erase_text));
        compared++;
      end
      check(lost > 0 && compared > 0, $sformatf("%s: %0d lost jobs, %0d compared", name, lost,
                                                compared));
      $display("%s %s %0d lost jobs, %0d later jobs the same as without them", label, name, lost,
               compared);
    endfunction

    // Wait until every result is out, then the scenario's checks
    task finish(scenario_s scen, int errors_before, int jobs_before);
      real deviation_db;

      repeat (200) @(negedge vif.clk);
      check(pending_bins.size() == 0 && pending_cpe.size() == 0 && pending_stats.size() == 0 &&
              pending_erase.size() == 0,
            $sformatf("%0d jobs still missing output", pending_bins.size()));
      if (scen.erase == 0) begin
        check(erased_seen == 0 && bursts_seen == 0, $sformatf(
              "%s: %0d bins erased and %0d bursts with erasure off", scen.name, erased_seen,
              bursts_seen));
      end
      check(first_erased == 0, $sformatf("%s: %0d bins erased by the bin test on a hop's first symbol",
                                         scen.name, first_erased));
      // In the diversity build the two antennas' tones add with the random phase between their
      // channels, and on some symbols they nearly cancel, so a lower share is caught there.
      if (scen.tone_erased_min > 0.0) begin
        real tone_min = (num_antennas == 2) ? TONE_ERASED_MIN_DIVERSITY : scen.tone_erased_min;
        check(tone_tested > 0 && real'(tone_erased) >= tone_min * real'(tone_tested),
              $sformatf("%s: tone bin erased on %0d of %0d tested symbols", scen.name, tone_erased,
                        tone_tested));
      end
      if (scen.clean_erased_max > 0.0) begin
        check(clean_tested > 0 && real'(clean_erased) <= scen.clean_erased_max * real'(clean_tested),
              $sformatf("%s: %0d of %0d clean tested bins erased", scen.name, clean_erased,
                        clean_tested));
      end
      deviation_db = 10.0 * $log10((deviation_power + 1e-30) / (reference_power + 1e-30));
      // A scenario with tracking on for every hop has no bin to compare with the float model
      if (scen.track != 1) check(deviation_db <= scen.tolerance_db, $sformatf(
            "%s: float model deviation %.1f dB above %.1f dB",
            scen.name,
            deviation_db,
            scen.tolerance_db
            ));
      if (scen.evm_limit_db != 0.0) begin
        real evm_db = 10.0 * $log10((evm_error_power + 1e-30) / (evm_sent_power + 1e-30));
        check(evm_sent_power > 0.0 && evm_db <= scen.evm_limit_db, $sformatf(
              "%s: EVM %.1f dB above %.1f dB", scen.name, evm_db, scen.evm_limit_db));
        $display("%s %s EVM from the third symbol of each hop %.1f dB", label, scen.name, evm_db);
      end
      $display(
          "%s %s jobs %0d, errors %0d, float deviation %.1f dB, worst csi error %.4f, latency %0d..%0d",
          label, scen.name, jobs_checked - jobs_before, errors - errors_before, deviation_db,
          csi_worst, latency_min, latency_max);
      if (scen.track != 0) begin
        // Inputs this small give no valid step, so nothing may blend there
        if (scen.amplitude < 10.0) begin
          check(tracked_jobs > 0 && blended_jobs == 0, $sformatf(
                "%s: %0d jobs tracked, %0d blended", scen.name, tracked_jobs, blended_jobs));
        end else begin
          check(tracked_jobs > 0 && blended_jobs > 0, $sformatf(
                "%s: %0d jobs tracked, %0d blended", scen.name, tracked_jobs, blended_jobs));
        end
        $display("%s %s tracked jobs %0d, blended %0d", label, scen.name, tracked_jobs,
                 blended_jobs);
      end
      if (scen.erase != 0) begin
        $display(
            "%s %s erased bins %0d, bursts %0d, blind %0d, tone bin erased on %0d of %0d, clean bins %0d of %0d",
            label, scen.name, erased_seen, bursts_seen, blind_seen, tone_erased, tone_tested,
            clean_erased, clean_tested);
      end
    endtask
  endclass

endpackage
