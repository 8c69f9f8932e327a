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

  // Each wide multiply is split into two partial products on a low part of LOW_W bits of one operand.
  // The partial products are added in the stage after, together with the sum that stage already forms.
  localparam int LOW_W = 9;
  localparam int PM_HIGH_W = EQ_PM_W - LOW_W + 1;
  localparam int PARTS = 2;
  localparam int PILOT_PART_W = EQ_COEF_W + LOW_W + 1;
  localparam int INTERP_HIGH_W = EQ_COEF_W + EQ_PM_W - LOW_W;
  localparam int INTERP_LOW_W = EQ_COEF_W + LOW_W;
  localparam int H_LOW_W = EQ_H_W + LOW_W;
  localparam int PILOT_SUM_W = EQ_COEF_W + EQ_PM_W + 1;
  localparam int PAIR_SUM_W = PILOT_SUM_W + 1;
  localparam int TOTAL_W = PILOT_SUM_W + 2;
  // The weight splits the reciprocal into two halves of equal width
  localparam int RECIP_LOW_W = EQ_RECIP_W / 2;
  localparam int RECIP_HIGH_W = EQ_RECIP_W - RECIP_LOW_W + 1;
  localparam int WEIGHT_PART_W = EQ_H_W + RECIP_LOW_W + 1;
  localparam int WEIGHT_SUM_W = EQ_H_W + EQ_RECIP_W + 1;
  localparam int H_HIGH_W = EQ_H_W - LOW_W;
  localparam int CSI_PART_W = EQ_H_W + LOW_W + 1;
  localparam int CSI_SUM_W = EQ_CINT_W + 1;
  localparam int SIG_EXACT_W = BIN_W + LOW_W;
  localparam int SIG_PART_W = EQ_H_W + LOW_W + 1;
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

  // Interpolation 1: coefficient times pilot, in two parts of the pilot
  // Each part is formed at the width it can reach, which keeps its carry chain short
  function automatic logic signed [INTERP_HIGH_W-1:0] interp_high(
      input logic signed [EQ_COEF_W-1:0] coef, input logic signed [EQ_PM_W-1:0] pilot);
    return coef * PM_HIGH_W'(pilot >>> LOW_W);
  endfunction

  function automatic logic signed [INTERP_LOW_W-1:0] interp_low(
      input logic signed [EQ_COEF_W-1:0] coef, input logic [LOW_W-1:0] part);
    return coef * low_part(part);
  endfunction

  // The signal products are split on G, which leaves both parts narrower than a split on the bin
  function automatic logic signed [SIG_EXACT_W-1:0] sig_high(input logic signed [BIN_W-1:0] value,
                                                             input logic signed [EQ_H_W-1:0] g);
    return value * (EQ_H_W - LOW_W)'(g >>> LOW_W);
  endfunction

  function automatic logic signed [SIG_EXACT_W-1:0] sig_low(input logic signed [BIN_W-1:0] value,
                                                            input logic [LOW_W-1:0] part);
    return value * low_part(part);
  endfunction

  function automatic logic signed [H_LOW_W-1:0] h_low(input logic signed [EQ_H_W-1:0] value,
                                                      input logic [LOW_W-1:0] part);
    return value * low_part(part);
  endfunction

  function automatic logic signed [WEIGHT_PART_W-1:0] weight_low(
      input logic signed [EQ_H_W-1:0] value, input logic [RECIP_LOW_W-1:0] part);
    return value * $signed({1'b0, part});
  endfunction

  logic signed [PILOT_PART_W-1:0] prod_rr_hi_i1[NUM_PILOTS];
  logic signed [PILOT_PART_W-1:0] prod_ii_hi_i1[NUM_PILOTS];
  logic signed [PILOT_PART_W-1:0] prod_ri_hi_i1[NUM_PILOTS];
  logic signed [PILOT_PART_W-1:0] prod_ir_hi_i1[NUM_PILOTS];
  logic signed [PILOT_PART_W-1:0] prod_rr_lo_i1[NUM_PILOTS];
  logic signed [PILOT_PART_W-1:0] prod_ii_lo_i1[NUM_PILOTS];
  logic signed [PILOT_PART_W-1:0] prod_ri_lo_i1[NUM_PILOTS];
  logic signed [PILOT_PART_W-1:0] prod_ir_lo_i1[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (coef_valid) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        prod_rr_hi_i1[p] <= PILOT_PART_W'(interp_high(coef_re_for_re[p][1], prep_bin_pilot[p].re));
        prod_ri_hi_i1[p] <= PILOT_PART_W'(interp_high(coef_re_for_im[p][1], prep_bin_pilot[p].im));
        prod_ii_hi_i1[p] <= PILOT_PART_W'(interp_high(
            coef_im_for_im[p][1], prep_bin_pilot_im[p].im
        ));
        prod_ir_hi_i1[p] <= PILOT_PART_W'(interp_high(
            coef_im_for_re[p][1], prep_bin_pilot_im[p].re
        ));
        prod_rr_lo_i1[p] <= PILOT_PART_W'(interp_low(
            coef_re_for_re[p][0], prep_bin_pilot[p].re[LOW_W-1:0]
        ));
        prod_ri_lo_i1[p] <= PILOT_PART_W'(interp_low(
            coef_re_for_im[p][0], prep_bin_pilot[p].im[LOW_W-1:0]
        ));
        prod_ii_lo_i1[p] <= PILOT_PART_W'(interp_low(
            coef_im_for_im[p][0], prep_bin_pilot_im[p].im[LOW_W-1:0]
        ));
        prod_ir_lo_i1[p] <= PILOT_PART_W'(interp_low(
            coef_im_for_re[p][0], prep_bin_pilot_im[p].re[LOW_W-1:0]
        ));
      end
    end
  end

  // Interpolation 2: complex products
  function automatic logic signed [PILOT_SUM_W-1:0] join_pilot(
      input logic signed [PILOT_PART_W-1:0] high, input logic signed [PILOT_PART_W-1:0] low);
    return (PILOT_SUM_W'(high) <<< LOW_W) + PILOT_SUM_W'(low);
  endfunction

  logic signed [PILOT_SUM_W-1:0] pilot_re_i2[NUM_PILOTS];
  logic signed [PILOT_SUM_W-1:0] pilot_im_i2[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        pilot_re_i2[p] <= join_pilot(
            prod_rr_hi_i1[p], prod_rr_lo_i1[p]
        ) - join_pilot(
            prod_ii_hi_i1[p], prod_ii_lo_i1[p]
        );
        pilot_im_i2[p] <= join_pilot(
            prod_ri_hi_i1[p], prod_ri_lo_i1[p]
        ) + join_pilot(
            prod_ir_hi_i1[p], prod_ir_lo_i1[p]
        );
      end
    end
  end

  // Interpolation 3: pairs
  logic signed [PAIR_SUM_W-1:0] pair_re_i3[2];
  logic signed [PAIR_SUM_W-1:0] pair_im_i3[2];

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int h = 0; h < 2; h++) begin
        pair_re_i3[h] <= PAIR_SUM_W'(pilot_re_i2[2*h]) + PAIR_SUM_W'(pilot_re_i2[2*h+1]);
        pair_im_i3[h] <= PAIR_SUM_W'(pilot_im_i2[2*h]) + PAIR_SUM_W'(pilot_im_i2[2*h+1]);
      end
    end
  end

  // Interpolation 4: channel estimate, rounded half up
  logic signed [TOTAL_W-1:0] total_re;
  logic signed [TOTAL_W-1:0] total_im;
  logic signed [ EQ_H_W-1:0] h_re_i4;
  logic signed [ EQ_H_W-1:0] h_im_i4;

  assign total_re = TOTAL_W'(pair_re_i3[0]) + TOTAL_W'(pair_re_i3[1]) +
                    TOTAL_W'(1 <<< (EQ_COEF_FRAC - 1));
  assign total_im = TOTAL_W'(pair_im_i3[0]) + TOTAL_W'(pair_im_i3[1]) +
                    TOTAL_W'(1 <<< (EQ_COEF_FRAC - 1));

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      h_re_i4 <= EQ_H_W'(total_re >>> EQ_COEF_FRAC);
      h_im_i4 <= EQ_H_W'(total_im >>> EQ_COEF_FRAC);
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

  // Weight 1: H times the noise reciprocal, in two parts of the reciprocal
  // The reciprocal is taken straight from the estimator's register, which holds it from this stage of
  // the symbol's first bin until this stage of its last.
  logic signed [WEIGHT_PART_W-1:0] weight_re_hi_g1;
  logic signed [WEIGHT_PART_W-1:0] weight_im_hi_g1;
  logic signed [WEIGHT_PART_W-1:0] weight_re_lo_g1;
  logic signed [WEIGHT_PART_W-1:0] weight_im_lo_g1;
  logic signed [       EQ_H_W-1:0] h_re_g1;
  logic signed [       EQ_H_W-1:0] h_im_g1;
  logic signed [ RECIP_HIGH_W-1:0] recip_re_high;
  logic signed [ RECIP_HIGH_W-1:0] recip_im_high;

  assign recip_re_high = $signed({1'b0, prep_bin_symbol.recip[EQ_RECIP_W-1:RECIP_LOW_W]});
  assign recip_im_high = $signed({1'b0, prep_bin_recip_im[EQ_RECIP_W-1:RECIP_LOW_W]});

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      weight_re_hi_g1 <= h_re_b2 * recip_re_high;
      weight_im_hi_g1 <= h_im_b2 * recip_im_high;
      weight_re_lo_g1 <= weight_low(h_re_b2, prep_bin_symbol.recip[RECIP_LOW_W-1:0]);
      weight_im_lo_g1 <= weight_low(h_im_b2, prep_bin_recip_im[RECIP_LOW_W-1:0]);
      h_re_g1         <= h_re_b2;
      h_im_g1         <= h_im_b2;
    end
  end

  // Weight 2: G = H y / 2^15, rounded half up
  logic signed [WEIGHT_SUM_W-1:0]             weight_re_round;
  logic signed [WEIGHT_SUM_W-1:0]             weight_im_round;
  logic signed [      EQ_H_W-1:0]             g_re;
  logic signed [      EQ_H_W-1:0]             g_im;
  // One copy of G for each part of the CSI products
  (* keep *)logic        [       PARTS-1:0][EQ_H_W-1:0] g_re_csi_g2;
  (* keep *)logic        [       PARTS-1:0][EQ_H_W-1:0] g_im_csi_g2;
  // One copy of G for each signal product that reads it
  (* keep *)logic        [       PARTS-1:0][EQ_H_W-1:0] g_re_sig_g2;
  (* keep *)logic        [       PARTS-1:0][EQ_H_W-1:0] g_im_sig_g2;
  logic signed [      EQ_H_W-1:0]             h_re_g2;
  logic signed [      EQ_H_W-1:0]             h_im_g2;

  assign weight_re_round = (WEIGHT_SUM_W'(weight_re_hi_g1) <<< RECIP_LOW_W) +
                           WEIGHT_SUM_W'(weight_re_lo_g1) +
                           WEIGHT_SUM_W'(1 <<< (EQ_RECIP_FRAC - 1));
  assign weight_im_round = (WEIGHT_SUM_W'(weight_im_hi_g1) <<< RECIP_LOW_W) +
                           WEIGHT_SUM_W'(weight_im_lo_g1) +
                           WEIGHT_SUM_W'(1 <<< (EQ_RECIP_FRAC - 1));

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

  // Products 1, each in two parts of H or of the data bin
  logic signed [CSI_PART_W-1:0] csi_re_hi_p1;
  logic signed [CSI_PART_W-1:0] csi_im_hi_p1;
  logic signed [CSI_PART_W-1:0] csi_re_lo_p1;
  logic signed [CSI_PART_W-1:0] csi_im_lo_p1;
  logic signed [SIG_PART_W-1:0] sig_rr_hi_p1;
  logic signed [SIG_PART_W-1:0] sig_ii_hi_p1;
  logic signed [SIG_PART_W-1:0] sig_ri_hi_p1;
  logic signed [SIG_PART_W-1:0] sig_ir_hi_p1;
  logic signed [SIG_PART_W-1:0] sig_rr_lo_p1;
  logic signed [SIG_PART_W-1:0] sig_ii_lo_p1;
  logic signed [SIG_PART_W-1:0] sig_ri_lo_p1;
  logic signed [SIG_PART_W-1:0] sig_ir_lo_p1;

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      csi_re_hi_p1 <= $signed(g_re_csi_g2[1]) * H_HIGH_W'(h_re_g2 >>> LOW_W);
      csi_im_hi_p1 <= $signed(g_im_csi_g2[1]) * H_HIGH_W'(h_im_g2 >>> LOW_W);
      csi_re_lo_p1 <= CSI_PART_W'(h_low(g_re_csi_g2[0], h_re_g2[LOW_W-1:0]));
      csi_im_lo_p1 <= CSI_PART_W'(h_low(g_im_csi_g2[0], h_im_g2[LOW_W-1:0]));
      sig_rr_hi_p1 <= SIG_PART_W'(sig_high(bin_g_re_g2.re, g_re_sig_g2[0]));
      sig_ii_hi_p1 <= SIG_PART_W'(sig_high(bin_g_im_g2.im, g_im_sig_g2[1]));
      sig_ri_hi_p1 <= SIG_PART_W'(sig_high(bin_g_re_g2.im, g_re_sig_g2[1]));
      sig_ir_hi_p1 <= SIG_PART_W'(sig_high(bin_g_im_g2.re, g_im_sig_g2[0]));
      sig_rr_lo_p1 <= SIG_PART_W'(sig_low(bin_g_re_g2.re, g_re_sig_g2[0][LOW_W-1:0]));
      sig_ii_lo_p1 <= SIG_PART_W'(sig_low(bin_g_im_g2.im, g_im_sig_g2[1][LOW_W-1:0]));
      sig_ri_lo_p1 <= SIG_PART_W'(sig_low(bin_g_re_g2.im, g_re_sig_g2[1][LOW_W-1:0]));
      sig_ir_lo_p1 <= SIG_PART_W'(sig_low(bin_g_im_g2.re, g_im_sig_g2[0][LOW_W-1:0]));
    end
  end

  // Products 2: c_int = Re(conj(G) H), u_int = conj(G) Y
  function automatic logic signed [CSI_SUM_W-1:0] join_csi(input logic signed [CSI_PART_W-1:0] high,
                                                           input logic signed [CSI_PART_W-1:0] low);
    return (CSI_SUM_W'(high) <<< LOW_W) + CSI_SUM_W'(low);
  endfunction

  function automatic logic signed [SIG_SUM_W-1:0] join_sig(input logic signed [SIG_PART_W-1:0] high,
                                                           input logic signed [SIG_PART_W-1:0] low);
    return (SIG_SUM_W'(high) <<< LOW_W) + SIG_SUM_W'(low);
  endfunction

  logic        [EQ_CINT_W-1:0] c_int_p2;
  logic signed [EQ_UINT_W-1:0] u_re_p2;
  logic signed [EQ_UINT_W-1:0] u_im_p2;

  // G has the sign of H or is zero in each component, so both products are never negative.
  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      c_int_p2 <= EQ_CINT_W'(join_csi(
          csi_re_hi_p1, csi_re_lo_p1
      ) + join_csi(
          csi_im_hi_p1, csi_im_lo_p1
      ));
      u_re_p2 <= EQ_UINT_W'(join_sig(
          sig_rr_hi_p1, sig_rr_lo_p1
      ) + join_sig(
          sig_ii_hi_p1, sig_ii_lo_p1
      ));
      u_im_p2 <= EQ_UINT_W'(join_sig(
          sig_ri_hi_p1, sig_ri_lo_p1
      ) - join_sig(
          sig_ir_hi_p1, sig_ir_lo_p1
      ));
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
      c_int_f1  <= c_int_p2;
      u_re_f1   <= u_re_p2;
      u_im_f1   <= u_im_p2;
      scale_f1  <= scale;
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
