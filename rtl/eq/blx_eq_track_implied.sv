// Implied channel of the tracking update. Each combined decision gives 1/X from a constant table,
// and each antenna's mantissa times 1/X, rounded at the bin's drop and saturated, gives D, the
// channel that the decision implies, in the units of the symbol's pilot channel. D and the bin's
// base leave with copies for the decision angle's products.
module blx_eq_track_implied
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                 dec_track_valid,
    input logic                                 dec_track_first,
    input logic                                 dec_track_last,
    input logic                                 dec_track_burst,
    input logic                                 dec_track_over,
    input blx_eq_point_t                        dec_track_point,
    input blx_eq_track_job_t                    record_track_job,
    input blx_eq_track_bin_t [NUM_ANTENNAS-1:0] record_track_bin,

    output logic                                      implied_update_valid,
    output logic                                      implied_update_first,
    output logic                                      implied_update_last,
    output blx_eq_track_wait_job_t                    implied_update_job,
    output blx_eq_track_wait_t     [NUM_ANTENNAS-1:0] implied_update_bin,

    output blx_eq_track_corr_copies_t [NUM_ANTENNAS-1:0] implied_angle_value,
    output blx_eq_track_corr_copies_t [NUM_ANTENNAS-1:0] implied_angle_base
);

  localparam int INVERSE_W = EQ_INVERSE_W;
  localparam int IMPLIED_W = BIN_W + INVERSE_W;
  localparam int IMPLIED_SUM_W = IMPLIED_W + 2;

  typedef struct packed {
    logic signed [INVERSE_W-1:0] re;
    logic signed [INVERSE_W-1:0] im;
  } inverse_t;

  // 1/X = conj(X) / |X|^2 of a decided point in 14 fraction bits
  function automatic inverse_t inverse_of(input logic mod16, input blx_eq_point_t point);
    logic [INVERSE_W-1:0] size_re;
    logic [INVERSE_W-1:0] size_im;
    if (!mod16) begin
      size_re = EQ_INVERSE_QPSK;
      size_im = EQ_INVERSE_QPSK;
    end else if (point.re_outer && point.im_outer) begin
      size_re = EQ_INVERSE_OUTER;
      size_im = EQ_INVERSE_OUTER;
    end else if (point.re_outer || point.im_outer) begin
      size_re = point.re_outer ? EQ_INVERSE_FAR : EQ_INVERSE_NEAR;
      size_im = point.im_outer ? EQ_INVERSE_FAR : EQ_INVERSE_NEAR;
    end else begin
      size_re = EQ_INVERSE_INNER;
      size_im = EQ_INVERSE_INNER;
    end
    return
    '{
        re: point.re_negative ? -$signed(size_re) : $signed(size_re),
        im: point.im_negative ? $signed(size_im) : -$signed(size_im)
    }
    ;
  endfunction

  // Implied channel 1: 1/X and the erasure verdict of the bin. The products rr, ii, ri and ir of
  // the mantissas with 1/X are formed in four pieces each, on a signed high and an unsigned low
  // half of both operands, because a product on half of the mantissa missed the clock. Piece
  // 2 v + f reads its own copy of half v of the mantissa and half f of 1/X.
  localparam int PRODUCTS = EQ_TRACK_PRODUCTS;
  localparam int PIECES = 4;
  localparam int MANT_LOW_W = BIN_W / 2;
  localparam int INVERSE_LOW_W = INVERSE_W / 2;
  localparam int HALF_W = MANT_LOW_W;
  localparam int PIECE_W = 2 * (HALF_W + 1);

  function automatic logic [HALF_W-1:0] mant_half(input logic [BIN_W-1:0] value, input int part);
    return (part == 1) ? value[BIN_W-1:MANT_LOW_W] : value[MANT_LOW_W-1:0];
  endfunction

  function automatic logic [HALF_W-1:0] inverse_half(input logic [INVERSE_W-1:0] value,
                                                     input int part);
    return (part == 1) ? value[INVERSE_W-1:INVERSE_LOW_W] : value[INVERSE_LOW_W-1:0];
  endfunction

  logic valid_u1;
  logic first_u1;
  logic last_u1;
  logic burst_u1;
  logic erased_u1;
  blx_eq_track_job_t job_u1;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0] bin_u1;

  inverse_t inverse;
  logic [BIN_W-1:0] product_mant[NUM_ANTENNAS][PRODUCTS];
  logic [INVERSE_W-1:0] product_factor[PRODUCTS];

  (* keep *) logic [NUM_ANTENNAS-1:0][PRODUCTS-1:0][PIECES-1:0][HALF_W-1:0] mant_u1;
  (* keep *) logic [NUM_ANTENNAS-1:0][PRODUCTS-1:0][PIECES-1:0][HALF_W-1:0] factor_u1;

  assign inverse = inverse_of(record_track_job.mod16, dec_track_point);

  always_comb begin
    product_factor = '{inverse.re, inverse.im, inverse.im, inverse.re};
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      product_mant[a] = '{
          record_track_bin[a].mant_re,
          record_track_bin[a].mant_im,
          record_track_bin[a].mant_re,
          record_track_bin[a].mant_im
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u1 <= 1'b0;
    else valid_u1 <= dec_track_valid;
  end

  always_ff @(posedge clk) begin
    if (dec_track_valid) begin
      first_u1  <= dec_track_first;
      last_u1   <= dec_track_last;
      burst_u1  <= dec_track_burst;
      erased_u1 <= dec_track_burst || dec_track_over;
      job_u1    <= record_track_job;
      bin_u1    <= record_track_bin;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int p = 0; p < PRODUCTS; p++) begin
          for (int k = 0; k < PIECES; k++) begin
            mant_u1[a][p][k]   <= mant_half(product_mant[a][p], k / 2);
            factor_u1[a][p][k] <= inverse_half(product_factor[p], k % 2);
          end
        end
      end
    end
  end

  // Implied channel 2: the pieces of the products, and half of the last bit that the shift
  // drops. The drop is at least 7, so the half is never 2^-1.
  function automatic logic signed [PIECE_W-1:0] piece(input logic [HALF_W-1:0] value,
                                                      input logic [HALF_W-1:0] factor, input int k);
    logic signed [HALF_W:0] value_piece;
    logic signed [HALF_W:0] factor_piece;
    value_piece  = (k / 2 == 1) ? $signed({value[HALF_W-1], value}) : $signed({1'b0, value});
    factor_piece = (k % 2 == 1) ? $signed({factor[HALF_W-1], factor}) : $signed({1'b0, factor});
    return PIECE_W'(value_piece * factor_piece);
  endfunction

  logic                                  valid_u2;
  logic                                  first_u2;
  logic                                  last_u2;
  logic                                  burst_u2;
  logic                                  erased_u2;
  blx_eq_track_job_t                     job_u2;
  blx_eq_track_bin_t [ NUM_ANTENNAS-1:0] bin_u2;
  logic signed       [      PIECE_W-1:0] pieces_u2 [NUM_ANTENNAS] [PRODUCTS][PIECES];
  logic              [IMPLIED_SUM_W-1:0] half_u2   [NUM_ANTENNAS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u2 <= 1'b0;
    else valid_u2 <= valid_u1;
  end

  always_ff @(posedge clk) begin
    if (valid_u1) begin
      first_u2  <= first_u1;
      last_u2   <= last_u1;
      burst_u2  <= burst_u1;
      erased_u2 <= erased_u1;
      job_u2    <= job_u1;
      bin_u2    <= bin_u1;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int p = 0; p < PRODUCTS; p++) begin
          for (int k = 0; k < PIECES; k++) begin
            pieces_u2[a][p][k] <= piece(mant_u1[a][p][k], factor_u1[a][p][k], k);
          end
        end
        half_u2[a] <= IMPLIED_SUM_W'(1) << (bin_u1[a].drop - 1'b1);
      end
    end
  end

  // Implied channel 3: rr - ii and ri + ir with the half, summed from the pieces in a low part of
  // SPLIT_W bits with its carries and a high part without them, because a join of full width
  // missed the clock. A subtracted piece enters as its complement, and the low part takes the ones.
  localparam int SPLIT_W = 16;
  localparam int LOW_SUM_W = SPLIT_W + 4;
  localparam int HIGH_SUM_W = IMPLIED_SUM_W - SPLIT_W;

  typedef struct packed {
    logic [HIGH_SUM_W-1:0] high;
    logic [LOW_SUM_W-1:0]  low;
  } split_sum_t;

  function automatic split_sum_t split_sum(input logic signed [PIECE_W-1:0] first[PIECES],
                                           input logic signed [PIECE_W-1:0] second[PIECES],
                                           input logic subtract,
                                           input logic [IMPLIED_SUM_W-1:0] half);
    split_sum_t                     sum;
    logic       [IMPLIED_SUM_W-1:0] term;
    sum.low  = LOW_SUM_W'(half[SPLIT_W-1:0]) + (subtract ? LOW_SUM_W'(PIECES) : '0);
    sum.high = half[IMPLIED_SUM_W-1:SPLIT_W];
    for (int k = 0; k < PIECES; k++) begin
      term = IMPLIED_SUM_W'(first[k]) <<< (MANT_LOW_W * (k / 2) + INVERSE_LOW_W * (k % 2));
      sum.low = sum.low + LOW_SUM_W'(term[SPLIT_W-1:0]);
      sum.high = sum.high + term[IMPLIED_SUM_W-1:SPLIT_W];
      term = IMPLIED_SUM_W'(second[k]) <<< (MANT_LOW_W * (k / 2) + INVERSE_LOW_W * (k % 2));
      if (subtract) term = ~term;
      sum.low  = sum.low + LOW_SUM_W'(term[SPLIT_W-1:0]);
      sum.high = sum.high + term[IMPLIED_SUM_W-1:SPLIT_W];
    end
    return sum;
  endfunction

  logic                                 valid_u3;
  logic                                 first_u3;
  logic                                 last_u3;
  logic                                 burst_u3;
  logic                                 erased_u3;
  blx_eq_track_job_t                    job_u3;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0] bin_u3;
  split_sum_t                           implied_re_u3[NUM_ANTENNAS];
  split_sum_t                           implied_im_u3[NUM_ANTENNAS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u3 <= 1'b0;
    else valid_u3 <= valid_u2;
  end

  always_ff @(posedge clk) begin
    if (valid_u2) begin
      first_u3  <= first_u2;
      last_u3   <= last_u2;
      burst_u3  <= burst_u2;
      erased_u3 <= erased_u2;
      job_u3    <= job_u2;
      bin_u3    <= bin_u2;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        implied_re_u3[a] <= split_sum(pieces_u2[a][0], pieces_u2[a][1], 1'b1, half_u2[a]);
        implied_im_u3[a] <= split_sum(pieces_u2[a][2], pieces_u2[a][3], 1'b0, half_u2[a]);
      end
    end
  end

  // Implied channel 4: the parts joined, which completes the rounding
  logic                                  valid_u4;
  logic                                  first_u4;
  logic                                  last_u4;
  logic                                  burst_u4;
  logic                                  erased_u4;
  blx_eq_track_job_t                     job_u4;
  blx_eq_track_bin_t [ NUM_ANTENNAS-1:0] bin_u4;
  logic signed       [IMPLIED_SUM_W-1:0] rounded_re_u4[NUM_ANTENNAS];
  logic signed       [IMPLIED_SUM_W-1:0] rounded_im_u4[NUM_ANTENNAS];

  function automatic logic [IMPLIED_SUM_W-1:0] joined(input split_sum_t sum);
    return (IMPLIED_SUM_W'(sum.high) << SPLIT_W) + IMPLIED_SUM_W'(sum.low);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u4 <= 1'b0;
    else valid_u4 <= valid_u3;
  end

  always_ff @(posedge clk) begin
    if (valid_u3) begin
      first_u4  <= first_u3;
      last_u4   <= last_u3;
      burst_u4  <= burst_u3;
      erased_u4 <= erased_u3;
      job_u4    <= job_u3;
      bin_u4    <= bin_u3;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        rounded_re_u4[a] <= joined(implied_re_u3[a]);
        rounded_im_u4[a] <= joined(implied_im_u3[a]);
      end
    end
  end

  // Implied channel 5: D, shifted to the units of the pilot channel and saturated. From here the
  // bins also enter the wait for R.
  function automatic logic signed [EQ_TRACK_W-1:0] saturate_implied(
      input logic signed [IMPLIED_SUM_W-1:0] value, input logic [EQ_TRACK_DROP_W-1:0] drop);
    localparam logic signed [IMPLIED_SUM_W-1:0] Max = (1 <<< (EQ_TRACK_W - 1)) - 1;
    localparam logic signed [IMPLIED_SUM_W-1:0] Min = -(1 <<< (EQ_TRACK_W - 1));
    logic signed [IMPLIED_SUM_W-1:0] moved;
    moved = value >>> drop;
    if (moved > Max) return EQ_TRACK_W'(Max);
    if (moved < Min) return EQ_TRACK_W'(Min);
    return EQ_TRACK_W'(moved);
  endfunction

  logic                                      valid_u5;
  logic                                      first_u5;
  logic                                      last_u5;
  blx_eq_track_wait_job_t                    job_u5;
  blx_eq_track_wait_t     [NUM_ANTENNAS-1:0] bin_u5;
  blx_eq_track_t          [NUM_ANTENNAS-1:0] implied;

  // Each piece of the correlation's products reads its own copies of D and of the turned channel,
  // for the products rr, ii, ir and ri
  localparam int CORR_PIECES = EQ_TRACK_CORR_PIECES;

  (* keep *)logic [NUM_ANTENNAS-1:0][PRODUCTS-1:0][CORR_PIECES-1:0][EQ_TRACK_W-1:0] corr_implied_u5;
  (* keep *)logic [NUM_ANTENNAS-1:0][PRODUCTS-1:0][CORR_PIECES-1:0][EQ_TRACK_W-1:0] corr_base_u5;

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      implied[a].re = saturate_implied(rounded_re_u4[a], bin_u4[a].drop);
      implied[a].im = saturate_implied(rounded_im_u4[a], bin_u4[a].drop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u5 <= 1'b0;
    else valid_u5 <= valid_u4;
  end

  always_ff @(posedge clk) begin
    if (valid_u4) begin
      first_u5 <= first_u4;
      last_u5  <= last_u4;
      job_u5   <= '{job: job_u4, burst: burst_u4, erased: erased_u4};
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        bin_u5[a].implied <= implied[a];
        bin_u5[a].base <= bin_u4[a].base;
        bin_u5[a].pilot_exp <= bin_u4[a].pilot_exp;
        corr_implied_u5[a] <= {
          {CORR_PIECES{implied[a].re}},
          {CORR_PIECES{implied[a].im}},
          {CORR_PIECES{implied[a].im}},
          {CORR_PIECES{implied[a].re}}
        };
        corr_base_u5[a] <= {
          {CORR_PIECES{bin_u4[a].base.im}},
          {CORR_PIECES{bin_u4[a].base.re}},
          {CORR_PIECES{bin_u4[a].base.im}},
          {CORR_PIECES{bin_u4[a].base.re}}
        };
      end
    end
  end
  assign implied_update_valid = valid_u5;
  assign implied_update_first = first_u5;
  assign implied_update_last  = last_u5;
  assign implied_update_job   = job_u5;
  assign implied_update_bin   = bin_u5;
  assign implied_angle_value  = corr_implied_u5;
  assign implied_angle_base   = corr_base_u5;

endmodule
