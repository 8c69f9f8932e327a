// Soft demapper and LLR packing

class blx_ref_demap;
  localparam int LLR_MAX = 31;
  localparam longint QAM16_THRESHOLD = 2591;

  static function int llr_of(longint distance, longint csi);
    longint value;
    value = (distance * csi + (longint'(1) <<< 17)) >>> 18;
    if (value > LLR_MAX) value = LLR_MAX;
    if (value < -LLR_MAX) value = -LLR_MAX;
    return int'(value);
  endfunction

  // z in Q3.12 and csi in Q10.6. The 16-QAM level threshold 2/sqrt(10) is scaled by the MMSE
  // bias csi / (csi + 1).
  static function void symbol(input bit mod16, input blx_ref_cint_t z[NUM_DATA_BINS],
                              input longint csi[NUM_DATA_BINS], output int llr[]);
    llr = new[mod16 ? 4 * NUM_DATA_BINS : 2 * NUM_DATA_BINS];
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      if (mod16) begin
        longint threshold;
        threshold  = (QAM16_THRESHOLD * csi[j]) / (csi[j] + 64);
        llr[4*j]   = llr_of(z[j].re, csi[j]);
        llr[4*j+1] = llr_of(threshold - ((z[j].re < 0) ? -z[j].re : z[j].re), csi[j]);
        llr[4*j+2] = llr_of(z[j].im, csi[j]);
        llr[4*j+3] = llr_of(threshold - ((z[j].im < 0) ? -z[j].im : z[j].im), csi[j]);
      end else begin
        llr[2*j]   = llr_of(z[j].re, csi[j]);
        llr[2*j+1] = llr_of(z[j].im, csi[j]);
      end
    end
  endfunction
endclass
