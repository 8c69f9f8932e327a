// Update side of decision-directed channel tracking. Each combined decision gives 1/X from a constant
// table, and each antenna's mantissa times 1/X gives D, the channel that the decision implies. The
// products of D with the conjugate turned channel, over the job's bins that are not erased, give the
// angle that the decisions show, which the step's CORDIC, reciprocal and scaling make a unit phasor R.
// The bins wait in a fixed delay until R is known, and a write pass then stores
// G' = B + ((D - B) >>> s) per bin, with B the turned channel times R, antenna A's bins before B's.
module blx_eq_track_update
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                  dec_track_valid,
    input logic                                  dec_track_first,
    input logic                                  dec_track_last,
    input logic                                  dec_track_burst,
    input logic                                  dec_track_over,
    input blx_eq_point_t                         dec_track_point,
    input blx_eq_track_job_t                     record_track_job,
    input blx_eq_track_bin_t [NUM_ANTENNAS-1:0] record_track_bin,

    output logic                       ram_write_valid,
    output logic [EQ_TRACK_ADDR_W-1:0] ram_write_addr,
    output blx_eq_track_t              ram_write_data,

    output logic                 stream_write_valid,
    output logic [ STREAM_W-1:0] stream_write_index,
    output logic                 stream_write_seeded,
    output logic [EQ_PEXP_W-1:0] stream_write_exp
);

  localparam int INVERSE_W = EQ_INVERSE_W;
  localparam int IMPLIED_W = BIN_W + INVERSE_W;
  localparam int IMPLIED_SUM_W = IMPLIED_W + 2;
  localparam int CORR_TERM_W = 2 * EQ_TRACK_W + 1;
  localparam int ACC_W = EQ_CORR_W;
  localparam int CORDIC_STAGES = 14;
  localparam int MAG_W = BIN_W + 1;
  localparam int MAG_MIN = 4096;
  // Cycles from a bin's D to its write pass: the rest of the job's decisions, the correlation,
  // normalization, CORDIC, reciprocal and scaling of R
  localparam int CORDIC_LATENCY = CORDIC_STAGES + 3;
  localparam int WAIT = (NUM_DATA_BINS - 1) + 6 + 2 + CORDIC_LATENCY + EQ_RECIP_LATENCY + 4;
  localparam int WAIT_B = WAIT + NUM_DATA_BINS;
  localparam int WAIT_LAST = (NUM_ANTENNAS == 2) ? WAIT_B : WAIT;
  localparam logic signed [EQ_STEP_W-1:0] UNIT = EQ_STEP_W'(1 <<< EQ_STEP_FRAC);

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
    return '{
        re: point.re_negative ? -$signed(size_re) : $signed(size_re),
        im: point.im_negative ? $signed(size_im) : -$signed(size_im)
    };
  endfunction

  // Implied channel 1: 1/X and the erasure verdict of the bin
  logic                                        valid_u1;
  logic                                        first_u1;
  logic                                        last_u1;
  logic                                        burst_u1;
  logic                                        erased_u1;
  blx_eq_track_job_t                           job_u1;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0]        bin_u1;
  inverse_t                                    inverse;

  // Each product reads its own copy of both operands: rr, ii, ri and ir
  localparam int PRODUCTS = 4;

  (* keep *)logic [NUM_ANTENNAS-1:0][PRODUCTS-1:0][    BIN_W-1:0] mant_u1;
  (* keep *)logic [NUM_ANTENNAS-1:0][PRODUCTS-1:0][INVERSE_W-1:0] factor_u1;

  assign inverse = inverse_of(record_track_job.mod16, dec_track_point);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u1 <= 1'b0;
    else valid_u1 <= dec_track_valid;
  end

  always_ff @(posedge clk) begin
    if (dec_track_valid) begin
      first_u1   <= dec_track_first;
      last_u1    <= dec_track_last;
      burst_u1   <= dec_track_burst;
      erased_u1  <= dec_track_burst || dec_track_over;
      job_u1     <= record_track_job;
      bin_u1     <= record_track_bin;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        mant_u1[a] <= {record_track_bin[a].mant_im, record_track_bin[a].mant_re,
                       record_track_bin[a].mant_im, record_track_bin[a].mant_re};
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
    return '{
        high: MANT_PART_W'(factor * high),
        low: MANT_PART_W'(factor * $signed({1'b0, value[MANT_LOW_W-1:0]}))
    };
  endfunction

  function automatic logic signed [IMPLIED_SUM_W-1:0] mant_joined(input mant_split_t product);
    return (IMPLIED_SUM_W'(product.high) <<< MANT_LOW_W) + IMPLIED_SUM_W'(product.low);
  endfunction

  logic                                           valid_u2;
  logic                                           first_u2;
  logic                                           last_u2;
  logic                                           burst_u2;
  logic                                           erased_u2;
  blx_eq_track_job_t                              job_u2;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0]           bin_u2;
  mant_split_t                                    rr_u2       [NUM_ANTENNAS];
  mant_split_t                                    ii_u2       [NUM_ANTENNAS];
  mant_split_t                                    ri_u2       [NUM_ANTENNAS];
  mant_split_t                                    ir_u2       [NUM_ANTENNAS];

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
  logic                                     valid_u3;
  logic                                     first_u3;
  logic                                     last_u3;
  logic                                     burst_u3;
  logic                                     erased_u3;
  blx_eq_track_job_t                        job_u3;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0]     bin_u3;
  logic signed       [IMPLIED_SUM_W-1:0]    implied_re_u3[NUM_ANTENNAS];
  logic signed       [IMPLIED_SUM_W-1:0]    implied_im_u3[NUM_ANTENNAS];
  logic signed       [IMPLIED_SUM_W-1:0]    half_u3      [NUM_ANTENNAS];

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
  logic                                     valid_u4;
  logic                                     first_u4;
  logic                                     last_u4;
  logic                                     burst_u4;
  logic                                     erased_u4;
  blx_eq_track_job_t                        job_u4;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0]     bin_u4;
  logic signed       [IMPLIED_SUM_W-1:0]    rounded_re_u4[NUM_ANTENNAS];
  logic signed       [IMPLIED_SUM_W-1:0]    rounded_im_u4[NUM_ANTENNAS];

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

  // One waiting bin: per antenna its D, the base of its update and its pilot exponent
  typedef struct packed {
    blx_eq_track_t        implied;
    blx_eq_track_t        base;
    logic [EQ_PEXP_W-1:0] pilot_exp;
  } waiting_t;

  typedef struct packed {
    blx_eq_track_job_t job;
    logic              burst;
    logic              erased;
  } waiting_job_t;

  logic                                valid_u5;
  logic                                first_u5;
  logic                                last_u5;
  waiting_job_t                        job_u5;
  waiting_t     [NUM_ANTENNAS-1:0]     bin_u5;
  blx_eq_track_t [NUM_ANTENNAS-1:0]    implied;

  // Each piece of the correlation's products reads its own copies of D and of the turned channel,
  // for the products rr, ii, ir and ri
  localparam int CORR_PIECES = 4;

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
        bin_u5[a].implied   <= implied[a];
        bin_u5[a].base      <= bin_u4[a].base;
        bin_u5[a].pilot_exp <= bin_u4[a].pilot_exp;
        corr_implied_u5[a]  <= {{CORR_PIECES{implied[a].re}}, {CORR_PIECES{implied[a].im}},
                                {CORR_PIECES{implied[a].im}}, {CORR_PIECES{implied[a].re}}};
        corr_base_u5[a]     <= {{CORR_PIECES{bin_u4[a].base.im}},
                                {CORR_PIECES{bin_u4[a].base.re}},
                                {CORR_PIECES{bin_u4[a].base.im}},
                                {CORR_PIECES{bin_u4[a].base.re}}};
      end
    end
  end

  // Decision angle 1: D times the conjugate turned channel, in four pieces on a signed high and
  // an unsigned low half of each, because a product on half of one missed the clock
  localparam int CORR_LOW_HALF = EQ_TRACK_W / 2;
  localparam int CORR_HIGH_HALF = EQ_TRACK_W - CORR_LOW_HALF;
  localparam int CORR_PIECE_W = 2 * (CORR_HIGH_HALF + 1);

  function automatic logic signed [CORR_PIECE_W-1:0] corr_piece(input logic [EQ_TRACK_W-1:0] value,
                                                                input logic [EQ_TRACK_W-1:0] factor,
                                                                input int value_part,
                                                                input int factor_part);
    logic signed [CORR_HIGH_HALF:0] value_piece;
    logic signed [CORR_HIGH_HALF:0] factor_piece;
    value_piece = (value_part == 1) ?
        (CORR_HIGH_HALF + 1)'($signed(value[EQ_TRACK_W-1:CORR_LOW_HALF])) :
        $signed({1'b0, value[CORR_LOW_HALF-1:0]});
    factor_piece = (factor_part == 1) ?
        (CORR_HIGH_HALF + 1)'($signed(factor[EQ_TRACK_W-1:CORR_LOW_HALF])) :
        $signed({1'b0, factor[CORR_LOW_HALF-1:0]});
    return CORR_PIECE_W'(value_piece * factor_piece);
  endfunction

  logic                             valid_u6;
  logic                             first_u6;
  logic                             last_u6;
  logic                             counted_u6;
  logic signed [CORR_PIECE_W-1:0]   corr_pieces_u6[NUM_ANTENNAS][PRODUCTS][CORR_PIECES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u6 <= 1'b0;
    else valid_u6 <= valid_u5;
  end

  always_ff @(posedge clk) begin
    if (valid_u5) begin
      first_u6   <= first_u5;
      last_u6    <= last_u5;
      counted_u6 <= job_u5.job.state_valid && !job_u5.erased;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        for (int p = 0; p < PRODUCTS; p++) begin
          for (int v = 0; v < 2; v++) begin
            for (int f = 0; f < 2; f++) begin
              corr_pieces_u6[a][p][2*v+f] <= corr_piece(corr_implied_u5[a][p][2*v+f],
                                                        corr_base_u5[a][p][2*v+f], v, f);
            end
          end
        end
      end
    end
  end

  // Decision angle 2: each product joined from its pieces
  logic                            valid_j6;
  logic                            first_j6;
  logic                            last_j6;
  logic                            counted_j6;
  logic signed [CORR_TERM_W-1:0]   corr_product_j6[NUM_ANTENNAS][PRODUCTS];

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

  // Decision angle 3: the bin's term of each antenna, or zero when it does not count
  localparam int TERM_W = CORR_TERM_W + 1;

  logic                           valid_u7;
  logic                           first_u7;
  logic                           last_u7;
  logic signed [TERM_W-1:0]       term_re_u7[NUM_ANTENNAS];
  logic signed [TERM_W-1:0]       term_im_u7[NUM_ANTENNAS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_u7 <= 1'b0;
    else valid_u7 <= valid_j6;
  end

  always_ff @(posedge clk) begin
    if (valid_j6) begin
      first_u7 <= first_j6;
      last_u7  <= last_j6;
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        term_re_u7[a] <= counted_j6 ?
            TERM_W'(corr_product_j6[a][0]) + TERM_W'(corr_product_j6[a][1]) : '0;
        term_im_u7[a] <= counted_j6 ?
            TERM_W'(corr_product_j6[a][2]) - TERM_W'(corr_product_j6[a][3]) : '0;
      end
    end
  end

  // Decision angle 4: the bin's term over both antennas, split at ACC_LOW_W bits for the
  // accumulation
  localparam int ACC_LOW_W = ACC_W / 2;
  localparam int ACC_HIGH_W = ACC_W - ACC_LOW_W;

  logic                          valid_u8;
  // One copy of the restart for each half of each component's accumulator
  (* keep *)logic [3:0]          first_u8;
  logic                          last_u8;
  logic        [ ACC_LOW_W-1:0]  term_re_low_u8;
  logic        [ ACC_LOW_W-1:0]  term_im_low_u8;
  logic signed [ACC_HIGH_W-1:0]  term_re_high_u8;
  logic signed [ACC_HIGH_W-1:0]  term_im_high_u8;
  logic signed [     ACC_W-1:0]  term_re;
  logic signed [     ACC_W-1:0]  term_im;

  always_comb begin
    term_re = '0;
    term_im = '0;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      term_re = term_re + ACC_W'(term_re_u7[a]);
      term_im = term_im + ACC_W'(term_im_u7[a]);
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
      term_re_low_u8  <= term_re[ACC_LOW_W-1:0];
      term_im_low_u8  <= term_im[ACC_LOW_W-1:0];
      term_re_high_u8 <= term_re[ACC_W-1:ACC_LOW_W];
      term_im_high_u8 <= term_im[ACC_W-1:ACC_LOW_W];
    end
  end

  // Decision angle 5: the sum over the job's bins, in two halves. The carry of the low half is
  // added to the high half with the next bin, and after the last bin in the final join.
  logic                           rho_valid;
  logic        [ ACC_LOW_W-1:0]   rho_re_low;
  logic        [ ACC_LOW_W-1:0]   rho_im_low;
  logic signed [ACC_HIGH_W-1:0]   rho_re_high;
  logic signed [ACC_HIGH_W-1:0]   rho_im_high;
  logic                           carry_re;
  logic                           carry_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rho_valid <= 1'b0;
    else rho_valid <= valid_u8 && last_u8;
  end

  always_ff @(posedge clk) begin
    if (valid_u8) begin
      {carry_re, rho_re_low} <= (ACC_LOW_W + 1)'(first_u8[0] ? '0 : rho_re_low) +
          (ACC_LOW_W + 1)'(term_re_low_u8);
      {carry_im, rho_im_low} <= (ACC_LOW_W + 1)'(first_u8[1] ? '0 : rho_im_low) +
          (ACC_LOW_W + 1)'(term_im_low_u8);
      rho_re_high <= (first_u8[2] ? '0 : rho_re_high + ACC_HIGH_W'(carry_re)) + term_re_high_u8;
      rho_im_high <= (first_u8[3] ? '0 : rho_im_high + ACC_HIGH_W'(carry_im)) + term_im_high_u8;
    end
  end

  // Decision angle 6: the last carry, which completes the correlation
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
  logic                        norm_valid_n2;
  logic signed [    BIN_W-1:0] corr_re_n2;
  logic signed [    BIN_W-1:0] corr_im_n2;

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

  // Magnitude of the correlation
  logic                         mag_valid;
  logic        [     MAG_W-1:0] mag;
  // The angle of the decisions is applied through R, not as an angle
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [EQ_ANGLE_W-1:0] mag_angle;
  /* verilator lint_on UNUSEDSIGNAL */

  blx_cordic_vec #(
      .IN_W   (BIN_W),
      .ANGLE_W(EQ_ANGLE_W),
      .STAGES (CORDIC_STAGES)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid_n2),
      .in_x     (corr_re_n2),
      .in_y     (corr_im_n2),
      .out_valid(mag_valid),
      .out_mag  (mag),
      .out_angle(mag_angle)
  );

  // Its reciprocal. A magnitude below MAG_MIN gives no turn, so a zero magnitude only yields an
  // unused reciprocal.
  logic                   mag_large;
  logic                   recip_valid;
  logic [ EQ_RECIP_W-1:0] recip_value;
  logic [  EQ_LEAD_W-1:0] recip_lead;

  always_ff @(posedge clk) begin
    if (mag_valid) mag_large <= (mag >= MAG_W'(MAG_MIN));
  end

  blx_nr_recip #(
      .IN_W(MAG_W)
  ) u_mag_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mag_valid),
      .in_value (mag),
      .in_zeros (eq_leading_zeros(64'(mag))),
      .out_valid(recip_valid),
      .out_recip(recip_value),
      .out_lead (recip_lead)
  );

  // R 1: the reciprocal in two parts for the products
  localparam int RECIP_LOW_W = 9;
  localparam int RECIP_HIGH_W = EQ_RECIP_W - RECIP_LOW_W;
  localparam int SCALE_PART_W = BIN_W + RECIP_LOW_W + 1;
  localparam int SCALE_SUM_W = BIN_W + EQ_RECIP_W + 2;

  logic                                      scale_valid_r1;
  // One copy of the reciprocal for each of the four products, and of the correlation for each part
  (* keep *)logic [        1:0][RECIP_HIGH_W-1:0]  recip_high_r1;
  (* keep *)logic [        1:0][ RECIP_LOW_W-1:0]  recip_low_r1;
  (* keep *)logic [        1:0][       BIN_W-1:0]  corr_re_r1;
  (* keep *)logic [        1:0][       BIN_W-1:0]  corr_im_r1;
  logic [   EQ_LEAD_W-1:0]                       lead_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_r1 <= 1'b0;
    else scale_valid_r1 <= recip_valid;
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      recip_high_r1 <= {2{recip_value[EQ_RECIP_W-1:RECIP_LOW_W]}};
      recip_low_r1  <= {2{recip_value[RECIP_LOW_W-1:0]}};
      corr_re_r1    <= {2{corr_re_n2}};
      corr_im_r1    <= {2{corr_im_n2}};
      lead_r1       <= recip_lead;
    end
  end

  // R 2: correlation times the reciprocal, in two parts of the reciprocal
  function automatic logic signed [SCALE_PART_W-1:0] times_high(
      input logic signed [BIN_W-1:0] value, input logic [RECIP_HIGH_W-1:0] part);
    return value * $signed({1'b0, part});
  endfunction

  function automatic logic signed [SCALE_PART_W-1:0] times_low(
      input logic signed [BIN_W-1:0] value, input logic [RECIP_LOW_W-1:0] part);
    return value * $signed({1'b0, part});
  endfunction

  logic                              scale_valid_r2;
  logic signed [SCALE_PART_W-1:0]    re_high_r2;
  logic signed [SCALE_PART_W-1:0]    im_high_r2;
  logic signed [SCALE_PART_W-1:0]    re_low_r2;
  logic signed [SCALE_PART_W-1:0]    im_low_r2;
  logic        [   EQ_LEAD_W-1:0]    lead_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_r2 <= 1'b0;
    else scale_valid_r2 <= scale_valid_r1;
  end

  always_ff @(posedge clk) begin
    if (scale_valid_r1) begin
      re_high_r2 <= times_high(corr_re_r1[1], recip_high_r1[0]);
      im_high_r2 <= times_high(corr_im_r1[1], recip_high_r1[1]);
      re_low_r2  <= times_low(corr_re_r1[0], recip_low_r1[0]);
      im_low_r2  <= times_low(corr_im_r1[0], recip_low_r1[1]);
      lead_r2    <= lead_r1;
    end
  end

  // R 3: sums, rounded half up at the bit that the shift will drop
  logic                          scale_valid_r3;
  logic signed [SCALE_SUM_W-1:0] re_sum_r3;
  logic signed [SCALE_SUM_W-1:0] im_sum_r3;
  logic        [  EQ_LEAD_W-1:0] lead_r3;
  logic signed [SCALE_SUM_W-1:0] half;

  assign half = SCALE_SUM_W'(1) <<< lead_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_r3 <= 1'b0;
    else scale_valid_r3 <= scale_valid_r2;
  end

  always_ff @(posedge clk) begin
    if (scale_valid_r2) begin
      re_sum_r3 <= (SCALE_SUM_W'(re_high_r2) <<< RECIP_LOW_W) + SCALE_SUM_W'(re_low_r2) + half;
      im_sum_r3 <= (SCALE_SUM_W'(im_high_r2) <<< RECIP_LOW_W) + SCALE_SUM_W'(im_low_r2) + half;
      lead_r3   <= lead_r2;
    end
  end

  // R 4: the unit phasor in 14 fraction bits, or no turn, held for the job's write pass
  // The ready strobe is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        turn_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // One copy of R for each part of each product of the pass: rr, ii, ri and ir
  localparam int TURN_COPIES = 6;

  (* keep *)logic [PRODUCTS-1:0][TURN_COPIES-1:0][EQ_STEP_W-1:0] turn;
  logic signed [EQ_STEP_W-1:0] turn_re;
  logic signed [EQ_STEP_W-1:0] turn_im;
  logic        [  EQ_LEAD_W:0] turn_drop;

  assign turn_drop = (EQ_LEAD_W + 1)'(lead_r3) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_ready <= 1'b0;
    else turn_ready <= scale_valid_r3;
  end

  assign turn_re = mag_large ? EQ_STEP_W'(re_sum_r3 >>> turn_drop) : UNIT;
  assign turn_im = mag_large ? EQ_STEP_W'(im_sum_r3 >>> turn_drop) : '0;

  always_ff @(posedge clk) begin
    if (scale_valid_r3) begin
      turn <= {{TURN_COPIES{turn_re}}, {TURN_COPIES{turn_im}}, {TURN_COPIES{turn_im}},
               {TURN_COPIES{turn_re}}};
    end
  end

  // Wait for R. Antenna B's bins wait a pass longer, so that the pass writes A's bins, then B's.
  // Stage k holds a bin k cycles after its D.
  logic         wait_valid[1:WAIT_LAST];
  waiting_job_t wait_job  [1:WAIT_LAST];
  waiting_t     wait_a    [1:WAIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= WAIT_LAST; k++) wait_valid[k] <= 1'b0;
    end else begin
      wait_valid[1] <= valid_u5;
      for (int k = 2; k <= WAIT_LAST; k++) wait_valid[k] <= wait_valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_u5) begin
      wait_job[1] <= job_u5;
      wait_a[1]   <= bin_u5[0];
    end
    for (int k = 2; k <= WAIT_LAST; k++) begin
      if (wait_valid[k-1]) wait_job[k] <= wait_job[k-1];
    end
    for (int k = 2; k <= WAIT; k++) begin
      if (wait_valid[k-1]) wait_a[k] <= wait_a[k-1];
    end
  end

  // The single build has no antenna B
  logic     pass_b;
  waiting_t pass_b_bin;

  if (NUM_ANTENNAS == 2) begin : g_wait_b
    waiting_t wait_b[1:WAIT_B];

    always_ff @(posedge clk) begin
      if (valid_u5) wait_b[1] <= bin_u5[NUM_ANTENNAS-1];
      for (int k = 2; k <= WAIT_B; k++) begin
        if (wait_valid[k-1]) wait_b[k] <= wait_b[k-1];
      end
    end

    assign pass_b     = wait_valid[WAIT_LAST];
    assign pass_b_bin = wait_b[WAIT_B];
  end else begin : g_wait_single
    assign pass_b     = 1'b0;
    assign pass_b_bin = '0;
  end

  // Pass: B = G_t R in six partial products each, on a signed high and an unsigned low half of
  // G_t and on a signed high part and two unsigned parts of TURN_LOW_W bits of R, because a
  // product on half of R missed the clock
  localparam int TURN_LOW_W = 6;
  localparam int BASE_LOW_W = EQ_TRACK_W / 2;
  localparam int BASE_HIGH_W = EQ_TRACK_W - BASE_LOW_W;
  localparam int PIECES = 6;
  localparam int TURN_PIECE_W = BASE_HIGH_W + TURN_LOW_W + 2;
  localparam int TURN_SUM_W = EQ_TRACK_W + EQ_STEP_W + 1;
  localparam logic signed [TURN_SUM_W-1:0] TURN_HALF = TURN_SUM_W'(1 <<< (EQ_STEP_FRAC - 1));

  function automatic logic signed [TURN_PIECE_W-1:0] turn_piece(input logic [EQ_TRACK_W-1:0] value,
                                                                input logic [EQ_STEP_W-1:0] factor,
                                                                input int value_part,
                                                                input int factor_part);
    logic signed [BASE_HIGH_W:0] value_piece;
    logic signed [ TURN_LOW_W:0] factor_piece;
    value_piece = (value_part == 1) ?
        (BASE_HIGH_W + 1)'($signed(value[EQ_TRACK_W-1:BASE_LOW_W])) :
        $signed({1'b0, value[BASE_LOW_W-1:0]});
    factor_piece = (factor_part == 2) ?
        (TURN_LOW_W + 1)'($signed(factor[EQ_STEP_W-1:2*TURN_LOW_W])) :
        $signed({1'b0, factor[TURN_LOW_W*factor_part+:TURN_LOW_W]});
    return TURN_PIECE_W'(value_piece * factor_piece);
  endfunction

  function automatic logic signed [TURN_SUM_W-1:0] turn_joined(
      input logic signed [TURN_PIECE_W-1:0] pieces[PIECES]);
    logic signed [TURN_SUM_W-1:0] sum;
    sum = '0;
    for (int v = 0; v < 2; v++) begin
      for (int f = 0; f < 3; f++) begin
        sum = sum + (TURN_SUM_W'(pieces[3*v+f]) <<< (BASE_LOW_W * v + TURN_LOW_W * f));
      end
    end
    return sum;
  endfunction

  logic                       pass_a;
  waiting_t                   pass_bin;
  waiting_job_t               pass_job;

  assign pass_a   = wait_valid[WAIT];
  assign pass_bin = pass_b ? pass_b_bin : wait_a[WAIT];
  assign pass_job = pass_b ? wait_job[WAIT_LAST] : wait_job[WAIT];

  // Only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic pass_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_first = pass_a && (wait_job[WAIT].job.index == '0);

  // Pass 0: the bin out of its wait, with a copy of its base for each part of each product. The
  // stream's exponent and seeded bit are written with its first bin, since the stream's next
  // symbol reads them at its exponent beat, and its words only from its first data beat on.
  function automatic logic [STREAM_W-1:0] stream_of(input logic [LINK_W-1:0] link,
                                                    input logic antenna);
    if (NUM_ANTENNAS == 2) return {link[LINK_W-2:0], antenna};
    return link;
  endfunction

  logic                                          pass_valid_w0;
  logic                                          pass_antenna_w0;
  waiting_t                                      pass_bin_w0;
  waiting_job_t                                  pass_job_w0;
  (* keep *)logic [PRODUCTS-1:0][PIECES-1:0][EQ_TRACK_W-1:0] pass_base_w0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_w0      <= 1'b0;
      stream_write_valid <= 1'b0;
    end else begin
      pass_valid_w0      <= pass_a || pass_b;
      stream_write_valid <= (pass_a || pass_b) && pass_job.job.enable &&
          (pass_job.job.index == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (pass_a || pass_b) begin
      pass_antenna_w0     <= pass_b;
      pass_bin_w0         <= pass_bin;
      pass_job_w0         <= pass_job;
      pass_base_w0        <= {{PIECES{pass_bin.base.im}}, {PIECES{pass_bin.base.re}},
                              {PIECES{pass_bin.base.im}}, {PIECES{pass_bin.base.re}}};
      stream_write_index  <= stream_of(pass_job.job.link, pass_b);
      stream_write_seeded <= !pass_job.burst;
      stream_write_exp    <= pass_bin.pilot_exp;
    end
  end

  // Pass 1: the pieces of the products rr, ii, ri and ir
  logic                           pass_valid_wp;
  logic                           pass_antenna_wp;
  waiting_t                       pass_bin_wp;
  waiting_job_t                   pass_job_wp;
  logic signed [TURN_PIECE_W-1:0] pieces_wp[PRODUCTS][PIECES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_wp <= 1'b0;
    else pass_valid_wp <= pass_valid_w0;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w0) begin
      pass_antenna_wp <= pass_antenna_w0;
      pass_bin_wp     <= pass_bin_w0;
      pass_job_wp     <= pass_job_w0;
      for (int p = 0; p < PRODUCTS; p++) begin
        for (int v = 0; v < 2; v++) begin
          for (int f = 0; f < 3; f++) begin
            pieces_wp[p][3*v+f] <= turn_piece(pass_base_w0[p][3*v+f], turn[p][3*v+f], v, f);
          end
        end
      end
    end
  end

  // Pass 2: the products joined from their pieces
  logic                         pass_valid_w1;
  logic                         pass_antenna_w1;
  waiting_t                     pass_bin_w1;
  waiting_job_t                 pass_job_w1;
  logic signed [TURN_SUM_W-1:0] product_w1[PRODUCTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_w1 <= 1'b0;
    else pass_valid_w1 <= pass_valid_wp;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_wp) begin
      pass_antenna_w1 <= pass_antenna_wp;
      pass_bin_w1     <= pass_bin_wp;
      pass_job_w1     <= pass_job_wp;
      for (int p = 0; p < PRODUCTS; p++) product_w1[p] <= turn_joined(pieces_wp[p]);
    end
  end

  // Pass 3: complex sums, rounded half up
  logic                         pass_valid_w2;
  logic                         pass_antenna_w2;
  // The pass carries the bin and its job whole, and its later stages use parts of them
  /* verilator lint_off UNUSEDSIGNAL */
  waiting_t                     pass_bin_w2;
  /* verilator lint_on UNUSEDSIGNAL */
  waiting_job_t                 pass_job_w2;
  logic signed [TURN_SUM_W-1:0] turned_re_w2;
  logic signed [TURN_SUM_W-1:0] turned_im_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_w2 <= 1'b0;
    else pass_valid_w2 <= pass_valid_w1;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w1) begin
      pass_antenna_w2 <= pass_antenna_w1;
      pass_bin_w2     <= pass_bin_w1;
      pass_job_w2     <= pass_job_w1;
      turned_re_w2    <= product_w1[0] - product_w1[1] + TURN_HALF;
      turned_im_w2    <= product_w1[2] + product_w1[3] + TURN_HALF;
    end
  end

  // Pass 4: B, saturated, or the pilot channel itself when the state was not valid for the job
  function automatic logic signed [EQ_TRACK_W-1:0] saturate_turned(
      input logic signed [TURN_SUM_W-1:0] value);
    localparam logic signed [TURN_SUM_W-1:0] Max = (1 <<< (EQ_TRACK_W - 1)) - 1;
    localparam logic signed [TURN_SUM_W-1:0] Min = -(1 <<< (EQ_TRACK_W - 1));
    logic signed [TURN_SUM_W-1:0] moved;
    moved = value >>> EQ_STEP_FRAC;
    if (moved > Max) return EQ_TRACK_W'(Max);
    if (moved < Min) return EQ_TRACK_W'(Min);
    return EQ_TRACK_W'(moved);
  endfunction

  logic                 pass_valid_w3;
  logic                 pass_antenna_w3;
  blx_eq_track_t        implied_w3;
  // The pass carries the bin and its job whole, and its later stages use parts of them
  /* verilator lint_off UNUSEDSIGNAL */
  waiting_job_t  pass_job_w3;
  /* verilator lint_on UNUSEDSIGNAL */
  blx_eq_track_t start_w3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_w3 <= 1'b0;
    else pass_valid_w3 <= pass_valid_w2;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w2) begin
      pass_antenna_w3 <= pass_antenna_w2;
      implied_w3      <= pass_bin_w2.implied;
      pass_job_w3     <= pass_job_w2;
      if (pass_job_w2.job.state_valid) begin
        start_w3.re <= saturate_turned(turned_re_w2);
        start_w3.im <= saturate_turned(turned_im_w2);
      end else begin
        start_w3 <= pass_bin_w2.base;
      end
    end
  end

  // Pass 5: the step from B towards D
  logic                         pass_valid_w4;
  logic                         pass_antenna_w4;
  // The pass carries the bin and its job whole, and its later stages use parts of them
  /* verilator lint_off UNUSEDSIGNAL */
  blx_eq_track_job_t            job_w4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         erased_w4;
  blx_eq_track_t                start_w4;
  logic signed [ EQ_TRACK_W:0]  step_re_w4;
  logic signed [ EQ_TRACK_W:0]  step_im_w4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_w4 <= 1'b0;
    else pass_valid_w4 <= pass_valid_w3;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w3) begin
      pass_antenna_w4 <= pass_antenna_w3;
      job_w4          <= pass_job_w3.job;
      erased_w4       <= pass_job_w3.erased;
      start_w4        <= start_w3;
      step_re_w4      <= (EQ_TRACK_W + 1)'(implied_w3.re) - (EQ_TRACK_W + 1)'(start_w3.re);
      step_im_w4      <= (EQ_TRACK_W + 1)'(implied_w3.im) - (EQ_TRACK_W + 1)'(start_w3.im);
    end
  end

  // Pass 6: G' and its write. The new value lies between B and D, so it needs no saturation.

  logic [STREAM_W-1:0] pass_stream;

  assign pass_stream = stream_of(job_w4.link, pass_antenna_w4);

  // The stream and the last word of each pass are only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STREAM_W-1:0] ram_write_stream;
  logic                ram_write_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_write_valid <= 1'b0;
    else ram_write_valid <= pass_valid_w4 && job_w4.enable;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w4) begin
      ram_write_addr <= (EQ_TRACK_ADDR_W'(pass_stream) << 4) +
          (EQ_TRACK_ADDR_W'(pass_stream) << 2) + EQ_TRACK_ADDR_W'(job_w4.index);
      if (erased_w4) begin
        ram_write_data <= start_w4;
      end else begin
        ram_write_data.re <= start_w4.re + EQ_TRACK_W'(step_re_w4 >>> job_w4.shift);
        ram_write_data.im <= start_w4.im + EQ_TRACK_W'(step_im_w4 >>> job_w4.shift);
      end
      ram_write_stream <= pass_stream;
      ram_write_last   <= job_w4.index == 5'(NUM_DATA_BINS - 1);
    end
  end

endmodule
