// FFT core with its stage rounding, block exponent and data mantissas

class blx_ref_fft;
  static longint twiddle_cos[FFT_LEN];
  static longint twiddle_sin[FFT_LEN];
  static bit built;

  static function void build();
    for (int e = 0; e < FFT_LEN; e++) begin
      twiddle_cos[e] = ref_round_away(16384.0 * $cos(2.0 * REF_PI * e / FFT_LEN));
      twiddle_sin[e] = ref_round_away(16384.0 * $sin(2.0 * REF_PI * e / FFT_LEN));
    end
    built = 1;
  endfunction

  static function int bitrev5(int value);
    int result;
    result = 0;
    for (int b = 0; b < 5; b++) if (value[b]) result |= 1 << (4 - b);
    return result;
  endfunction

  static function void butterflies(inout blx_ref_cint_t v[FFT_LEN], input int span,
                                   input bit minus_j);
    for (int m = 0; m < FFT_LEN; m++) begin
      blx_ref_cint_t upper;
      blx_ref_cint_t lower;
      if ((m / span) % 2 == 1) continue;
      upper = v[m];
      lower = v[m+span];
      if (minus_j && (m / (2 * span)) % 2 == 1) lower = ref_cint(lower.im, -lower.re);
      v[m] = ref_cint(upper.re + lower.re, upper.im + lower.im);
      v[m+span] = ref_cint(upper.re - lower.re, upper.im - lower.im);
    end
  endfunction

  static function blx_ref_cint_t rotate(blx_ref_cint_t value, int exponent);
    blx_ref_cint_t result;
    longint c;
    longint s;
    c = twiddle_cos[exponent%FFT_LEN];
    s = twiddle_sin[exponent%FFT_LEN];
    result.re = (value.re * c + value.im * s + 8192) >>> 14;
    result.im = (value.im * c - value.re * s + 8192) >>> 14;
    return result;
  endfunction

  // Input in natural order, output indexed by bin k mod 32
  static function void core(input blx_ref_cint_t samples[FFT_LEN],
                            output blx_ref_cint_t spectrum[FFT_LEN]);
    blx_ref_cint_t v[FFT_LEN];
    if (!built) build();
    v = samples;

    butterflies(v, 16, 0);
    butterflies(v, 8, 1);
    for (int i = 0; i < FFT_LEN; i++) begin
      v[i] = rotate(v[i], (i % 8) * (((i >> 4) & 1) + 2 * ((i >> 3) & 1)));
    end
    butterflies(v, 4, 0);
    butterflies(v, 2, 1);
    for (int i = 0; i < FFT_LEN; i++) begin
      v[i] = rotate(v[i], 4 * (i % 2) * (((i >> 2) & 1) + 2 * ((i >> 1) & 1)));
    end
    butterflies(v, 1, 0);

    for (int p = 0; p < FFT_LEN; p++) spectrum[bitrev5(p)] = v[p];
  endfunction

  static function int bin_index(int bin);
    return (bin + FFT_LEN) % FFT_LEN;
  endfunction

  // Smallest E that holds every used bin in 16 bits
  static function int exponent(input blx_ref_cint_t spectrum[FFT_LEN]);
    for (int e = 0; e < 8; e++) begin
      bit fits;
      longint limit;
      fits  = 1;
      limit = longint'(1) <<< (15 + e);
      for (int k = -NUM_USED / 2; k <= NUM_USED / 2; k++) begin
        blx_ref_cint_t value;
        if (k == 0) continue;
        value = spectrum[bin_index(k)];
        if (value.re < -limit || value.re >= limit || value.im < -limit || value.im >= limit)
          fits = 0;
      end
      if (fits) return e;
    end
    return 7;
  endfunction

  static function longint mantissa(longint value, int e);
    longint half;
    half = (e > 0) ? (longint'(1) <<< (e - 1)) : 0;
    return ref_sat((value + half) >>> e, BIN_W);
  endfunction
endclass
