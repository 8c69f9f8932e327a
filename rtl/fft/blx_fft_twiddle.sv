// Twiddle multiplier between two pairs of FFT stages.
// The exponent follows from the sample's position after the pair, e = n * (k1 + 2 k2), taken in
// W32 after the first pair and in W8 after the second. Products are rounded half up at 2^-14 and
// the result keeps the input width plus GROWTH bits, which the stage magnitudes never exceed.
module blx_fft_twiddle #(
    parameter int IN_W   = 14,
    parameter int GROWTH = 1,
    parameter bit EIGHTH = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic        [            4:0] in_index,
    input  logic                          in_antenna,
    input  logic signed [       IN_W-1:0] in_re,
    input  logic signed [       IN_W-1:0] in_im,
    output logic                          out_valid,
    output logic        [            4:0] out_index,
    output logic                          out_antenna,
    output logic signed [IN_W+GROWTH-1:0] out_re,
    output logic signed [IN_W+GROWTH-1:0] out_im
);

  localparam int LATENCY = 3;
  localparam int COEFF_W = 16;
  localparam int COEFF_SHIFT = 14;
  localparam int OUT_W = IN_W + GROWTH;
  localparam int PRODUCT_W = IN_W + COEFF_W;
  localparam int SUM_W = PRODUCT_W + 1;

  `include "blx_fft_twiddle.svh"

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  // Exponent from the position
  logic [4:0] exponent;
  logic [1:0] bin_group;

  always_comb begin
    if (EIGHTH) begin
      bin_group = {in_index[1], in_index[2]};
      exponent  = in_index[0] ? {1'b0, bin_group, 2'b00} : 5'd0;
    end else begin
      bin_group = {in_index[3], in_index[4]};
      exponent  = {2'b00, in_index[2:0]} * {3'b000, bin_group};
    end
  end

  // Stage 1: coefficients
  logic signed [COEFF_W-1:0] cos_s1;
  logic signed [COEFF_W-1:0] sin_s1;
  logic signed [IN_W-1:0] re_s1;
  logic signed [IN_W-1:0] im_s1;
  logic [4:0] index_s1;
  logic antenna_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      cos_s1 <= TWIDDLE_COS[exponent];
      sin_s1 <= TWIDDLE_SIN[exponent];
      re_s1 <= in_re;
      im_s1 <= in_im;
      index_s1 <= in_index;
      antenna_s1 <= in_antenna;
    end
  end

  // Stage 2: products
  logic signed [PRODUCT_W-1:0] re_cos_s2;
  logic signed [PRODUCT_W-1:0] im_sin_s2;
  logic signed [PRODUCT_W-1:0] im_cos_s2;
  logic signed [PRODUCT_W-1:0] re_sin_s2;
  logic [4:0] index_s2;
  logic antenna_s2;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      re_cos_s2  <= re_s1 * cos_s1;
      im_sin_s2  <= im_s1 * sin_s1;
      im_cos_s2  <= im_s1 * cos_s1;
      re_sin_s2  <= re_s1 * sin_s1;
      index_s2   <= index_s1;
      antenna_s2 <= antenna_s1;
    end
  end

  // Stage 3: sums, rounded, for (re + j im)(cos - j sin)
  // The fraction bits and the guard bits above the stage range are dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_re = SUM_W'(re_cos_s2) + SUM_W'(im_sin_s2) + SUM_W'(1 << (COEFF_SHIFT - 1));
  assign sum_im = SUM_W'(im_cos_s2) - SUM_W'(re_sin_s2) + SUM_W'(1 << (COEFF_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      out_re <= sum_re[COEFF_SHIFT+:OUT_W];
      out_im <= sum_im[COEFF_SHIFT+:OUT_W];
      out_index <= index_s2;
      out_antenna <= antenna_s2;
    end
  end

endmodule
