// Noise estimate, pilot LS and smoothing, delay-domain interpolation, per-bin terms, MMSE, and
// the decision, bin test and burst test of the erasure

// Per-stream state of the estimator
class blx_ref_eq_stream;
  longint noise;
  int count;
  blx_ref_cint_t pilot_ref[NUM_PILOTS];
  blx_ref_cint_t pilot_prev[NUM_PILOTS];

  // Erasure state: the run of burst symbols, whether the estimate was seeded in this hop, and the
  // bit length of the estimate that the last restart replaced
  int run;
  bit seeded;
  int carried;

  // Decision-directed tracking of the stream
  blx_ref_ddt_stream track;

  function new();
    track = new();
    clear();
  endfunction

  function void clear();
    noise = 0;
    count = 0;
    run = 0;
    seeded = 0;
    carried = 0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      pilot_ref[p]  = ref_cint(0, 0);
      pilot_prev[p] = ref_cint(0, 0);
    end
  endfunction
endclass

// What one antenna symbol hands to combining
class blx_ref_eq_terms;
  longint csi[NUM_DATA_BINS];
  blx_ref_cint_t sig[NUM_DATA_BINS];
  int scale[NUM_DATA_BINS];
  blx_ref_cint_t rho;
  longint pilot_power;
  longint noise_floor;
  longint noise_recip;
  int noise_lead;

  // Burst verdict of the antenna symbol, its symbol count after the noise update, and whether
  // it has no clean symbol of the hop to measure its phase against
  bit burst;
  int count_after;
  bit blind;

  blx_ref_ddt_stream track;
endclass

class blx_ref_eq;
  localparam int NOISE_FLOOR = 64;
  localparam int PILOT_REF_W = 20;
  localparam int SIG_W = 34;
  localparam int CSI_LIMIT_BITS = 28;
  localparam longint UNIT_STEP = 16384;
  localparam longint STEP_MAGNITUDE_MIN = 4096;
  localparam longint STEADY_MIN = 16362;

  static int data_bin[NUM_DATA_BINS];
  static int pilot_bin[NUM_PILOTS];
  static int null_bin[NUM_NULLS];
  static blx_ref_cint_t interp[NUM_DATA_BINS][NUM_PILOTS];
  static blx_ref_cint_t pilot_turn[NUM_PILOTS];
  static longint erase_factor[NUM_DATA_BINS][3];
  static bit built;

  // Decision levels in 2^-15, and the burst run that takes a new noise level
  localparam longint LEVEL_QPSK = 23170;
  localparam longint LEVEL_INNER = 10362;
  localparam longint LEVEL_MIDDLE = 20724;
  localparam longint LEVEL_OUTER = 31086;
  localparam int RUN_LIMIT = 3;

  // Inverse of the 4 x 4 pilot-to-delay matrix by Gauss-Jordan elimination
  static function void invert(inout real re[NUM_PILOTS][NUM_PILOTS],
                              inout real im[NUM_PILOTS][NUM_PILOTS]);
    real inv_re[NUM_PILOTS][NUM_PILOTS];
    real inv_im[NUM_PILOTS][NUM_PILOTS];
    for (int r = 0; r < NUM_PILOTS; r++) begin
      for (int c = 0; c < NUM_PILOTS; c++) begin
        inv_re[r][c] = (r == c) ? 1.0 : 0.0;
        inv_im[r][c] = 0.0;
      end
    end

    for (int col = 0; col < NUM_PILOTS; col++) begin
      int  pivot;
      real best;
      real norm;
      real p_re;
      real p_im;
      pivot = col;
      best  = 0.0;
      for (int r = col; r < NUM_PILOTS; r++) begin
        if (re[r][col] * re[r][col] + im[r][col] * im[r][col] > best) begin
          best  = re[r][col] * re[r][col] + im[r][col] * im[r][col];
          pivot = r;
        end
      end
      for (int c = 0; c < NUM_PILOTS; c++) begin
        real swap;
        swap = re[col][c];
        re[col][c] = re[pivot][c];
        re[pivot][c] = swap;
        swap = im[col][c];
        im[col][c] = im[pivot][c];
        im[pivot][c] = swap;
        swap = inv_re[col][c];
        inv_re[col][c] = inv_re[pivot][c];
        inv_re[pivot][c] = swap;
        swap = inv_im[col][c];
        inv_im[col][c] = inv_im[pivot][c];
        inv_im[pivot][c] = swap;
      end

      // Scale the pivot row by the reciprocal of its pivot
      norm = re[col][col] * re[col][col] + im[col][col] * im[col][col];
      p_re = re[col][col] / norm;
      p_im = -im[col][col] / norm;
      for (int c = 0; c < NUM_PILOTS; c++) begin
        real a_re;
        real a_im;
        a_re = re[col][c];
        a_im = im[col][c];
        re[col][c] = a_re * p_re - a_im * p_im;
        im[col][c] = a_re * p_im + a_im * p_re;
        a_re = inv_re[col][c];
        a_im = inv_im[col][c];
        inv_re[col][c] = a_re * p_re - a_im * p_im;
        inv_im[col][c] = a_re * p_im + a_im * p_re;
      end

      // Clear the column in every other row
      for (int r = 0; r < NUM_PILOTS; r++) begin
        real f_re;
        real f_im;
        if (r == col) continue;
        f_re = re[r][col];
        f_im = im[r][col];
        for (int c = 0; c < NUM_PILOTS; c++) begin
          re[r][c] -= f_re * re[col][c] - f_im * im[col][c];
          im[r][c] -= f_re * im[col][c] + f_im * re[col][c];
          inv_re[r][c] -= f_re * inv_re[col][c] - f_im * inv_im[col][c];
          inv_im[r][c] -= f_re * inv_im[col][c] + f_im * inv_re[col][c];
        end
      end
    end
    re = inv_re;
    im = inv_im;
  endfunction

  static function void build();
    real a_re[NUM_PILOTS][NUM_PILOTS];
    real a_im[NUM_PILOTS][NUM_PILOTS];
    data_bin  = '{-12, -10, -9, -8, -7, -6, -5, -3, -2, -1, 1, 2, 3, 5, 6, 7, 8, 9, 10, 12};
    pilot_bin = '{-11, -4, 4, 11};
    null_bin  = '{-16, -15, -14, -13, 0, 13, 14, 15};

    // Channel taps at window delays 1 to 4
    for (int p = 0; p < NUM_PILOTS; p++) begin
      for (int d = 0; d < NUM_PILOTS; d++) begin
        a_re[p][d] = $cos(-2.0 * REF_PI * pilot_bin[p] * (d + 1) / FFT_LEN);
        a_im[p][d] = $sin(-2.0 * REF_PI * pilot_bin[p] * (d + 1) / FFT_LEN);
      end
    end
    invert(a_re, a_im);

    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        real c_re;
        real c_im;
        c_re = 0.0;
        c_im = 0.0;
        for (int d = 0; d < NUM_PILOTS; d++) begin
          real b_re;
          real b_im;
          b_re = $cos(-2.0 * REF_PI * data_bin[j] * (d + 1) / FFT_LEN);
          b_im = $sin(-2.0 * REF_PI * data_bin[j] * (d + 1) / FFT_LEN);
          c_re += b_re * a_re[d][p] - b_im * a_im[d][p];
          c_im += b_re * a_im[d][p] + b_im * a_re[d][p];
        end
        interp[j][p] = ref_cint(ref_round_real(16384.0 * c_re), ref_round_real(16384.0 * c_im));
      end
    end

    // Limit factor 2^12 (1 + g_j P_m) with g_j from the rounded coefficients and P_m = 1/5, 1,
    // 9/5, rounded half up in integers
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      longint gain;
      longint numerator[3];
      longint denominator[3];
      numerator = '{1, 1, 9};
      denominator = '{5, 1, 5};
      gain = 0;
      for (int p = 0; p < NUM_PILOTS; p++)
        gain += interp[j][p].re * interp[j][p].re + interp[j][p].im * interp[j][p].im;
      for (int m = 0; m < 3; m++)
        erase_factor[j][m] = 4096 + (2 * gain * numerator[m] + denominator[m] * (longint'(1) <<< 16))
            / (2 * denominator[m] * (longint'(1) <<< 16));
    end

    for (int p = 0; p < NUM_PILOTS; p++) begin
      pilot_turn[p] = ref_cint(
          ref_round_real(
              16384.0 * $cos(2.0 * REF_PI * pilot_bin[p] / FFT_LEN)
          ),
          ref_round_real(
              16384.0 * $sin(2.0 * REF_PI * pilot_bin[p] / FFT_LEN))
      );
    end
    built = 1;
  endfunction

  // A stored pilot turned by one sample of window move, shift_step +1 or -1
  static function blx_ref_cint_t turn_pilot(blx_ref_cint_t value, int p, bit [1:0] shift_step);
    blx_ref_cint_t turn;
    blx_ref_cint_t product;
    turn = pilot_turn[p];
    if (shift_step == 2'b11) turn.im = -turn.im;
    product = ref_cmul(value, turn);
    return ref_cint(
        ref_sat(
            (product.re + 8192) >>> 14, PILOT_REF_W
        ),
        ref_sat(
            (product.im + 8192) >>> 14, PILOT_REF_W)
    );
  endfunction

  static function int data_bin_of(int index);
    if (!built) build();
    return data_bin[index];
  endfunction

  // The link's common phase step turned like a pilot by one sample of window move
  static function blx_ref_cint_t turn_step(blx_ref_cint_t step, int p, bit [1:0] shift_step);
    blx_ref_cint_t turn;
    blx_ref_cint_t product;
    turn = pilot_turn[p];
    if (shift_step == 2'b11) turn.im = -turn.im;
    product = ref_cmul(step, turn);
    return ref_cint((product.re + 8192) >>> 14, (product.im + 8192) >>> 14);
  endfunction

  // Stored reference turned by the window move and the step together
  static function blx_ref_cint_t turn_reference(blx_ref_cint_t value, blx_ref_cint_t turn);
    blx_ref_cint_t product;
    product = ref_cmul(value, turn);
    return ref_cint(
        ref_sat(
            (product.re + 8192) >>> 14, PILOT_REF_W
        ),
        ref_sat(
            (product.im + 8192) >>> 14, PILOT_REF_W)
    );
  endfunction

  // Common phase step of a job from its correlation as tracking gets it: corr / |corr| in 14
  // fraction bits, or no turn when the job does not follow its predecessor or corr is short
  static function void common_step(blx_ref_cint_t corr, bit follows, output blx_ref_cint_t step,
                                   output bit valid);
    longint magnitude;
    longint angle;
    longint recip;
    int lead;
    blx_ref_cordic::vector(corr.re, corr.im, magnitude, angle);
    valid = follows && magnitude >= STEP_MAGNITUDE_MIN;
    step  = ref_cint(UNIT_STEP, 0);
    if (!valid) return;
    blx_ref_recip::recip(magnitude, recip, lead);
    step = ref_cint((corr.re * recip + (longint'(1) <<< lead)) >>> (lead + 1),
                    (corr.im * recip + (longint'(1) <<< lead)) >>> (lead + 1));
  endfunction

  static function int bit_length(longint value);
    int length;
    length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  // A valid step is steady when the stored step is valid too and within about 3 degrees of it
  static function bit steady_step(blx_ref_cint_t step, bit valid, blx_ref_cint_t stored,
                                  bit stored_valid);
    longint agreement;
    agreement = (step.re * stored.re + step.im * stored.im) >>> 14;
    return valid && stored_valid && agreement >= STEADY_MIN;
  endfunction

  // One antenna symbol: raw bins for the nulls and pilots, mantissas for the data bins. step is
  // the link's stored common phase step, and step_usable says whether smoothing may blend.
  static function blx_ref_eq_terms antenna(blx_ref_eq_stream state, blx_fft_job_t fft_job,
                                           blx_ref_cint_t raw[FFT_LEN],
                                           blx_ref_cint_t mantissa[NUM_DATA_BINS], int exponent,
                                           blx_ref_cint_t step, bit step_usable);
    blx_ref_eq_terms terms;
    blx_job_t job;
    longint null_sum;
    blx_ref_cint_t ls[NUM_PILOTS];
    blx_ref_cint_t aligned[NUM_PILOTS];
    blx_ref_cint_t prev_aligned[NUM_PILOTS];
    blx_ref_cint_t smoothed[NUM_PILOTS];
    int pilot_exp;
    int top_bits;
    blx_ref_cint_t pilot_mant[NUM_PILOTS];
    longint new_noise;
    int new_count;
    bit over;
    bit new_level;
    longint reference;
    if (!built) build();
    terms = new();
    job = fft_job.job;

    // Burst test against the stored estimate, then the noise update. An estimate that rests on one
    // symbol is raised to the carried one, all ones of its bit length, if that is larger. A symbol
    // over the threshold after a full run of bursts is a new noise level and restarts the estimate.
    null_sum = 0;
    for (int n = 0; n < NUM_NULLS; n++) begin
      blx_ref_cint_t value;
      value = raw[blx_ref_fft::bin_index(null_bin[n])];
      null_sum += value.re * value.re + value.im * value.im;
    end
    reference = (state.noise > NOISE_FLOOR) ? state.noise : NOISE_FLOOR;
    if (state.count == 1 && (longint'(1) << state.carried) - 1 > reference)
      reference = (longint'(1) << state.carried) - 1;
    over = job.cfg.erase_en && state.count != 0 &&
        (null_sum >>> int'(job.cfg.erase_burst_shift)) > reference;
    terms.burst = over && state.run < RUN_LIMIT;
    new_level = over && state.run == RUN_LIMIT;
    if (job.first_of_hop || new_level) begin
      new_count = 1;
      new_noise = null_sum;
    end else begin
      int weight_shift;
      new_count = (state.count + 1 > 15) ? 15 : state.count + 1;
      weight_shift = (new_count == 1) ? 0 : (new_count <= 3) ? 1 : (new_count <= 7) ? 2 : 3;
      new_noise = state.noise + ((null_sum - state.noise) >>> weight_shift);
    end
    terms.count_after = new_count;
    terms.blind = job.cfg.erase_en && !job.first_of_hop && !state.seeded;
    if ($test$plusargs("REF_ERASE_TRACE"))
      $display("[ref] link %0d hop %0d symbol %0d stream state N %0d c %0d r %0d seeded %0b carried %0d, S %0d, burst %0b",
               job.link, job.hop, job.symbol, state.noise, state.count, state.run, state.seeded,
               state.carried, null_sum, terms.burst);
    terms.noise_floor = (new_noise > NOISE_FLOOR) ? new_noise : NOISE_FLOOR;
    blx_ref_recip::recip(terms.noise_floor, terms.noise_recip, terms.noise_lead);

    // Pilot LS, reference alignment and smoothing. The previous LS values turn with the window
    // only, the reference also by the step.
    for (int p = 0; p < NUM_PILOTS; p++) begin
      blx_ref_cint_t turn;
      ls[p] = raw[blx_ref_fft::bin_index(pilot_bin[p])];
      if (pilot_bin[p] == 11) ls[p] = ref_cint(-ls[p].re, -ls[p].im);
      prev_aligned[p] = state.pilot_prev[p];
      turn = step;
      if (!job.first_of_hop && (fft_job.shift_step == 2'b01 || fft_job.shift_step == 2'b11)) begin
        prev_aligned[p] = turn_pilot(state.pilot_prev[p], p, fft_job.shift_step);
        turn = turn_step(step, p, fft_job.shift_step);
      end
      if (!state.seeded) prev_aligned[p] = ref_cint(0, 0);
      aligned[p] = turn_reference(state.pilot_ref[p], turn);
      if (job.cfg.smooth_en && step_usable)
        smoothed[p] = ref_cint(
            aligned[p].re + ((ls[p].re - aligned[p].re) >>> int'(job.cfg.smooth_shift)),
            aligned[p].im + ((ls[p].im - aligned[p].im) >>> int'(job.cfg.smooth_shift))
        );
      else smoothed[p] = ls[p];
    end

    // Common phase against the previous symbol's own pilots, and pilot power
    terms.rho = ref_cint(0, 0);
    terms.pilot_power = 0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      blx_ref_cint_t product;
      product = ref_cmul_conj(ls[p], prev_aligned[p]);
      terms.rho.re += product.re;
      terms.rho.im += product.im;
      terms.pilot_power += ls[p].re * ls[p].re + ls[p].im * ls[p].im;
    end

    // Shared pilot exponent
    top_bits = 0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      if (ref_sbitlen(smoothed[p].re) > top_bits) top_bits = ref_sbitlen(smoothed[p].re);
      if (ref_sbitlen(smoothed[p].im) > top_bits) top_bits = ref_sbitlen(smoothed[p].im);
    end
    pilot_exp = (top_bits > 14) ? top_bits - 14 : 0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      longint half;
      half = (pilot_exp > 0) ? (longint'(1) <<< (pilot_exp - 1)) : 0;
      pilot_mant[p] =
          ref_cint((smoothed[p].re + half) >>> pilot_exp, (smoothed[p].im + half) >>> pilot_exp);
    end
    terms.track = state.track;
    blx_ref_ddt::prepare(state.track, fft_job, pilot_exp, mantissa, exponent);

    // Interpolation and per-bin terms
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      blx_ref_cint_t channel;
      blx_ref_cint_t weight;
      blx_ref_cint_t signal;
      longint csi_int;
      int csi_shift;
      int sig_shift;
      int scale_down;
      channel = ref_cint(8192, 8192);
      for (int p = 0; p < NUM_PILOTS; p++) begin
        blx_ref_cint_t product;
        product = ref_cmul(interp[j][p], pilot_mant[p]);
        channel.re += product.re;
        channel.im += product.im;
      end
      channel = ref_cint(channel.re >>> 14, channel.im >>> 14);
      channel = blx_ref_ddt::blend(state.track, j, channel);

      weight = ref_cint(
          (channel.re * terms.noise_recip + 16384) >>> 15,
          (channel.im * terms.noise_recip + 16384) >>> 15
      );
      csi_int = weight.re * channel.re + weight.im * channel.im;
      signal = ref_cmul_conj(mantissa[j], weight);

      csi_shift = 2 * pilot_exp + 15 - terms.noise_lead;
      sig_shift = pilot_exp + exponent + 15 - terms.noise_lead;
      scale_down = ref_bitlen(csi_int) + csi_shift - CSI_LIMIT_BITS;
      if (scale_down < 0) scale_down = 0;
      terms.scale[j] = scale_down;
      terms.csi[j] = ref_rnd_shift(csi_int, csi_shift - scale_down);
      terms.sig[j] = ref_cint(
          ref_sat(
              ref_rnd_shift(signal.re, sig_shift - scale_down), SIG_W
          ),
          ref_sat(
              ref_rnd_shift(signal.im, sig_shift - scale_down), SIG_W)
      );
    end

    // Stored state. A burst symbol keeps the estimate and the reference, and keeps the previous
    // pilots as turned for this symbol's window move.
    for (int p = 0; p < NUM_PILOTS; p++) begin
      if (terms.burst) begin
        state.pilot_prev[p] = prev_aligned[p];
      end else begin
        state.pilot_ref[p]  = smoothed[p];
        state.pilot_prev[p] = ls[p];
      end
    end
    if (!terms.burst) begin
      if (job.first_of_hop || new_level) state.carried = bit_length(state.noise);
      state.noise = new_noise;
      state.count = new_count;
    end
    state.seeded = terms.burst ? state.seeded && !job.first_of_hop : 1'b1;
    state.run = terms.burst ? state.run + 1 : 0;
    return terms;
  endfunction

  // Maximal-ratio sum of the antennas at a common scale
  static function void combine(input blx_ref_eq_terms terms[MAX_ANTENNAS], input int num_antennas,
                               output longint csi[NUM_DATA_BINS],
                               output blx_ref_cint_t sig[NUM_DATA_BINS]);
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      int scale;
      scale = terms[0].scale[j];
      if (num_antennas == 2 && terms[1].scale[j] > scale) scale = terms[1].scale[j];
      csi[j] = 0;
      sig[j] = ref_cint(0, 0);
      for (int a = 0; a < num_antennas; a++) begin
        int down;
        down = scale - terms[a].scale[j];
        csi[j] += terms[a].csi[j] >>> down;
        sig[j].re += terms[a].sig[j].re >>> down;
        sig[j].im += terms[a].sig[j].im >>> down;
      end
    end
    blx_ref_ddt::update(terms, num_antennas, csi, sig);
  endfunction

  // Decision on one component at the scale of v, returning the error, and whether it is outer
  static function longint decide(bit mod16, longint v, longint c_s, int g, output bit outer);
    longint x_qpsk;
    longint x_inner;
    longint x_middle;
    longint x_outer;
    x_qpsk = (c_s * LEVEL_QPSK) >>> (27 - g);
    x_inner = (c_s * LEVEL_INNER) >>> (27 - g);
    x_middle = (c_s * LEVEL_MIDDLE) >>> (27 - g);
    x_outer = (c_s * LEVEL_OUTER) >>> (27 - g);
    outer = 0;
    if (!mod16) return (v >= 0) ? v - x_qpsk : v + x_qpsk;
    if (v >= x_middle) begin
      outer = 1;
      return v - x_outer;
    end
    if (v >= 0) return v - x_inner;
    if (v >= -x_middle) return v + x_inner;
    outer = 1;
    return v + x_outer;
  endfunction

  // Bin test of one data bin from its combined terms, c in Q.12 and n in Q.12 per component
  static function bit bin_fails(bit mod16, int j, longint c, blx_ref_cint_t n, int shift);
    int g;
    longint c_s;
    longint e_re;
    longint e_im;
    bit outer_re;
    bit outer_im;
    int point_class;
    longint error_power;
    longint limit;
    if (!built) build();
    g = (ref_bitlen(c) - 3) >>> 1;
    if (g < 0) g = 0;
    c_s = ref_shift(c, 12 - 2 * g);
    e_re = ref_sat(decide(mod16, n.re >>> g, c_s, g, outer_re), 14);
    e_im = ref_sat(decide(mod16, n.im >>> g, c_s, g, outer_im), 14);
    point_class = mod16 ? int'(outer_re) + int'(outer_im) : 1;
    error_power = e_re * e_re + e_im * e_im;
    limit = (c_s * erase_factor[j][point_class] * (longint'(1) <<< shift)) >>> 12;
    return error_power > limit;
  endfunction

  // z in Q3.12 and csi in Q10.6
  static function void mmse(input longint csi, input blx_ref_cint_t sig, output blx_ref_cint_t z,
                            output longint csi_out);
    longint recip;
    int lead;
    blx_ref_cint_t scaled;
    blx_ref_recip::recip(csi + 4096, recip, lead);
    scaled = ref_cint(ref_sat(ref_shift(sig.re, 15 - lead), 20),
                      ref_sat(ref_shift(sig.im, 15 - lead), 20));
    z = ref_cint(
        ref_sat(
            (scaled.re * recip + (longint'(1) <<< 17)) >>> 18, EQ_W
        ),
        ref_sat(
            (scaled.im * recip + (longint'(1) <<< 17)) >>> 18, EQ_W)
    );
    csi_out = (csi + 32) >>> 6;
    if (csi_out > 65535) csi_out = 65535;
  endfunction

  // Pilot correlation brought to 16 bits
  static function blx_ref_cint_t cpe_output(blx_ref_cint_t rho);
    int top_bits;
    int shift;
    top_bits = ref_sbitlen(rho.re);
    if (ref_sbitlen(rho.im) > top_bits) top_bits = ref_sbitlen(rho.im);
    shift = (top_bits > 15) ? top_bits - 15 : 0;
    return ref_cint(rho.re >>> shift, rho.im >>> shift);
  endfunction

  // Pilot SNR in Q10.6 of one antenna symbol
  static function longint snr(blx_ref_eq_terms terms);
    int down;
    longint value;
    down = ref_bitlen(terms.pilot_power) - 16;
    if (down < 0) down = 0;
    value =
        ref_shift((terms.pilot_power >>> down) * terms.noise_recip, down - terms.noise_lead - 8);
    return (value > 65535) ? 65535 : value;
  endfunction
endclass
