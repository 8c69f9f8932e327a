// Max-log LLRs and decision error of one equalized bin.
// The MMSE output is z = rho/(rho+1) x + noise, so we scale z by (rho+1) instead of dividing by
// the bias: u = (rho+1) z. The 16-QAM inner/outer threshold then becomes 2 d rho, again without a
// divide, and every LLR is a linear function of u and that threshold, clamped, scaled by one
// constant per modulation and saturated to 6 bits. An erased bin, like a bin without CSI, gets
// zero LLRs but keeps its decision error.
module blx_demap_llr
  import blx_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input blx_eq_bin_t             in_bin,
    input logic                    in_mod16,
    input logic        [TAG_W-1:0] in_tag,

    output logic                        llr_valid,
    output logic [      3:0][LLR_W-1:0] llr,
    output logic [TAG_W-1:0]            llr_tag,

    output logic                energy_valid,
    output logic [2*(EQ_W+1):0] energy,
    output logic [   TAG_W-1:0] energy_tag
);

  localparam int CSI_ONE = 64;
  localparam longint CSI_MAX = (longint'(1) << CSI_W) - 1;
  localparam int WEIGHT_W = CSI_W + 1;
  localparam int WEIGHT_LOW_W = 9;
  localparam int U_W = EQ_W + WEIGHT_W;
  localparam int THR_W = CSI_W + 12;
  localparam int CLAMP_W = 24;
  localparam logic signed [CLAMP_W-1:0] CLAMP_MAX = {1'b0, {(CLAMP_W - 1) {1'b1}}};
  localparam logic signed [CLAMP_W-1:0] CLAMP_MIN = {1'b1, {(CLAMP_W - 1) {1'b0}}};
  localparam int GAIN_SCALE_W = 12;
  localparam int PRODUCT_W = CLAMP_W + GAIN_SCALE_W;
  localparam int LLR_SHIFT = 26;
  localparam int LLR_MAX = 31;
  localparam int BIN_LLRS = 4;

  // 2 d in units of u per unit of csi, d = 1/sqrt(10)
  localparam logic [11:0] THRESHOLD_STEP = 12'd2591;
  // Output scale per modulation: 8/sqrt(2) and 8/sqrt(10) in Q4.8
  localparam logic signed [GAIN_SCALE_W-1:0] SCALE_QPSK = 12'sd1448;
  localparam logic signed [GAIN_SCALE_W-1:0] SCALE_QAM16 = 12'sd648;
  // Constellation points in Q3.12
  localparam logic signed [EQ_W-1:0] POINT_QPSK = 16'sd2896;
  localparam logic signed [EQ_W-1:0] POINT_INNER = 16'sd1295;
  localparam logic signed [EQ_W-1:0] POINT_OUTER = 16'sd3886;

  // The threshold grows with the weight, so the level metric thr - |u| never falls below its
  // value at full-scale z and the largest csi, and 2|u| - thr of the sign metric stays inside u's
  // own width.
  localparam longint INNER_MIN = longint'(THRESHOLD_STEP) * CSI_MAX
      - (longint'(1) << (EQ_W - 1)) * (CSI_MAX + longint'(CSI_ONE));
  localparam int INNER_W = $clog2(-INNER_MIN) + 1;
  localparam int AXIS_W = U_W;

  // Stage 0: the bin, -|z|, the weight rho + 1 and csi against the sign of z
  logic s0_valid;
  logic s0_mod16;
  logic [TAG_W-1:0] s0_tag;
  logic signed [EQ_W-1:0] s0_z_re;
  logic signed [EQ_W-1:0] s0_z_im;
  logic [CSI_W-1:0] s0_csi;
  logic s0_erased;
  logic signed [EQ_W-1:0] s0_level_re;
  logic signed [EQ_W-1:0] s0_level_im;
  // One copy of the weight for each axis of u and of -|u|, so that each bit drives one
  // multiplier
  (* keep *) logic [WEIGHT_W-1:0] s0_weight_re;
  (* keep *) logic [WEIGHT_W-1:0] s0_weight_im;
  (* keep *) logic [WEIGHT_W-1:0] s0_level_weight_re;
  (* keep *) logic [WEIGHT_W-1:0] s0_level_weight_im;
  logic signed [CSI_W:0] s0_csi_re;
  logic signed [CSI_W:0] s0_csi_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s0_mod16 <= in_mod16;
      s0_tag <= in_tag;
      s0_z_re <= in_bin.re;
      s0_z_im <= in_bin.im;
      s0_csi <= in_bin.csi;
      s0_erased <= in_bin.erased;
      s0_level_re <= in_bin.re[EQ_W-1] ? in_bin.re : -in_bin.re;
      s0_level_im <= in_bin.im[EQ_W-1] ? in_bin.im : -in_bin.im;
      s0_weight_re <= WEIGHT_W'(in_bin.csi) + WEIGHT_W'(CSI_ONE);
      s0_weight_im <= WEIGHT_W'(in_bin.csi) + WEIGHT_W'(CSI_ONE);
      s0_level_weight_re <= WEIGHT_W'(in_bin.csi) + WEIGHT_W'(CSI_ONE);
      s0_level_weight_im <= WEIGHT_W'(in_bin.csi) + WEIGHT_W'(CSI_ONE);
      s0_csi_re <= in_bin.re[EQ_W-1] ? $signed({1'b0, in_bin.csi}) : -$signed({1'b0, in_bin.csi});
      s0_csi_im <= in_bin.im[EQ_W-1] ? $signed({1'b0, in_bin.csi}) : -$signed({1'b0, in_bin.csi});
    end
  end

  // Stage 1: u = (rho + 1) z and -|u|, and the threshold, also with the sign against z. -|u| and
  // the signed thresholds come from their own products, so no sum of the next stage waits for a
  // sign select, and -|z| still fits in EQ_W bits. Each product is formed in four pieces on a
  // signed high and an unsigned low half of z or -|z| and two unsigned halves of the weight,
  // because a product on half of the weight missed the clock. Piece 2 v + f takes half v of z and
  // half f of the weight.
  localparam int Z_LOW_W = EQ_W / 2;
  localparam int PIECES = 4;
  localparam int PIECE_W = (EQ_W - Z_LOW_W + 1) + (WEIGHT_LOW_W + 1);

  typedef logic [PIECES-1:0][PIECE_W-1:0] pieces_t;

  function automatic pieces_t times_weight(input logic [EQ_W-1:0] value,
                                           input logic [WEIGHT_W-1:0] weight);
    pieces_t                      result;
    logic signed [EQ_W-Z_LOW_W:0] value_piece;
    logic signed [WEIGHT_LOW_W:0] weight_piece;
    for (int v = 0; v < 2; v++) begin
      for (int f = 0; f < 2; f++) begin
        value_piece = (v == 1) ? (EQ_W - Z_LOW_W + 1)'($signed(value[EQ_W-1:Z_LOW_W])) :
            $signed({1'b0, value[Z_LOW_W-1:0]});
        weight_piece = (f == 1) ? $signed((WEIGHT_LOW_W + 1)'(weight[WEIGHT_W-1:WEIGHT_LOW_W])) :
            $signed({1'b0, weight[WEIGHT_LOW_W-1:0]});
        result[2*v+f] = PIECE_W'(value_piece * weight_piece);
      end
    end
    return result;
  endfunction

  function automatic int piece_shift(input int index);
    return Z_LOW_W * (index / 2) + WEIGHT_LOW_W * (index % 2);
  endfunction

  logic s1_valid;
  logic s1_mod16;
  logic s1_zero_llr;
  logic [TAG_W-1:0] s1_tag;
  pieces_t s1_re;
  pieces_t s1_im;
  pieces_t s1_re_level;
  pieces_t s1_im_level;
  logic [THR_W-1:0] s1_threshold;
  logic signed [THR_W:0] s1_threshold_re;
  logic signed [THR_W:0] s1_threshold_im;
  logic signed [EQ_W-1:0] s1_z_re;
  logic signed [EQ_W-1:0] s1_z_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_mod16 <= s0_mod16;
      s1_zero_llr <= (s0_csi == '0) || s0_erased;
      s1_tag <= s0_tag;
      s1_re <= times_weight(s0_z_re, s0_weight_re);
      s1_im <= times_weight(s0_z_im, s0_weight_im);
      s1_re_level <= times_weight(s0_level_re, s0_level_weight_re);
      s1_im_level <= times_weight(s0_level_im, s0_level_weight_im);
      s1_threshold <= THR_W'(s0_csi) * THR_W'(THRESHOLD_STEP);
      s1_threshold_re <= (THR_W + 1)'(s0_csi_re) * $signed({1'b0, THRESHOLD_STEP});
      s1_threshold_im <= (THR_W + 1)'(s0_csi_im) * $signed({1'b0, THRESHOLD_STEP});
      s1_z_re <= s0_z_re;
      s1_z_im <= s0_z_im;
    end
  end

  // Stage 2: candidate sums per axis
  // Every candidate is summed from its pieces and a threshold in a low part of SPLIT_W bits, with
  // the carries out of it, and a high part that takes no carry. The next stage joins the parts, so
  // neither sum here is longer than about half of u.
  localparam int SPLIT_W = 16;
  localparam int LOW_SUM_W = SPLIT_W + 3;

  typedef struct packed {
    logic signed [AXIS_W-SPLIT_W-1:0]  u_high;
    logic [LOW_SUM_W-1:0]              u_low;
    logic signed [INNER_W-SPLIT_W-1:0] inner_high;
    logic [LOW_SUM_W-1:0]              inner_low;
    logic signed [AXIS_W-SPLIT_W-1:0]  outer_high;
    logic [LOW_SUM_W-1:0]              outer_low;
  } axis_sums_t;

  // u, thr - |u| and 2 u -+ thr, each as a sum of the terms below taken mod 2^AXIS_W
  function automatic axis_sums_t axis_sums(input pieces_t pieces, input pieces_t level_pieces,
                                           input logic [THR_W-1:0] threshold,
                                           input logic signed [THR_W:0] threshold_signed);
    axis_sums_t              sums;
    logic       [AXIS_W-1:0] term;
    term = AXIS_W'(threshold);
    sums.inner_low = LOW_SUM_W'(term[SPLIT_W-1:0]);
    sums.inner_high = term[INNER_W-1:SPLIT_W];
    term = AXIS_W'(threshold_signed);
    sums.outer_low = LOW_SUM_W'(term[SPLIT_W-1:0]);
    sums.outer_high = term[AXIS_W-1:SPLIT_W];
    sums.u_low = '0;
    sums.u_high = '0;
    for (int k = 0; k < PIECES; k++) begin
      term = AXIS_W'($signed(pieces[k])) <<< piece_shift(k);
      sums.u_low = sums.u_low + LOW_SUM_W'(term[SPLIT_W-1:0]);
      sums.u_high = sums.u_high + term[AXIS_W-1:SPLIT_W];
      term = term <<< 1;
      sums.outer_low = sums.outer_low + LOW_SUM_W'(term[SPLIT_W-1:0]);
      sums.outer_high = sums.outer_high + term[AXIS_W-1:SPLIT_W];
      term = AXIS_W'($signed(level_pieces[k])) <<< piece_shift(k);
      sums.inner_low = sums.inner_low + LOW_SUM_W'(term[SPLIT_W-1:0]);
      sums.inner_high = sums.inner_high + term[INNER_W-1:SPLIT_W];
    end
    return sums;
  endfunction

  function automatic logic signed [CLAMP_W-1:0] clamp(input logic signed [AXIS_W-1:0] metric);
    logic [AXIS_W-CLAMP_W:0] high;
    high = metric[AXIS_W-1:CLAMP_W-1];
    if (high == '0 || high == '1) begin
      return metric[CLAMP_W-1:0];
    end
    return metric[AXIS_W-1] ? CLAMP_MIN : CLAMP_MAX;
  endfunction

  function automatic logic signed [EQ_W-1:0] decision(input logic outer, input logic negative,
                                                      input logic mod16);
    logic signed [EQ_W-1:0] level;
    level = !mod16 ? POINT_QPSK : (outer ? POINT_OUTER : POINT_INNER);
    return negative ? -level : level;
  endfunction

  axis_sums_t sums_re;
  axis_sums_t sums_im;

  assign sums_re = axis_sums(s1_re, s1_re_level, s1_threshold, s1_threshold_re);
  assign sums_im = axis_sums(s1_im, s1_im_level, s1_threshold, s1_threshold_im);

  logic s2_valid;
  logic s2_mod16;
  logic s2_zero_llr;
  logic [TAG_W-1:0] s2_tag;
  axis_sums_t s2_sums_re;
  axis_sums_t s2_sums_im;
  logic signed [EQ_W-1:0] s2_z_re;
  logic signed [EQ_W-1:0] s2_z_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_mod16 <= s1_mod16;
      s2_zero_llr <= s1_zero_llr;
      s2_tag <= s1_tag;
      s2_sums_re <= sums_re;
      s2_sums_im <= sums_im;
      s2_z_re <= s1_z_re;
      s2_z_im <= s1_z_im;
    end
  end

  // Stage 3: metrics and hard decisions per axis
  // The parts of each candidate are joined, every candidate is clamped on its own, and the sign of
  // the inner metric picks afterwards. u has the sign of z because the weight is positive. The
  // range test of a clamp reads only the bits above the clamp width, so no compare follows the
  // join.
  function automatic logic signed [AXIS_W-1:0] joined(input logic [AXIS_W-SPLIT_W-1:0] high,
                                                      input logic [LOW_SUM_W-1:0] low);
    return (AXIS_W'(high) << SPLIT_W) + AXIS_W'(low);
  endfunction

  logic negative_re;
  logic negative_im;
  logic signed [AXIS_W-1:0] u_re;
  logic signed [AXIS_W-1:0] u_im;
  logic signed [INNER_W-1:0] inner_re;
  logic signed [INNER_W-1:0] inner_im;
  logic signed [AXIS_W-1:0] outer_re;
  logic signed [AXIS_W-1:0] outer_im;
  logic signed [CLAMP_W-1:0] clamp_u_re;
  logic signed [CLAMP_W-1:0] clamp_u_im;
  logic signed [CLAMP_W-1:0] clamp_inner_re;
  logic signed [CLAMP_W-1:0] clamp_inner_im;
  logic signed [CLAMP_W-1:0] clamp_sign_re;
  logic signed [CLAMP_W-1:0] clamp_sign_im;

  assign negative_re = s2_z_re[EQ_W-1];
  assign negative_im = s2_z_im[EQ_W-1];
  assign u_re = joined(s2_sums_re.u_high, s2_sums_re.u_low);
  assign u_im = joined(s2_sums_im.u_high, s2_sums_im.u_low);
  assign inner_re = INNER_W'(joined(AXIS_W'(s2_sums_re.inner_high), s2_sums_re.inner_low));
  assign inner_im = INNER_W'(joined(AXIS_W'(s2_sums_im.inner_high), s2_sums_im.inner_low));
  assign outer_re = joined(s2_sums_re.outer_high, s2_sums_re.outer_low);
  assign outer_im = joined(s2_sums_im.outer_high, s2_sums_im.outer_low);
  assign clamp_u_re = clamp(u_re);
  assign clamp_u_im = clamp(u_im);
  assign clamp_inner_re = clamp(AXIS_W'(inner_re));
  assign clamp_inner_im = clamp(AXIS_W'(inner_im));
  assign clamp_sign_re = inner_re[INNER_W-1] ? clamp(outer_re) : clamp_u_re;
  assign clamp_sign_im = inner_im[INNER_W-1] ? clamp(outer_im) : clamp_u_im;

  // One copy of the modulation for each piece of each LLR's scale product
  logic s3_valid;
  (* keep *) logic [BIN_LLRS-1:0][1:0] s3_mod16;
  logic [TAG_W-1:0] s3_tag;
  logic signed [BIN_LLRS-1:0][CLAMP_W-1:0] s3_metric;
  logic signed [EQ_W-1:0] s3_z_re;
  logic signed [EQ_W-1:0] s3_z_im;
  logic signed [EQ_W-1:0] s3_point_re;
  logic signed [EQ_W-1:0] s3_point_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_mod16 <= {(2 * BIN_LLRS) {s2_mod16}};
      s3_tag <= s2_tag;
      s3_z_re <= s2_z_re;
      s3_z_im <= s2_z_im;
      s3_point_re <= decision(inner_re[INNER_W-1], negative_re, s2_mod16);
      s3_point_im <= decision(inner_im[INNER_W-1], negative_im, s2_mod16);
      // A bin without CSI carries no information, and at a zero threshold every 16-QAM level
      // would be equally near, so its LLRs are forced to zero, as are those of an erased bin
      if (s2_zero_llr) begin
        s3_metric <= '0;
      end else if (s2_mod16) begin
        s3_metric[0] <= clamp_sign_re;
        s3_metric[1] <= clamp_inner_re;
        s3_metric[2] <= clamp_sign_im;
        s3_metric[3] <= clamp_inner_im;
      end else begin
        s3_metric[0] <= clamp_u_re;
        s3_metric[1] <= clamp_u_im;
        s3_metric[2] <= '0;
        s3_metric[3] <= '0;
      end
    end
  end

  // Stage 4: scale, in a signed high and an unsigned low half of the metric, and decision error
  localparam int METRIC_LOW_W = CLAMP_W / 2;
  localparam int METRIC_HIGH_W = CLAMP_W - METRIC_LOW_W;
  localparam int SCALED_W = METRIC_HIGH_W + 1 + GAIN_SCALE_W;

  // Half of a metric times the scale of its modulation: the signed high half for part 1, the low
  // half for part 0
  function automatic logic signed [SCALED_W-1:0] scaled(input logic [CLAMP_W-1:0] metric,
                                                        input int part, input logic mod16);
    logic signed [ METRIC_HIGH_W:0] half;
    logic signed [GAIN_SCALE_W-1:0] scale;
    half = (part == 1) ? (METRIC_HIGH_W + 1)'($signed(metric[CLAMP_W-1:METRIC_LOW_W])) :
        $signed({1'b0, metric[METRIC_LOW_W-1:0]});
    scale = mod16 ? SCALE_QAM16 : SCALE_QPSK;
    return SCALED_W'(half * scale);
  endfunction

  logic s4_valid;
  logic [TAG_W-1:0] s4_tag;
  logic signed [BIN_LLRS-1:0][SCALED_W-1:0] s4_high;
  logic signed [BIN_LLRS-1:0][SCALED_W-1:0] s4_low;
  logic signed [EQ_W:0] s4_error_re;
  logic signed [EQ_W:0] s4_error_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_tag <= s3_tag;
      for (int index = 0; index < BIN_LLRS; index++) begin
        s4_high[index] <= scaled(s3_metric[index], 1, s3_mod16[index][1]);
        s4_low[index]  <= scaled(s3_metric[index], 0, s3_mod16[index][0]);
      end
      s4_error_re <= (EQ_W + 1)'(s3_z_re) - (EQ_W + 1)'(s3_point_re);
      s4_error_im <= (EQ_W + 1)'(s3_z_im) - (EQ_W + 1)'(s3_point_im);
    end
  end

  // Stage 5: join, round, shift and saturate, squared error
  logic s5_valid;
  logic [TAG_W-1:0] s5_tag;
  logic [2*(EQ_W+1)-1:0] s5_square_re;
  logic [2*(EQ_W+1)-1:0] s5_square_im;

  function automatic logic [LLR_W-1:0] round_saturate(input logic signed [SCALED_W-1:0] high,
                                                      input logic signed [SCALED_W-1:0] low);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = ((PRODUCT_W'(high) <<< METRIC_LOW_W) + PRODUCT_W'(low) +
               PRODUCT_W'(1 << (LLR_SHIFT - 1))) >>> LLR_SHIFT;
    if (rounded > PRODUCT_W'(LLR_MAX)) begin
      return LLR_W'(LLR_MAX);
    end else if (rounded < -PRODUCT_W'(LLR_MAX)) begin
      return LLR_W'(-LLR_MAX);
    end
    return LLR_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_tag <= s4_tag;
      for (int index = 0; index < BIN_LLRS; index++) begin
        llr[index] <= round_saturate(s4_high[index], s4_low[index]);
      end
      s5_square_re <= $unsigned((2 * (EQ_W + 1))'(s4_error_re) * (2 * (EQ_W + 1))'(s4_error_re));
      s5_square_im <= $unsigned((2 * (EQ_W + 1))'(s4_error_im) * (2 * (EQ_W + 1))'(s4_error_im));
    end
  end

  assign llr_valid = s5_valid;
  assign llr_tag   = s5_tag;

  // Stage 6: error energy of the bin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_valid <= 1'b0;
    end else begin
      energy_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      energy_tag <= s5_tag;
      energy <= (2 * (EQ_W + 1) + 1)'(s5_square_re) + (2 * (EQ_W + 1) + 1)'(s5_square_im);
    end
  end

endmodule
