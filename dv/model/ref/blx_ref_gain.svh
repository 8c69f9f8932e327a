// Digital gain and NCO derotation, as the FFT feed and every engine apply them

class blx_ref_gain;
  localparam int ANGLE_STEPS = 1024;

  static longint cos_table[ANGLE_STEPS];
  static longint sin_table[ANGLE_STEPS];
  static bit built;

  static function void build();
    for (int a = 0; a < ANGLE_STEPS; a++) begin
      cos_table[a] = ref_round_away(2047.0 * $cos(2.0 * REF_PI * a / ANGLE_STEPS));
      sin_table[a] = ref_round_away(2047.0 * $sin(2.0 * REF_PI * a / ANGLE_STEPS));
    end
    built = 1;
  endfunction

  // Gain in unsigned Q4.8, then a turn by -phase in units of 2 pi / 2^24
  static function blx_ref_cint_t apply(blx_ref_cint_t sample, longint gain, longint phase);
    blx_ref_cint_t gained;
    blx_ref_cint_t turned;
    longint angle;
    if (!built) build();
    phase = ref_umod(phase, PHASE_W);
    gained.re = ref_sat((sample.re * gain + 128) >>> 8, SAMPLE_W);
    gained.im = ref_sat((sample.im * gain + 128) >>> 8, SAMPLE_W);
    angle = ((phase >>> 14) + ((phase >>> 13) & 1)) % ANGLE_STEPS;
    turned.re = ref_sat((gained.re * cos_table[angle] + gained.im * sin_table[angle] + 1024) >>> 11,
                        SAMPLE_W);
    turned.im = ref_sat((gained.im * cos_table[angle] - gained.re * sin_table[angle] + 1024) >>> 11,
                        SAMPLE_W);
    return turned;
  endfunction
endclass
