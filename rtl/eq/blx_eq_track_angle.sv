// Decision angle of the tracking update. D times the conjugate turned channel is summed over the
// job's bins that count, brought to 16 bits as the CPE is, and made a unit phasor R by
// blx_eq_phasor, as the common phase step is. R is held in copies for the write pass until the
// next job's.
module blx_eq_track_angle
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic implied_angle_valid,
    input logic implied_angle_first,
    input logic implied_angle_last,
    input logic implied_angle_state_valid,
    input logic implied_angle_erased,
    input blx_eq_track_corr_copies_t [NUM_ANTENNAS-1:0] implied_angle_value,
    input blx_eq_track_corr_copies_t [NUM_ANTENNAS-1:0] implied_angle_base,

    output blx_eq_track_turn_copies_t angle_write_turn
);

  localparam int CORR_TERM_W = 2 * EQ_TRACK_W + 1;
  localparam int ACC_W = EQ_CORR_W;
  localparam logic signed [EQ_STEP_W-1:0] UNIT = EQ_STEP_W'(1 <<< EQ_STEP_FRAC);
  localparam int PRODUCTS = EQ_TRACK_PRODUCTS;
  localparam int CORR_PIECES = EQ_TRACK_CORR_PIECES;

  logic                                         valid_u5;
  logic                                         first_u5;
  logic                                         last_u5;
  blx_eq_track_corr_copies_t [NUM_ANTENNAS-1:0] corr_implied_u5;
  blx_eq_track_corr_copies_t [NUM_ANTENNAS-1:0] corr_base_u5;

  assign valid_u5        = implied_angle_valid;
  assign first_u5        = implied_angle_first;
  assign last_u5         = implied_angle_last;
  assign corr_implied_u5 = implied_angle_value;
  assign corr_base_u5    = implied_angle_base;

  // Decision angle 1: D times the conjugate turned channel, in four pieces on a signed high and
  // an unsigned low half of each, because a product on half of one missed the clock
  localparam int CORR_LOW_HALF = EQ_TRACK_W / 2;
  localparam int CORR_HIGH_HALF = EQ_TRACK_W - CORR_LOW_HALF;
  localparam int CORR_PIECE_W = 2 * (CORR_HIGH_HALF + 1);

  function automatic logic signed [CORR_PIECE_W-1:0] corr_piece(
      input logic [EQ_TRACK_W-1:0] value, input logic [EQ_TRACK_W-1:0] factor, input int value_part,
      input int factor_part);
    logic signed [CORR_HIGH_HALF:0] value_piece;
    logic signed [CORR_HIGH_HALF:0] factor_piece;
    value_piece = (value_part == 1) ? (CORR_HIGH_HALF + 1)
        '($signed(value[EQ_TRACK_W-1:CORR_LOW_HALF])) : $signed({1'b0, value[CORR_LOW_HALF-1:0]});
    factor_piece = (factor_part == 1) ? (CORR_HIGH_HALF + 1)
        '($signed(factor[EQ_TRACK_W-1:CORR_LOW_HALF])) : $signed({1'b0, factor[CORR_LOW_HALF-1:0]});
    return CORR_PIECE_W'(value_piece * factor_piece);
  endfunction

  logic                           valid_u6;
  logic                           first_u6;
  logic                           last_u6;
  logic                           counted_u6;
  logic signed [CORR_PIECE_W-1:0] corr_pieces_u6[NUM_ANTENNAS][PRODUCTS][CORR_PIECES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u6 <= 1'b0;
    else valid_u6 <= valid_u5;
  end

  always_ff @(posedge clk) begin
    if (valid_u5) begin
      first_u6   <= first_u5;
      last_u6    <= last_u5;
      counted_u6 <= implied_angle_state_valid && !implied_angle_erased;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int p = 0; p < PRODUCTS; p++) begin
          for (int v = 0; v < 2; v++) begin
            for (int f = 0; f < 2; f++) begin
              corr_pieces_u6[a][p][2*v+f] <=
                  corr_piece(corr_implied_u5[a][p][2*v+f], corr_base_u5[a][p][2*v+f], v, f);
            end
          end
        end
      end
    end
  end

  // Decision angle 2: each product joined from its pieces
  logic                          valid_j6;
  logic                          first_j6;
  logic                          last_j6;
  logic                          counted_j6;
  logic signed [CORR_TERM_W-1:0] corr_product_j6[NUM_ANTENNAS][PRODUCTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_j6 <= 1'b0;
    else valid_j6 <= valid_u6;
  end

  always_ff @(posedge clk) begin
    if (valid_u6) begin
      first_j6   <= first_u6;
      last_j6    <= last_u6;
      counted_j6 <= counted_u6;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int p = 0; p < PRODUCTS; p++) begin
          corr_product_j6[a][p] <= (CORR_TERM_W'(corr_pieces_u6[a][p][3]) <<< (2 * CORR_LOW_HALF)) +
              (CORR_TERM_W'(corr_pieces_u6[a][p][2]) <<< CORR_LOW_HALF) +
              (CORR_TERM_W'(corr_pieces_u6[a][p][1]) <<< CORR_LOW_HALF) +
              CORR_TERM_W'(corr_pieces_u6[a][p][0]);
        end
      end
    end
  end

  // Decision angle 3: the bin's term of each antenna, or zero when it does not count. From here
  // every sum is kept in a low half of ACC_LOW_W bits and a high half, and the carries out of the
  // low half are only added to the high half at the accumulation, because a term or antenna sum of
  // full width missed the clock. The imaginary term p2 - p3 is formed as p2 + ~p3 + 1.
  localparam int ACC_LOW_W = ACC_W / 2;
  localparam int ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam int TERM_LOW_W = ACC_LOW_W + 1;
  localparam int TERM_HIGH_W = CORR_TERM_W - ACC_LOW_W + 1;

  typedef struct packed {
    logic [TERM_LOW_W-1:0]         low;
    logic signed [TERM_HIGH_W-1:0] high;
  } term_t;

  // a + b + carry in halves
  function automatic term_t term_halves(input logic [CORR_TERM_W-1:0] a,
                                        input logic [CORR_TERM_W-1:0] b, input logic carry);
    term_t result;
    result.low = TERM_LOW_W'(a[ACC_LOW_W-1:0]) + TERM_LOW_W'(b[ACC_LOW_W-1:0]) + TERM_LOW_W'(carry);
    result.high = TERM_HIGH_W'($signed(a[CORR_TERM_W-1:ACC_LOW_W])) +
        TERM_HIGH_W'($signed(b[CORR_TERM_W-1:ACC_LOW_W]));
    return result;
  endfunction

  logic  valid_u7;
  logic  first_u7;
  logic  last_u7;
  term_t term_re_u7[NUM_ANTENNAS];
  term_t term_im_u7[NUM_ANTENNAS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u7 <= 1'b0;
    else valid_u7 <= valid_j6;
  end

  always_ff @(posedge clk) begin
    if (valid_j6) begin
      first_u7 <= first_j6;
      last_u7  <= last_j6;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        term_re_u7[a] <= counted_j6 ? term_halves(
            corr_product_j6[a][0], corr_product_j6[a][1], 1'b0
        ) : '0;
        term_im_u7[a] <= counted_j6 ? term_halves(
            corr_product_j6[a][2], ~corr_product_j6[a][3], 1'b1
        ) : '0;
      end
    end
  end

  // Decision angle 4: the bin's term over both antennas, still in halves
  localparam int SUM_LOW_W = TERM_LOW_W + NUM_ANTENNAS - 1;

  logic                         valid_u8;
  // One copy of the restart for each half of each component's accumulator
  (* keep *)logic        [           3:0] first_u8;
  logic                         last_u8;
  logic        [ SUM_LOW_W-1:0] term_re_low_u8;
  logic        [ SUM_LOW_W-1:0] term_im_low_u8;
  logic signed [ACC_HIGH_W-1:0] term_re_high_u8;
  logic signed [ACC_HIGH_W-1:0] term_im_high_u8;
  logic        [ SUM_LOW_W-1:0] term_re_low;
  logic        [ SUM_LOW_W-1:0] term_im_low;
  logic signed [ACC_HIGH_W-1:0] term_re_high;
  logic signed [ACC_HIGH_W-1:0] term_im_high;

  always_comb begin
    term_re_low  = '0;
    term_im_low  = '0;
    term_re_high = '0;
    term_im_high = '0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      term_re_low  = term_re_low + SUM_LOW_W'(term_re_u7[a].low);
      term_im_low  = term_im_low + SUM_LOW_W'(term_im_u7[a].low);
      term_re_high = term_re_high + ACC_HIGH_W'(term_re_u7[a].high);
      term_im_high = term_im_high + ACC_HIGH_W'(term_im_u7[a].high);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u8 <= 1'b0;
    else valid_u8 <= valid_u7;
  end

  always_ff @(posedge clk) begin
    if (valid_u7) begin
      first_u8        <= {4{first_u7}};
      last_u8         <= last_u7;
      term_re_low_u8  <= term_re_low;
      term_im_low_u8  <= term_im_low;
      term_re_high_u8 <= term_re_high;
      term_im_high_u8 <= term_im_high;
    end
  end

  // Decision angle 5: the sum over the job's bins, in the two halves. The carries out of the low
  // half are added to the high half with the next bin, and after the last bin in the final join.
  localparam int CARRY_W = SUM_LOW_W + 1 - ACC_LOW_W;

  logic                         rho_valid;
  logic        [ ACC_LOW_W-1:0] rho_re_low;
  logic        [ ACC_LOW_W-1:0] rho_im_low;
  logic signed [ACC_HIGH_W-1:0] rho_re_high;
  logic signed [ACC_HIGH_W-1:0] rho_im_high;
  logic        [   CARRY_W-1:0] carry_re;
  logic        [   CARRY_W-1:0] carry_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rho_valid <= 1'b0;
    else rho_valid <= valid_u8 && last_u8;
  end

  always_ff @(posedge clk) begin
    if (valid_u8) begin
      {carry_re, rho_re_low} <= (SUM_LOW_W + 1)'(first_u8[0] ? '0 : rho_re_low) +
          (SUM_LOW_W + 1)'(term_re_low_u8);
      {carry_im, rho_im_low} <= (SUM_LOW_W + 1)'(first_u8[1] ? '0 : rho_im_low) +
          (SUM_LOW_W + 1)'(term_im_low_u8);
      rho_re_high <= (first_u8[2] ? '0 : rho_re_high + ACC_HIGH_W'(carry_re)) + term_re_high_u8;
      rho_im_high <= (first_u8[3] ? '0 : rho_im_high + ACC_HIGH_W'(carry_im)) + term_im_high_u8;
    end
  end

  // Decision angle 6: the last carries, which complete the correlation
  logic                    rho_valid_u9;
  logic signed [ACC_W-1:0] rho_re;
  logic signed [ACC_W-1:0] rho_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rho_valid_u9 <= 1'b0;
    else rho_valid_u9 <= rho_valid;
  end

  always_ff @(posedge clk) begin
    if (rho_valid) begin
      rho_re <= {rho_re_high + ACC_HIGH_W'(carry_re), rho_re_low};
      rho_im <= {rho_im_high + ACC_HIGH_W'(carry_im), rho_im_low};
    end
  end

  // Normalization 1: the shift that brings both components to 16 bits, as the CPE's
  localparam int NORM_DROP_W = $clog2(ACC_W);

  logic                          norm_valid_n1;
  logic signed [      ACC_W-1:0] rho_re_n1;
  logic signed [      ACC_W-1:0] rho_im_n1;
  logic        [NORM_DROP_W-1:0] norm_drop_n1;
  logic        [EQ_LENGTH_W-1:0] rho_length;

  assign rho_length = eq_bitlen(eq_fit_magnitude(64'(rho_re)) | eq_fit_magnitude(64'(rho_im)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) norm_valid_n1 <= 1'b0;
    else norm_valid_n1 <= rho_valid_u9;
  end

  always_ff @(posedge clk) begin
    if (rho_valid_u9) begin
      rho_re_n1 <= rho_re;
      rho_im_n1 <= rho_im;
      norm_drop_n1 <= (rho_length > EQ_LENGTH_W'(BIN_W - 1)) ?
          NORM_DROP_W'(rho_length - EQ_LENGTH_W'(BIN_W - 1)) : '0;
    end
  end

  // Normalization 2: the correlation in 16 bits, held until the next job's
  logic                    norm_valid_n2;
  logic signed [BIN_W-1:0] corr_re_n2;
  logic signed [BIN_W-1:0] corr_im_n2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) norm_valid_n2 <= 1'b0;
    else norm_valid_n2 <= norm_valid_n1;
  end

  always_ff @(posedge clk) begin
    if (norm_valid_n1) begin
      corr_re_n2 <= BIN_W'(rho_re_n1 >>> norm_drop_n1);
      corr_im_n2 <= BIN_W'(rho_im_n1 >>> norm_drop_n1);
    end
  end

  // R, the correlation normalized to a unit phasor. The angle of the decisions is applied through
  // R, not as an angle.
  logic                         phasor_valid;
  logic signed [ EQ_STEP_W-1:0] phasor_re;
  logic signed [ EQ_STEP_W-1:0] phasor_im;
  logic                         phasor_large;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [EQ_ANGLE_W-1:0] phasor_angle;
  /* verilator lint_on UNUSEDSIGNAL */

  blx_eq_phasor u_phasor (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid_n2),
      .in_re    (corr_re_n2),
      .in_im    (corr_im_n2),
      .out_valid(phasor_valid),
      .out_re   (phasor_re),
      .out_im   (phasor_im),
      .out_large(phasor_large),
      .out_angle(phasor_angle)
  );

  // R, or no turn, held for the job's write pass
  // The ready strobe is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic turn_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // One copy of R for each part of each product of the pass: rr, ii, ri and ir
  localparam int TURN_COPIES = EQ_TRACK_TURN_COPIES;

  (* keep *) logic [PRODUCTS-1:0][TURN_COPIES-1:0][EQ_STEP_W-1:0] turn;
  logic signed [EQ_STEP_W-1:0] turn_re;
  logic signed [EQ_STEP_W-1:0] turn_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_ready <= 1'b0;
    else turn_ready <= phasor_valid;
  end

  assign turn_re = phasor_large ? phasor_re : UNIT;
  assign turn_im = phasor_large ? phasor_im : '0;

  always_ff @(posedge clk) begin
    if (phasor_valid) begin
      turn <= {
        {TURN_COPIES{turn_re}},
        {TURN_COPIES{turn_im}},
        {TURN_COPIES{turn_im}},
        {TURN_COPIES{turn_re}}
      };
    end
  end

  assign angle_write_turn = turn;

endmodule
