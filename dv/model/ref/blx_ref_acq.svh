// Acquisition search: both halves of the sync body against one 13-sample reference over 33
// lags, strong lags of four-lag windows, peak (by S warm, by M cold), hit test and residual CFO.
// A warm search passes over windows whose cross term has no positive real part.

class blx_ref_acq;
  localparam int HALF_LEN = 16;
  localparam int REF_TAPS = 13;
  localparam int CORR_SHIFT = 4;
  localparam int ANGLE_LIMIT = 24576;
  localparam int COLD_PASSES = 3;
  localparam int CFO_SCALE_SHIFT = 10;
  localparam int WINDOW_BEFORE = 1;
  localparam int WINDOW_LAGS = 4;
  localparam int CROSS_SHIFT_MAX = 17;
  localparam int THRESHOLD_SHIFT = 18;
  localparam int METRIC_SHIFT = 19;

  // Lags +17 and +18 lie past the span but inside the window, and count in the last windows
  localparam int LAST_LAG = MAX_OFFSET + 2;
  localparam int NUM_LAGS = MAX_OFFSET + LAST_LAG + 1;

  static blx_ref_cint_t body[FFT_LEN];
  static longint body_energy;
  static real half_distance;
  static longint cfo_scale;
  static longint angle_bias;
  static bit built;
  // Set only by a bench that shows what the search would have found without the guard
  static bit guard_off;

  // Sync bin values on the even bins -12 to 12 without DC, real and imaginary parts
  static function void sync_value(int bin, output int re, output int im);
    int values_re[12];
    int values_im[12];
    int index;
    values_re = '{1, 1, -1, 1, -1, -1, 1, -1, 1, 1, 1, 1};
    values_im = '{1, -1, 1, -1, 1, 1, 1, 1, 1, 1, -1, 1};
    re = 0;
    im = 0;
    if (bin == 0 || bin % 2 != 0 || bin < -12 || bin > 12) return;
    index = (bin < 0) ? (bin + 12) / 2 : (bin + 10) / 2;
    re = values_re[index];
    im = values_im[index];
  endfunction

  // Quantized time-domain body, largest part scaled to 7. The body repeats after HALF_LEN
  // samples, so q[n] of the first half is the reference of both.
  static function void build();
    real re[FFT_LEN];
    real im[FFT_LEN];
    real peak;
    peak = 0.0;
    for (int n = 0; n < FFT_LEN; n++) begin
      re[n] = 0.0;
      im[n] = 0.0;
      for (int k = -12; k <= 12; k++) begin
        int bin_re;
        int bin_im;
        sync_value(k, bin_re, bin_im);
        re[n] += bin_re * $cos(2.0 * REF_PI * k * n / FFT_LEN) -
            bin_im * $sin(2.0 * REF_PI * k * n / FFT_LEN);
        im[n] += bin_re * $sin(2.0 * REF_PI * k * n / FFT_LEN) +
            bin_im * $cos(2.0 * REF_PI * k * n / FFT_LEN);
      end
      if (re[n] > peak) peak = re[n];
      if (-re[n] > peak) peak = -re[n];
      if (im[n] > peak) peak = im[n];
      if (-im[n] > peak) peak = -im[n];
    end
    // The lag limit takes the energy of both correlated spans
    body_energy = 0;
    for (int n = 0; n < FFT_LEN; n++) begin
      body[n] = ref_cint(ref_round_away(7.0 * re[n] / peak), ref_round_away(7.0 * im[n] / peak));
      if (n < REF_TAPS) body_energy += 2 * (body[n].re * body[n].re + body[n].im * body[n].im);
    end

    // Distance between the weight centroids of the two correlated spans, which scales the
    // residual CFO
    begin
      real moment[2];
      real weight[2];
      moment = '{0.0, 0.0};
      weight = '{0.0, 0.0};
      for (int half = 0; half < 2; half++)
        for (int n = 0; n < REF_TAPS; n++) begin
          real w;
          w = re[half*HALF_LEN+n] * body[n].re + im[half*HALF_LEN+n] * body[n].im;
          moment[half] += n * w;
          weight[half] += w;
        end
      half_distance = HALF_LEN + moment[1] / weight[1] - moment[0] / weight[0];
      cfo_scale = ref_round_away((2.0 ** 18) / half_distance);
    end

    // Angle between the two spans' correlations of the exact body with the reference at zero CFO
    begin
      real first_re;
      real first_im;
      real second_re;
      real second_im;
      first_re = 0.0;
      first_im = 0.0;
      second_re = 0.0;
      second_im = 0.0;
      for (int n = 0; n < REF_TAPS; n++) begin
        first_re += re[n] * body[n].re + im[n] * body[n].im;
        first_im += im[n] * body[n].re - re[n] * body[n].im;
        second_re += re[HALF_LEN+n] * body[n].re + im[HALF_LEN+n] * body[n].im;
        second_im += im[HALF_LEN+n] * body[n].re - re[HALF_LEN+n] * body[n].im;
      end
      angle_bias = ref_round_away(
          $atan2(second_im * first_re - second_re * first_im,
                 second_re * first_re + second_im * first_im) / (2.0 * REF_PI) * 65536.0);
    end
    built = 1;
  endfunction

  static function int cold_hypothesis(int round, int pass);
    int order[5];
    order = '{0, -1, 1, -2, 2};
    if (round > 2) round = 0;
    return order[(3*round+pass)%5];
  endfunction

  // One search on the 64-sample windows of the link's antennas
  static function blx_search_result_t search(
      input blx_search_t grant, input blx_ref_cint_t window[MAX_ANTENNAS][SYNC_WIN_LEN],
      input int num_antennas, input int floor_level = 0);
    blx_search_result_t result;
    longint energy;
    longint peak_rank;
    longint peak_metric;
    int peak_lag;
    int peak_hypothesis;
    blx_ref_cint_t peak_cross;
    longint peak_lags[WINDOW_LAGS];
    bit peak_strong[WINDOW_LAGS];
    bit peak_guard_pass;
    longint lag_limit;
    longint pair_limit;
    longint pair_metric;
    int passes;
    longint angle;
    longint residual;
    bit hit;
    if (!built) build();

    passes = grant.cold ? COLD_PASSES : 1;
    energy = 0;
    peak_rank = -1;
    peak_metric = 0;
    peak_lag = 0;
    peak_hypothesis = 0;
    peak_cross = ref_cint(0, 0);
    peak_guard_pass = 0;
    foreach (peak_lags[k]) begin
      peak_lags[k] = 0;
      peak_strong[k] = 0;
    end

    for (int pass = 0; pass < passes; pass++) begin
      longint pass_rank;
      int pass_timing;
      blx_ref_cint_t y[MAX_ANTENNAS][SYNC_WIN_LEN];
      longint lag_metric[NUM_LAGS];
      blx_ref_cint_t lag_cross[NUM_LAGS];
      longint inc;
      int hypothesis;
      hypothesis = grant.cold ? cold_hypothesis(int'(grant.cold_round), pass) : 0;
      if (grant.cold) inc = ref_umod(longint'(hypothesis) <<< 19, PHASE_W);
      else inc = blx_ref_freq::inc(longint'(grant.cfo_norm), int'(grant.freq));

      // Gain and derotation
      for (int a = 0; a < num_antennas; a++) begin
        longint gain;
        gain = (a == 0) ? longint'(grant.gain_a) : longint'(grant.gain_b);
        for (int i = 0; i < SYNC_WIN_LEN; i++) begin
          y[a][i] = blx_ref_gain::apply(window[a][i], gain, ref_umod(inc * i, PHASE_W));
          if (pass == 0) energy += y[a][i].re * y[a][i].re + y[a][i].im * y[a][i].im;
        end
      end

      // Lag metrics and cross terms of -16 to +18, lag -17 zero. The metric is twice the
      // weaker half's power, which keeps the half-height peaks 16 lags from a path low.
      for (int lag = -MAX_OFFSET; lag <= LAST_LAG; lag++) begin
        longint first_power;
        longint second_power;
        first_power = 0;
        second_power = 0;
        lag_cross[lag+MAX_OFFSET] = ref_cint(0, 0);
        for (int a = 0; a < num_antennas; a++) begin
          blx_ref_cint_t first;
          blx_ref_cint_t second;
          blx_ref_cint_t product;
          first  = ref_cint(0, 0);
          second = ref_cint(0, 0);
          for (int n = 0; n < REF_TAPS; n++) begin
            product = ref_cmul_conj(y[a][16+lag+n], body[n]);
            first.re += product.re;
            first.im += product.im;
            product = ref_cmul_conj(y[a][32+lag+n], body[n]);
            second.re += product.re;
            second.im += product.im;
          end
          first = ref_cint(first.re >>> CORR_SHIFT, first.im >>> CORR_SHIFT);
          second = ref_cint(second.re >>> CORR_SHIFT, second.im >>> CORR_SHIFT);
          first_power += first.re * first.re + first.im * first.im;
          second_power += second.re * second.re + second.im * second.im;
          product = ref_cmul_conj(second, first);
          lag_cross[lag+MAX_OFFSET].re += product.re;
          lag_cross[lag+MAX_OFFSET].im += product.im;
        end
        lag_metric[lag+MAX_OFFSET] = 2 * ((first_power < second_power) ? first_power : second_power);
      end

      // Windows of lags T - 1 to T + 2, earliest first. A lag is strong when it holds a quarter
      // of its window's metric, and the strong lags give S, X and the timing.
      for (int window_start = -MAX_OFFSET; window_start <= MAX_OFFSET; window_start++) begin
        longint lags[WINDOW_LAGS];
        blx_ref_cint_t crosses[WINDOW_LAGS];
        bit strong_lag[WINDOW_LAGS];
        longint window_metric;
        longint strong_metric;
        longint rank;
        bit guard_pass;
        blx_ref_cint_t cross_term;
        int first_strong;
        int timing;
        window_metric = 0;
        for (int k = 0; k < WINDOW_LAGS; k++) begin
          int lag;
          lag = window_start - WINDOW_BEFORE + k;
          lags[k] = 0;
          crosses[k] = ref_cint(0, 0);
          if (lag >= -MAX_OFFSET && lag <= LAST_LAG) begin
            lags[k] = lag_metric[lag+MAX_OFFSET];
            crosses[k] = lag_cross[lag+MAX_OFFSET];
          end
          window_metric += lags[k];
        end
        strong_metric = 0;
        cross_term = ref_cint(0, 0);
        first_strong = -1;
        for (int k = 0; k < WINDOW_LAGS; k++) begin
          strong_lag[k] = 4 * lags[k] >= window_metric;
          if (!strong_lag[k]) continue;
          if (first_strong < 0) first_strong = k;
          strong_metric += lags[k];
          cross_term.re += crosses[k].re;
          cross_term.im += crosses[k].im;
        end
        timing = window_start + first_strong;
        if (timing > MAX_OFFSET) timing = MAX_OFFSET;

        // Warm searches rank windows by S, with zero outside the guard, and cold ones by M over
        // every pass
        guard_pass = grant.cold || guard_off || cross_term.re > 0;
        rank = grant.cold ? window_metric : (guard_pass ? strong_metric : 0);
        if (window_start == -MAX_OFFSET || rank > pass_rank) begin
          pass_rank = rank;
          pass_timing = timing;
        end
        if (rank > peak_rank) begin
          peak_rank = rank;
          peak_metric = strong_metric;
          peak_lag = timing;
          peak_hypothesis = hypothesis;
          peak_cross = cross_term;
          peak_lags = lags;
          peak_strong = strong_lag;
          peak_guard_pass = guard_pass;
        end
      end
      if ($test$plusargs("ACQ_DEBUG"))
        $display("[acq] link %0d hop %0d hypothesis %0d: largest %s %0d at timing %0d", grant.link,
                 grant.hop, hypothesis, grant.cold ? "M" : "S", pass_rank, pass_timing);
    end

    // Angle of the peak's window cross term, both parts brought into 18 bits
    begin
      int shift;
      longint magnitude;
      shift = 0;
      while (shift < CROSS_SHIFT_MAX && (ref_sbitlen(
          peak_cross.re >>> shift
      ) > 17 || ref_sbitlen(
          peak_cross.im >>> shift
      ) > 17))
      shift++;
      blx_ref_cordic::vector(peak_cross.re >>> shift, peak_cross.im >>> shift, magnitude, angle);
    end

    // The body's own angle comes off before scaling (zero for equal halves), and the cold
    // limit applies before that
    residual = ((angle - angle_bias) * cfo_scale + (longint'(1) <<< (CFO_SCALE_SHIFT - 1))) >>>
        CFO_SCALE_SHIFT;
    // A strong lag over the single-lag limit, or the strong lags over half the pair limit
    // together over the pair limit
    lag_limit = (energy * longint'(grant.threshold) * body_energy) >>> THRESHOLD_SHIFT;
    pair_limit = lag_limit + (lag_limit >>> 3) + (lag_limit >>> 4);
    pair_metric = 0;
    hit = 0;
    for (int k = 0; k < WINDOW_LAGS; k++) begin
      if (!peak_strong[k]) continue;
      if (peak_lags[k] > lag_limit) hit = 1;
      if (2 * peak_lags[k] >= pair_limit) pair_metric += peak_lags[k];
    end
    if (pair_metric > pair_limit) hit = 1;
    if (grant.cold && (angle > ANGLE_LIMIT || angle < -ANGLE_LIMIT)) hit = 0;
    if (!peak_guard_pass) hit = 0;
    if (!grant.intact) hit = 0;

    // Peak and limits of every search with +ACQ_DEBUG
    if ($test$plusargs("ACQ_DEBUG"))
      $display(
          "[acq] link %0d hop %0d %s: timing %0d pass %0d, lags %0d %0d %0d %0d strong %b%b%b%b, lag limit %0d, pair limit %0d, pair sum %0d, angle %0d, intact %0d, hit %0d",
          grant.link, grant.hop, grant.cold ? "cold" : "warm", peak_lag, peak_hypothesis,
          peak_lags[0], peak_lags[1], peak_lags[2], peak_lags[3], peak_strong[0], peak_strong[1],
          peak_strong[2], peak_strong[3], lag_limit, pair_limit, pair_metric, angle, grant.intact,
          hit);

    result = '0;
    result.link = grant.link;
    result.epoch = grant.epoch;
    result.hop = grant.hop;
    result.freq = grant.freq;
    result.cold = grant.cold;
    result.hit = hit;
    result.offset = hit ? OFFSET_W'(peak_lag) : '0;
    result.int_cfo = (hit && grant.cold) ? HYP_W'(peak_hypothesis) : '0;
    result.residual_inc = hit ? PHASE_W'(residual) : '0;
    result.metric = METRIC_W'(peak_metric >>> METRIC_SHIFT);
    result.quiet = energy < (longint'(floor_level) << 12);
    return result;
  endfunction
endclass
