// Twiddle multiplier between two pairs of FFT stages.
// The exponent follows from the sample's position after the pair, e = n * (k1 + 2 k2), taken in
// W32 after the first pair and in W8 after the second. The coefficient is looked up a cycle ahead
// from the position that the butterfly stage is about to register, so the products start straight
// from that stage's output. Each product is split at bit 8 of the coefficient, and the halves
// meet again in the rounded sum. In W8 every coefficient is 0, 2^14 or that of 45 degrees with
// either sign, so there the products are with constants and the turn picks the sum. Products are
// rounded half up at 2^-14 and the result keeps the input width plus GROWTH bits, which the stage
// magnitudes never exceed.
module blx_fft_twiddle
  import blx_pkg::*;
#(
    parameter int IN_W   = 14,
    parameter int GROWTH = 1,
    parameter bit EIGHTH = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_next_valid,
    // The W8 twiddle reads only the low three bits of the next position
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [  BIN_IDX_W-1:0] in_next_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          in_valid,
    input  logic        [  BIN_IDX_W-1:0] in_index,
    input  logic                          in_antenna,
    input  logic signed [       IN_W-1:0] in_re,
    input  logic signed [       IN_W-1:0] in_im,
    output logic                          out_valid,
    output logic        [  BIN_IDX_W-1:0] out_index,
    output logic                          out_antenna,
    output logic signed [IN_W+GROWTH-1:0] out_re,
    output logic signed [IN_W+GROWTH-1:0] out_im
);

  localparam int LATENCY = 2;
  localparam int EXPONENT_W = $clog2(FFT_LEN);
  localparam int COEFF_W = 16;
  localparam int COEFF_SHIFT = 14;
  localparam int LOW_W = 8;
  localparam int HIGH_W = COEFF_W - LOW_W;
  localparam int OUT_W = IN_W + GROWTH;
  localparam int LOW_PRODUCT_W = IN_W + LOW_W + 1;
  localparam int HIGH_PRODUCT_W = IN_W + HIGH_W;
  localparam int SUM_W = IN_W + COEFF_W + 1;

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

  logic [BIN_IDX_W-1:0] index_s1;
  logic antenna_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      index_s1   <= in_index;
      antenna_s1 <= in_antenna;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      out_index   <= index_s1;
      out_antenna <= antenna_s1;
    end
  end

  if (EIGHTH) begin : g_eighth
    // The W8 exponent is 4 t for the turn t = 0 to 3, a turn by 0, 45, 90 or 135 degrees, so
    // every coefficient is 0, 2^14 or +-C with C that of 45 degrees. Stage 1 takes each
    // component times C and -C, in the two parts of the split, and stage 2 forms the three sums
    // that the turns by 45 and 135 degrees need and picks the output by the turn. The turn is
    // registered a cycle ahead, in one copy for each output component.
    localparam logic signed [COEFF_W-1:0] EIGHTH_COEFF = TWIDDLE_COS[FFT_LEN/8];
    localparam logic signed [LOW_W+1:0] PLUS_LOW = $signed({2'b00, EIGHTH_COEFF[LOW_W-1:0]});
    localparam logic signed [HIGH_W:0] PLUS_HIGH = (HIGH_W + 1)'(EIGHTH_COEFF[COEFF_W-1:LOW_W]);
    localparam logic signed [LOW_W+1:0] MINUS_LOW = -PLUS_LOW;
    localparam logic signed [HIGH_W:0] MINUS_HIGH = -PLUS_HIGH;
    localparam int PART_LOW_W = IN_W + LOW_W + 2;
    localparam int PART_HIGH_W = IN_W + HIGH_W + 1;
    localparam int TURN_COPIES = 2;
    localparam int COPY_RE = 0;
    localparam int COPY_IM = 1;

    logic [1:0] turn;

    assign turn = in_next_index[0] ? {in_next_index[1], in_next_index[2]} : 2'd0;

    (* keep *)logic [TURN_COPIES-1:0][1:0] turn_q;
    (* keep *)logic [TURN_COPIES-1:0][1:0] turn_s1;

    always_ff @(posedge clk) begin
      if (in_next_valid) begin
        for (int copy = 0; copy < TURN_COPIES; copy++) begin
          turn_q[copy] <= turn;
        end
      end
    end

    // Stage 1: each component times C and -C, in two parts, and -re for the turn by 90 degrees
    logic signed [PART_LOW_W-1:0] re_plus_low_s1;
    logic signed [PART_LOW_W-1:0] im_plus_low_s1;
    logic signed [PART_LOW_W-1:0] re_minus_low_s1;
    logic signed [PART_LOW_W-1:0] im_minus_low_s1;
    logic signed [PART_HIGH_W-1:0] re_plus_high_s1;
    logic signed [PART_HIGH_W-1:0] im_plus_high_s1;
    logic signed [PART_HIGH_W-1:0] re_minus_high_s1;
    logic signed [PART_HIGH_W-1:0] im_minus_high_s1;
    logic signed [OUT_W-1:0] re_s1;
    logic signed [OUT_W-1:0] im_s1;
    logic signed [OUT_W-1:0] re_negated_s1;

    always_ff @(posedge clk) begin
      if (in_valid) begin
        re_plus_low_s1 <= in_re * PLUS_LOW;
        im_plus_low_s1 <= in_im * PLUS_LOW;
        re_minus_low_s1 <= in_re * MINUS_LOW;
        im_minus_low_s1 <= in_im * MINUS_LOW;
        re_plus_high_s1 <= in_re * PLUS_HIGH;
        im_plus_high_s1 <= in_im * PLUS_HIGH;
        re_minus_high_s1 <= in_re * MINUS_HIGH;
        im_minus_high_s1 <= in_im * MINUS_HIGH;
        re_s1 <= OUT_W'(in_re);
        im_s1 <= OUT_W'(in_im);
        re_negated_s1 <= -OUT_W'(in_re);
        turn_s1 <= turn_q;
      end
    end

    // Stage 2: re C + im C, im C - re C and -re C - im C, rounded
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SUM_W-1:0] sum_plus;
    logic signed [SUM_W-1:0] sum_turn;
    logic signed [SUM_W-1:0] sum_minus;
    /* verilator lint_on UNUSEDSIGNAL */

    assign sum_plus = (SUM_W'(re_plus_high_s1) <<< LOW_W) + SUM_W'(re_plus_low_s1)
        + (SUM_W'(im_plus_high_s1) <<< LOW_W) + SUM_W'(im_plus_low_s1)
        + SUM_W'(1 << (COEFF_SHIFT - 1));
    assign sum_turn = (SUM_W'(im_plus_high_s1) <<< LOW_W) + SUM_W'(im_plus_low_s1)
        + (SUM_W'(re_minus_high_s1) <<< LOW_W) + SUM_W'(re_minus_low_s1)
        + SUM_W'(1 << (COEFF_SHIFT - 1));
    assign sum_minus = (SUM_W'(re_minus_high_s1) <<< LOW_W) + SUM_W'(re_minus_low_s1)
        + (SUM_W'(im_minus_high_s1) <<< LOW_W) + SUM_W'(im_minus_low_s1)
        + SUM_W'(1 << (COEFF_SHIFT - 1));

    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        case (turn_s1[COPY_RE])
          2'd1: out_re <= sum_plus[COEFF_SHIFT+:OUT_W];
          2'd2: out_re <= im_s1;
          2'd3: out_re <= sum_turn[COEFF_SHIFT+:OUT_W];
          default: out_re <= re_s1;
        endcase
        case (turn_s1[COPY_IM])
          2'd1: out_im <= sum_turn[COEFF_SHIFT+:OUT_W];
          2'd2: out_im <= re_negated_s1;
          2'd3: out_im <= sum_minus[COEFF_SHIFT+:OUT_W];
          default: out_im <= im_s1;
        endcase
      end
    end
  end else begin : g_full
    // Exponent from the next position
    logic [EXPONENT_W-1:0] exponent;
    logic [1:0] bin_group;

    assign bin_group = {in_next_index[3], in_next_index[4]};
    assign exponent  = EXPONENT_W'(in_next_index[2:0]) * EXPONENT_W'(bin_group);

    // Coefficients, one cycle ahead of the sample, in one copy for each input component so that
    // each bit drives the products of one component
    (* keep *)logic signed [COEFF_W-1:0] cos_re_q;
    (* keep *)logic signed [COEFF_W-1:0] cos_im_q;
    (* keep *)logic signed [COEFF_W-1:0] sin_re_q;
    (* keep *)logic signed [COEFF_W-1:0] sin_im_q;

    always_ff @(posedge clk) begin
      if (in_next_valid) begin
        cos_re_q <= TWIDDLE_COS[exponent];
        cos_im_q <= TWIDDLE_COS[exponent];
        sin_re_q <= TWIDDLE_SIN[exponent];
        sin_im_q <= TWIDDLE_SIN[exponent];
      end
    end

    // Stage 1: split products
    logic signed [ LOW_PRODUCT_W-1:0] re_cos_low_s1;
    logic signed [ LOW_PRODUCT_W-1:0] im_sin_low_s1;
    logic signed [ LOW_PRODUCT_W-1:0] im_cos_low_s1;
    logic signed [ LOW_PRODUCT_W-1:0] re_sin_low_s1;
    logic signed [HIGH_PRODUCT_W-1:0] re_cos_high_s1;
    logic signed [HIGH_PRODUCT_W-1:0] im_sin_high_s1;
    logic signed [HIGH_PRODUCT_W-1:0] im_cos_high_s1;
    logic signed [HIGH_PRODUCT_W-1:0] re_sin_high_s1;

    // Each product is the sum of the sample shifted by every set bit of the coefficient part, the
    // sign bit of the high part taken negative, so that no recoding of the coefficient sits ahead
    // of the adders
    function automatic logic signed [LOW_PRODUCT_W-1:0] low_product(
        input logic signed [IN_W-1:0] sample, input logic [LOW_W-1:0] part);
      logic signed [LOW_PRODUCT_W-1:0] sum;
      sum = '0;
      for (int bit_index = 0; bit_index < LOW_W; bit_index++) begin
        sum += part[bit_index] ? LOW_PRODUCT_W'(sample) <<< bit_index : '0;
      end
      return sum;
    endfunction

    function automatic logic signed [HIGH_PRODUCT_W-1:0] high_product(
        input logic signed [IN_W-1:0] sample, input logic [HIGH_W-1:0] part);
      logic signed [HIGH_PRODUCT_W-1:0] sum;
      sum = part[HIGH_W-1] ? -(HIGH_PRODUCT_W'(sample) <<< (HIGH_W - 1)) : '0;
      for (int bit_index = 0; bit_index < HIGH_W - 1; bit_index++) begin
        sum += part[bit_index] ? HIGH_PRODUCT_W'(sample) <<< bit_index : '0;
      end
      return sum;
    endfunction

    always_ff @(posedge clk) begin
      if (in_valid) begin
        re_cos_low_s1  <= low_product(in_re, cos_re_q[LOW_W-1:0]);
        im_sin_low_s1  <= low_product(in_im, sin_im_q[LOW_W-1:0]);
        im_cos_low_s1  <= low_product(in_im, cos_im_q[LOW_W-1:0]);
        re_sin_low_s1  <= low_product(in_re, sin_re_q[LOW_W-1:0]);
        re_cos_high_s1 <= high_product(in_re, cos_re_q[COEFF_W-1:LOW_W]);
        im_sin_high_s1 <= high_product(in_im, sin_im_q[COEFF_W-1:LOW_W]);
        im_cos_high_s1 <= high_product(in_im, cos_im_q[COEFF_W-1:LOW_W]);
        re_sin_high_s1 <= high_product(in_re, sin_re_q[COEFF_W-1:LOW_W]);
      end
    end

    // Stage 2: sums, rounded, for (re + j im)(cos - j sin)
    // The fraction bits and the guard bits above the stage range are dropped here.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    /* verilator lint_on UNUSEDSIGNAL */

    assign sum_re = (SUM_W'(re_cos_high_s1) <<< LOW_W) + SUM_W'(re_cos_low_s1)
        + (SUM_W'(im_sin_high_s1) <<< LOW_W) + SUM_W'(im_sin_low_s1)
        + SUM_W'(1 << (COEFF_SHIFT - 1));
    assign sum_im = (SUM_W'(im_cos_high_s1) <<< LOW_W) + SUM_W'(im_cos_low_s1)
        - (SUM_W'(re_sin_high_s1) <<< LOW_W) - SUM_W'(re_sin_low_s1)
        + SUM_W'(1 << (COEFF_SHIFT - 1));

    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        out_re <= sum_re[COEFF_SHIFT+:OUT_W];
        out_im <= sum_im[COEFF_SHIFT+:OUT_W];
      end
    end
  end

endmodule
