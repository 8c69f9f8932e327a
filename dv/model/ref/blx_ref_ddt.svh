// Decision-directed channel tracking: per-bin channel estimates from earlier decisions, blended
// with the pilot interpolation

typedef class blx_ref_eq;
typedef class blx_ref_eq_terms;

localparam int DDT_SHIFT_RESET = 3;

// What one stream carries from symbol to symbol, its settings, and its copy of the link's turn
// registers. Both streams of a diversity link see the same jobs, so their copies agree.
class blx_ref_ddt_stream;
  // Settings written by a test, and the copy taken at the link's first job of a hop
  bit shadow_enable;
  int shadow_shift;
  bit enable;
  int shift;

  // Skips every hook, which leaves the release's code path alone
  bit bypass;

  // Carried state in units of 2^state_exp, and whether the last job left it valid
  blx_ref_cint_t state[NUM_DATA_BINS];
  int state_exp;
  bit seeded;

  // Turn registers of the link: NCO phase, increment and corrected advance of the last job, the
  // angle and valid bit of its step, its symbol index and burst verdict
  longint last_phase;
  longint last_inc;
  longint last_advance;
  longint step_angle;
  bit step_valid;
  int last_symbol;
  bit last_burst;

  // The antenna symbol in flight
  blx_fft_job_t job;
  bit follows;
  bit state_valid;
  bit blended;
  int pilot_exp;
  int exponent;
  blx_ref_cint_t mantissa[NUM_DATA_BINS];
  blx_ref_cint_t turned[NUM_DATA_BINS];
  blx_ref_cint_t pilot_channel[NUM_DATA_BINS];

  function new();
    shadow_shift = DDT_SHIFT_RESET;
    shift = DDT_SHIFT_RESET;
    clear();
  endfunction

  function void clear();
    enable = 0;
    seeded = 0;
    state_exp = 0;
    last_phase = 0;
    last_inc = 0;
    last_advance = 0;
    step_angle = 0;
    step_valid = 0;
    last_symbol = 0;
    last_burst = 0;
    foreach (state[j]) state[j] = ref_cint(0, 0);
  endfunction
endclass

class blx_ref_ddt;
  localparam int STATE_W = 18;
  localparam int BLEND_SHIFT = 1;
  localparam int TURN_STEPS = 1024;
  localparam int DISTANCE = SYMBOL_LEN;

  static blx_ref_cint_t bin_turn[NUM_DATA_BINS];
  static blx_ref_cint_t turn_table[TURN_STEPS];
  static longint inverse_qpsk;
  static longint inverse_inner;
  static longint inverse_near;
  static longint inverse_far;
  static longint inverse_outer;
  static bit built;

  static function void build();
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      real angle;
      angle = 2.0 * REF_PI * blx_ref_eq::data_bin_of(j) / FFT_LEN;
      bin_turn[j] = ref_cint(ref_round_real(16384.0 * $cos(angle)),
                             ref_round_real(16384.0 * $sin(angle)));
    end
    for (int i = 0; i < TURN_STEPS; i++) begin
      real angle;
      angle = 2.0 * REF_PI * i / TURN_STEPS;
      turn_table[i] = ref_cint(ref_round_real(16384.0 * $cos(angle)),
                               ref_round_real(16384.0 * $sin(angle)));
    end

    // Components of 1/X in 14 fraction bits: QPSK, 16-QAM with both components inner, the inner
    // and the outer component of a mixed point, and both components outer
    inverse_qpsk  = ref_round_real(16384.0 / $sqrt(2.0));
    inverse_inner = ref_round_real(16384.0 * $sqrt(10.0) / 2.0);
    inverse_near  = ref_round_real(16384.0 * $sqrt(10.0) / 10.0);
    inverse_far   = ref_round_real(16384.0 * 3.0 * $sqrt(10.0) / 10.0);
    inverse_outer = ref_round_real(16384.0 * 3.0 * $sqrt(10.0) / 18.0);
    built = 1;
  endfunction

  static function blx_ref_cint_t round_product(blx_ref_cint_t a, blx_ref_cint_t b, int width);
    blx_ref_cint_t product;
    product = ref_cmul(a, b);
    return ref_cint(ref_sat((product.re + 8192) >>> 14, width),
                    ref_sat((product.im + 8192) >>> 14, width));
  endfunction

  // A stored value brought from 2^from to 2^to
  static function longint realign(longint value, int from, int to);
    if (from >= to) return ref_sat(value <<< (from - to), STATE_W);
    return ref_rnd_shift(value, from - to);
  endfunction

  // Before the antenna symbol's first bin: settings, chain, predicted turn and the carried state
  // turned to this symbol
  static function void prepare(blx_ref_ddt_stream stream, blx_fft_job_t fft_job, int pilot_exp,
                               blx_ref_cint_t mantissa[NUM_DATA_BINS], int exponent);
    blx_job_t job;
    int step;
    longint distance;
    longint advance;
    longint corrected;
    longint correction;
    longint angle;
    bit usable;
    blx_ref_cint_t turn;
    if (stream.bypass) return;
    if (!built) build();
    job = fft_job.job;
    stream.job = fft_job;
    stream.pilot_exp = pilot_exp;
    stream.exponent = exponent;
    stream.mantissa = mantissa;
    if (job.first_of_hop) begin
      stream.enable = stream.shadow_enable;
      stream.shift  = stream.shadow_shift;
    end
    stream.follows = !job.first_of_hop && job.symbol == SYMBOL_W'(stream.last_symbol + 1) &&
        !stream.last_burst;

    // Predicted turn: the last step, less what the phase loop changed in the NCO's advance since
    step = (fft_job.shift_step == 2'b01) ? 1 : (fft_job.shift_step == 2'b11) ? -1 : 0;
    distance = DISTANCE + step;
    advance = ref_umod(longint'(fft_job.nco_phase) - stream.last_phase, PHASE_W);
    corrected = ref_umod(advance - distance * stream.last_inc, PHASE_W);
    correction = ref_wrap(stream.last_advance - corrected, PHASE_W);
    angle = ref_umod(stream.step_angle + ((correction + 128) >>> 8), 16);
    usable = stream.follows && stream.step_valid;
    turn = usable ? turn_table[((angle+32)>>>6)%TURN_STEPS] : ref_cint(16384, 0);
    stream.last_advance = ref_umod(advance - distance * longint'(fft_job.nco_inc), PHASE_W);
    stream.last_phase = longint'(fft_job.nco_phase);
    stream.last_inc = longint'(fft_job.nco_inc);

    stream.state_valid = stream.enable && stream.seeded && stream.follows;
    stream.blended = stream.state_valid && usable;
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      blx_ref_cint_t bin_turned;
      blx_ref_cint_t aligned;
      bin_turned = turn;
      if (step != 0) begin
        blx_ref_cint_t move;
        move = bin_turn[j];
        if (step < 0) move.im = -move.im;
        bin_turned = round_product(turn, move, 64);
      end
      aligned = ref_cint(realign(stream.state[j].re, stream.state_exp, pilot_exp),
                         realign(stream.state[j].im, stream.state_exp, pilot_exp));
      stream.turned[j] = round_product(aligned, bin_turned, STATE_W);
    end
  endfunction

  // The channel that bin j equalizes with
  static function blx_ref_cint_t blend(blx_ref_ddt_stream stream, int j, blx_ref_cint_t channel);
    blx_ref_cint_t carried;
    if (stream.bypass) return channel;
    stream.pilot_channel[j] = channel;
    if (!stream.blended) return channel;
    carried = stream.turned[j];
    return ref_cint(
        ref_sat(carried.re + ((channel.re - carried.re) >>> BLEND_SHIFT), STATE_W),
        ref_sat(carried.im + ((channel.im - carried.im) >>> BLEND_SHIFT), STATE_W)
    );
  endfunction

  // 1/X of the decision on combined bin j, in 14 fraction bits
  static function blx_ref_cint_t inverse_point(bit mod16, longint c, blx_ref_cint_t n);
    int g;
    longint c_s;
    longint v_re;
    longint v_im;
    bit outer_re;
    bit outer_im;
    longint size_re;
    longint size_im;
    g = (ref_bitlen(c) - 3) >>> 1;
    if (g < 0) g = 0;
    c_s = ref_shift(c, 12 - 2 * g);
    v_re = n.re >>> g;
    v_im = n.im >>> g;
    void'(blx_ref_eq::decide(mod16, v_re, c_s, g, outer_re));
    void'(blx_ref_eq::decide(mod16, v_im, c_s, g, outer_im));
    if (!mod16) begin
      size_re = inverse_qpsk;
      size_im = inverse_qpsk;
    end else if (outer_re && outer_im) begin
      size_re = inverse_outer;
      size_im = inverse_outer;
    end else if (outer_re || outer_im) begin
      size_re = outer_re ? inverse_far : inverse_near;
      size_im = outer_im ? inverse_far : inverse_near;
    end else begin
      size_re = inverse_inner;
      size_im = inverse_inner;
    end
    return ref_cint((v_re >= 0) ? size_re : -size_re, (v_im >= 0) ? -size_im : size_im);
  endfunction

  // After the job's decisions: the step's angle, the turn of the state to this symbol from the
  // decisions themselves, and the one-pole update of every bin that is not erased
  static function void update(blx_ref_eq_terms terms[MAX_ANTENNAS], int num_antennas,
                              longint csi[NUM_DATA_BINS], blx_ref_cint_t sig[NUM_DATA_BINS]);
    blx_job_t job;
    blx_ref_ddt_stream streams[MAX_ANTENNAS];
    bit burst;
    bit no_update;
    bit test_on;
    bit erased[NUM_DATA_BINS];
    blx_ref_cint_t rho;
    blx_ref_cint_t corr;
    blx_ref_cint_t unused_step;
    bit valid;
    longint magnitude;
    longint angle;
    blx_ref_cint_t decided[MAX_ANTENNAS][NUM_DATA_BINS];
    blx_ref_cint_t correlation;
    blx_ref_cint_t residual;
    bit residual_valid;
    for (int a = 0; a < num_antennas; a++) begin
      streams[a] = terms[a].track;
      if (streams[a] == null || streams[a].bypass) return;
    end
    job = streams[0].job.job;

    // The job's verdicts and its correlation, as the step store and the erasure see them
    burst = 0;
    no_update = 0;
    test_on = job.cfg.erase_en;
    rho = ref_cint(0, 0);
    for (int a = 0; a < num_antennas; a++) begin
      burst |= terms[a].burst;
      no_update |= terms[a].burst || terms[a].blind;
      if (terms[a].count_after < 2) test_on = 0;
      rho.re += terms[a].rho.re;
      rho.im += terms[a].rho.im;
    end
    corr = (!job.first_of_hop && !no_update) ? blx_ref_eq::cpe_output(rho) : ref_cint(0, 0);
    blx_ref_eq::common_step(corr, streams[0].follows, unused_step, valid);
    blx_ref_cordic::vector(corr.re, corr.im, magnitude, angle);
    for (int j = 0; j < NUM_DATA_BINS; j++)
      erased[j] = burst || (test_on && blx_ref_eq::bin_fails(job.cfg.mod16, j, csi[j], sig[j],
                                                           int'(job.cfg.erase_bin_shift)));

    // D = Y / X in the units of the antenna symbol's pilot channel, and its angle against the
    // turned state over every antenna and every bin that is not erased
    correlation = ref_cint(0, 0);
    for (int a = 0; a < num_antennas; a++) begin
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        blx_ref_cint_t product;
        int move;
        product = ref_cmul(streams[a].mantissa[j], inverse_point(job.cfg.mod16, csi[j], sig[j]));
        move = streams[a].exponent - streams[a].pilot_exp - 14;
        decided[a][j] = ref_cint(ref_sat(ref_rnd_shift(product.re, move), STATE_W),
                                 ref_sat(ref_rnd_shift(product.im, move), STATE_W));
        if (streams[a].state_valid && !erased[j]) begin
          product = ref_cmul_conj(decided[a][j], streams[a].turned[j]);
          correlation.re += product.re;
          correlation.im += product.im;
        end
      end
    end
    blx_ref_eq::common_step(blx_ref_eq::cpe_output(correlation), 1'b1, residual, residual_valid);

    for (int a = 0; a < num_antennas; a++) begin
      blx_ref_ddt_stream stream;
      stream = streams[a];
      if (stream.enable) begin
        for (int j = 0; j < NUM_DATA_BINS; j++) begin
          blx_ref_cint_t base;
          base = stream.state_valid ? round_product(stream.turned[j], residual, STATE_W) :
              stream.pilot_channel[j];
          if (!erased[j])
            base = ref_cint(base.re + ((decided[a][j].re - base.re) >>> stream.shift),
                            base.im + ((decided[a][j].im - base.im) >>> stream.shift));
          stream.state[j] = base;
        end
        stream.state_exp = stream.pilot_exp;
        stream.seeded = !burst;
      end
      stream.step_angle = angle;
      stream.step_valid = valid;
      stream.last_symbol = int'(job.symbol);
      stream.last_burst = burst;
    end
  endfunction
endclass
