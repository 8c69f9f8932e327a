// Soft demapper and decision error

class blx_ref_demap;
  localparam longint LLR_MAX = 31;
  localparam longint QAM16_THRESHOLD = 2591;
  localparam longint GAIN_QPSK = 1448;
  localparam longint GAIN_QAM16 = 648;
  localparam int LLR_SHIFT = 26;
  localparam longint CSI_ONE = 64;
  localparam longint POINT_QPSK = 2896;
  localparam longint POINT_INNER = 1295;
  localparam longint POINT_OUTER = 3886;
  localparam longint ERROR_MAX = 65535;

  static function int llr_of(longint metric, longint gain);
    longint value;
    value = (metric * gain + (longint'(1) <<< (LLR_SHIFT - 1))) >>> LLR_SHIFT;
    if (value > LLR_MAX) value = LLR_MAX;
    if (value < -LLR_MAX) value = -LLR_MAX;
    return int'(value);
  endfunction

  static function longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  static function longint sign_metric(longint u, longint threshold);
    if (u > threshold) return 2 * u - threshold;
    if (u < -threshold) return 2 * u + threshold;
    return u;
  endfunction

  // Nearest level on one axis, in Q3.12
  static function longint decision(bit mod16, longint u, longint threshold);
    longint level;
    if (!mod16) level = POINT_QPSK;
    else level = (magnitude(u) <= threshold) ? POINT_INNER : POINT_OUTER;
    return (u < 0) ? -level : level;
  endfunction

  // z in Q3.12 and csi in Q10.6. We work on u = (csi + 1) z, which takes the MMSE bias out.
  static function void symbol(input bit mod16, input blx_ref_cint_t z[NUM_DATA_BINS],
                              input longint csi[NUM_DATA_BINS], output int llr[],
                              output longint error);
    longint error_sum;
    llr = new[mod16 ? 4 * NUM_DATA_BINS : 2 * NUM_DATA_BINS];
    error_sum = 0;
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      longint u_re;
      longint u_im;
      longint threshold;
      longint error_re;
      longint error_im;
      u_re = z[j].re * (csi[j] + CSI_ONE);
      u_im = z[j].im * (csi[j] + CSI_ONE);
      threshold = csi[j] * QAM16_THRESHOLD;

      if (csi[j] == 0) begin
        for (int b = 0; b < (mod16 ? 4 : 2); b++) llr[(mod16?4 : 2)*j+b] = 0;
      end else if (mod16) begin
        llr[4*j]   = llr_of(sign_metric(u_re, threshold), GAIN_QAM16);
        llr[4*j+1] = llr_of(threshold - magnitude(u_re), GAIN_QAM16);
        llr[4*j+2] = llr_of(sign_metric(u_im, threshold), GAIN_QAM16);
        llr[4*j+3] = llr_of(threshold - magnitude(u_im), GAIN_QAM16);
      end else begin
        llr[2*j]   = llr_of(u_re, GAIN_QPSK);
        llr[2*j+1] = llr_of(u_im, GAIN_QPSK);
      end

      error_re = z[j].re - decision(mod16, u_re, threshold);
      error_im = z[j].im - decision(mod16, u_im, threshold);
      error_sum += error_re * error_re + error_im * error_im;
    end
    error = error_sum >>> 12;
    if (error > ERROR_MAX) error = ERROR_MAX;
  endfunction
endclass
