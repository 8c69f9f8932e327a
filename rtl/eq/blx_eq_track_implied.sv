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

  // Implied channel 1: 1/X and the erasure verdict of the bin
  logic                                 valid_u1;
  logic                                 first_u1;
  logic                                 last_u1;
  logic                                 burst_u1;
  logic                                 erased_u1;
  blx_eq_track_job_t                    job_u1;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0] bin_u1;
  inverse_t                             inverse;

  // Each product reads its own copy of both operands: rr, ii, ri and ir
  localparam int PRODUCTS = EQ_TRACK_PRODUCTS;

  (* keep *)logic [NUM_ANTENNAS-1:0][PRODUCTS-1:0][    BIN_W-1:0] mant_u1;
  (* keep *)logic [NUM_ANTENNAS-1:0][PRODUCTS-1:0][INVERSE_W-1:0] factor_u1;

  assign inverse = inverse_of(record_track_job.mod16, dec_track_point);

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
        mant_u1[a] <= {
          record_track_bin[a].mant_im,
          record_track_bin[a].mant_re,
          record_track_bin[a].mant_im,
          record_track_bin[a].mant_re
        };
        factor_u1[a] <= {inverse.re, inverse.im, inverse.im, inverse.re};
      end
    end
  end

  // Implied channel 2: mantissa times 1/X, per antenna, in two parts of the mantissa, its signed
  // high bits and its low MANT_LOW_W bits
  localparam int MANT_LOW_W = 8;
  localparam int MANT_HIGH_W = BIN_W - MANT_LOW_W;
  localparam int MANT_PART_W = INVERSE_W + MANT_LOW_W + 1;

  typedef struct packed {
    logic signed [MANT_PART_W-1:0] high;
    logic signed [MANT_PART_W-1:0] low;
  } mant_split_t;

  function automatic mant_split_t times_inverse(input logic signed [BIN_W-1:0] value,
                                                input logic signed [INVERSE_W-1:0] factor);
    logic signed [MANT_HIGH_W-1:0] high;
    high = MANT_HIGH_W'(value >>> MANT_LOW_W);
    return
    '{
        high: MANT_PART_W'(factor * high),
        low: MANT_PART_W'(factor * $signed({1'b0, value[MANT_LOW_W-1:0]}))
    }
    ;
  endfunction

  function automatic logic signed [IMPLIED_SUM_W-1:0] mant_joined(input mant_split_t product);
    return (IMPLIED_SUM_W'(product.high) <<< MANT_LOW_W) + IMPLIED_SUM_W'(product.low);
  endfunction

  logic                                 valid_u2;
  logic                                 first_u2;
  logic                                 last_u2;
  logic                                 burst_u2;
  logic                                 erased_u2;
  blx_eq_track_job_t                    job_u2;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0] bin_u2;
  mant_split_t                          rr_u2     [NUM_ANTENNAS];
  mant_split_t                          ii_u2     [NUM_ANTENNAS];
  mant_split_t                          ri_u2     [NUM_ANTENNAS];
  mant_split_t                          ir_u2     [NUM_ANTENNAS];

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
        rr_u2[a] <= times_inverse(mant_u1[a][0], factor_u1[a][0]);
        ii_u2[a] <= times_inverse(mant_u1[a][1], factor_u1[a][1]);
        ri_u2[a] <= times_inverse(mant_u1[a][2], factor_u1[a][2]);
        ir_u2[a] <= times_inverse(mant_u1[a][3], factor_u1[a][3]);
      end
    end
  end

  // Implied channel 3: complex sums
  logic                                  valid_u3;
  logic                                  first_u3;
  logic                                  last_u3;
  logic                                  burst_u3;
  logic                                  erased_u3;
  blx_eq_track_job_t                     job_u3;
  blx_eq_track_bin_t [ NUM_ANTENNAS-1:0] bin_u3;
  logic signed       [IMPLIED_SUM_W-1:0] implied_re_u3[NUM_ANTENNAS];
  logic signed       [IMPLIED_SUM_W-1:0] implied_im_u3[NUM_ANTENNAS];
  logic signed       [IMPLIED_SUM_W-1:0] half_u3      [NUM_ANTENNAS];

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
        implied_re_u3[a] <= mant_joined(rr_u2[a]) - mant_joined(ii_u2[a]);
        implied_im_u3[a] <= mant_joined(ri_u2[a]) + mant_joined(ir_u2[a]);
        half_u3[a]       <= IMPLIED_SUM_W'(1) <<< (bin_u2[a].drop - 1'b1);
      end
    end
  end

  // Implied channel 4: half of the last bit that the shift drops
  logic                                  valid_u4;
  logic                                  first_u4;
  logic                                  last_u4;
  logic                                  burst_u4;
  logic                                  erased_u4;
  blx_eq_track_job_t                     job_u4;
  blx_eq_track_bin_t [ NUM_ANTENNAS-1:0] bin_u4;
  logic signed       [IMPLIED_SUM_W-1:0] rounded_re_u4[NUM_ANTENNAS];
  logic signed       [IMPLIED_SUM_W-1:0] rounded_im_u4[NUM_ANTENNAS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u4 <= 1'b0;
    else valid_u4 <= valid_u3;
  end

  // The drop is at least 7, so the half is never 2^-1. It is decoded a stage early, for the clock.
  always_ff @(posedge clk) begin
    if (valid_u3) begin
      first_u4  <= first_u3;
      last_u4   <= last_u3;
      burst_u4  <= burst_u3;
      erased_u4 <= erased_u3;
      job_u4    <= job_u3;
      bin_u4    <= bin_u3;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        rounded_re_u4[a] <= implied_re_u3[a] + half_u3[a];
        rounded_im_u4[a] <= implied_im_u3[a] + half_u3[a];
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
