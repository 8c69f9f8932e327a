// Hard decision and bin test on the combined terms, before the MMSE division. The nearest point is
// found by comparing the signal with the CSI times the decision levels, and the error to it is
// taken at a scale that follows the CSI's bit length, so it is resolved equally well at every SNR.
// A bin fails the test when its squared error exceeds 2^shift times the CSI times the factor of its
// data bin and point class.
module blx_eq_decision
  import blx_pkg::*;
  import blx_eq_pkg::*;
  import blx_eq_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         comb_dec_valid,
    input logic         comb_dec_first,
    input blx_eq_comb_t comb_dec_term,
    input blx_eq_test_t comb_dec_test,

    output logic          dec_mmse_valid,
    output logic          dec_mmse_over,
    output blx_eq_point_t dec_mmse_point
);

  localparam int INDEX_W = $clog2(NUM_DATA_BINS);
  localparam int CLASS_W = $clog2(EQ_FACTOR_CLASSES);
  localparam int C_ALIGN = 12;
  localparam int LENGTH_BIAS = 3;
  localparam int PRODUCT_W = EQ_DEC_C_W + EQ_LEVEL_W;
  localparam int LEVEL_DROP = EQ_LEVEL_FRAC + C_ALIGN;
  localparam int MAX_SCALE = (EQ_COMB_C_W - LENGTH_BIAS) / 2;
  localparam int X_W = PRODUCT_W - (LEVEL_DROP - MAX_SCALE);
  localparam int DIFF_W = EQ_DEC_N_W + 1;
  localparam int ERROR_W = EQ_DEC_E_W;
  localparam int LIMIT_PRODUCT_W = EQ_DEC_C_W + EQ_FACTOR_W;
  localparam int SQUARE_W = 2 * ERROR_W - 1;
  localparam int POWER_W = SQUARE_W + 1;
  localparam int TEST_W = POWER_W + EQ_FACTOR_FRAC;

  typedef struct packed {
    logic         first;
    blx_eq_test_t test;
  } tag_t;

  // Stage 1: scale from the CSI's bit length, g = max(0, (q - 3) >> 1)
  logic                             valid_d1;
  tag_t                             tag_d1;
  logic        [   EQ_COMB_C_W-1:0] csi_d1;
  logic signed [   EQ_COMB_U_W-1:0] re_d1;
  logic signed [   EQ_COMB_U_W-1:0] im_d1;
  logic        [EQ_DEC_SHIFT_W-1:0] scale_d1;
  logic        [   EQ_LENGTH_W-1:0] csi_length;

  assign csi_length = eq_bitlen(64'(comb_dec_term.csi));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d1 <= 1'b0;
    else valid_d1 <= comb_dec_valid;
  end

  always_ff @(posedge clk) begin
    if (comb_dec_valid) begin
      tag_d1 <= '{first: comb_dec_first, test: comb_dec_test};
      csi_d1 <= comb_dec_term.csi;
      re_d1 <= comb_dec_term.re;
      im_d1 <= comb_dec_term.im;
      scale_d1 <= (csi_length > EQ_LENGTH_W'(LENGTH_BIAS)) ?
          EQ_DEC_SHIFT_W'((csi_length - EQ_LENGTH_W'(LENGTH_BIAS)) >> 1) : '0;
    end
  end

  // Stage 2: CSI to 16 bits and signal to the error's scale. The signal is clamped to 19 bits,
  // which changes no verdict: a clamped value lies at least 2^17 past every level, so its error
  // saturates either way.
  function automatic logic signed [EQ_DEC_N_W-1:0] scale_signal(
      input logic signed [EQ_COMB_U_W-1:0] value, input logic [EQ_DEC_SHIFT_W-1:0] scale);
    localparam logic signed [EQ_COMB_U_W-1:0] Max = (1 <<< (EQ_DEC_N_W - 1)) - 1;
    localparam logic signed [EQ_COMB_U_W-1:0] Min = -(1 <<< (EQ_DEC_N_W - 1));
    logic signed [EQ_COMB_U_W-1:0] moved;
    moved = value >>> scale;
    if (moved > Max) return EQ_DEC_N_W'(Max);
    if (moved < Min) return EQ_DEC_N_W'(Min);
    return EQ_DEC_N_W'(moved);
  endfunction

  function automatic logic [EQ_DEC_C_W-1:0] scale_csi(input logic [EQ_COMB_C_W-1:0] value,
                                                      input logic [EQ_DEC_SHIFT_W-1:0] scale);
    logic [EQ_COMB_C_W+C_ALIGN-1:0] moved;
    moved = (EQ_COMB_C_W + C_ALIGN)'(value) << C_ALIGN;
    return EQ_DEC_C_W'(moved >> (2 * scale));
  endfunction

  logic                                              valid_d2;
  logic         [       INDEX_W-1:0]                 bin_d2;
  blx_eq_test_t                                      test_d2;
  (* keep *)logic         [               2:0][EQ_DEC_C_W-1:0] csi_d2;
  logic signed  [    EQ_DEC_N_W-1:0]                 re_d2;
  logic signed  [    EQ_DEC_N_W-1:0]                 im_d2;
  logic         [EQ_DEC_SHIFT_W-1:0]                 scale_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d2 <= 1'b0;
    else valid_d2 <= valid_d1;
  end

  // The bin count restarts on the first bin of every symbol, so it needs no reset
  always_ff @(posedge clk) begin
    if (valid_d1) begin
      bin_d2   <= tag_d1.first ? '0 : bin_d2 + 1'b1;
      test_d2  <= tag_d1.test;
      csi_d2   <= {3{scale_csi(csi_d1, scale_d1)}};
      re_d2    <= scale_signal(re_d1, scale_d1);
      im_d2    <= scale_signal(im_d1, scale_d1);
      scale_d2 <= scale_d1;
    end
  end

  // Stage 3: CSI times the levels, and their shift to the error's scale
  logic                                            valid_d3;
  logic         [   INDEX_W-1:0]                   bin_d3;
  blx_eq_test_t                                    test_d3;
  logic         [EQ_DEC_C_W-1:0]                   csi_d3;
  logic signed  [EQ_DEC_N_W-1:0]                   re_d3;
  logic signed  [EQ_DEC_N_W-1:0]                   im_d3;
  (* keep *)logic         [           2:0][EQ_DEC_SHIFT_W:0] drop_d3;
  logic         [ PRODUCT_W-1:0]                   inner_d3;
  logic         [ PRODUCT_W-1:0]                   mid_d3;
  logic         [ PRODUCT_W-1:0]                   outer_d3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d3 <= 1'b0;
    else valid_d3 <= valid_d2;
  end

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      bin_d3 <= bin_d2;
      test_d3 <= test_d2;
      csi_d3 <= csi_d2[0];
      re_d3 <= re_d2;
      im_d3 <= im_d2;
      drop_d3 <= {3{(EQ_DEC_SHIFT_W + 1)'(LEVEL_DROP) - (EQ_DEC_SHIFT_W + 1)'(scale_d2)}};
      inner_d3 <= PRODUCT_W'(csi_d2[0]) *
          PRODUCT_W'(test_d2.mod16 ? EQ_LEVEL_INNER : EQ_LEVEL_QPSK);
      mid_d3 <= PRODUCT_W'(csi_d2[1]) * PRODUCT_W'(EQ_LEVEL_MID);
      outer_d3 <= PRODUCT_W'(csi_d2[2]) * PRODUCT_W'(EQ_LEVEL_OUTER);
    end
  end

  // Stage 4: levels at the error's scale, x = (c_s level) >> (27 - g), then the level compares and
  // the four candidate errors of each component
  typedef struct packed {
    logic                     negative;
    logic                     above;
    logic                     below;
    logic signed [DIFF_W-1:0] outer_plus;
    logic signed [DIFF_W-1:0] inner_plus;
    logic signed [DIFF_W-1:0] inner_minus;
    logic signed [DIFF_W-1:0] outer_minus;
  } candidates_t;

  function automatic candidates_t candidates(input logic signed [EQ_DEC_N_W-1:0] value,
                                             input logic [X_W-1:0] inner, input logic [X_W-1:0] mid,
                                             input logic [X_W-1:0] outer);
    candidates_t result;
    logic signed [DIFF_W-1:0] wide;
    wide               = DIFF_W'(value);
    result.negative    = value[EQ_DEC_N_W-1];
    result.above       = wide >= $signed(DIFF_W'(mid));
    result.below       = (wide + $signed(DIFF_W'(mid))) < 0;
    result.outer_plus  = wide - $signed(DIFF_W'(outer));
    result.inner_plus  = wide - $signed(DIFF_W'(inner));
    result.inner_minus = wide + $signed(DIFF_W'(inner));
    result.outer_minus = wide + $signed(DIFF_W'(outer));
    return result;
  endfunction

  logic                          valid_d4;
  logic         [   INDEX_W-1:0] bin_d4;
  blx_eq_test_t                  test_d4;
  logic         [EQ_DEC_C_W-1:0] csi_d4;
  candidates_t                   re_d4;
  candidates_t                   im_d4;
  logic         [       X_W-1:0] inner_x;
  logic         [       X_W-1:0] mid_x;
  logic         [       X_W-1:0] outer_x;

  assign inner_x = X_W'(inner_d3 >> drop_d3[0]);
  assign mid_x   = X_W'(mid_d3 >> drop_d3[1]);
  assign outer_x = X_W'(outer_d3 >> drop_d3[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d4 <= 1'b0;
    else valid_d4 <= valid_d3;
  end

  always_ff @(posedge clk) begin
    if (valid_d3) begin
      bin_d4  <= bin_d3;
      test_d4 <= test_d3;
      csi_d4  <= csi_d3;
      re_d4   <= candidates(re_d3, inner_x, mid_x, outer_x);
      im_d4   <= candidates(im_d3, inner_x, mid_x, outer_x);
    end
  end

  // Stage 5: decision, its error saturated, and the limit factor of its class
  function automatic logic signed [ERROR_W-1:0] saturate_error(
      input logic signed [DIFF_W-1:0] value);
    localparam logic signed [DIFF_W-1:0] Max = (1 <<< (ERROR_W - 1)) - 1;
    localparam logic signed [DIFF_W-1:0] Min = -(1 <<< (ERROR_W - 1));
    if (value > Max) return ERROR_W'(Max);
    if (value < Min) return ERROR_W'(Min);
    return ERROR_W'(value);
  endfunction

  function automatic logic signed [DIFF_W-1:0] chosen_error(input candidates_t value,
                                                            input logic mod16);
    if (!mod16) return value.negative ? value.inner_minus : value.inner_plus;
    if (value.above) return value.outer_plus;
    if (!value.negative) return value.inner_plus;
    if (!value.below) return value.inner_minus;
    return value.outer_minus;
  endfunction

  // The factor table is read through saturated indices, so that a count or class past the table,
  // which the bin order and the class sum never give, reads the last entry in simulation as well as
  // in the netlist instead of an undefined value. The checker asserts both limits.
  function automatic logic [INDEX_W-1:0] bin_in_table(input logic [INDEX_W-1:0] bin);
    return (bin < INDEX_W'(NUM_DATA_BINS)) ? bin : INDEX_W'(NUM_DATA_BINS - 1);
  endfunction

  function automatic logic [CLASS_W-1:0] class_in_table(input logic [CLASS_W-1:0] value);
    return (value < CLASS_W'(EQ_FACTOR_CLASSES)) ? value : CLASS_W'(EQ_FACTOR_CLASSES - 1);
  endfunction

  logic               re_outer;
  logic               im_outer;
  logic [CLASS_W-1:0] point_class;

  assign re_outer    = test_d4.mod16 && (re_d4.above || re_d4.below);
  assign im_outer    = test_d4.mod16 && (im_d4.above || im_d4.below);
  assign point_class = test_d4.mod16 ? CLASS_W'(re_outer) + CLASS_W'(im_outer) : CLASS_W'(1);

  // Copy 0 of each error feeds the squares of its halves and copy 1 their cross product. Each copy
  // of the CSI and of the factor feeds the pieces of one half of the other.
  logic                                               valid_d5;
  logic                                               enable_d5;
  logic          [ERASE_SHIFT_W-1:0]                  shift_d5;
  blx_eq_point_t                                      point_d5;
  (* keep *)logic          [              1:0][    ERROR_W-1:0] re_d5;
  (* keep *)logic          [              1:0][    ERROR_W-1:0] im_d5;
  (* keep *)logic          [              1:0][ EQ_DEC_C_W-1:0] csi_d5;
  (* keep *)logic          [              1:0][EQ_FACTOR_W-1:0] factor_d5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d5 <= 1'b0;
    else valid_d5 <= valid_d4;
  end

  always_ff @(posedge clk) begin
    if (valid_d4) begin
      enable_d5 <= test_d4.enable;
      shift_d5 <= test_d4.shift;
      point_d5 <= '{
          re_negative: re_d4.negative,
          re_outer: re_outer,
          im_negative: im_d4.negative,
          im_outer: im_outer
      };
      re_d5 <= {2{saturate_error(chosen_error(re_d4, test_d4.mod16))}};
      im_d5 <= {2{saturate_error(chosen_error(im_d4, test_d4.mod16))}};
      csi_d5 <= {2{csi_d4}};
      factor_d5 <= {2{EQ_ERASE_FACTOR[bin_in_table(bin_d4)][class_in_table(point_class)]}};
    end
  end

  // Stage 6: the squares of the errors and the product P = c_s F, all in pieces that stage 7 adds,
  // because a square or a product on half of F missed the clock. An error e = h 2^7 + l with a
  // signed high half h and an unsigned low half l gives e^2 = h^2 2^14 + h l 2^8 + l^2, and piece
  // 2 v + f of P takes half v of c_s and half f of F.
  localparam int ERROR_LOW_W = ERROR_W / 2;
  localparam int ERROR_HIGH_W = ERROR_W - ERROR_LOW_W;
  localparam int C_LOW_W = EQ_DEC_C_W / 2;
  localparam int FACTOR_LOW_W = EQ_FACTOR_W / 2;
  localparam int LIMIT_PIECES = 4;
  localparam int LIMIT_PIECE_W = (EQ_DEC_C_W - C_LOW_W) + (EQ_FACTOR_W - FACTOR_LOW_W);

  typedef struct packed {
    logic [2*ERROR_HIGH_W-2:0] high;
    logic signed [ERROR_W-1:0] middle;
    logic [2*ERROR_LOW_W-1:0]  low;
  } square_t;

  function automatic square_t square_pieces(input logic [ERROR_W-1:0] square_copy,
                                            input logic [ERROR_W-1:0] cross_copy);
    logic signed [ERROR_HIGH_W-1:0] high;
    logic        [ ERROR_LOW_W-1:0] low;
    square_t                        result;
    high = square_copy[ERROR_W-1:ERROR_LOW_W];
    low = square_copy[ERROR_LOW_W-1:0];
    result.high = (2 * ERROR_HIGH_W - 1)'(high * high);
    result.low = low * low;
    result.middle = ERROR_W'($signed(cross_copy[ERROR_W-1:ERROR_LOW_W]) *
                             $signed({1'b0, cross_copy[ERROR_LOW_W-1:0]}));
    return result;
  endfunction

  function automatic logic [POWER_W-1:0] square_joined(input square_t pieces);
    return (POWER_W'(pieces.high) << (2 * ERROR_LOW_W)) +
        (POWER_W'(pieces.middle) << (ERROR_LOW_W + 1)) + POWER_W'(pieces.low);
  endfunction

  function automatic logic [EQ_DEC_C_W-C_LOW_W-1:0] csi_half(input logic [EQ_DEC_C_W-1:0] value,
                                                             input int part);
    return (part == 1) ? value[EQ_DEC_C_W-1:C_LOW_W] : value[C_LOW_W-1:0];
  endfunction

  function automatic logic [EQ_FACTOR_W-FACTOR_LOW_W-1:0] factor_half(
      input logic [EQ_FACTOR_W-1:0] value, input int part);
    return (part == 1) ? value[EQ_FACTOR_W-1:FACTOR_LOW_W] : value[FACTOR_LOW_W-1:0];
  endfunction

  logic                                                 valid_d6;
  logic                                                 enable_d6;
  logic          [ERASE_SHIFT_W-1:0]                    shift_d6;
  blx_eq_point_t                                        point_d6;
  square_t                                              square_re_d6;
  square_t                                              square_im_d6;
  logic          [ LIMIT_PIECES-1:0][LIMIT_PIECE_W-1:0] limit_pieces_d6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d6 <= 1'b0;
    else valid_d6 <= valid_d5;
  end

  always_ff @(posedge clk) begin
    if (valid_d5) begin
      enable_d6    <= enable_d5;
      shift_d6     <= shift_d5;
      point_d6     <= point_d5;
      square_re_d6 <= square_pieces(re_d5[0], re_d5[1]);
      square_im_d6 <= square_pieces(im_d5[0], im_d5[1]);
      for (int v = 0; v < 2; v++) begin
        for (int f = 0; f < 2; f++) begin
          limit_pieces_d6[2*v+f] <= LIMIT_PIECE_W'(csi_half(csi_d5[f], v)) *
              LIMIT_PIECE_W'(factor_half(factor_d5[v], f));
        end
      end
    end
  end

  // Stage 7: squared error A and the product P, joined from their pieces
  logic                                valid_d7;
  logic                                enable_d7;
  blx_eq_point_t                       point_d7;
  logic          [  ERASE_SHIFT_W-1:0] shift_d7;
  logic          [        POWER_W-1:0] power_d7;
  logic          [LIMIT_PRODUCT_W-1:0] product_d7;
  logic          [LIMIT_PRODUCT_W-1:0] product_joined;

  always_comb begin
    product_joined = '0;
    for (int v = 0; v < 2; v++) begin
      for (int f = 0; f < 2; f++) begin
        product_joined = product_joined +
            (LIMIT_PRODUCT_W'(limit_pieces_d6[2*v+f]) << (C_LOW_W * v + FACTOR_LOW_W * f));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d7 <= 1'b0;
    else valid_d7 <= valid_d6;
  end

  always_ff @(posedge clk) begin
    if (valid_d6) begin
      enable_d7  <= enable_d6;
      point_d7   <= point_d6;
      shift_d7   <= shift_d6;
      power_d7   <= square_joined(square_re_d6) + square_joined(square_im_d6);
      product_d7 <= product_joined;
    end
  end

  // Stage 8: A > floor(P 2^t / 2^12) is tested as A 2^(12 - t) > P, which is the same for integers
  logic        [TEST_W-1:0] power_moved;
  logic signed [  TEST_W:0] margin;

  assign power_moved = TEST_W'(power_d7) << (EQ_FACTOR_FRAC - int'(shift_d7));
  assign margin = $signed({1'b0, TEST_W'(product_d7)}) - $signed({1'b0, power_moved});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_mmse_valid <= 1'b0;
    else dec_mmse_valid <= valid_d7;
  end

  always_ff @(posedge clk) begin
    if (valid_d7) begin
      dec_mmse_over  <= enable_d7 && margin[TEST_W];
      dec_mmse_point <= point_d7;
    end
  end

endmodule
