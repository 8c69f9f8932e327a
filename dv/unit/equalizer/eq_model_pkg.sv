// Transaction-level reference model of the equalizer's fixed-point definition, and a float model
package eq_model_pkg;
  import blx_pkg::NUM_PILOTS;
  import blx_pkg::NUM_NULLS;
  import blx_pkg::NUM_STREAMS;

  localparam int NUM_DATA = 20;
  localparam int NUM_EST = NUM_NULLS + NUM_PILOTS;
  localparam real PI = 3.14159265358979323846;

  localparam int PilotBins[NUM_PILOTS] = '{-11, -4, 4, 11};
  localparam int PilotSign[NUM_PILOTS] = '{1, 1, 1, -1};
  localparam int NullBins[NUM_NULLS] = '{-16, -15, -14, -13, 0, 13, 14, 15};
  localparam int DataBins[NUM_DATA] = '{
      -12,
      -10,
      -9,
      -8,
      -7,
      -6,
      -5,
      -3,
      -2,
      -1,
      1,
      2,
      3,
      5,
      6,
      7,
      8,
      9,
      10,
      12
  };
  localparam int FirstDelay = 1;

  // Integer helpers
  function automatic int bitlen(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  function automatic longint unsigned fitmag(longint value);
    return (value < 0) ? longint'(~value) : value;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // floor(value * 2^move + 1/2)
  function automatic longint round_move(longint value, int move);
    if (move >= 0) return value <<< move;
    return (value + (longint'(1) <<< (-move - 1))) >>> (-move);
  endfunction

  // floor(value * 2^move)
  function automatic longint floor_move(longint value, int move);
    if (move >= 0) return value <<< move;
    if (-move >= 63) return (value < 0) ? -1 : 0;
    return value >>> (-move);
  endfunction

  function automatic longint round_real(real value);
    return longint'($floor(value + 0.5));
  endfunction

  // Newton-Raphson reciprocal as specified
  function automatic void recip(longint value, output longint mantissa, output int lead);
    longint xm;
    longint seed;
    longint check;
    longint error;
    lead = bitlen(value) - 1;
    xm = floor_move(value, 15 - lead);
    seed = round_real(32768.0 * 256.0 / real'(256 + 2 * ((xm >> 8) & 127) + 1));
    check = xm * seed;
    error = (longint'(1) <<< 31) - 1 - check;
    mantissa = (seed * (error >>> 14)) >>> 16;
  endfunction

  // Magnitude of the shared CORDIC vectoring block, 16-bit inputs and 14 stages
  localparam int CordicStages = 14;
  localparam int CordicGuard = 4;

  function automatic longint cordic_magnitude(longint in_x, longint in_y);
    longint x;
    longint y;
    longint next_x;
    longint gain_inverse;
    real    gain = 1.0;
    for (int i = 0; i < CordicStages; i++) gain *= $sqrt(1.0 + 2.0 ** (-2 * i));
    gain_inverse = round_real(2.0 ** 18 / gain);
    if (in_x >= 0) begin
      x = in_x;
      y = in_y;
    end else if (in_y >= 0) begin
      x = in_y;
      y = -in_x;
    end else begin
      x = -in_y;
      y = in_x;
    end
    x = x * (1 << CordicGuard);
    y = y * (1 << CordicGuard);
    for (int i = 0; i < CordicStages; i++) begin
      if (y < 0) begin
        next_x = x - (y >>> i);
        y = y + (x >>> i);
      end else begin
        next_x = x + (y >>> i);
        y = y - (x >>> i);
      end
      x = next_x;
    end
    return (x * gain_inverse + (longint'(1) << 21)) >>> 22;
  endfunction

  // Angle of the same block in units of 2 pi / 2^16, as an unsigned 16-bit value
  localparam int CordicAngleW = 16;
  localparam int CordicZW = CordicAngleW + 4;

  function automatic longint cordic_angle(longint in_x, longint in_y);
    longint x;
    longint y;
    longint z;
    longint next_x;
    if (in_x >= 0) begin
      x = in_x;
      y = in_y;
      z = 0;
    end else if (in_y >= 0) begin
      x = in_y;
      y = -in_x;
      z = longint'(1) << (CordicZW - 2);
    end else begin
      x = -in_y;
      y = in_x;
      z = -(longint'(1) << (CordicZW - 2));
    end
    x = x * (1 << CordicGuard);
    y = y * (1 << CordicGuard);
    for (int i = 0; i < CordicStages; i++) begin
      // atan(2^-i) in 2^-32 turns, rounded, then rounded to the accumulator's bits
      longint atan_turns = round_real($atan(2.0 ** (-i)) / (2.0 * PI) * (2.0 ** 32));
      longint step = (atan_turns + (longint'(1) << (32 - CordicZW - 1))) >> (32 - CordicZW);
      if (y < 0) begin
        next_x = x - (y >>> i);
        y = y + (x >>> i);
        z = z - step;
      end else begin
        next_x = x + (y >>> i);
        y = y - (x >>> i);
        z = z + step;
      end
      x = next_x;
    end
    z = z & ((longint'(1) << CordicZW) - 1);
    return ((z + 8) & ((longint'(1) << CordicZW) - 1)) >> 4;
  endfunction

  // Interpolation matrix from the delay-domain model, solved by Gauss-Jordan elimination
  class eq_coefs;
    longint interp_re[NUM_DATA][NUM_PILOTS];
    longint interp_im[NUM_DATA][NUM_PILOTS];
    longint rot_cos[NUM_PILOTS];
    longint rot_sin[NUM_PILOTS];
    longint data_cos[NUM_DATA];
    longint data_sin[NUM_DATA];
    real    float_re[NUM_DATA][NUM_PILOTS];
    real    float_im[NUM_DATA][NUM_PILOTS];

    function new();
      real a_re[NUM_PILOTS][2*NUM_PILOTS];
      real a_im[NUM_PILOTS][2*NUM_PILOTS];
      // Augmented matrix [A | I], A[p][d] = exp(-j 2 pi k_p (d + FirstDelay) / 32)
      for (int p = 0; p < NUM_PILOTS; p++) begin
        for (int d = 0; d < NUM_PILOTS; d++) begin
          real angle = -2.0 * PI * PilotBins[p] * (d + FirstDelay) / 32.0;
          a_re[p][d] = $cos(angle);
          a_im[p][d] = $sin(angle);
          a_re[p][NUM_PILOTS+d] = (p == d) ? 1.0 : 0.0;
          a_im[p][NUM_PILOTS+d] = 0.0;
        end
      end
      for (int col = 0; col < NUM_PILOTS; col++) begin
        real pr = a_re[col][col];
        real pi_ = a_im[col][col];
        real mag = pr * pr + pi_ * pi_;
        for (int c = 0; c < 2 * NUM_PILOTS; c++) begin
          real vr = a_re[col][c];
          real vi = a_im[col][c];
          a_re[col][c] = (vr * pr + vi * pi_) / mag;
          a_im[col][c] = (vi * pr - vr * pi_) / mag;
        end
        for (int r = 0; r < NUM_PILOTS; r++) begin
          if (r != col) begin
            real fr = a_re[r][col];
            real fi = a_im[r][col];
            for (int c = 0; c < 2 * NUM_PILOTS; c++) begin
              a_re[r][c] -= fr * a_re[col][c] - fi * a_im[col][c];
              a_im[r][c] -= fr * a_im[col][c] + fi * a_re[col][c];
            end
          end
        end
      end
      // Row j of B A^-1, B[j][d] = exp(-j 2 pi k_j (d + FirstDelay) / 32)
      for (int j = 0; j < NUM_DATA; j++) begin
        for (int p = 0; p < NUM_PILOTS; p++) begin
          real sr = 0.0;
          real si = 0.0;
          for (int d = 0; d < NUM_PILOTS; d++) begin
            real angle = -2.0 * PI * DataBins[j] * (d + FirstDelay) / 32.0;
            real br = $cos(angle);
            real bi = $sin(angle);
            sr += br * a_re[d][NUM_PILOTS+p] - bi * a_im[d][NUM_PILOTS+p];
            si += br * a_im[d][NUM_PILOTS+p] + bi * a_re[d][NUM_PILOTS+p];
          end
          float_re[j][p]  = sr;
          float_im[j][p]  = si;
          interp_re[j][p] = round_real(sr * 16384.0);
          interp_im[j][p] = round_real(si * 16384.0);
        end
      end
      for (int p = 0; p < NUM_PILOTS; p++) begin
        rot_cos[p] = round_real($cos(2.0 * PI * PilotBins[p] / 32.0) * 16384.0);
        rot_sin[p] = round_real($sin(2.0 * PI * PilotBins[p] / 32.0) * 16384.0);
      end
      for (int j = 0; j < NUM_DATA; j++) begin
        data_cos[j] = round_real($cos(2.0 * PI * DataBins[j] / 32.0) * 16384.0);
        data_sin[j] = round_real($sin(2.0 * PI * DataBins[j] / 32.0) * 16384.0);
      end
    endfunction
  endclass

  // One antenna symbol as the FFT delivers it
  class eq_antenna_symbol;
    int est_bin[NUM_EST];
    int est_re[NUM_EST];
    int est_im[NUM_EST];
    int bin_exp;
    int data_re[NUM_DATA];
    int data_im[NUM_DATA];
    // Transmitted data and the true channel, for the float checks
    real tx_re[NUM_DATA];
    real tx_im[NUM_DATA];
  endclass

  class eq_job;
    int link;
    int epoch;
    int hop;
    int symbol;
    bit first_of_hop;
    bit acq_miss;
    bit mod16;
    bit smooth_en;
    int smooth_shift;
    int shift_step;
    bit erase_en;
    int erase_bin_shift;
    int erase_burst_shift;
    real phase_step;  // common phase turn per symbol in the stimulus, 0 when there is none
    real expected_turn;  // turn since the link's last clean symbol, which the CPE measures
    bit hit_burst;  // the stimulus put a burst on this symbol
    bit burst_known;  // the scenario says whether this job is a burst
    bit burst_expected;
    int hit_tone;  // data bin the stimulus put a tone on, -1 for none
    bit track_en;
    int track_shift;
    longint nco_phase;
    longint nco_inc;
    bit blended;  // the bins equalized with the tracked channel
    bit track_state_valid;
    bit lost;  // the FFT feed lost the window, so the job must leave no state behind
    eq_antenna_symbol antenna[2];
    // Expected outputs
    int z_re[NUM_DATA];
    int z_im[NUM_DATA];
    int csi[NUM_DATA];
    int cpe_re;
    int cpe_im;
    int snr;
    bit erased[NUM_DATA];
    bit burst;
    bit blind;  // no clean symbol of the hop to measure the phase against
    bit cpe_burst;
    int erase_bins;
    // Inputs of the decision: the combined terms, and whether the bin test is on
    longint comb_csi[NUM_DATA];
    longint comb_re[NUM_DATA];
    longint comb_im[NUM_DATA];
    bit test_on;
    // Float model outputs
    real zf_re[NUM_DATA];
    real zf_im[NUM_DATA];
    real csif[NUM_DATA];
  endclass

  // Per-antenna bin terms
  typedef struct {
    longint csi;
    longint re;
    longint im;
    int     scale;
  } eq_term_s;

  class eq_model;
    int      num_antennas;
    eq_coefs coefs;

    // Stream state
    longint  noise        [NUM_STREAMS];
    int      count        [NUM_STREAMS];
    longint  ref_re       [NUM_STREAMS] [NUM_PILOTS];
    longint  ref_im       [NUM_STREAMS] [NUM_PILOTS];
    longint  prev_re      [NUM_STREAMS] [NUM_PILOTS];
    longint  prev_im      [NUM_STREAMS] [NUM_PILOTS];
    int      run          [NUM_STREAMS];
    int      carried      [NUM_STREAMS];
    bit      seeded       [NUM_STREAMS];

    // What the last antenna symbol of each stream did, for the float model
    bit      restarted    [NUM_STREAMS];
    int      weight_used  [NUM_STREAMS];
    bit      stream_burst [NUM_STREAMS];

    // Common phase step per link, from its last job
    longint  step_re      [NUM_STREAMS];
    longint  step_im      [NUM_STREAMS];
    bit      step_valid   [NUM_STREAMS];
    bit      step_steady  [NUM_STREAMS];
    int      step_symbol  [NUM_STREAMS];
    bit      step_burst   [NUM_STREAMS];

    // Channel tracking: per stream the tracked channel of each data bin, its exponent and seeded
    // bit, per link the NCO fields and corrected advance of its last job and the angle of its step
    longint  track_re     [NUM_STREAMS] [NUM_DATA];
    longint  track_im     [NUM_STREAMS] [NUM_DATA];
    int      track_exp    [NUM_STREAMS];
    bit      track_seeded [NUM_STREAMS];
    longint  last_phase   [NUM_STREAMS];
    longint  last_inc     [NUM_STREAMS];
    longint  last_advance [NUM_STREAMS];
    longint  step_angle   [NUM_STREAMS];

    // Tracking of the job in flight, per antenna: the turned and the pilot channel of each bin, and
    // the pilot exponent
    longint  turn_re;
    longint  turn_im;
    bit      turn_usable;
    longint  turned_re    [2] [NUM_DATA];
    longint  turned_im    [2] [NUM_DATA];
    longint  pilot_h_re   [2] [NUM_DATA];
    longint  pilot_h_im   [2] [NUM_DATA];
    int      pilot_exp_of [2];

    // The current job: whether it follows its predecessor, and whether its step is usable
    bit      follows;
    bit      usable;
    longint  use_re;
    longint  use_im;

    // Float model state
    real     fnoise       [NUM_STREAMS];
    real     fref_re      [NUM_STREAMS] [NUM_PILOTS];
    real     fref_im      [NUM_STREAMS] [NUM_PILOTS];

    function new(int num_antennas);
      this.num_antennas = num_antennas;
      coefs = new();
      for (int s = 0; s < NUM_STREAMS; s++) begin
        noise[s]       = 0;
        count[s]       = 0;
        run[s]         = 0;
        carried[s]     = 0;
        seeded[s]      = 0;
        fnoise[s]      = 0.0;
        for (int p = 0; p < NUM_PILOTS; p++) begin
          ref_re[s][p]  = 0;
          ref_im[s][p]  = 0;
          prev_re[s][p] = 0;
          prev_im[s][p] = 0;
          fref_re[s][p] = 0.0;
          fref_im[s][p] = 0.0;
        end
      end
      reset_steps();
    endfunction

    // Common phase steps and the tracking registers as reset leaves them. The tracked channels stay
    // in their RAM, but no stream is seeded.
    function void reset_steps();
      for (int s = 0; s < NUM_STREAMS; s++) begin
        track_exp[s]    = 0;
        track_seeded[s] = 0;
        last_phase[s]   = 0;
        last_inc[s]     = 0;
        last_advance[s] = 0;
        step_angle[s]   = 0;
        step_re[s]     = 16384;
        step_im[s]     = 0;
        step_valid[s]  = 0;
        step_steady[s] = 0;
        step_symbol[s] = 0;
        step_burst[s]  = 0;
      end
    endfunction

    function int stream_of(int link, int antenna);
      return (num_antennas == 2) ? 2 * link + antenna : link;
    endfunction

    // Pilot p turned by one sample of window move, rounded and saturated to 20 bits
    function void turn(longint in_re, longint in_im, int p, int step, output longint out_re,
                       output longint out_im);
      longint s = step * coefs.rot_sin[p];
      longint c = coefs.rot_cos[p];
      if (step == 0) begin
        out_re = in_re;
        out_im = in_im;
        return;
      end
      out_re = clamp((in_re * c - in_im * s + 8192) >>> 14, -(1 << 19), (1 << 19) - 1);
      out_im = clamp((in_re * s + in_im * c + 8192) >>> 14, -(1 << 19), (1 << 19) - 1);
    endfunction

    // Reference of pilot p turned by the window move and the stored step together
    function void turn_reference(longint in_re, longint in_im, int p, int step,
                                 output longint out_re, output longint out_im);
      longint v_re = use_re;
      longint v_im = use_im;
      if (step != 0) begin
        longint s = step * coefs.rot_sin[p];
        longint c = coefs.rot_cos[p];
        v_re = (use_re * c - use_im * s + 8192) >>> 14;
        v_im = (use_re * s + use_im * c + 8192) >>> 14;
      end
      out_re = clamp((in_re * v_re - in_im * v_im + 8192) >>> 14, -(1 << 19), (1 << 19) - 1);
      out_im = clamp((in_re * v_im + in_im * v_re + 8192) >>> 14, -(1 << 19), (1 << 19) - 1);
    endfunction

    // Tracking helpers: rounding product in 14 fraction bits, saturation to the state's 18 bits,
    // arithmetic on 24-bit NCO words
    function automatic longint sat18(longint value);
      return clamp(value, -(longint'(1) << 17), (longint'(1) << 17) - 1);
    endfunction

    function automatic longint mod24(longint value);
      return value & ((longint'(1) << 24) - 1);
    endfunction

    // The predicted turn of the job, taken once per job from its first antenna
    function void track_turn(eq_job job);
      int     distance = 40 + job.shift_step;
      longint advance = mod24(job.nco_phase - last_phase[job.link]);
      longint corrected = mod24(advance - distance * last_inc[job.link]);
      longint correction = mod24(last_advance[job.link] - corrected);
      longint angle;
      int     index;
      if (correction >= (longint'(1) << 23)) correction -= longint'(1) << 24;
      angle = (step_angle[job.link] + ((correction + 128) >>> 8)) & 16'hffff;
      index = int'(((angle + 32) >> 6) % 1024);
      turn_usable = follows && step_valid[job.link];
      if (turn_usable) begin
        turn_re = round_real(16384.0 * $cos(2.0 * PI * index / 1024.0));
        turn_im = round_real(16384.0 * $sin(2.0 * PI * index / 1024.0));
      end else begin
        turn_re = 16384;
        turn_im = 0;
      end
      last_advance[job.link] = mod24(advance - distance * job.nco_inc);
      last_phase[job.link] = job.nco_phase;
      last_inc[job.link] = job.nco_inc;
    endfunction

    // The stream's tracked channel, realigned to the symbol's pilot exponent and turned by the
    // predicted turn and the window move of each bin
    function void track_prepare(eq_job job, int antenna, int stream, int pilot_exp);
      pilot_exp_of[antenna] = pilot_exp;
      for (int j = 0; j < NUM_DATA; j++) begin
        longint v_re = turn_re;
        longint v_im = turn_im;
        longint a_re;
        longint a_im;
        int     d = track_exp[stream] - pilot_exp;
        if (job.shift_step != 0) begin
          longint c = coefs.data_cos[j];
          longint sn = job.shift_step * coefs.data_sin[j];
          v_re = (turn_re * c - turn_im * sn + 8192) >>> 14;
          v_im = (turn_re * sn + turn_im * c + 8192) >>> 14;
        end
        if (d >= 0) begin
          a_re = sat18(track_re[stream][j] <<< d);
          a_im = sat18(track_im[stream][j] <<< d);
        end else begin
          a_re = round_move(track_re[stream][j], d);
          a_im = round_move(track_im[stream][j], d);
        end
        turned_re[antenna][j] = sat18((a_re * v_re - a_im * v_im + 8192) >>> 14);
        turned_im[antenna][j] = sat18((a_re * v_im + a_im * v_re + 8192) >>> 14);
      end
    endfunction

    // 1/X of a decision in 14 fraction bits
    function automatic void inverse_of(bit mod16, bit re_negative, bit re_outer, bit im_negative,
                                       bit im_outer, output longint x_re, output longint x_im);
      longint size_re;
      longint size_im;
      if (!mod16) begin
        size_re = round_real(16384.0 / $sqrt(2.0));
        size_im = size_re;
      end else if (re_outer && im_outer) begin
        size_re = round_real(16384.0 * 3.0 * $sqrt(10.0) / 18.0);
        size_im = size_re;
      end else if (!re_outer && !im_outer) begin
        size_re = round_real(16384.0 * $sqrt(10.0) / 2.0);
        size_im = size_re;
      end else begin
        size_re = round_real(16384.0 * (re_outer ? 3.0 : 1.0) * $sqrt(10.0) / 10.0);
        size_im = round_real(16384.0 * (im_outer ? 3.0 : 1.0) * $sqrt(10.0) / 10.0);
      end
      x_re = re_negative ? -size_re : size_re;
      x_im = im_negative ? size_im : -size_im;
    endfunction

    // The update after the job's decisions: D per antenna and bin, the turn R that the decisions
    // show against the turned channel, and the one-pole step of every bin that is not erased
    function void track_update(eq_job job, bit re_negative[NUM_DATA], bit re_outer[NUM_DATA],
                               bit im_negative[NUM_DATA], bit im_outer[NUM_DATA]);
      longint d_re[2][NUM_DATA];
      longint d_im[2][NUM_DATA];
      longint rho_re = 0;
      longint rho_im = 0;
      longint r_re = 16384;
      longint r_im = 0;
      for (int a = 0; a < num_antennas; a++) begin
        int drop = 14 + pilot_exp_of[a] - job.antenna[a].bin_exp;
        for (int j = 0; j < NUM_DATA; j++) begin
          longint x_re;
          longint x_im;
          longint m_re = job.antenna[a].data_re[j];
          longint m_im = job.antenna[a].data_im[j];
          inverse_of(job.mod16, re_negative[j], re_outer[j], im_negative[j], im_outer[j], x_re,
                     x_im);
          d_re[a][j] = sat18(round_move(m_re * x_re - m_im * x_im, -drop));
          d_im[a][j] = sat18(round_move(m_re * x_im + m_im * x_re, -drop));
          if (job.track_state_valid && !job.erased[j]) begin
            rho_re += d_re[a][j] * turned_re[a][j] + d_im[a][j] * turned_im[a][j];
            rho_im += d_im[a][j] * turned_re[a][j] - d_re[a][j] * turned_im[a][j];
          end
        end
      end
      if (job.track_state_valid) begin
        int     drop16 = bitlen(fitmag(rho_re) | fitmag(rho_im)) - 15;
        longint c_re;
        longint c_im;
        longint magnitude;
        if (drop16 < 0) drop16 = 0;
        c_re = rho_re >>> drop16;
        c_im = rho_im >>> drop16;
        magnitude = cordic_magnitude(c_re, c_im);
        if (magnitude >= 4096) begin
          longint recip_mag;
          int lead_mag;
          recip(magnitude, recip_mag, lead_mag);
          r_re = (c_re * recip_mag + (longint'(1) << lead_mag)) >>> (lead_mag + 1);
          r_im = (c_im * recip_mag + (longint'(1) << lead_mag)) >>> (lead_mag + 1);
        end
      end
      if (!job.track_en) return;
      for (int a = 0; a < num_antennas; a++) begin
        int stream = stream_of(job.link, a);
        for (int j = 0; j < NUM_DATA; j++) begin
          longint b_re;
          longint b_im;
          if (job.track_state_valid) begin
            b_re = sat18((turned_re[a][j] * r_re - turned_im[a][j] * r_im + 8192) >>> 14);
            b_im = sat18((turned_re[a][j] * r_im + turned_im[a][j] * r_re + 8192) >>> 14);
          end else begin
            b_re = pilot_h_re[a][j];
            b_im = pilot_h_im[a][j];
          end
          if (!job.erased[j]) begin
            b_re = b_re + ((d_re[a][j] - b_re) >>> job.track_shift);
            b_im = b_im + ((d_im[a][j] - b_im) >>> job.track_shift);
          end
          track_re[stream][j] = b_re;
          track_im[stream][j] = b_im;
        end
        track_exp[stream] = pilot_exp_of[a];
        track_seeded[stream] = !job.burst;
      end
    endfunction

    // Bit-exact antenna symbol: per-bin terms, correlation and SNR
    function void antenna_terms(eq_job job, int antenna, output eq_term_s terms[NUM_DATA],
                                output longint corr_re, output longint corr_im, output int snr,
                                output bit burst, output bit blind, output int symbols);
      eq_antenna_symbol sym = job.antenna[antenna];
      int               stream = stream_of(job.link, antenna);
      longint           noise_sum = 0;
      longint           ls_re                                 [NUM_PILOTS];
      longint           ls_im                                 [NUM_PILOTS];
      longint           al_re                                 [NUM_PILOTS];
      longint           al_im                                 [NUM_PILOTS];
      longint           pv_re                                 [NUM_PILOTS];
      longint           pv_im                                 [NUM_PILOTS];
      longint           pn_re                                 [NUM_PILOTS];
      longint           pn_im                                 [NUM_PILOTS];
      longint           pm_re                                 [NUM_PILOTS];
      longint           pm_im                                 [NUM_PILOTS];
      longint           noise_new;
      longint           noise_floored;
      longint           recip_noise;
      int               lead_noise;
      int               new_count;
      int               weight_shift;
      int               step;
      int               pilot_exp;
      longint unsigned  magnitude;
      longint           power;
      int               power_drop;
      longint           snr_value;
      longint           judged_noise;
      bit               restart;
      bit               over;
      bit               new_level;

      // Capture
      for (int b = 0; b < NUM_EST; b++) begin
        bit is_null = 0;
        foreach (NullBins[n]) if (sym.est_bin[b] == NullBins[n]) is_null = 1;
        if (is_null)
          noise_sum += longint'(sym.est_re[b]) * sym.est_re[b] +
                                  longint'(sym.est_im[b]) * sym.est_im[b];
        foreach (PilotBins[p]) begin
          if (sym.est_bin[b] == PilotBins[p]) begin
            ls_re[p] = PilotSign[p] * sym.est_re[b];
            ls_im[p] = PilotSign[p] * sym.est_im[b];
          end
        end
      end

      // Burst verdict against the stored estimate, before the update. An estimate of one symbol
      // is raised to all ones of the carried bit length. Over the threshold after a full run of
      // bursts is a new noise level instead.
      judged_noise = (noise[stream] < 64) ? 64 : noise[stream];
      if (count[stream] == 1 && (longint'(1) << carried[stream]) - 1 > judged_noise)
        judged_noise = (longint'(1) << carried[stream]) - 1;
      over = job.erase_en && count[stream] != 0 &&
          ((noise_sum >> job.erase_burst_shift) > judged_noise);
      burst = over && run[stream] < 3;
      new_level = over && run[stream] == 3;
      blind = job.erase_en && !job.first_of_hop && !seeded[stream];

      // Noise
      restart = job.first_of_hop || new_level;
      new_count = restart ? 1 : ((count[stream] >= 15) ? 15 : count[stream] + 1);
      weight_shift = (new_count >= 8) ? 3 : (new_count >= 4) ? 2 : (new_count >= 2) ? 1 : 0;
      noise_new = restart ? noise_sum :
                  noise[stream] + ((noise_sum - noise[stream]) >>> weight_shift);
      symbols = new_count;
      restarted[stream] = restart;
      weight_used[stream] = weight_shift;
      stream_burst[stream] = burst;
      noise_floored = (noise_new < 64) ? 64 : noise_new;
      recip(noise_floored, recip_noise, lead_noise);

      // Alignment of the smoothed reference and of the previous symbol's LS values
      step = job.first_of_hop ? 0 : job.shift_step;
      for (int p = 0; p < NUM_PILOTS; p++) begin
        turn_reference(ref_re[stream][p], ref_im[stream][p], p, step, al_re[p], al_im[p]);
        turn(prev_re[stream][p], prev_im[stream][p], p, step, pv_re[p], pv_im[p]);
        // The stored LS values belong to an earlier hop or to nothing
        if (!seeded[stream]) begin
          pv_re[p] = 0;
          pv_im[p] = 0;
        end
      end

      // Correlation against the previous LS values, and power
      corr_re = 0;
      corr_im = 0;
      power   = 0;
      for (int p = 0; p < NUM_PILOTS; p++) begin
        corr_re += ls_re[p] * pv_re[p] + ls_im[p] * pv_im[p];
        corr_im += ls_im[p] * pv_re[p] - ls_re[p] * pv_im[p];
        power += ls_re[p] * ls_re[p] + ls_im[p] * ls_im[p];
      end
      power_drop = (bitlen(power) > 16) ? bitlen(power) - 16 : 0;
      snr_value = floor_move((power >> power_drop) * recip_noise, power_drop - lead_noise - 8);
      snr = int'((snr_value > 65535) ? 65535 : snr_value);

      // Smoothing and the new state. A burst symbol leaves the estimate and the reference as they
      // were, and keeps the turned LS values of the last clean symbol.
      for (int p = 0; p < NUM_PILOTS; p++) begin
        if (!job.first_of_hop && job.smooth_en && usable) begin
          pn_re[p] = al_re[p] + ((ls_re[p] - al_re[p]) >>> job.smooth_shift);
          pn_im[p] = al_im[p] + ((ls_im[p] - al_im[p]) >>> job.smooth_shift);
        end else begin
          pn_re[p] = ls_re[p];
          pn_im[p] = ls_im[p];
        end
        if (burst) begin
          prev_re[stream][p] = pv_re[p];
          prev_im[stream][p] = pv_im[p];
        end else begin
          ref_re[stream][p]  = pn_re[p];
          ref_im[stream][p]  = pn_im[p];
          prev_re[stream][p] = ls_re[p];
          prev_im[stream][p] = ls_im[p];
        end
      end
      if (burst) begin
        run[stream] = run[stream] + 1;
        seeded[stream] = seeded[stream] && !job.first_of_hop;
      end else begin
        if (restart) carried[stream] = bitlen(noise[stream]);
        noise[stream] = noise_new;
        count[stream] = new_count;
        run[stream] = 0;
        seeded[stream] = 1;
      end

      // Pilot mantissas
      magnitude = 0;
      for (int p = 0; p < NUM_PILOTS; p++) begin
        magnitude |= fitmag(pn_re[p]);
        magnitude |= fitmag(pn_im[p]);
      end
      pilot_exp = (bitlen(magnitude) > 14) ? bitlen(magnitude) - 14 : 0;
      for (int p = 0; p < NUM_PILOTS; p++) begin
        pm_re[p] = round_move(pn_re[p], -pilot_exp);
        pm_im[p] = round_move(pn_im[p], -pilot_exp);
      end

      // Channel tracking: the turn once per job, the tracked channel of this stream
      if (antenna == 0) track_turn(job);
      job.track_state_valid = job.track_en && track_seeded[stream] && follows;
      job.blended = job.track_state_valid && turn_usable;
      track_prepare(job, antenna, stream, pilot_exp);

      // Bins
      for (int j = 0; j < NUM_DATA; j++) begin
        longint acc_re = 0;
        longint acc_im = 0;
        longint h_re, h_im, g_re, g_im, c_int, u_re, u_im;
        int c_shift, u_shift, scale;
        for (int p = 0; p < NUM_PILOTS; p++) begin
          acc_re += coefs.interp_re[j][p] * pm_re[p] - coefs.interp_im[j][p] * pm_im[p];
          acc_im += coefs.interp_re[j][p] * pm_im[p] + coefs.interp_im[j][p] * pm_re[p];
        end
        h_re = (acc_re + 8192) >>> 14;
        h_im = (acc_im + 8192) >>> 14;
        pilot_h_re[antenna][j] = h_re;
        pilot_h_im[antenna][j] = h_im;
        if (job.blended) begin
          h_re = sat18(turned_re[antenna][j] + ((h_re - turned_re[antenna][j]) >>> 1));
          h_im = sat18(turned_im[antenna][j] + ((h_im - turned_im[antenna][j]) >>> 1));
        end
        g_re = (h_re * recip_noise + 16384) >>> 15;
        g_im = (h_im * recip_noise + 16384) >>> 15;
        c_int = g_re * h_re + g_im * h_im;
        u_re = g_re * sym.data_re[j] + g_im * sym.data_im[j];
        u_im = g_re * sym.data_im[j] - g_im * sym.data_re[j];
        c_shift = 2 * pilot_exp - lead_noise + 15;
        u_shift = pilot_exp + sym.bin_exp - lead_noise + 15;
        scale = bitlen(c_int) + c_shift - 28;
        if (scale < 0) scale = 0;
        terms[j].csi = round_move(c_int, c_shift - scale);
        terms[j].re =
            clamp(round_move(u_re, u_shift - scale), -(longint'(1) << 33), (longint'(1) << 33) - 1);
        terms[j].im =
            clamp(round_move(u_im, u_shift - scale), -(longint'(1) << 33), (longint'(1) << 33) - 1);
        terms[j].scale = scale;
      end
    endfunction

    // Bit-exact job: combining, MMSE, CPE and SNR
    function void run_job(eq_job job);
      eq_term_s terms[2][NUM_DATA];
      longint corr_re[2], corr_im[2];
      int snr[2];
      bit burst[2];
      bit blind[2];
      int symbols[2];
      longint total_re = 0, total_im = 0;
      int total_snr = 0;
      int drop;
      longint magnitude;
      bit new_valid;
      longint new_re, new_im;
      longint agreement;

      follows = !job.first_of_hop && (job.symbol == ((step_symbol[job.link] + 1) % 16)) &&
          !step_burst[job.link];
      usable  = follows && step_steady[job.link];
      use_re  = step_re[job.link];
      use_im  = step_im[job.link];

      job.burst = 0;
      job.blind = 0;
      job.test_on = job.erase_en;
      for (int a = 0; a < num_antennas; a++) begin
        antenna_terms(job, a, terms[a], corr_re[a], corr_im[a], snr[a], burst[a], blind[a],
                      symbols[a]);
        total_re += corr_re[a];
        total_im += corr_im[a];
        total_snr += snr[a];
        if (burst[a]) job.burst = 1;
        if (blind[a]) job.blind = 1;
        if (symbols[a] < 2) job.test_on = 0;
      end
      job.snr = (total_snr > 65535) ? 65535 : total_snr;
      drop = bitlen(fitmag(total_re) | fitmag(total_im)) - 15;
      if (drop < 0) drop = 0;
      // A blind job's CPE goes out as a burst's, but the job is not a burst otherwise
      job.cpe_burst = job.burst || job.blind;
      job.cpe_re = (job.first_of_hop || job.cpe_burst) ? 0 : int'(total_re >>> drop);
      job.cpe_im = (job.first_of_hop || job.cpe_burst) ? 0 : int'(total_im >>> drop);

      // The step of this job, for the link's next one. It is steady when the stored step was valid
      // too and the two agree to within the steady bound.
      magnitude  = cordic_magnitude(job.cpe_re, job.cpe_im);
      new_valid  = follows && (magnitude >= 4096);
      if (new_valid) begin
        longint recip_mag;
        int lead_mag;
        recip(magnitude, recip_mag, lead_mag);
        new_re = (job.cpe_re * recip_mag + (longint'(1) << lead_mag)) >>> (lead_mag + 1);
        new_im = (job.cpe_im * recip_mag + (longint'(1) << lead_mag)) >>> (lead_mag + 1);
      end else begin
        new_re = 16384;
        new_im = 0;
      end
      agreement = (new_re * step_re[job.link] + new_im * step_im[job.link]) >>> 14;
      step_steady[job.link] = new_valid && step_valid[job.link] && (agreement >= 16362);
      step_valid[job.link] = new_valid;
      step_re[job.link] = new_re;
      step_im[job.link] = new_im;
      step_symbol[job.link] = job.symbol;
      step_burst[job.link] = job.burst;
      step_angle[job.link] = cordic_angle(job.cpe_re, job.cpe_im);

      for (int j = 0; j < NUM_DATA; j++) begin
        longint c, u_re, u_im, den, recip_den, num_re, num_im, csi;
        int lead;
        if (num_antennas == 2) begin
          int scale = (terms[0][j].scale > terms[1][j].scale) ? terms[0][j].scale :
                                                                terms[1][j].scale;
          int drop_a = scale - terms[0][j].scale;
          int drop_b = scale - terms[1][j].scale;
          c = (terms[0][j].csi >>> drop_a) + (terms[1][j].csi >>> drop_b);
          u_re = (terms[0][j].re >>> drop_a) + (terms[1][j].re >>> drop_b);
          u_im = (terms[0][j].im >>> drop_a) + (terms[1][j].im >>> drop_b);
        end else begin
          c = terms[0][j].csi;
          u_re = terms[0][j].re;
          u_im = terms[0][j].im;
        end
        job.comb_csi[j] = c;
        job.comb_re[j] = u_re;
        job.comb_im[j] = u_im;
        den = c + 4096;
        recip(den, recip_den, lead);
        num_re = clamp(floor_move(u_re, 15 - lead), -(1 << 19), (1 << 19) - 1);
        num_im = clamp(floor_move(u_im, 15 - lead), -(1 << 19), (1 << 19) - 1);
        job.z_re[j] = int'(clamp((num_re * recip_den + (1 << 17)) >>> 18, -32768, 32767));
        job.z_im[j] = int'(clamp((num_im * recip_den + (1 << 17)) >>> 18, -32768, 32767));
        csi = (c + 32) >>> 6;
        job.csi[j] = int'((csi > 65535) ? 65535 : csi);
      end
      run_float(job);
    endfunction

    // Float model of the same algorithms (no rounding, exact coefficients, no saturation)
    function void run_float(eq_job job);
      real num_re[NUM_DATA];
      real num_im[NUM_DATA];
      real den[NUM_DATA];
      for (int j = 0; j < NUM_DATA; j++) begin
        num_re[j] = 0.0;
        num_im[j] = 0.0;
        den[j] = 0.0;
      end
      for (int a = 0; a < num_antennas; a++) begin
        eq_antenna_symbol sym = job.antenna[a];
        int stream = stream_of(job.link, a);
        real scale = 2.0 ** sym.bin_exp;
        real noise_sum = 0.0;
        real ls_re[NUM_PILOTS];
        real ls_im[NUM_PILOTS];
        real s2;
        real noise_new;
        real new_re[NUM_PILOTS];
        real new_im[NUM_PILOTS];
        for (int b = 0; b < NUM_EST; b++) begin
          foreach (NullBins[n]) begin
            if (sym.est_bin[b] == NullBins[n]) begin
              noise_sum += real'(sym.est_re[b]) ** 2 + real'(sym.est_im[b]) ** 2;
            end
          end
          foreach (PilotBins[p]) begin
            if (sym.est_bin[b] == PilotBins[p]) begin
              ls_re[p] = PilotSign[p] * sym.est_re[b];
              ls_im[p] = PilotSign[p] * sym.est_im[b];
            end
          end
        end
        // Restarts and weights follow the fixed-point model, which ran first, and a burst symbol
        // stores nothing
        if (restarted[stream]) noise_new = noise_sum;
        else noise_new = fnoise[stream] + (noise_sum - fnoise[stream]) /
            real'(1 << weight_used[stream]);
        if (!stream_burst[stream]) fnoise[stream] = noise_new;
        s2 = ((noise_new < 64.0) ? 64.0 : noise_new) / 8.0;
        for (int p = 0; p < NUM_PILOTS; p++) begin
          real ar = fref_re[stream][p];
          real ai = fref_im[stream][p];
          real step_angle = $atan2(real'(use_im), real'(use_re));
          real angle = step_angle;
          if (!job.first_of_hop && job.shift_step != 0) begin
            angle += 2.0 * PI * PilotBins[p] * job.shift_step / 32.0;
          end
          ar = fref_re[stream][p] * $cos(angle) - fref_im[stream][p] * $sin(angle);
          ai = fref_re[stream][p] * $sin(angle) + fref_im[stream][p] * $cos(angle);
          if (!job.first_of_hop && job.smooth_en && usable) begin
            new_re[p] = ar + (ls_re[p] - ar) / real'(1 << job.smooth_shift);
            new_im[p] = ai + (ls_im[p] - ai) / real'(1 << job.smooth_shift);
          end else begin
            new_re[p] = ls_re[p];
            new_im[p] = ls_im[p];
          end
        end
        for (int j = 0; j < NUM_DATA; j++) begin
          real h_re = 0.0;
          real h_im = 0.0;
          real y_re = sym.data_re[j] * scale;
          real y_im = sym.data_im[j] * scale;
          for (int p = 0; p < NUM_PILOTS; p++) begin
            h_re += coefs.float_re[j][p] * new_re[p] - coefs.float_im[j][p] * new_im[p];
            h_im += coefs.float_re[j][p] * new_im[p] + coefs.float_im[j][p] * new_re[p];
          end
          num_re[j] += (h_re * y_re + h_im * y_im) / s2;
          num_im[j] += (h_re * y_im - h_im * y_re) / s2;
          den[j] += (h_re * h_re + h_im * h_im) / s2;
        end
        if (!stream_burst[stream]) begin
          for (int p = 0; p < NUM_PILOTS; p++) begin
            fref_re[stream][p] = new_re[p];
            fref_im[stream][p] = new_im[p];
          end
        end
      end
      for (int j = 0; j < NUM_DATA; j++) begin
        job.zf_re[j] = num_re[j] / (den[j] + 1.0);
        job.zf_im[j] = num_im[j] / (den[j] + 1.0);
        job.csif[j]  = den[j];
      end
    endfunction
  endclass

endpackage
