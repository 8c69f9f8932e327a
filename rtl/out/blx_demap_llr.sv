// Max-log LLRs and decision error of one equalized bin.
// The MMSE output is z = rho/(rho+1) x + noise, so we scale z by (rho+1) instead of dividing by
// the bias: u = (rho+1) z. The 16-QAM inner/outer threshold then becomes 2 d rho, again without a
// divide, and every LLR is a linear function of u and that threshold, clamped, scaled by one
// constant per modulation and saturated to 6 bits.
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

  localparam int WEIGHT_W = CSI_W + 1;
  localparam int U_W = EQ_W + WEIGHT_W;
  localparam int THR_W = CSI_W + 12;
  localparam int SCALED_W = U_W + 2;
  localparam int CLAMP_W = 24;
  localparam int GAIN_SCALE_W = 12;
  localparam int PRODUCT_W = CLAMP_W + GAIN_SCALE_W;
  localparam int LLR_SHIFT = 26;
  localparam int LLR_MAX = 31;
  localparam int CSI_ONE = 64;

  // 2 d in units of u per unit of csi, d = 1/sqrt(10)
  localparam logic [11:0] THRESHOLD_STEP = 12'd2591;
  // Output scale per modulation: 8/sqrt(2) and 8/sqrt(10) in Q4.8
  localparam logic signed [GAIN_SCALE_W-1:0] SCALE_QPSK = 12'sd1448;
  localparam logic signed [GAIN_SCALE_W-1:0] SCALE_QAM16 = 12'sd648;
  // Constellation points in Q3.12
  localparam logic signed [EQ_W-1:0] POINT_QPSK = 16'sd2896;
  localparam logic signed [EQ_W-1:0] POINT_INNER = 16'sd1295;
  localparam logic signed [EQ_W-1:0] POINT_OUTER = 16'sd3886;

  // Stage 1: u = (rho + 1) z and the threshold
  logic s1_valid;
  logic s1_mod16;
  logic s1_no_csi;
  logic [TAG_W-1:0] s1_tag;
  logic signed [U_W-1:0] s1_u_re;
  logic signed [U_W-1:0] s1_u_im;
  logic signed [THR_W:0] s1_threshold;
  logic signed [EQ_W-1:0] s1_z_re;
  logic signed [EQ_W-1:0] s1_z_im;
  logic signed [WEIGHT_W:0] weight;

  assign weight = $signed({2'b00, in_bin.csi}) + (WEIGHT_W + 1)'(CSI_ONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_mod16 <= in_mod16;
      s1_no_csi <= in_bin.csi == '0;
      s1_tag <= in_tag;
      s1_u_re <= U_W'(in_bin.re) * U_W'(weight);
      s1_u_im <= U_W'(in_bin.im) * U_W'(weight);
      s1_threshold <= $signed({1'b0, THR_W'(in_bin.csi) * THR_W'(THRESHOLD_STEP)});
      s1_z_re <= in_bin.re;
      s1_z_im <= in_bin.im;
    end
  end

  // Stage 2: metrics and hard decisions per axis
  logic s2_valid;
  logic s2_mod16;
  logic [TAG_W-1:0] s2_tag;
  logic signed [3:0][SCALED_W-1:0] s2_metric;
  logic signed [EQ_W-1:0] s2_z_re;
  logic signed [EQ_W-1:0] s2_z_im;
  logic signed [EQ_W-1:0] s2_point_re;
  logic signed [EQ_W-1:0] s2_point_im;

  function automatic logic signed [SCALED_W-1:0] inner_metric(
      input logic signed [U_W-1:0] u, input logic signed [THR_W:0] threshold);
    return u[U_W-1] ? SCALED_W'(threshold) + SCALED_W'(u) : SCALED_W'(threshold) - SCALED_W'(u);
  endfunction

  function automatic logic signed [SCALED_W-1:0] sign_metric(
      input logic signed [U_W-1:0] u, input logic signed [THR_W:0] threshold);
    logic signed [SCALED_W-1:0] inner;
    inner = inner_metric(u, threshold);
    if (!inner[SCALED_W-1]) begin
      return SCALED_W'(u);
    end else if (u[U_W-1]) begin
      return (SCALED_W'(u) <<< 1) + SCALED_W'(threshold);
    end else begin
      return (SCALED_W'(u) <<< 1) - SCALED_W'(threshold);
    end
  endfunction

  function automatic logic signed [EQ_W-1:0] decision(
      input logic signed [U_W-1:0] u, input logic signed [THR_W:0] threshold, input logic mod16);
    logic signed [SCALED_W-1:0] inner;
    logic signed [EQ_W-1:0] level;
    inner = inner_metric(u, threshold);
    level = !mod16 ? POINT_QPSK : (inner[SCALED_W-1] ? POINT_OUTER : POINT_INNER);
    return u[U_W-1] ? -level : level;
  endfunction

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
      s2_tag <= s1_tag;
      s2_z_re <= s1_z_re;
      s2_z_im <= s1_z_im;
      s2_point_re <= decision(s1_u_re, s1_threshold, s1_mod16);
      s2_point_im <= decision(s1_u_im, s1_threshold, s1_mod16);
      // A bin without CSI carries no information, and at a zero threshold every 16-QAM level
      // would be equally near, so its LLRs are forced to zero
      if (s1_no_csi) begin
        s2_metric <= '0;
      end else if (s1_mod16) begin
        s2_metric[0] <= sign_metric(s1_u_re, s1_threshold);
        s2_metric[1] <= inner_metric(s1_u_re, s1_threshold);
        s2_metric[2] <= sign_metric(s1_u_im, s1_threshold);
        s2_metric[3] <= inner_metric(s1_u_im, s1_threshold);
      end else begin
        s2_metric[0] <= SCALED_W'(s1_u_re);
        s2_metric[1] <= SCALED_W'(s1_u_im);
        s2_metric[2] <= '0;
        s2_metric[3] <= '0;
      end
    end
  end

  // Stage 3: clamp and scale, decision error
  logic s3_valid;
  logic [TAG_W-1:0] s3_tag;
  logic signed [3:0][PRODUCT_W-1:0] s3_product;
  logic signed [EQ_W:0] s3_error_re;
  logic signed [EQ_W:0] s3_error_im;
  logic signed [GAIN_SCALE_W-1:0] scale;

  function automatic logic signed [CLAMP_W-1:0] clamp(input logic signed [SCALED_W-1:0] metric);
    if (metric > SCALED_W'((1 << (CLAMP_W - 1)) - 1)) begin
      return CLAMP_W'((1 << (CLAMP_W - 1)) - 1);
    end else if (metric < -SCALED_W'(1 << (CLAMP_W - 1))) begin
      return -CLAMP_W'(1 << (CLAMP_W - 1));
    end
    return CLAMP_W'(metric);
  endfunction

  assign scale = s2_mod16 ? SCALE_QAM16 : SCALE_QPSK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_tag <= s2_tag;
      for (int index = 0; index < 4; index++) begin
        s3_product[index] <= PRODUCT_W'(clamp(s2_metric[index])) * PRODUCT_W'(scale);
      end
      s3_error_re <= (EQ_W + 1)'(s2_z_re) - (EQ_W + 1)'(s2_point_re);
      s3_error_im <= (EQ_W + 1)'(s2_z_im) - (EQ_W + 1)'(s2_point_im);
    end
  end

  // Stage 4: round, shift and saturate, squared error
  logic s4_valid;
  logic [TAG_W-1:0] s4_tag;
  logic [2*(EQ_W+1)-1:0] s4_square_re;
  logic [2*(EQ_W+1)-1:0] s4_square_im;

  function automatic logic [LLR_W-1:0] round_saturate(input logic signed [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (product + PRODUCT_W'(1 << (LLR_SHIFT - 1))) >>> LLR_SHIFT;
    if (rounded > PRODUCT_W'(LLR_MAX)) begin
      return LLR_W'(LLR_MAX);
    end else if (rounded < -PRODUCT_W'(LLR_MAX)) begin
      return LLR_W'(-LLR_MAX);
    end
    return LLR_W'(rounded);
  endfunction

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
      for (int index = 0; index < 4; index++) begin
        llr[index] <= round_saturate(s3_product[index]);
      end
      s4_square_re <= $unsigned((2 * (EQ_W + 1))'(s3_error_re) * (2 * (EQ_W + 1))'(s3_error_re));
      s4_square_im <= $unsigned((2 * (EQ_W + 1))'(s3_error_im) * (2 * (EQ_W + 1))'(s3_error_im));
    end
  end

  assign llr_valid = s4_valid;
  assign llr_tag   = s4_tag;

  // Stage 5: error energy of the bin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_valid <= 1'b0;
    end else begin
      energy_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      energy_tag <= s4_tag;
      energy <= (2 * (EQ_W + 1) + 1)'(s4_square_re) + (2 * (EQ_W + 1) + 1)'(s4_square_im);
    end
  end

endmodule
