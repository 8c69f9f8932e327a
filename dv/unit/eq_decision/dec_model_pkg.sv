// Model of the hard decision and the bin test, written from the equalizer section
package dec_model_pkg;
  import eq_model_pkg::NUM_DATA;
  import blx_pkg::NUM_PILOTS;
  import eq_model_pkg::eq_coefs;
  import eq_model_pkg::bitlen;

  localparam int NUM_CLASSES = 3;

  // Decision levels, rnd(2^15 x)
  localparam longint LEVEL_QPSK = 23170;
  localparam longint LEVEL_INNER = 10362;
  localparam longint LEVEL_MID = 20724;
  localparam longint LEVEL_OUTER = 31086;

  typedef struct {
    bit     re_negative;
    bit     re_outer;
    bit     im_negative;
    bit     im_outer;
    bit     over;
    // Intermediate values, printed on a mismatch
    int     scale;
    longint c_scaled;
    longint error_re;
    longint error_im;
    longint power;
    longint limit;
    int     point_class;
  } dec_result_s;

  function automatic longint sat14(longint value);
    if (value > 8191) return 8191;
    if (value < -8192) return -8192;
    return value;
  endfunction

  typedef longint factor_table_t[NUM_DATA][NUM_CLASSES];

  // F[j][m] = rnd(2^12 (1 + g_j P_m)) from the model's own rounded interpolation coefficients
  function automatic factor_table_t factor_table(eq_coefs coefs);
    factor_table_t factor;
    longint fifths[NUM_CLASSES] = '{1, 5, 9};
    for (int j = 0; j < NUM_DATA; j++) begin
      longint gain_sum = 0;
      for (int p = 0; p < NUM_PILOTS; p++) begin
        gain_sum += coefs.interp_re[j][p] * coefs.interp_re[j][p] +
            coefs.interp_im[j][p] * coefs.interp_im[j][p];
      end
      // 2^12 (1 + S/2^28 x P/5) = (5 2^40 + 2^12 S P) / (5 2^28), rounded half up
      for (int m = 0; m < NUM_CLASSES; m++) begin
        longint denominator = 5 * (longint'(1) << 28);
        longint numerator = 5 * (longint'(1) << 40) + (gain_sum << 12) * fifths[m];
        factor[j][m] = (2 * numerator + denominator) / (2 * denominator);
      end
    end
    return factor;
  endfunction

  // Decision on one component: sign, outer level and error d
  function automatic void decide_component(longint v, bit mod16, longint x_q, longint x_i,
                                           longint x_m, longint x_o, output bit negative,
                                           output bit outer, output longint d);
    negative = (v < 0);
    outer = 0;
    if (!mod16) begin
      d = (v >= 0) ? v - x_q : v + x_q;
    end else if (v >= x_m) begin
      outer = 1;
      d = v - x_o;
    end else if (v >= 0) begin
      d = v - x_i;
    end else if (v >= -x_m) begin
      d = v + x_i;
    end else begin
      outer = 1;
      d = v + x_o;
    end
  endfunction

  // Decision and bin test of one bin, with the factor table given
  function automatic dec_result_s decide(const ref factor_table_t factor, input longint csi,
                                         input longint n_re, input longint n_im, input bit mod16,
                                         input int bin, input bit enable, input int shift);
    dec_result_s r;
    int q = bitlen(csi);
    int g = (q - 3 > 0) ? (q - 3) >> 1 : 0;
    longint c_s = (12 - 2 * g >= 0) ? csi <<< (12 - 2 * g) : csi >> (2 * g - 12);
    longint v_re = n_re >>> g;
    longint v_im = n_im >>> g;
    longint x_q = (c_s * LEVEL_QPSK) >> (27 - g);
    longint x_i = (c_s * LEVEL_INNER) >> (27 - g);
    longint x_m = (c_s * LEVEL_MID) >> (27 - g);
    longint x_o = (c_s * LEVEL_OUTER) >> (27 - g);
    longint d_re, d_im;
    decide_component(v_re, mod16, x_q, x_i, x_m, x_o, r.re_negative, r.re_outer, d_re);
    decide_component(v_im, mod16, x_q, x_i, x_m, x_o, r.im_negative, r.im_outer, d_im);
    r.scale = g;
    r.c_scaled = c_s;
    r.error_re = sat14(d_re);
    r.error_im = sat14(d_im);
    r.point_class = mod16 ? int'(r.re_outer) + int'(r.im_outer) : 1;
    r.power = r.error_re * r.error_re + r.error_im * r.error_im;
    r.limit = (c_s * factor[bin][r.point_class] * (longint'(1) << shift)) >> 12;
    r.over = enable && (r.power > r.limit);
    return r;
  endfunction

  class dec_model;
    factor_table_t factor;

    function new();
      eq_coefs coefs = new();
      factor = factor_table(coefs);
    endfunction

    function dec_result_s decide(longint csi, longint n_re, longint n_im, bit mod16, int bin,
                                 bit enable, int shift);
      return dec_model_pkg::decide(factor, csi, n_re, n_im, mod16, bin, enable, shift);
    endfunction

    // The four levels as the decision compares them, for the directed cases
    function void levels(longint csi, output longint c_s, output int g, output longint x_q,
                         output longint x_i, output longint x_m, output longint x_o);
      int q = bitlen(csi);
      g = (q - 3 > 0) ? (q - 3) >> 1 : 0;
      c_s = (12 - 2 * g >= 0) ? csi <<< (12 - 2 * g) : csi >> (2 * g - 12);
      x_q = (c_s * LEVEL_QPSK) >> (27 - g);
      x_i = (c_s * LEVEL_INNER) >> (27 - g);
      x_m = (c_s * LEVEL_MID) >> (27 - g);
      x_o = (c_s * LEVEL_OUTER) >> (27 - g);
    endfunction
  endclass

endpackage
