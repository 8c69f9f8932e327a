// Transaction-level reference model of the receiver
package blx_model_pkg;
  import blx_pkg::*;

  typedef struct {
    real re;
    real im;
  } blx_cplx_t;

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE_HZ = 1.536e6;
  localparam real SUBCARRIER_HZ = 48.0e3;

  // Bin plan
  localparam int DATA_BIN[NUM_DATA_BINS] = '{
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
  localparam int PILOT_BIN[NUM_PILOTS] = '{-11, -4, 4, 11};
  localparam int PILOT_VALUE[NUM_PILOTS] = '{1, 1, 1, -1};

  // Sync body, bins -12 to -1 and then 1 to 12. Only the even bins carry energy, so the body
  // repeats after 16 samples.
  localparam int SYNC_RE[NUM_USED] = '{
      1,
      0,
      1,
      0,
      -1,
      0,
      1,
      0,
      -1,
      0,
      -1,
      0,
      0,
      1,
      0,
      -1,
      0,
      1,
      0,
      1,
      0,
      1,
      0,
      1
  };
  localparam int SYNC_IM[NUM_USED] = '{
      1,
      0,
      -1,
      0,
      1,
      0,
      -1,
      0,
      1,
      0,
      1,
      0,
      0,
      1,
      0,
      1,
      0,
      1,
      0,
      1,
      0,
      -1,
      0,
      1
  };

  // Slot positions
  localparam int GUARD_LEN = SYMBOL_LEN;
  localparam int SYNC_BODY_POS = 48;
  localparam int ACTIVE_FIRST_POS = 40;
  localparam int NOMINAL_SLOT_LEN = SLOT_LEN;
  localparam int RETUNE_LATE_SAMPLES = 40;
  localparam int DRIFT_W = 10;

  function automatic int used_bin(int index);
    return (index < NUM_USED / 2) ? index - NUM_USED / 2 : index - NUM_USED / 2 + 1;
  endfunction

  function automatic int fft_index(int bin);
    return (bin + FFT_LEN) % FFT_LEN;
  endfunction

  function automatic real freq_mhz(int freq);
    return 2402.0 + 2.0 * freq;
  endfunction

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int bits_per_symbol(bit mod16);
    return mod16 ? 4 * NUM_DATA_BINS : 2 * NUM_DATA_BINS;
  endfunction

  function automatic int beats_per_symbol(bit mod16);
    return mod16 ? BEATS_QAM16 : BEATS_QPSK;
  endfunction

  // Link settings after reset, as the register section gives them
  function automatic blx_link_cfg_t link_cfg_reset();
    blx_link_cfg_t settings;
    settings = '0;
    settings.smooth_shift = 3'd2;
    settings.miss_limit = 4'd4;
    settings.acq_threshold = 8'd102;
    settings.gain_a = GAIN_W'(12'h100);
    settings.gain_b = GAIN_W'(12'h100);
    settings.erase_bin_shift = ERASE_SHIFT_W'(4);
    settings.erase_burst_shift = ERASE_SHIFT_W'(3);
    settings.track_shift = TRACK_SHIFT_W'(0);
    return settings;
  endfunction

  // Constellation point of data bin j from the symbol's bit vector
  function automatic blx_cplx_t map_bin(bit mod16, bit bits[], int j);
    blx_cplx_t point;
    real scale;
    if (mod16) begin
      scale = 1.0 / $sqrt(10.0);
      point.re = scale * (1.0 - 2.0 * bits[4*j]) * (1.0 + 2.0 * bits[4*j+1]);
      point.im = scale * (1.0 - 2.0 * bits[4*j+2]) * (1.0 + 2.0 * bits[4*j+3]);
    end else begin
      scale = 1.0 / $sqrt(2.0);
      point.re = scale * (1.0 - 2.0 * bits[2*j]);
      point.im = scale * (1.0 - 2.0 * bits[2*j+1]);
    end
    return point;
  endfunction

  // Plain DFT in double precision, sign -1 forward and +1 inverse, no scaling
  class blx_dft;
    static function void transform(input real in_re[FFT_LEN], input real in_im[FFT_LEN],
                                   input int sign, output real out_re[FFT_LEN],
                                   output real out_im[FFT_LEN]);
      for (int k = 0; k < FFT_LEN; k++) begin
        real acc_re;
        real acc_im;
        acc_re = 0.0;
        acc_im = 0.0;
        for (int n = 0; n < FFT_LEN; n++) begin
          real angle;
          angle = sign * 2.0 * PI * ((k * n) % FFT_LEN) / FFT_LEN;
          acc_re += in_re[n] * $cos(angle) - in_im[n] * $sin(angle);
          acc_im += in_re[n] * $sin(angle) + in_im[n] * $cos(angle);
        end
        out_re[k] = acc_re;
        out_im[k] = acc_im;
      end
    endfunction
  endclass

  function automatic int saturate(int value, int width);
    int high;
    high = (1 << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic int round_real(real value);
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  function automatic int bitrev5(int value);
    int result;
    result = 0;
    for (int b = 0; b < 5; b++) if (value[b]) result |= 1 << (4 - b);
    return result;
  endfunction

  // Gain, derotation and FFT core of the FFT section, bit for bit
  class blx_fft_model;
    static function void gain_derotate(int in_i, int in_q, int gain, bit [PHASE_W-1:0] phase,
                                       output int out_i, output int out_q);
      int gained_i;
      int gained_q;
      int angle;
      int c;
      int s;
      gained_i = saturate((in_i * gain + 128) >>> 8, SAMPLE_W);
      gained_q = saturate((in_q * gain + 128) >>> 8, SAMPLE_W);
      angle = (int'(phase >> 14) + int'(phase[13])) % 1024;
      c = round_real(2047.0 * $cos(2.0 * PI * angle / 1024.0));
      s = round_real(2047.0 * $sin(2.0 * PI * angle / 1024.0));
      out_i = saturate((gained_i * c + gained_q * s + 1024) >>> 11, SAMPLE_W);
      out_q = saturate((gained_q * c - gained_i * s + 1024) >>> 11, SAMPLE_W);
    endfunction

    static function void butterflies(inout int re[FFT_LEN], inout int im[FFT_LEN], input int span,
                                     input bit minus_j);
      for (int m = 0; m < FFT_LEN; m++) begin
        int upper_re;
        int upper_im;
        int lower_re;
        int lower_im;
        if ((m / span) % 2 == 1) continue;
        upper_re = re[m];
        upper_im = im[m];
        lower_re = re[m+span];
        lower_im = im[m+span];
        if (minus_j && (m / (2 * span)) % 2 == 1) begin
          int swap;
          swap = lower_re;
          lower_re = lower_im;
          lower_im = -swap;
        end
        re[m] = upper_re + lower_re;
        im[m] = upper_im + lower_im;
        re[m+span] = upper_re - lower_re;
        im[m+span] = upper_im - lower_im;
      end
    endfunction

    static function void twiddle(inout int re[FFT_LEN], inout int im[FFT_LEN], input int step);
      for (int i = 0; i < FFT_LEN; i++) begin
        int e;
        int c;
        int s;
        int new_re;
        if (step == 3) e = (i % 8) * (i[4] + 2 * i[3]);
        else e = 4 * ((i % 2) * (i[2] + 2 * i[1]));
        c = round_real(16384.0 * $cos(2.0 * PI * e / 32.0));
        s = round_real(16384.0 * $sin(2.0 * PI * e / 32.0));
        new_re = (re[i] * c + im[i] * s + 8192) >>> 14;
        im[i] = (im[i] * c - re[i] * s + 8192) >>> 14;
        re[i] = new_re;
      end
    endfunction

    // Raw 18-bit bins, indexed by FFT index k mod 32
    static function void core(input int in_re[FFT_LEN], input int in_im[FFT_LEN],
                              output int bin_re[FFT_LEN], output int bin_im[FFT_LEN]);
      int re[FFT_LEN];
      int im[FFT_LEN];
      re = in_re;
      im = in_im;
      butterflies(re, im, 16, 1'b0);
      butterflies(re, im, 8, 1'b1);
      twiddle(re, im, 3);
      butterflies(re, im, 4, 1'b0);
      butterflies(re, im, 2, 1'b1);
      twiddle(re, im, 6);
      butterflies(re, im, 1, 1'b0);
      for (int p = 0; p < FFT_LEN; p++) begin
        bin_re[bitrev5(p)] = re[p];
        bin_im[bitrev5(p)] = im[p];
      end
    endfunction

    // Block exponent over the 24 used bins
    static function int exponent(input int bin_re[FFT_LEN], input int bin_im[FFT_LEN]);
      for (int e = 0; e < 8; e++) begin
        bit fits;
        fits = 1;
        for (int i = 0; i < NUM_USED; i++) begin
          int k;
          k = fft_index(used_bin(i));
          if (bin_re[k] >= (1 << (15 + e)) || bin_re[k] < -(1 << (15 + e)) ||
              bin_im[k] >= (1 << (15 + e)) || bin_im[k] < -(1 << (15 + e)))
            fits = 0;
        end
        if (fits) return e;
      end
      return 7;
    endfunction

    static function int mantissa(int value, int e);
      int half;
      half = (e > 0) ? (1 << (e - 1)) : 0;
      return saturate((value + half) >>> e, BIN_W);
    endfunction
  endclass

  // Hop generator
  class blx_hop_gen;
    bit [31:0] state;

    function void load(bit [31:0] seed);
      state = (seed == 0) ? 32'd1 : seed;
    endfunction

    function void step();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
    endfunction

    function int freq();
      bit [31:0] product;
      product = 32'(state[31:16]) * 32'd40;
      return int'(product >> 16);
    endfunction

    // The member of rank (draw x N) >> 16 of a set of N frequencies, counted from the lowest
    function int set_freq(bit [NUM_FREQS-1:0] set);
      int size;
      int rank;
      size = $countones(set);
      rank = int'((longint'(state[31:16]) * size) >> 16);
      for (int f = 0; f < NUM_FREQS; f++) begin
        if (set[f]) begin
          if (rank == 0) return f;
          rank--;
        end
      end
      return -1;
    endfunction
  endclass

  // The body pack's copy of a link's hop set: the set in force and one agreed change
  class blx_hop_set_state;
    bit [NUM_FREQS-1:0] set = '1;
    bit armed;
    bit [NUM_FREQS-1:0] next_set;
    bit [HOP_W-1:0] instant;

    function void start(bit [NUM_FREQS-1:0] start_set, bit [HOP_W-1:0] hop);
      bit [HOP_W-1:0] ahead;
      set = start_set;
      ahead = instant - hop;
      if (ahead == 0 || ahead[HOP_W-1]) armed = 0;
    endfunction

    function void agree(bit [NUM_FREQS-1:0] new_set, bit [HOP_W-1:0] new_instant);
      armed = 1;
      next_set = new_set;
      instant = new_instant;
    endfunction

    // The set in force for a hop that has just begun
    function bit [NUM_FREQS-1:0] enter(bit [HOP_W-1:0] hop);
      if (armed && hop == instant) begin
        set = next_set;
        armed = 0;
      end
      return set;
    endfunction
  endclass

  // One hop slot as the receiver schedules it
  class blx_slot;
    bit [HOP_W-1:0] hop;
    int freq;
    bit [COUNT_W-1:0] base;
    int length;
    bit outcome_known;
    bit hit;
    int offset;

    function int apply_pos();
      return max_int(length - 1, NOMINAL_SLOT_LEN - 1 + offset);
    endfunction

    function int data_close_pos(int symbol);
      return DATA0_LAST_POS + SYMBOL_LEN * symbol + offset;
    endfunction

    function bit [COUNT_W-1:0] count_at(int pos);
      return base + COUNT_W'(pos);
    endfunction
  endclass

  // Slot timebase of one link: hop generator, drift filter and slot lengths
  class blx_timebase;
    blx_hop_gen gen;
    blx_hop_set_state hop_set;
    int drift;
    blx_slot slots[$];

    // The set's object is made with the caller's random state put back afterwards, so that every
    // object made after it draws as it did before the hop set existed
    function new();
      std::process caller;
      string state;
      gen = new();
      caller = process::self();
      state = caller.get_randstate();
      hop_set = new();
      caller.set_randstate(state);
    endfunction

    static function int wrap_drift(int value);
      bit [DRIFT_W-1:0] narrow;
      narrow = DRIFT_W'(value);
      return int'($signed(narrow));
    endfunction

    function void start(bit [COUNT_W-1:0] boundary, bit [HOP_W-1:0] hop, bit [SEED_W-1:0] seed,
                        bit [NUM_FREQS-1:0] start_set = '1);
      blx_slot slot;
      hop_set.start(start_set, hop);
      gen.load(seed);
      gen.step();
      drift = 0;
      slots.delete();
      slot = new();
      slot.hop = hop;
      slot.freq = gen.set_freq(hop_set.set);
      slot.base = boundary;
      slot.length = NOMINAL_SLOT_LEN;
      slots.push_back(slot);
    endfunction

    // Search outcome of a slot, which must come before that slot's apply point
    function void set_outcome(blx_slot slot, bit hit, int offset);
      if (slot.outcome_known) return;
      slot.outcome_known = 1;
      slot.hit = hit;
      slot.offset = hit ? offset : 0;
      if (hit) drift = wrap_drift(drift + ((16 * offset - drift) >>> 3));
    endfunction

    // Apply point of the newest slot: step the generator and schedule the next slot
    function blx_slot advance();
      blx_slot current;
      blx_slot next;
      current = slots[$];
      next = new();
      gen.step();
      next.hop  = current.hop + 1'b1;
      next.freq = gen.set_freq(hop_set.enter(next.hop));
      next.base = current.base + COUNT_W'(current.length);
      if (drift >= 8) begin
        next.length = NOMINAL_SLOT_LEN + 1;
        drift = drift - 16;
      end else if (drift <= -8) begin
        next.length = NOMINAL_SLOT_LEN - 1;
        drift = drift + 16;
      end else begin
        next.length = NOMINAL_SLOT_LEN;
      end
      slots.push_back(next);
      return next;
    endfunction
  endclass

endpackage
