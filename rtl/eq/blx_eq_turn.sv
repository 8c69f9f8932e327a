// Turn of a stream's stored pilots and previous LS values to the window of the new symbol. The
// link's common phase step is taken times each pilot's window move constant when the window moved,
// and the stored pilots are turned by the result. The previous LS values are turned by the window
// move alone, and pass as stored when the window stayed.
module blx_eq_turn
  import blx_pkg::*;
  import blx_eq_pkg::*;
  import blx_eq_tables_pkg::*;
(
    input logic clk,

    input logic                        fft_exp_valid,
    input logic                        fft_turn_down,
    input logic signed [EQ_STEP_W-1:0] step_turn_re,
    input logic signed [EQ_STEP_W-1:0] step_turn_im,

    input logic        [EQ_PREP_PIPE_W-1:0] prep_turn_pipe,
    input logic signed [     EQ_STEP_W-1:0] prep_turn_step_re_e1,
    input logic signed [     EQ_STEP_W-1:0] prep_turn_step_im_e1,
    input logic                             prep_turn_move_e2,
    input logic                             prep_turn_down_e2,
    input blx_eq_ref_t [    NUM_PILOTS-1:0] prep_turn_pilot_e3,
    input blx_eq_ref_t [    NUM_PILOTS-1:0] prep_turn_pilot_sin_e3,
    input blx_eq_ls_t  [    NUM_PILOTS-1:0] prep_turn_previous_e3,
    input logic                             prep_turn_seeded_e3,

    output blx_eq_ref_t [NUM_PILOTS-1:0] turn_smooth_reference_e6,
    output blx_eq_ref_t [NUM_PILOTS-1:0] turn_prep_previous_e6
);

  localparam int ROT_PRODUCT_W = EQ_REF_W + EQ_COEF_W;
  localparam int ROT_SUM_W = ROT_PRODUCT_W + 1;
  // The low part of a product with a turn constant is the longer path, so it takes one bit less than
  // the high part. Each part of the product stays within 2^24 in magnitude.
  localparam int SPLIT_W = 9;
  localparam int ROT_PART_W = EQ_COEF_W + SPLIT_W + 1;
  localparam int ROT_EXACT_W = ROT_PART_W;
  localparam int PARTS = 2;
  localparam logic signed [ROT_SUM_W-1:0] ROT_HALF = ROT_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));

  function automatic logic signed [EQ_REF_W-1:0] saturate_ref(
      input logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] value);
    localparam logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] Max = (1 <<< (EQ_REF_W - 1)) - 1;
    localparam logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] Min = -(1 <<< (EQ_REF_W - 1));
    if (value > Max) return EQ_REF_W'(Max);
    if (value < Min) return EQ_REF_W'(Min);
    return EQ_REF_W'(value);
  endfunction

  // Cycles since the exponent beat, as counted in the prep stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EQ_PREP_PIPE_W-1:0] valid_pipe;
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid_pipe = prep_turn_pipe;

  // Each pilot's turn reads its own copy of the step and of the direction of the window move. The sine
  // terms take the step with the sign that the direction gives them, so each turned component is one
  // sum of two products. A sine term that is subtracted holds the ones' complement of the step, which
  // keeps the carry of a negation out of the cycle of the step read, and its products add the sine
  // constant once more to complete the negation.
  (* keep *)logic [NUM_PILOTS-1:0][EQ_STEP_W-1:0] step_re_e1;
  (* keep *)logic [NUM_PILOTS-1:0][EQ_STEP_W-1:0] step_im_e1;
  (* keep *)logic [NUM_PILOTS-1:0][EQ_STEP_W-1:0] sine_re_e1;
  (* keep *)logic [NUM_PILOTS-1:0][EQ_STEP_W-1:0] sine_im_e1;
  (* keep *)logic [NUM_PILOTS-1:0]                down_e1;

  always_ff @(posedge clk) begin
    if (fft_exp_valid) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        step_re_e1[p] <= step_turn_re;
        step_im_e1[p] <= step_turn_im;
        sine_re_e1[p] <= fft_turn_down ? ~step_turn_re : step_turn_re;
        sine_im_e1[p] <= fft_turn_down ? step_turn_im : ~step_turn_im;
        down_e1[p]    <= fft_turn_down;
      end
    end
  end

  // Turn of each stored pilot: the step, times the pilot's window move constant when the window moved,
  // rounded half up. Without a move the step is taken as it is.
  localparam int TURN_SUM_W = EQ_STEP_W + EQ_COEF_W + 1;
  localparam int STEP_LOW_W = 8;
  localparam int COEF_LOW_W = 7;
  localparam int COEF_HIGH_W = EQ_COEF_FRAC + 1 - COEF_LOW_W;
  localparam int TURN_PART_W = EQ_STEP_W - STEP_LOW_W + COEF_HIGH_W + 1;
  localparam logic signed [EQ_COEF_W-1:0] TURN_LIMIT = EQ_COEF_W'(1 <<< EQ_COEF_FRAC);
  localparam logic signed [TURN_SUM_W-1:0] TURN_HALF = TURN_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));

  // Each sum is formed in four parts, on the signed high and the low STEP_LOW_W bits of the step and
  // on the signed high and the low COEF_LOW_W bits of the constant. The turn constants stay below 2^14
  // in magnitude, so the high bits of a constant fit COEF_HIGH_W bits and every part fits
  // TURN_PART_W bits, with the sine constant that completes a negation too.
  for (genvar p = 0; p < NUM_PILOTS; p++) begin : g_turn_range
    if ((EQ_ROT_COS[p] >= TURN_LIMIT) || (EQ_ROT_COS[p] <= -TURN_LIMIT) ||
        (EQ_ROT_SIN[p] >= TURN_LIMIT) || (EQ_ROT_SIN[p] <= -TURN_LIMIT)) begin : g_error
      $error("blx_eq_turn needs turn constants below 2^14 in magnitude");
    end
  end

  function automatic logic signed [COEF_HIGH_W-1:0] coef_high(
      input logic signed [EQ_COEF_W-1:0] value);
    return COEF_HIGH_W'(value >>> COEF_LOW_W);
  endfunction

  function automatic logic signed [COEF_HIGH_W-1:0] coef_low(input logic [COEF_LOW_W-1:0] value);
    return $signed(COEF_HIGH_W'(value));
  endfunction

  // Parts of a turn, named by the halves of the step and then of the constant
  typedef struct packed {
    logic signed [TURN_PART_W-1:0] high_high;
    logic signed [TURN_PART_W-1:0] high_low;
    logic signed [TURN_PART_W-1:0] low_high;
    logic signed [TURN_PART_W-1:0] low_low;
  } turn_parts_t;

  function automatic turn_parts_t turn_parts(
      input logic [EQ_STEP_W-1:0] step, input logic [EQ_STEP_W-1:0] sine_step,
      input logic complemented, input logic signed [EQ_COEF_W-1:0] cosine,
      input logic signed [EQ_COEF_W-1:0] sine);
    logic signed [   STEP_LOW_W:0] step_high;
    logic signed [   STEP_LOW_W:0] step_low;
    logic signed [   STEP_LOW_W:0] sine_high;
    logic signed [   STEP_LOW_W:0] sine_low;
    logic signed [COEF_HIGH_W-1:0] cosine_high;
    logic signed [COEF_HIGH_W-1:0] cosine_low;
    logic signed [COEF_HIGH_W-1:0] sine_coef_high;
    logic signed [COEF_HIGH_W-1:0] sine_coef_low;
    logic signed [TURN_PART_W-1:0] negation_high;
    logic signed [TURN_PART_W-1:0] negation_low;
    turn_parts_t                   parts;
    step_high       = (STEP_LOW_W + 1)'($signed(step[EQ_STEP_W-1:STEP_LOW_W]));
    step_low        = $signed({1'b0, step[STEP_LOW_W-1:0]});
    sine_high       = (STEP_LOW_W + 1)'($signed(sine_step[EQ_STEP_W-1:STEP_LOW_W]));
    sine_low        = $signed({1'b0, sine_step[STEP_LOW_W-1:0]});
    cosine_high     = coef_high(cosine);
    cosine_low      = coef_low(cosine[COEF_LOW_W-1:0]);
    sine_coef_high  = coef_high(sine);
    sine_coef_low   = coef_low(sine[COEF_LOW_W-1:0]);
    negation_high   = complemented ? TURN_PART_W'(sine_coef_high) : '0;
    negation_low    = complemented ? TURN_PART_W'(sine_coef_low) : '0;
    parts.high_high = step_high * cosine_high + sine_high * sine_coef_high;
    parts.high_low  = step_high * cosine_low + sine_high * sine_coef_low;
    parts.low_high  = step_low * cosine_high + sine_low * sine_coef_high + negation_high;
    parts.low_low   = step_low * cosine_low + sine_low * sine_coef_low + negation_low;
    return parts;
  endfunction

  turn_parts_t                 turn_re_e2      [NUM_PILOTS];
  turn_parts_t                 turn_im_e2      [NUM_PILOTS];
  logic signed [EQ_STEP_W-1:0] link_step_re_e2;
  logic signed [EQ_STEP_W-1:0] link_step_im_e2;

  // A later window turns bin k by exp(+j 2 pi k / 32), an earlier one by its conjugate, so the sine
  // term of the real part is subtracted for a later window and that of the imaginary part for an
  // earlier one.
  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        turn_re_e2[p] <= turn_parts(
            step_re_e1[p], sine_im_e1[p], !down_e1[p], EQ_ROT_COS[p], EQ_ROT_SIN[p]
        );
        turn_im_e2[p] <= turn_parts(
            step_im_e1[p], sine_re_e1[p], down_e1[p], EQ_ROT_COS[p], EQ_ROT_SIN[p]
        );
      end
      link_step_re_e2 <= prep_turn_step_re_e1;
      link_step_im_e2 <= prep_turn_step_im_e1;
    end
  end

  // The parts join here with the rounding
  function automatic logic signed [TURN_SUM_W-1:0] turn_sum(input turn_parts_t parts);
    return (TURN_SUM_W'(parts.high_high) <<< (STEP_LOW_W + COEF_LOW_W)) +
        (TURN_SUM_W'(parts.high_low) <<< STEP_LOW_W) + (TURN_SUM_W'(parts.low_high) <<< COEF_LOW_W) +
        TURN_SUM_W'(parts.low_low) + TURN_HALF;
  endfunction

  logic signed [TURN_SUM_W-1:0]                           turn_sum_re    [NUM_PILOTS];
  logic signed [TURN_SUM_W-1:0]                           turn_sum_im    [NUM_PILOTS];
  logic signed [ EQ_STEP_W-1:0]                           turn_re        [NUM_PILOTS];
  logic signed [ EQ_STEP_W-1:0]                           turn_im        [NUM_PILOTS];

  // Two copies of the turn for each product, one for its parts on each half of the value
  (* keep *)logic        [NUM_PILOTS-1:0][PARTS-1:0][EQ_STEP_W-1:0] turn_re_cos_e3;
  (* keep *)logic        [NUM_PILOTS-1:0][PARTS-1:0][EQ_STEP_W-1:0] turn_im_cos_e3;
  (* keep *)logic        [NUM_PILOTS-1:0][PARTS-1:0][EQ_STEP_W-1:0] turn_re_sin_e3;
  (* keep *)logic        [NUM_PILOTS-1:0][PARTS-1:0][EQ_STEP_W-1:0] turn_im_sin_e3;

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      turn_sum_re[p] = turn_sum(turn_re_e2[p]);
      turn_sum_im[p] = turn_sum(turn_im_e2[p]);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      turn_re[p] = prep_turn_move_e2 ? EQ_STEP_W'(turn_sum_re[p] >>> EQ_COEF_FRAC) :
          link_step_re_e2;
      turn_im[p] = prep_turn_move_e2 ? EQ_STEP_W'(turn_sum_im[p] >>> EQ_COEF_FRAC) :
          link_step_im_e2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        for (int part = 0; part < PARTS; part++) begin
          turn_re_cos_e3[p][part] <= turn_re[p];
          turn_im_cos_e3[p][part] <= turn_re[p];
          turn_re_sin_e3[p][part] <= turn_im[p];
          turn_im_sin_e3[p][part] <= turn_im[p];
        end
      end
    end
  end

  // Pilot turn step 1: the stored pilots times their turn, and the previous LS values times the
  // pilot's constant. Each product is formed in parts, on the high and the low SPLIT_W bits of the
  // value, and a turn product also on the high and the low STEP_LOW_W bits of the turn. The next step
  // adds the parts up with the rest of the sum.
  typedef struct packed {
    logic signed [ROT_PART_W-1:0] high;
    logic signed [ROT_PART_W-1:0] low;
  } split_product_t;

  // Parts of a turn product, named by the halves of the value and then of the turn
  localparam int QUARTER_W = SPLIT_W + STEP_LOW_W + 3;

  typedef struct packed {
    logic signed [QUARTER_W-1:0] high_high;
    logic signed [QUARTER_W-1:0] high_low;
    logic signed [QUARTER_W-1:0] low_high;
    logic signed [QUARTER_W-1:0] low_low;
  } quarter_product_t;

  // Each part is formed at the width it can reach, which keeps its carry chain short. The high part
  // keeps its own width too, so its sign bit drives one row of the multiplier.
  localparam int SPLIT_HIGH_W = EQ_REF_W - SPLIT_W;

  function automatic logic signed [ROT_EXACT_W-1:0] high_product(
      input logic signed [EQ_COEF_W-1:0] factor, input logic signed [SPLIT_HIGH_W-1:0] part);
    return factor * part;
  endfunction

  function automatic logic signed [ROT_EXACT_W-1:0] low_product(
      input logic signed [EQ_COEF_W-1:0] factor, input logic [SPLIT_W-1:0] part);
    return factor * $signed({1'b0, part});
  endfunction

  function automatic split_product_t times_split(input logic signed [EQ_REF_W-1:0] value,
                                                 input logic signed [EQ_COEF_W-1:0] factor);
    split_product_t product;
    product.high = ROT_PART_W'(high_product(factor, SPLIT_HIGH_W'(value >>> SPLIT_W)));
    product.low  = ROT_PART_W'(low_product(factor, value[SPLIT_W-1:0]));
    return product;
  endfunction

  // The turn halves: the first copy of the turn serves the products with the high half of the value,
  // the second those with its low half
  function automatic quarter_product_t times_quarters(input logic signed [EQ_REF_W-1:0] value,
                                                      input logic [EQ_STEP_W-1:0] turn_for_high,
                                                      input logic [EQ_STEP_W-1:0] turn_for_low);
    logic signed      [SPLIT_HIGH_W-1:0] value_high;
    logic signed      [       SPLIT_W:0] value_low;
    quarter_product_t                    product;
    value_high = SPLIT_HIGH_W'(value >>> SPLIT_W);
    value_low = $signed({1'b0, value[SPLIT_W-1:0]});
    product.high_high = value_high * $signed(turn_for_high[EQ_STEP_W-1:STEP_LOW_W]);
    product.high_low = value_high * $signed({1'b0, turn_for_high[STEP_LOW_W-1:0]});
    product.low_high = value_low * $signed(turn_for_low[EQ_STEP_W-1:STEP_LOW_W]);
    product.low_low = value_low * $signed({1'b0, turn_for_low[STEP_LOW_W-1:0]});
    return product;
  endfunction

  quarter_product_t ref_re_cos_e4 [NUM_PILOTS];
  quarter_product_t ref_im_sin_e4 [NUM_PILOTS];
  quarter_product_t ref_re_sin_e4 [NUM_PILOTS];
  quarter_product_t ref_im_cos_e4 [NUM_PILOTS];
  split_product_t   prev_re_cos_e4[NUM_PILOTS];
  split_product_t   prev_im_sin_e4[NUM_PILOTS];
  split_product_t   prev_re_sin_e4[NUM_PILOTS];
  split_product_t   prev_im_cos_e4[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        ref_re_cos_e4[p] <= times_quarters(
            prep_turn_pilot_e3[p].re, turn_re_cos_e3[p][1], turn_re_cos_e3[p][0]
        );
        ref_im_sin_e4[p] <= times_quarters(
            prep_turn_pilot_sin_e3[p].im, turn_im_sin_e3[p][1], turn_im_sin_e3[p][0]
        );
        ref_re_sin_e4[p] <= times_quarters(
            prep_turn_pilot_sin_e3[p].re, turn_re_sin_e3[p][1], turn_re_sin_e3[p][0]
        );
        ref_im_cos_e4[p] <= times_quarters(
            prep_turn_pilot_e3[p].im, turn_im_cos_e3[p][1], turn_im_cos_e3[p][0]
        );
        prev_re_cos_e4[p] <= times_split(EQ_REF_W'(prep_turn_previous_e3[p].re), EQ_ROT_COS[p]);
        prev_im_sin_e4[p] <= times_split(EQ_REF_W'(prep_turn_previous_e3[p].im), EQ_ROT_SIN[p]);
        prev_re_sin_e4[p] <= times_split(EQ_REF_W'(prep_turn_previous_e3[p].re), EQ_ROT_SIN[p]);
        prev_im_cos_e4[p] <= times_split(EQ_REF_W'(prep_turn_previous_e3[p].im), EQ_ROT_COS[p]);
      end
    end
  end

  // Pilot turn step 2: sums, rounded half up, in two halves of their bits. The low SUM_LOW_W bits of
  // every part at its place are added with the rounding and keep their carry, and the rest of the
  // parts are added on their own. The next step adds the carry, which keeps either add short.
  localparam int SUM_LOW_W = 20;
  localparam int SUM_HIGH_W = ROT_SUM_W - SUM_LOW_W;
  localparam int LOW_TOTAL_W = SUM_LOW_W + 5;

  typedef struct packed {
    logic signed [LOW_TOTAL_W-1:0] low;
    logic signed [SUM_HIGH_W-1:0]  high;
  } split_sum_t;

  // A part at its place, split into its low bits and the rest
  function automatic logic signed [LOW_TOTAL_W-1:0] low_bits(input logic [SUM_LOW_W-1:0] value);
    return $signed({(LOW_TOTAL_W - SUM_LOW_W)'(0), value});
  endfunction

  function automatic logic signed [SUM_HIGH_W-1:0] high_bits(
      input logic signed [ROT_SUM_W-1:0] value);
    return SUM_HIGH_W'(value >>> SUM_LOW_W);
  endfunction

  function automatic split_sum_t quarters_sum(input quarter_product_t straight,
                                              input quarter_product_t other, input logic add_other);
    logic signed [ROT_SUM_W-1:0] straight_part[4];
    logic signed [ROT_SUM_W-1:0] other_part   [4];
    split_sum_t                  sum;
    straight_part[0] = ROT_SUM_W'(straight.high_high) <<< (SPLIT_W + STEP_LOW_W);
    straight_part[1] = ROT_SUM_W'(straight.high_low) <<< SPLIT_W;
    straight_part[2] = ROT_SUM_W'(straight.low_high) <<< STEP_LOW_W;
    straight_part[3] = ROT_SUM_W'(straight.low_low);
    other_part[0]    = ROT_SUM_W'(other.high_high) <<< (SPLIT_W + STEP_LOW_W);
    other_part[1]    = ROT_SUM_W'(other.high_low) <<< SPLIT_W;
    other_part[2]    = ROT_SUM_W'(other.low_high) <<< STEP_LOW_W;
    other_part[3]    = ROT_SUM_W'(other.low_low);
    sum.low          = low_bits(ROT_HALF[SUM_LOW_W-1:0]);
    sum.high         = '0;
    for (int part = 0; part < 4; part++) begin
      sum.low  = sum.low + low_bits(straight_part[part][SUM_LOW_W-1:0]);
      sum.high = sum.high + high_bits(straight_part[part]);
      if (add_other) begin
        sum.low  = sum.low + low_bits(other_part[part][SUM_LOW_W-1:0]);
        sum.high = sum.high + high_bits(other_part[part]);
      end else begin
        sum.low  = sum.low - low_bits(other_part[part][SUM_LOW_W-1:0]);
        sum.high = sum.high - high_bits(other_part[part]);
      end
    end
    return sum;
  endfunction

  function automatic split_sum_t halves_sum(input split_product_t straight,
                                            input split_product_t other, input logic add_other);
    logic signed [ROT_SUM_W-1:0] straight_part[2];
    logic signed [ROT_SUM_W-1:0] other_part   [2];
    split_sum_t                  sum;
    straight_part[0] = ROT_SUM_W'(straight.high) <<< SPLIT_W;
    straight_part[1] = ROT_SUM_W'(straight.low);
    other_part[0]    = ROT_SUM_W'(other.high) <<< SPLIT_W;
    other_part[1]    = ROT_SUM_W'(other.low);
    sum.low          = low_bits(ROT_HALF[SUM_LOW_W-1:0]);
    sum.high         = '0;
    for (int part = 0; part < 2; part++) begin
      sum.low  = sum.low + low_bits(straight_part[part][SUM_LOW_W-1:0]);
      sum.high = sum.high + high_bits(straight_part[part]);
      if (add_other) begin
        sum.low  = sum.low + low_bits(other_part[part][SUM_LOW_W-1:0]);
        sum.high = sum.high + high_bits(other_part[part]);
      end else begin
        sum.low  = sum.low - low_bits(other_part[part][SUM_LOW_W-1:0]);
        sum.high = sum.high - high_bits(other_part[part]);
      end
    end
    return sum;
  endfunction

  split_sum_t ref_sum_re_e5 [NUM_PILOTS];
  split_sum_t ref_sum_im_e5 [NUM_PILOTS];
  split_sum_t prev_sum_re_e5[NUM_PILOTS];
  split_sum_t prev_sum_im_e5[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        ref_sum_re_e5[p]  <= quarters_sum(ref_re_cos_e4[p], ref_im_sin_e4[p], 1'b0);
        ref_sum_im_e5[p]  <= quarters_sum(ref_im_cos_e4[p], ref_re_sin_e4[p], 1'b1);
        prev_sum_re_e5[p] <= halves_sum(prev_re_cos_e4[p], prev_im_sin_e4[p], prep_turn_down_e2);
        prev_sum_im_e5[p] <= halves_sum(prev_im_cos_e4[p], prev_re_sin_e4[p], !prep_turn_down_e2);
      end
    end
  end

  // Aligned reference, always turned, and previous LS values, turned or as stored. The low half's
  // carry joins the high half here, and the rounding drops the rest of the low half.
  function automatic logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] joined(input split_sum_t sum);
    logic signed [SUM_HIGH_W-1:0] high;
    high = sum.high + SUM_HIGH_W'(sum.low >>> SUM_LOW_W);
    return {high, sum.low[SUM_LOW_W-1:EQ_COEF_FRAC]};
  endfunction

  blx_eq_ref_t [NUM_PILOTS-1:0] ref_aligned_e6;
  blx_eq_ref_t [NUM_PILOTS-1:0] previous_aligned_e6;

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        ref_aligned_e6[p].re <= saturate_ref(joined(ref_sum_re_e5[p]));
        ref_aligned_e6[p].im <= saturate_ref(joined(ref_sum_im_e5[p]));
        if (!prep_turn_seeded_e3) begin
          previous_aligned_e6[p] <= '0;
        end else if (prep_turn_move_e2) begin
          previous_aligned_e6[p].re <= saturate_ref(joined(prev_sum_re_e5[p]));
          previous_aligned_e6[p].im <= saturate_ref(joined(prev_sum_im_e5[p]));
        end else begin
          previous_aligned_e6[p].re <= EQ_REF_W'(prep_turn_previous_e3[p].re);
          previous_aligned_e6[p].im <= EQ_REF_W'(prep_turn_previous_e3[p].im);
        end
      end
    end
  end

  assign turn_smooth_reference_e6 = ref_aligned_e6;
  assign turn_prep_previous_e6    = previous_aligned_e6;

endmodule
