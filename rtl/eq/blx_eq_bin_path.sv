// Per-bin path of one antenna: interpolates the channel from the four pilot mantissas, blends it with
// the tracked channel when tracking allows, weights it by the noise reciprocal, and forms
// csi = |H|^2/s2 and signal = conj(H) Y / s2 in 12 fraction bits.
// Data bins wait in a fixed delay until their symbol's pilots are ready, and meet the reciprocal and the
// rest of the symbol's context six stages later. A bin whose csi would reach 2^16 has both terms scaled
// down together by 2^scale, which keeps their ratio.
module blx_eq_bin_path
  import blx_pkg::*;
  import blx_eq_pkg::*;
  import blx_eq_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     fft_exp_valid,
    input logic     fft_data_valid,
    input blx_bin_t fft_data_bin,

    input blx_eq_pm_t  [NUM_PILOTS-1:0] prep_bin_pilot,
    input blx_eq_pm_t  [NUM_PILOTS-1:0] prep_bin_pilot_im,
    input blx_eq_sym_t                  prep_bin_symbol,
    input logic        [EQ_RECIP_W-1:0] prep_bin_recip_im,

    input  blx_eq_track_t track_bin_turned,
    input  logic          track_bin_blend,
    output blx_eq_track_t bin_track_channel,

    output logic          bin_term_valid,
    output logic          bin_term_first,
    output logic          bin_term_last,
    output logic          bin_term_antenna,
    output blx_sym_hdr_t  bin_term_hdr,
    output blx_eq_erase_t bin_term_erase,
    output blx_eq_term_t  bin_term
);

  localparam int INDEX_W = $clog2(NUM_DATA_BINS);
  localparam int DELAY = EQ_DATA_DELAY;
  localparam int STAGES = 12;
  localparam int BIN_STAGES = 7;
  localparam int CONTEXT_STAGE = 6;
  localparam int SHIFT_WIDE_W = 64;
  localparam int C_PRE_W = EQ_TERM_C_W + 1;
  localparam int U_PRE_W = EQ_TERM_U_W + 1;

  // Each wide multiply is split into partial products on the halves of its operands, most of them
  // on a low part of LOW_W bits. The stage after adds the partial products, together with the sum
  // that stage already forms.
  localparam int LOW_W = 9;
  localparam int PM_HIGH_W = EQ_PM_W - LOW_W + 1;
  localparam int PARTS = 2;
  localparam int PILOT_SUM_W = EQ_COEF_W + EQ_PM_W + 1;
  localparam int RECIP_LOW_W = EQ_RECIP_W / 2;
  localparam int WEIGHT_SUM_W = EQ_H_W + EQ_RECIP_W + 1;
  localparam int H_HIGH_W = EQ_H_W - LOW_W;
  localparam int CSI_SUM_W = EQ_CINT_W + 1;
  localparam int SIG_SUM_W = EQ_UINT_W + 1;

  // Data bin without its index
  typedef struct packed {
    logic signed [BIN_W-1:0] re;
    logic signed [BIN_W-1:0] im;
  } data_t;

  // Symbol context carried beside the arithmetic from the context stage on
  typedef struct packed {
    logic                         antenna;
    logic signed [EQ_SHIFT_W-1:0] c_shift;
    logic signed [EQ_SHIFT_W-1:0] u_shift;
    blx_sym_hdr_t                 hdr;
    blx_eq_erase_t                erase;
  } side_t;

  // Low part of a signed value, as a non-negative number
  function automatic logic signed [LOW_W:0] low_part(input logic [LOW_W-1:0] value);
    return $signed({1'b0, value});
  endfunction

  // Data index
  logic [INDEX_W-1:0] index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
    end else if (fft_exp_valid) begin
      index <= '0;
    end else if (fft_data_valid) begin
      index <= index + 1'b1;
    end
  end

  // Delay until the symbol's pilots are ready
  logic     [  DELAY-1:0] delay_valid;
  logic     [INDEX_W-1:0] delay_index [DELAY];
  blx_bin_t               delay_bin   [DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[DELAY-2:0], fft_data_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (fft_data_valid) begin
      delay_index[0] <= index;
      delay_bin[0]   <= fft_data_bin;
    end
    for (int s = 1; s < DELAY; s++) begin
      if (delay_valid[s-1]) begin
        delay_index[s] <= delay_index[s-1];
        delay_bin[s]   <= delay_bin[s-1];
      end
    end
  end

  // Interpolation coefficients
  // The index never passes 19. The guard only bounds the table read for synthesis.
  function automatic logic [INDEX_W-1:0] in_table(input logic [INDEX_W-1:0] value);
    return (value < INDEX_W'(NUM_DATA_BINS)) ? value : '0;
  endfunction

  logic                                                coef_valid;
  logic     [   INDEX_W-1:0]                           coef_index;
  blx_bin_t                                            coef_bin;
  // One copy of each coefficient for each part of the products of each pilot component
  (* keep *)logic     [NUM_PILOTS-1:0][PARTS-1:0][EQ_COEF_W-1:0] coef_re_for_re;
  (* keep *)logic     [NUM_PILOTS-1:0][PARTS-1:0][EQ_COEF_W-1:0] coef_re_for_im;
  (* keep *)logic     [NUM_PILOTS-1:0][PARTS-1:0][EQ_COEF_W-1:0] coef_im_for_re;
  (* keep *)logic     [NUM_PILOTS-1:0][PARTS-1:0][EQ_COEF_W-1:0] coef_im_for_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) coef_valid <= 1'b0;
    else coef_valid <= delay_valid[DELAY-1];
  end

  always_ff @(posedge clk) begin
    if (delay_valid[DELAY-1]) begin
      coef_index <= delay_index[DELAY-1];
      coef_bin   <= delay_bin[DELAY-1];
      for (int p = 0; p < NUM_PILOTS; p++) begin
        for (int part = 0; part < PARTS; part++) begin
          coef_re_for_re[p][part] <= EQ_INTERP_RE[in_table(delay_index[DELAY-1])][p];
          coef_re_for_im[p][part] <= EQ_INTERP_RE[in_table(delay_index[DELAY-1])][p];
          coef_im_for_re[p][part] <= EQ_INTERP_IM[in_table(delay_index[DELAY-1])][p];
          coef_im_for_im[p][part] <= EQ_INTERP_IM[in_table(delay_index[DELAY-1])][p];
        end
      end
    end
  end

  // Stage valids, bin flags, data bins and the symbol context
  logic     [STAGES-1:0] stage_valid;
  logic     [STAGES-1:0] stage_first;
  logic     [STAGES-1:0] stage_last;
  side_t                 side        [    STAGES];
  blx_bin_t              stage_bin   [BIN_STAGES];
  // The data bin meets G in one copy for each component of G
  (* keep *)data_t                 bin_g_re_g2;
  (* keep *)data_t                 bin_g_im_g2;
  side_t                 side_in;

  assign side_in = '{
          antenna: prep_bin_symbol.antenna,
          c_shift: prep_bin_symbol.c_shift,
          u_shift: prep_bin_symbol.u_shift,
          hdr: prep_bin_symbol.hdr,
          erase: prep_bin_symbol.erase
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[STAGES-2:0], coef_valid};
  end

  always_ff @(posedge clk) begin
    if (coef_valid) begin
      stage_first[0] <= (coef_index == '0);
      stage_last[0]  <= (coef_index == INDEX_W'(NUM_DATA_BINS - 1));
      stage_bin[0]   <= coef_bin;
    end
    for (int s = 1; s < STAGES; s++) begin
      if (stage_valid[s-1]) begin
        stage_first[s] <= stage_first[s-1];
        stage_last[s]  <= stage_last[s-1];
      end
    end
    if (stage_valid[CONTEXT_STAGE-1]) side[CONTEXT_STAGE] <= side_in;
    for (int s = CONTEXT_STAGE + 1; s < STAGES; s++) begin
      if (stage_valid[s-1]) side[s] <= side[s-1];
    end
    for (int s = 1; s < BIN_STAGES; s++) begin
      if (stage_valid[s-1]) stage_bin[s] <= stage_bin[s-1];
    end
    if (stage_valid[BIN_STAGES-1]) begin
      bin_g_re_g2 <= '{re: stage_bin[BIN_STAGES-1].re, im: stage_bin[BIN_STAGES-1].im};
      bin_g_im_g2 <= '{re: stage_bin[BIN_STAGES-1].re, im: stage_bin[BIN_STAGES-1].im};
    end
  end

  // Interpolation 1: coefficient times pilot, in four parts, on the halves of the coefficient and of
  // the pilot. Each part is formed at the width it can reach, which keeps its carry chain short.
  localparam int COEF_LOW_W = 8;
  localparam int COEF_HIGH_W = EQ_COEF_W - COEF_LOW_W;
  localparam int QUARTER_W = COEF_HIGH_W + LOW_W + 1;
  localparam int ROUND_W = EQ_COEF_FRAC;
  localparam int SUM_LOW_W = ROUND_W + 2;
  localparam int TOTAL_LOW_W = SUM_LOW_W + 4;

  typedef struct packed {
    logic signed [QUARTER_W-1:0] high_high;
    logic signed [QUARTER_W-1:0] high_low;
    logic signed [QUARTER_W-1:0] low_high;
    logic signed [QUARTER_W-1:0] low_low;
  } interp_parts_t;

  // The first copy of the coefficient serves the parts with the high half of the pilot, the second
  // those with its low half
  function automatic interp_parts_t interp_parts(input logic [EQ_COEF_W-1:0] coef_for_high,
                                                 input logic [EQ_COEF_W-1:0] coef_for_low,
                                                 input logic signed [EQ_PM_W-1:0] pilot);
    logic signed   [PM_HIGH_W-1:0] pilot_high;
    logic signed   [      LOW_W:0] pilot_low;
    interp_parts_t                 parts;
    pilot_high = PM_HIGH_W'(pilot >>> LOW_W);
    pilot_low = low_part(pilot[LOW_W-1:0]);
    parts.high_high = $signed(coef_for_high[EQ_COEF_W-1:COEF_LOW_W]) * pilot_high;
    parts.low_high = $signed({1'b0, coef_for_high[COEF_LOW_W-1:0]}) * pilot_high;
    parts.high_low = $signed(coef_for_low[EQ_COEF_W-1:COEF_LOW_W]) * pilot_low;
    parts.low_low = $signed({1'b0, coef_for_low[COEF_LOW_W-1:0]}) * pilot_low;
    return parts;
  endfunction

  interp_parts_t prod_rr_i1[NUM_PILOTS];
  interp_parts_t prod_ii_i1[NUM_PILOTS];
  interp_parts_t prod_ri_i1[NUM_PILOTS];
  interp_parts_t prod_ir_i1[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (coef_valid) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        prod_rr_i1[p] <= interp_parts(
            coef_re_for_re[p][1], coef_re_for_re[p][0], prep_bin_pilot[p].re
        );
        prod_ri_i1[p] <= interp_parts(
            coef_re_for_im[p][1], coef_re_for_im[p][0], prep_bin_pilot[p].im
        );
        prod_ii_i1[p] <= interp_parts(
            coef_im_for_im[p][1], coef_im_for_im[p][0], prep_bin_pilot_im[p].im
        );
        prod_ir_i1[p] <= interp_parts(
            coef_im_for_re[p][1], coef_im_for_re[p][0], prep_bin_pilot_im[p].re
        );
      end
    end
  end

  // Interpolation 2: each product's parts at their places, in two halves of their bits. The low
  // ROUND_W bits of the parts, which the rounding drops, are summed with their carries, and the rest
  // of the parts on their own, so the carries join the rest only in the last step. The high half is
  // kept modulo 2^EQ_H_W, which is all that the channel estimate keeps of it.
  typedef struct packed {
    logic [SUM_LOW_W-1:0] low;
    logic [   EQ_H_W-1:0] high;
  } interp_sum_t;

  function automatic interp_sum_t interp_join(input interp_parts_t parts);
    logic signed [PILOT_SUM_W-1:0] place[4];
    interp_sum_t                   sum;
    place[0] = PILOT_SUM_W'(parts.high_high) <<< (COEF_LOW_W + LOW_W);
    place[1] = PILOT_SUM_W'(parts.high_low) <<< COEF_LOW_W;
    place[2] = PILOT_SUM_W'(parts.low_high) <<< LOW_W;
    place[3] = PILOT_SUM_W'(parts.low_low);
    sum = '0;
    for (int part = 0; part < 4; part++) begin
      sum.low  = sum.low + SUM_LOW_W'(place[part][ROUND_W-1:0]);
      sum.high = sum.high + EQ_H_W'(place[part] >>> ROUND_W);
    end
    return sum;
  endfunction

  interp_sum_t pilot_rr_i2[NUM_PILOTS];
  interp_sum_t pilot_ii_i2[NUM_PILOTS];
  interp_sum_t pilot_ri_i2[NUM_PILOTS];
  interp_sum_t pilot_ir_i2[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        pilot_rr_i2[p] <= interp_join(prod_rr_i1[p]);
        pilot_ii_i2[p] <= interp_join(prod_ii_i1[p]);
        pilot_ri_i2[p] <= interp_join(prod_ri_i1[p]);
        pilot_ir_i2[p] <= interp_join(prod_ir_i1[p]);
      end
    end
  end

  // Interpolation 3: complex products summed over the pilots, still in two halves
  logic signed [TOTAL_LOW_W-1:0] total_low_re_i3;
  logic signed [TOTAL_LOW_W-1:0] total_low_im_i3;
  logic        [     EQ_H_W-1:0] total_high_re_i3;
  logic        [     EQ_H_W-1:0] total_high_im_i3;
  logic signed [TOTAL_LOW_W-1:0] total_low_re;
  logic signed [TOTAL_LOW_W-1:0] total_low_im;
  logic        [     EQ_H_W-1:0] total_high_re;
  logic        [     EQ_H_W-1:0] total_high_im;

  always_comb begin
    total_low_re  = '0;
    total_low_im  = '0;
    total_high_re = '0;
    total_high_im = '0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      total_low_re = total_low_re + TOTAL_LOW_W'(pilot_rr_i2[p].low) -
          TOTAL_LOW_W'(pilot_ii_i2[p].low);
      total_low_im = total_low_im + TOTAL_LOW_W'(pilot_ri_i2[p].low) +
          TOTAL_LOW_W'(pilot_ir_i2[p].low);
      total_high_re = total_high_re + pilot_rr_i2[p].high - pilot_ii_i2[p].high;
      total_high_im = total_high_im + pilot_ri_i2[p].high + pilot_ir_i2[p].high;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      total_low_re_i3  <= total_low_re;
      total_low_im_i3  <= total_low_im;
      total_high_re_i3 <= total_high_re;
      total_high_im_i3 <= total_high_im;
    end
  end

  // Interpolation 4: channel estimate, rounded half up. The low half adds its carries to the high
  // half, and its bit below them rounds.
  logic signed [EQ_H_W-1:0] h_re_i4;
  logic signed [EQ_H_W-1:0] h_im_i4;

  function automatic logic [EQ_H_W-1:0] rounded(input logic [EQ_H_W-1:0] high,
                                                input logic signed [TOTAL_LOW_W-1:0] low);
    return high + EQ_H_W'(low >>> ROUND_W) + EQ_H_W'(low[ROUND_W-1]);
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      h_re_i4 <= rounded(total_high_re_i3, total_low_re_i3);
      h_im_i4 <= rounded(total_high_im_i3, total_low_im_i3);
    end
  end

  assign bin_track_channel = '{re: h_re_i4, im: h_im_i4};

  // Blend 1: difference to the tracked channel
  logic signed [EQ_H_W:0] blend_diff_re_b1;
  logic signed [EQ_H_W:0] blend_diff_im_b1;
  blx_eq_track_t          turned_b1;
  blx_eq_track_t          pilot_b1;
  logic                   blend_b1;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      blend_diff_re_b1 <= (EQ_H_W + 1)'(h_re_i4) - (EQ_H_W + 1)'(track_bin_turned.re);
      blend_diff_im_b1 <= (EQ_H_W + 1)'(h_im_i4) - (EQ_H_W + 1)'(track_bin_turned.im);
      turned_b1        <= track_bin_turned;
      pilot_b1         <= '{re: h_re_i4, im: h_im_i4};
      blend_b1         <= track_bin_blend;
    end
  end

  // Blend 2: H_b = G_t + (H - G_t) / 2, which lies between the two and needs no saturation
  logic signed [EQ_H_W-1:0] h_re_b2;
  logic signed [EQ_H_W-1:0] h_im_b2;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      h_re_b2 <= blend_b1 ? turned_b1.re + EQ_H_W'(blend_diff_re_b1 >>> 1) : pilot_b1.re;
      h_im_b2 <= blend_b1 ? turned_b1.im + EQ_H_W'(blend_diff_im_b1 >>> 1) : pilot_b1.im;
    end
  end

  // Weight 1: H times the noise reciprocal, in four parts, on the halves of H and of the reciprocal
  // The reciprocal is taken straight from the estimator's register, which holds it from this stage of
  // the symbol's first bin until this stage of its last.
  localparam int WEIGHT_PART_W = LOW_W + RECIP_LOW_W + 1;

  typedef struct packed {
    logic signed [WEIGHT_PART_W-1:0] high_high;
    logic signed [WEIGHT_PART_W-1:0] high_low;
    logic signed [WEIGHT_PART_W-1:0] low_high;
    logic signed [WEIGHT_PART_W-1:0] low_low;
  } weight_parts_t;

  function automatic weight_parts_t weight_parts(input logic signed [EQ_H_W-1:0] h,
                                                 input logic [EQ_RECIP_W-1:0] recip);
    logic signed   [ H_HIGH_W-1:0] h_high;
    logic signed   [      LOW_W:0] h_low;
    logic signed   [RECIP_LOW_W:0] recip_high;
    logic signed   [RECIP_LOW_W:0] recip_low;
    weight_parts_t                 parts;
    h_high = H_HIGH_W'(h >>> LOW_W);
    h_low = low_part(h[LOW_W-1:0]);
    recip_high = $signed({1'b0, recip[EQ_RECIP_W-1:RECIP_LOW_W]});
    recip_low = $signed({1'b0, recip[RECIP_LOW_W-1:0]});
    parts.high_high = h_high * recip_high;
    parts.high_low = h_high * recip_low;
    parts.low_high = h_low * recip_high;
    parts.low_low = h_low * recip_low;
    return parts;
  endfunction

  weight_parts_t              weight_re_g1;
  weight_parts_t              weight_im_g1;
  logic signed   [EQ_H_W-1:0] h_re_g1;
  logic signed   [EQ_H_W-1:0] h_im_g1;

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      weight_re_g1 <= weight_parts(h_re_b2, prep_bin_symbol.recip);
      weight_im_g1 <= weight_parts(h_im_b2, prep_bin_recip_im);
      h_re_g1      <= h_re_b2;
      h_im_g1      <= h_im_b2;
    end
  end

  // Weight 2: G = H y / 2^15, rounded half up
  logic signed [WEIGHT_SUM_W-1:0]             weight_re_round;
  logic signed [WEIGHT_SUM_W-1:0]             weight_im_round;
  logic signed [      EQ_H_W-1:0]             g_re;
  logic signed [      EQ_H_W-1:0]             g_im;
  // Two copies of G for the CSI products
  (* keep *)logic        [       PARTS-1:0][EQ_H_W-1:0] g_re_csi_g2;
  (* keep *)logic        [       PARTS-1:0][EQ_H_W-1:0] g_im_csi_g2;
  // One copy of G for each signal product that reads it
  (* keep *)logic        [       PARTS-1:0][EQ_H_W-1:0] g_re_sig_g2;
  (* keep *)logic        [       PARTS-1:0][EQ_H_W-1:0] g_im_sig_g2;
  logic signed [      EQ_H_W-1:0]             h_re_g2;
  logic signed [      EQ_H_W-1:0]             h_im_g2;

  function automatic logic signed [WEIGHT_SUM_W-1:0] weight_round(input weight_parts_t parts);
    return (WEIGHT_SUM_W'(parts.high_high) <<< (LOW_W + RECIP_LOW_W)) +
        (WEIGHT_SUM_W'(parts.high_low) <<< LOW_W) + (WEIGHT_SUM_W'(parts.low_high) <<< RECIP_LOW_W) +
        WEIGHT_SUM_W'(parts.low_low) + WEIGHT_SUM_W'(1 <<< (EQ_RECIP_FRAC - 1));
  endfunction

  assign weight_re_round = weight_round(weight_re_g1);
  assign weight_im_round = weight_round(weight_im_g1);

  assign g_re = EQ_H_W'(weight_re_round >>> EQ_RECIP_FRAC);
  assign g_im = EQ_H_W'(weight_im_round >>> EQ_RECIP_FRAC);

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      g_re_csi_g2 <= {PARTS{g_re}};
      g_im_csi_g2 <= {PARTS{g_im}};
      g_re_sig_g2 <= {PARTS{g_re}};
      g_im_sig_g2 <= {PARTS{g_im}};
      h_re_g2 <= h_re_g1;
      h_im_g2 <= h_im_g1;
    end
  end

  // Products 1: the CSI products on the halves of G and H, with the high half of both, the two cross
  // parts and the low halves of both, the last summed over the two components. The signal products
  // in four parts, on the halves of the data bin and of G.
  localparam int CSI_HIGH_W = 2 * H_HIGH_W;
  localparam int CSI_CROSS_W = H_HIGH_W + LOW_W + 2;
  localparam int CSI_LOW_SUM_W = 2 * LOW_W + 1;
  localparam int BIN_LOW_W = BIN_W / 2;
  localparam int SIG_QUARTER_W = BIN_LOW_W + LOW_W + 2;

  typedef struct packed {
    logic signed [SIG_QUARTER_W-1:0] high_high;
    logic signed [SIG_QUARTER_W-1:0] high_low;
    logic signed [SIG_QUARTER_W-1:0] low_high;
    logic signed [SIG_QUARTER_W-1:0] low_low;
  } sig_parts_t;

  function automatic sig_parts_t sig_parts(input logic signed [BIN_W-1:0] value,
                                           input logic [EQ_H_W-1:0] g);
    logic signed [BIN_W-BIN_LOW_W-1:0] value_high;
    logic signed [        BIN_LOW_W:0] value_low;
    logic signed [       H_HIGH_W-1:0] g_high;
    logic signed [            LOW_W:0] g_low;
    sig_parts_t                        parts;
    value_high = (BIN_W - BIN_LOW_W)'(value >>> BIN_LOW_W);
    value_low = $signed({1'b0, value[BIN_LOW_W-1:0]});
    g_high = $signed(g[EQ_H_W-1:LOW_W]);
    g_low = low_part(g[LOW_W-1:0]);
    parts.high_high = value_high * g_high;
    parts.high_low = value_high * g_low;
    parts.low_high = value_low * g_high;
    parts.low_low = value_low * g_low;
    return parts;
  endfunction

  logic signed [   CSI_HIGH_W-1:0] csi_re_hi_p1;
  logic signed [   CSI_HIGH_W-1:0] csi_im_hi_p1;
  logic signed [  CSI_CROSS_W-1:0] csi_re_mid_p1;
  logic signed [  CSI_CROSS_W-1:0] csi_im_mid_p1;
  logic        [CSI_LOW_SUM_W-1:0] csi_lo_p1;
  sig_parts_t                      sig_rr_p1;
  sig_parts_t                      sig_ii_p1;
  sig_parts_t                      sig_ri_p1;
  sig_parts_t                      sig_ir_p1;

  // Sum of the two cross parts of one component. Each copy of G gives its high half to one product
  // and its low half to another.
  function automatic logic signed [CSI_CROSS_W-1:0] csi_cross(
      input logic signed [H_HIGH_W-1:0] g_high, input logic [LOW_W-1:0] g_low,
      input logic signed [H_HIGH_W-1:0] h_high, input logic [LOW_W-1:0] h_low);
    return g_high * low_part(h_low) + low_part(g_low) * h_high;
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      csi_re_hi_p1 <= $signed(g_re_csi_g2[1][EQ_H_W-1:LOW_W]) * $signed(h_re_g2[EQ_H_W-1:LOW_W]);
      csi_im_hi_p1 <= $signed(g_im_csi_g2[1][EQ_H_W-1:LOW_W]) * $signed(h_im_g2[EQ_H_W-1:LOW_W]);
      csi_re_mid_p1 <= csi_cross(
          g_re_csi_g2[0][EQ_H_W-1:LOW_W],
          g_re_csi_g2[1][LOW_W-1:0],
          h_re_g2[EQ_H_W-1:LOW_W],
          h_re_g2[LOW_W-1:0]
      );
      csi_im_mid_p1 <= csi_cross(
          g_im_csi_g2[0][EQ_H_W-1:LOW_W],
          g_im_csi_g2[1][LOW_W-1:0],
          h_im_g2[EQ_H_W-1:LOW_W],
          h_im_g2[LOW_W-1:0]
      );
      csi_lo_p1 <= CSI_LOW_SUM_W'(g_re_csi_g2[0][LOW_W-1:0] * h_re_g2[LOW_W-1:0]) +
          CSI_LOW_SUM_W'(g_im_csi_g2[0][LOW_W-1:0] * h_im_g2[LOW_W-1:0]);
      sig_rr_p1 <= sig_parts(bin_g_re_g2.re, g_re_sig_g2[0]);
      sig_ii_p1 <= sig_parts(bin_g_im_g2.im, g_im_sig_g2[1]);
      sig_ri_p1 <= sig_parts(bin_g_re_g2.im, g_re_sig_g2[1]);
      sig_ir_p1 <= sig_parts(bin_g_im_g2.re, g_im_sig_g2[0]);
    end
  end

  // Products 2: c_int = Re(conj(G) H), and u_int = conj(G) Y in two halves of its bits. The low
  // SIG_LOW_W bits of the signal parts are summed with their carries, and the rest of the parts on
  // their own. The next stage joins them, where the signal otherwise only waits.
  localparam int SIG_LOW_W = BIN_LOW_W + LOW_W;
  localparam int SIG_LOW_SUM_W = SIG_LOW_W + 4;
  localparam int SIG_HIGH_W = EQ_UINT_W - SIG_LOW_W;

  typedef struct packed {
    logic signed [SIG_LOW_SUM_W-1:0] low;
    logic [SIG_HIGH_W-1:0]           high;
  } sig_sum_t;

  function automatic sig_sum_t sig_sum(input sig_parts_t first, input sig_parts_t second,
                                       input logic add_second);
    logic signed [SIG_SUM_W-1:0] place[2][4];
    sig_sum_t                    sum;
    for (int operand = 0; operand < 2; operand++) begin
      sig_parts_t parts;
      parts = (operand == 0) ? first : second;
      place[operand][0] = SIG_SUM_W'(parts.high_high) <<< (BIN_LOW_W + LOW_W);
      place[operand][1] = SIG_SUM_W'(parts.high_low) <<< BIN_LOW_W;
      place[operand][2] = SIG_SUM_W'(parts.low_high) <<< LOW_W;
      place[operand][3] = SIG_SUM_W'(parts.low_low);
    end
    sum = '0;
    for (int part = 0; part < 4; part++) begin
      sum.low  = sum.low + $signed({4'b0, place[0][part][SIG_LOW_W-1:0]});
      sum.high = sum.high + SIG_HIGH_W'(place[0][part] >>> SIG_LOW_W);
      if (add_second) begin
        sum.low  = sum.low + $signed({4'b0, place[1][part][SIG_LOW_W-1:0]});
        sum.high = sum.high + SIG_HIGH_W'(place[1][part] >>> SIG_LOW_W);
      end else begin
        sum.low  = sum.low - $signed({4'b0, place[1][part][SIG_LOW_W-1:0]});
        sum.high = sum.high - SIG_HIGH_W'(place[1][part] >>> SIG_LOW_W);
      end
    end
    return sum;
  endfunction

  logic     [EQ_CINT_W-1:0] c_int_p2;
  sig_sum_t                 u_re_p2;
  sig_sum_t                 u_im_p2;

  // G has the sign of H or is zero in each component, so both products are never negative.
  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      c_int_p2 <= EQ_CINT_W'((CSI_SUM_W'(csi_re_hi_p1) <<< (2 * LOW_W)) +
          (CSI_SUM_W'(csi_im_hi_p1) <<< (2 * LOW_W)) + (CSI_SUM_W'(csi_re_mid_p1) <<< LOW_W) +
          (CSI_SUM_W'(csi_im_mid_p1) <<< LOW_W) + CSI_SUM_W'(csi_lo_p1));
      u_re_p2 <= sig_sum(sig_rr_p1, sig_ii_p1, 1'b1);
      u_im_p2 <= sig_sum(sig_ri_p1, sig_ir_p1, 1'b0);
    end
  end

  // Scale 1: joint scale-down and the final shifts. Each move is also kept negated for the right shift,
  // and the signal's moves in one copy for each component.
  logic        [ EQ_CINT_W-1:0]                 c_int_f1;
  logic signed [ EQ_UINT_W-1:0]                 u_re_f1;
  logic signed [ EQ_UINT_W-1:0]                 u_im_f1;
  logic        [EQ_SCALE_W-1:0]                 scale_f1;
  logic signed [EQ_SHIFT_W-1:0]                 c_move_f1;
  logic        [EQ_SHIFT_W-1:0]                 c_back_f1;
  logic signed [  EQ_SHIFT_W:0]                 excess;
  logic        [EQ_SCALE_W-1:0]                 scale;
  logic signed [EQ_SHIFT_W-1:0]                 u_move;
  logic        [EQ_SHIFT_W-1:0]                 u_back;

  (* keep *)logic        [     PARTS-1:0][EQ_SHIFT_W-1:0] u_move_f1;
  (* keep *)logic        [     PARTS-1:0][EQ_SHIFT_W-1:0] u_back_f1;

  assign excess = (EQ_SHIFT_W + 1)'($signed(
      {1'b0, eq_bitlen(64'(c_int_p2))}
  )) + (EQ_SHIFT_W + 1)'(side[9].c_shift) - (EQ_SHIFT_W + 1)'(EQ_TERM_C_LIMIT_BITS);
  assign scale = (excess > 0) ? EQ_SCALE_W'(excess) : '0;
  assign u_move = side[9].u_shift - EQ_SHIFT_W'(scale) + EQ_SHIFT_W'(1);
  assign u_back = EQ_SHIFT_W'(scale) - side[9].u_shift - EQ_SHIFT_W'(1);

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      c_int_f1 <= c_int_p2;
      u_re_f1 <= {
        u_re_p2.high + SIG_HIGH_W'(u_re_p2.low >>> SIG_LOW_W), u_re_p2.low[SIG_LOW_W-1:0]
      };
      u_im_f1 <= {
        u_im_p2.high + SIG_HIGH_W'(u_im_p2.low >>> SIG_LOW_W), u_im_p2.low[SIG_LOW_W-1:0]
      };
      scale_f1 <= scale;
      c_move_f1 <= side[9].c_shift - EQ_SHIFT_W'(scale) + EQ_SHIFT_W'(1);
      c_back_f1 <= EQ_SHIFT_W'(scale) - side[9].c_shift - EQ_SHIFT_W'(1);
      u_move_f1 <= {PARTS{u_move}};
      u_back_f1 <= {PARTS{u_back}};
    end
  end

  // Scale 2: shift to one fraction bit more than needed, saturating. A negative move shifts right by
  // its negation, which is back.
  function automatic logic signed [SHIFT_WIDE_W-1:0] shift_by(
      input logic signed [SHIFT_WIDE_W-1:0] value, input logic signed [EQ_SHIFT_W-1:0] move,
      input logic [EQ_SHIFT_W-1:0] back);
    if (move >= 0) return value <<< move;
    return value >>> back;
  endfunction

  function automatic logic signed [U_PRE_W-1:0] clamp_u(
      input logic signed [SHIFT_WIDE_W-1:0] value);
    localparam logic signed [SHIFT_WIDE_W-1:0] Max = (64'sd1 <<< EQ_TERM_U_W) - 64'sd2;
    localparam logic signed [SHIFT_WIDE_W-1:0] Min = -(64'sd1 <<< EQ_TERM_U_W);
    if (value > Max) return U_PRE_W'(Max);
    if (value < Min) return U_PRE_W'(Min);
    return U_PRE_W'(value);
  endfunction

  logic        [   C_PRE_W-1:0] c_pre_f2;
  logic signed [   U_PRE_W-1:0] u_re_pre_f2;
  logic signed [   U_PRE_W-1:0] u_im_pre_f2;
  logic        [EQ_SCALE_W-1:0] scale_f2;

  // The left move is bounded by the scale-down, so c never overflows here.
  always_ff @(posedge clk) begin
    if (stage_valid[10]) begin
      c_pre_f2    <= C_PRE_W'(shift_by(SHIFT_WIDE_W'(c_int_f1), c_move_f1, c_back_f1));
      u_re_pre_f2 <= clamp_u(shift_by(64'(u_re_f1), u_move_f1[0], u_back_f1[0]));
      u_im_pre_f2 <= clamp_u(shift_by(64'(u_im_f1), u_move_f1[1], u_back_f1[1]));
      scale_f2    <= scale_f1;
    end
  end

  // Scale 3: round half up and drop the extra bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bin_term_valid <= 1'b0;
    else bin_term_valid <= stage_valid[11];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[11]) begin
      bin_term.csi     <= EQ_TERM_C_W'((c_pre_f2 + 1'b1) >> 1);
      bin_term.re      <= EQ_TERM_U_W'((u_re_pre_f2 + U_PRE_W'(1)) >>> 1);
      bin_term.im      <= EQ_TERM_U_W'((u_im_pre_f2 + U_PRE_W'(1)) >>> 1);
      bin_term.scale   <= scale_f2;
      bin_term_first   <= stage_first[STAGES-1];
      bin_term_last    <= stage_last[STAGES-1];
      bin_term_antenna <= side[11].antenna;
      bin_term_hdr     <= side[11].hdr;
      bin_term_erase   <= side[11].erase;
    end
  end

endmodule
