// Reference model of the FFT unit, written from the FFT section of the specification
package tb_fft_model_pkg;

  localparam real PI = 3.14159265358979323846;

  typedef longint vec_t[32];

  typedef struct {
    vec_t re;
    vec_t im;
  } spectrum_t;

  function automatic longint round_half_up(real value);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    longint q = value / divisor;
    if ((value % divisor != 0) && (value < 0)) q--;
    return q;
  endfunction

  function automatic longint saturate(longint value, int bits);
    longint top = (longint'(1) << (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int b = 0; b < 5; b++) begin
      if (value & (1 << b)) result |= 1 << (4 - b);
    end
    return result;
  endfunction

  // Gain and derotation of one sample, I in [11:0] and Q in [23:12]
  function automatic logic [23:0] gain_derotate(logic [23:0] sample, longint gain, longint phase);
    longint x_re, x_im, g_re, g_im, c, s, angle;
    x_re = longint'($signed(sample[11:0]));
    x_im = longint'($signed(sample[23:12]));
    g_re = saturate(floor_div(x_re * gain + 128, 256), 12);
    g_im = saturate(floor_div(x_im * gain + 128, 256), 12);
    angle = ((phase >> 14) + ((phase >> 13) & 1)) % 1024;
    c = round_half_up(2047.0 * $cos(2.0 * PI * real'(angle) / 1024.0));
    s = round_half_up(2047.0 * $sin(2.0 * PI * real'(angle) / 1024.0));
    return {
      12'(saturate(floor_div(g_im * c - g_re * s + 1024, 2048), 12)),
      12'(saturate(floor_div(g_re * c + g_im * s + 1024, 2048), 12))
    };
  endfunction

  // Radix-2^2 decimation in frequency with the stated twiddle rounding
  function automatic void rotate(inout longint re, inout longint im, input int exponent);
    longint c, s, new_re, new_im;
    c = round_half_up(16384.0 * $cos(2.0 * PI * real'(exponent) / 32.0));
    s = round_half_up(16384.0 * $sin(2.0 * PI * real'(exponent) / 32.0));
    new_re = floor_div(re * c + im * s + 8192, 16384);
    new_im = floor_div(im * c - re * s + 8192, 16384);
    re = new_re;
    im = new_im;
  endfunction

  function automatic void butterflies(inout vec_t re, inout vec_t im, input int span,
                                      input bit minus_j);
    longint p_re, p_im, q_re, q_im, t;
    for (int base = 0; base < 32; base += 2 * span) begin
      for (int m = 0; m < span; m++) begin
        p_re = re[base+m];
        p_im = im[base+m];
        q_re = re[base+m+span];
        q_im = im[base+m+span];
        if (minus_j && ((base / (2 * span)) % 2 == 1)) begin
          t = q_re;
          q_re = q_im;
          q_im = -t;
        end
        re[base+m] = p_re + q_re;
        im[base+m] = p_im + q_im;
        re[base+m+span] = p_re - q_re;
        im[base+m+span] = p_im - q_im;
      end
    end
  endfunction

  // Bins by FFT index k mod 32
  function automatic spectrum_t fft(vec_t x_re, vec_t x_im);
    vec_t re = x_re;
    vec_t im = x_im;
    spectrum_t result;
    butterflies(re, im, 16, 1'b0);
    butterflies(re, im, 8, 1'b1);
    for (int i = 0; i < 32; i++) begin
      rotate(re[i], im[i], (i % 8) * (((i >> 4) & 1) + 2 * ((i >> 3) & 1)));
    end
    butterflies(re, im, 4, 1'b0);
    butterflies(re, im, 2, 1'b1);
    for (int i = 0; i < 32; i++) begin
      rotate(re[i], im[i], 4 * ((i % 2) * (((i >> 2) & 1) + 2 * ((i >> 1) & 1))));
    end
    butterflies(re, im, 1, 1'b0);
    for (int p = 0; p < 32; p++) begin
      result.re[bit_reverse(p)] = re[p];
      result.im[bit_reverse(p)] = im[p];
    end
    return result;
  endfunction

  // Bin plan
  function automatic bit is_null(int index);
    return index == 0 || (index >= 13 && index <= 19);
  endfunction

  function automatic bit is_pilot(int index);
    return index == 4 || index == 11 || index == 21 || index == 28;
  endfunction

  function automatic int data_index(int j);
    int order[20] = '{-12, -10, -9, -8, -7, -6, -5, -3, -2, -1, 1, 2, 3, 5, 6, 7, 8, 9, 10, 12};
    return (order[j] + 32) % 32;
  endfunction

  // Smallest E with every used component in [-2^(15+E), 2^(15+E))
  function automatic int block_exponent(spectrum_t spectrum);
    for (int e = 0; e < 8; e++) begin
      automatic longint limit = longint'(1) << (15 + e);
      automatic bit fits = 1'b1;
      for (int k = 0; k < 32; k++) begin
        if (!is_null(k)) begin
          if (spectrum.re[k] >= limit || spectrum.re[k] < -limit) fits = 1'b0;
          if (spectrum.im[k] >= limit || spectrum.im[k] < -limit) fits = 1'b0;
        end
      end
      if (fits) return e;
    end
    return 7;
  endfunction

  function automatic longint mantissa(longint value, int exponent);
    longint half = (exponent > 0) ? (longint'(1) << (exponent - 1)) : 0;
    return saturate(floor_div(value + half, longint'(1) << exponent), 16);
  endfunction

endpackage
