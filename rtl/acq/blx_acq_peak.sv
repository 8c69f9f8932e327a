// Peak search, hit test and residual CFO of one sync search engine.
// The window with the largest strong-lag metric S among those whose cross term has a positive real
// part is kept, or in a cold search the one with the largest four-lag metric M over every pass.
// Once the last one is in, its strong lags are tested against the lag limit and the pair limit,
// both scaled from the window energy and the threshold, while the CORDIC takes the angle of its
// cross term. The angle is scaled to a phase step per sample for the result.
module blx_acq_peak
  import blx_pkg::*;
  import blx_sync_table_pkg::*;
#(
    parameter int PASS_W      = 2,
    parameter int INDEX_W     = 6,
    parameter int WINDOW_W    = 33,
    parameter int LAG_W       = 31,
    parameter int ENERGY_W    = 31,
    parameter int THRESHOLD_W = 8,
    parameter int ANGLE_W     = 16
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic        [                ENERGY_W-1:0]            in_energy,
    input  logic        [             THRESHOLD_W-1:0]            in_threshold,
    input  logic                                                  in_cold,
    input  logic                                                  in_intact,
    input  logic                                                  in_valid,
    input  logic                                                  in_first,
    input  logic                                                  in_last,
    input  logic        [                 INDEX_W-1:0]            in_timing,
    input  logic        [                  PASS_W-1:0]            in_pass,
    input  logic        [                WINDOW_W-1:0]            in_window,
    input  logic        [                WINDOW_W-1:0]            in_metric,
    input  logic        [         ACQ_WINDOW_LAGS-1:0][LAG_W-1:0] in_lag_metric,
    input  logic signed [                WINDOW_W-1:0]            in_cross_re,
    input  logic signed [                WINDOW_W-1:0]            in_cross_im,
    output logic                                                  out_valid,
    output logic                                                  out_hit,
    output logic        [                 INDEX_W-1:0]            out_index,
    output logic        [                  PASS_W-1:0]            out_pass,
    output logic        [                WINDOW_W-1:0]            out_metric,
    output logic signed [ANGLE_W+SYNC_CFO_SCALE_W-1:0]            out_residual_product
);

  localparam int THR_PRODUCT_W = ENERGY_W + THRESHOLD_W;
  localparam int THR_SHIFT = 18;
  localparam int PAIR_W = LAG_W + 1;
  localparam int CORDIC_IN_W = 18;
  localparam int NORM_MAX = WINDOW_W - CORDIC_IN_W;
  localparam int NORM_SHIFT_W = $clog2(NORM_MAX + 1);
  localparam int RESIDUAL_PRODUCT_W = ANGLE_W + SYNC_CFO_SCALE_W;
  localparam logic signed [SYNC_CFO_SCALE_W-1:0] RESIDUAL_SCALE = SYNC_CFO_SCALE_W'(SYNC_CFO_SCALE);
  localparam int ENERGY_LOW_W = (ENERGY_W + 1) / 2;
  localparam int THRESHOLD_LOW_W = THRESHOLD_W / 2;
  localparam int THR_PARTIAL_W = ENERGY_LOW_W + THRESHOLD_W - THRESHOLD_LOW_W;
  localparam int THR_HALF_W = ENERGY_LOW_W + THRESHOLD_W;
  localparam int REF_ENERGY_W = $clog2(SYNC_REF_ENERGY + 1);
  localparam int THR_HIGH_W = THR_PRODUCT_W - THR_SHIFT;
  // Limits and the sums compared with them, wide enough for the pair limit and for P
  localparam int LIMIT_W = (THR_HIGH_W + REF_ENERGY_W + 1 > WINDOW_W) ?
      THR_HIGH_W + REF_ENERGY_W + 1 : WINDOW_W;
  localparam int LIMIT_HALF_W = LIMIT_W / 2;
  // Three quarters of a half turn, in CORDIC angle units
  localparam logic signed [ANGLE_W-1:0] COLD_ANGLE_LIMIT = 16'sd24576;

  // Running peak, the earliest window and hypothesis keep a tie
  logic [WINDOW_W-1:0] score;
  logic [WINDOW_W-1:0] rank;
  logic [WINDOW_W-1:0] best_rank;
  logic [WINDOW_W-1:0] best_metric;
  logic [ACQ_WINDOW_LAGS-1:0][LAG_W-1:0] best_lag_metric;
  logic signed [WINDOW_W-1:0] best_cross_re;
  logic signed [WINDOW_W-1:0] best_cross_im;
  logic [INDEX_W-1:0] best_index;
  logic [PASS_W-1:0] best_pass;
  logic best_guard_pass;
  logic peak_done;

  // The ranking reads its own copy of the cold bit, which the engine's grant register drives to
  // most of the engine. The bit is steady from the grant on, so the copy equals it at every window.
  logic cold_q;

  always_ff @(posedge clk) begin
    cold_q <= in_cold;
  end

  // Warm guard. A window 16 lags after a path reads data symbol 0 in one half, so its cross term
  // has a random angle, while the path's own windows keep the small residual of a warm search.
  logic guard_pass;

  assign guard_pass = cold_q || in_cross_re > 0;

  // A cold search ranks by M, because a wrong hypothesis smears the correlation into an echo's lag
  // and can lift its S over that of the right hypothesis.
  assign score = cold_q ? in_window : in_metric;
  assign rank = guard_pass ? score : '0;

  // The guard gates the comparison beside it rather than the ranked value, since a zero rank never
  // replaces the peak.
  always_ff @(posedge clk) begin
    if (in_valid && (in_first || (guard_pass && score > best_rank))) begin
      best_rank <= rank;
      best_guard_pass <= guard_pass;
      best_metric <= in_metric;
      best_cross_re <= in_cross_re;
      best_cross_im <= in_cross_im;
      best_lag_metric <= in_lag_metric;
      best_index <= in_timing;
      best_pass <= in_pass;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_done <= 1'b0;
    end else begin
      peak_done <= in_valid && in_last;
    end
  end

  // Lag limit and pair limit
  // Both depend only on E and the threshold. E is final once the first pass has left the
  // correlator and the threshold is the grant's, so both stay steady from well before the last
  // window to the end of the search. The limits are therefore formed in a free-running pipeline
  // of seven short stages, l1 to l7, whose results are steady long before stage f5 reads them.
  logic [ENERGY_W-1:0] energy_l1;
  logic [THRESHOLD_W-1:0] threshold_l1;
  logic [THR_PARTIAL_W-1:0] thr_partial_l2[2][2];
  logic [THR_HALF_W-1:0] thr_half_l3[2];
  logic [THR_PRODUCT_W-1:0] thr_product_l4;
  logic [THR_HIGH_W+REF_ENERGY_W-1:0] thr_ref_high_l5;
  logic [THR_SHIFT+REF_ENERGY_W-1:0] thr_ref_low_l5;
  logic [LIMIT_W-1:0] lag_limit_l6;
  logic [LIMIT_HALF_W+1:0] pair_limit_low_l7;
  logic [LIMIT_W-LIMIT_HALF_W-1:0] pair_limit_high_l7[3];
  logic [LIMIT_W-1:0] pair_limit;

  // Copies of the inputs, so that the products load neither the engine's grant nor the metric
  always_ff @(posedge clk) begin
    energy_l1 <= in_energy;
    threshold_l1 <= in_threshold;
  end

  // Threshold product E * threshold, in four partial products and then in two halves. The product
  // is split at the threshold shift for the reference energy, so that
  // (P * R) >> 18 = P_high * R + ((P_low * R) >> 18) holds exactly with narrow terms.
  logic [2*ENERGY_LOW_W-1:0] energy_wide;

  assign energy_wide = (2 * ENERGY_LOW_W)'(energy_l1);

  // Each partial product is the sum of the energy half shifted by every set bit of the threshold
  // part, so that no recoding of the threshold sits ahead of the adders
  function automatic logic [THR_PARTIAL_W-1:0] thr_partial(
      input logic [ENERGY_LOW_W-1:0] energy_half, input logic [THRESHOLD_LOW_W-1:0] part);
    logic [THR_PARTIAL_W-1:0] sum;
    sum = '0;
    for (int bit_index = 0; bit_index < THRESHOLD_LOW_W; bit_index++) begin
      sum += part[bit_index] ? THR_PARTIAL_W'(energy_half) << bit_index : '0;
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int part = 0; part < 2; part++) begin
        thr_partial_l2[half][part] <= thr_partial(
            energy_wide[ENERGY_LOW_W*half+:ENERGY_LOW_W],
            threshold_l1[THRESHOLD_LOW_W*part+:THRESHOLD_LOW_W]
        );
      end
    end
    for (int half = 0; half < 2; half++) begin
      thr_half_l3[half] <= THR_HALF_W'(thr_partial_l2[half][0]) +
          (THR_HALF_W'(thr_partial_l2[half][1]) << THRESHOLD_LOW_W);
    end
    thr_product_l4 <= THR_PRODUCT_W'(thr_half_l3[0]) +
        (THR_PRODUCT_W'(thr_half_l3[1]) << ENERGY_LOW_W);
    thr_ref_high_l5 <= thr_product_l4[THR_PRODUCT_W-1:THR_SHIFT] * REF_ENERGY_W'(SYNC_REF_ENERGY);
    thr_ref_low_l5 <= thr_product_l4[THR_SHIFT-1:0] * REF_ENERGY_W'(SYNC_REF_ENERGY);
    lag_limit_l6 <= LIMIT_W'(thr_ref_high_l5) + LIMIT_W'(thr_ref_low_l5 >> THR_SHIFT);
  end

  // Pair limit of 19/16, L + (L >> 3) + (L >> 4), added in two halves
  logic [LIMIT_W-1:0] limit_term[3];
  logic [LIMIT_W-LIMIT_HALF_W-1:0] pair_limit_high;

  assign limit_term[0] = lag_limit_l6;
  assign limit_term[1] = lag_limit_l6 >> 3;
  assign limit_term[2] = lag_limit_l6 >> 4;

  always_ff @(posedge clk) begin
    pair_limit_low_l7 <= (LIMIT_HALF_W + 2)'(limit_term[0][LIMIT_HALF_W-1:0]) +
        (LIMIT_HALF_W + 2)'(limit_term[1][LIMIT_HALF_W-1:0]) +
        (LIMIT_HALF_W + 2)'(limit_term[2][LIMIT_HALF_W-1:0]);
    for (int term = 0; term < 3; term++) begin
      pair_limit_high_l7[term] <= limit_term[term][LIMIT_W-1:LIMIT_HALF_W];
    end
  end

  assign pair_limit_high = pair_limit_high_l7[0] + pair_limit_high_l7[1] + pair_limit_high_l7[2] +
      (LIMIT_W - LIMIT_HALF_W)'(pair_limit_low_l7[LIMIT_HALF_W+1:LIMIT_HALF_W]);
  assign pair_limit = {pair_limit_high, pair_limit_low_l7[LIMIT_HALF_W-1:0]};

  // Final stage 1: the cross normalization shift. The hit test takes nine stages, all within the
  // CORDIC's latency.
  logic final_valid_f1;
  logic [NORM_SHIFT_W-1:0] norm_shift_f1;
  logic [NORM_SHIFT_W-1:0] norm_shift;

  // Smallest right shift that brings both cross components into the CORDIC input width
  localparam logic signed [WINDOW_W-1:0] CORDIC_MAX = (1 <<< (CORDIC_IN_W - 1)) - 1;
  localparam logic signed [WINDOW_W-1:0] CORDIC_MIN = -(1 <<< (CORDIC_IN_W - 1));

  always_comb begin
    logic signed [WINDOW_W-1:0] shifted_re;
    logic signed [WINDOW_W-1:0] shifted_im;
    norm_shift = NORM_SHIFT_W'(NORM_MAX);
    for (int n = NORM_MAX; n >= 0; n--) begin
      shifted_re = best_cross_re >>> n;
      shifted_im = best_cross_im >>> n;
      if (shifted_re <= CORDIC_MAX && shifted_re >= CORDIC_MIN && shifted_im <= CORDIC_MAX &&
          shifted_im >= CORDIC_MIN) begin
        norm_shift = NORM_SHIFT_W'(n);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_f1 <= 1'b0;
    end else begin
      final_valid_f1 <= peak_done;
    end
  end

  always_ff @(posedge clk) begin
    if (peak_done) begin
      norm_shift_f1 <= norm_shift;
    end
  end

  // Final stage 2: CORDIC input
  logic final_valid_f2;
  logic signed [CORDIC_IN_W-1:0] cordic_x;
  logic signed [CORDIC_IN_W-1:0] cordic_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_f2 <= 1'b0;
    end else begin
      final_valid_f2 <= final_valid_f1;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_f1) begin
      cordic_x <= CORDIC_IN_W'(best_cross_re >>> norm_shift_f1);
      cordic_y <= CORDIC_IN_W'(best_cross_im >>> norm_shift_f1);
    end
  end

  // Final stages 3 and 4 only time the lag test, which follows the CORDIC input by three stages
  logic final_valid_f3;
  logic final_valid_f4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_f3 <= 1'b0;
      final_valid_f4 <= 1'b0;
    end else begin
      final_valid_f3 <= final_valid_f2;
      final_valid_f4 <= final_valid_f3;
    end
  end

  // Final stage 5: pair limit, and the lags over the lag limit
  logic final_valid_f5;
  logic [LIMIT_W-1:0] pair_limit_f5;
  logic [ACQ_WINDOW_LAGS-1:0] lag_over_f5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_f5 <= 1'b0;
    end else begin
      final_valid_f5 <= final_valid_f4;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_f4) begin
      pair_limit_f5 <= pair_limit;
      for (int k = 0; k < ACQ_WINDOW_LAGS; k++) begin
        lag_over_f5[k] <= LIMIT_W'(best_lag_metric[k]) > lag_limit_l6;
      end
    end
  end

  // Final stage 6: strong lags that reach half the pair limit
  logic final_valid_f6;
  logic lag_pass_f6;
  logic [LIMIT_W-1:0] pair_limit_f6;
  logic [ACQ_WINDOW_LAGS-1:0][LAG_W-1:0] counted_metric_f6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_f6 <= 1'b0;
    end else begin
      final_valid_f6 <= final_valid_f5;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_f5) begin
      lag_pass_f6   <= |lag_over_f5;
      pair_limit_f6 <= pair_limit_f5;
      for (int k = 0; k < ACQ_WINDOW_LAGS; k++) begin
        counted_metric_f6[k] <= ((LIMIT_W'(best_lag_metric[k]) << 1) >= pair_limit_f5) ?
            best_lag_metric[k] : '0;
      end
    end
  end

  // Final stage 7: counted lags in pairs
  logic final_valid_f7;
  logic lag_pass_f7;
  logic [LIMIT_W-1:0] pair_limit_f7;
  logic [PAIR_W-1:0] counted_pair_f7[ACQ_WINDOW_LAGS/2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_f7 <= 1'b0;
    end else begin
      final_valid_f7 <= final_valid_f6;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_f6) begin
      lag_pass_f7   <= lag_pass_f6;
      pair_limit_f7 <= pair_limit_f6;
      for (int k = 0; k < ACQ_WINDOW_LAGS / 2; k++) begin
        counted_pair_f7[k] <= PAIR_W'(counted_metric_f6[2*k]) + PAIR_W'(counted_metric_f6[2*k+1]);
      end
    end
  end

  // Final stage 8: pair metric P
  logic final_valid_f8;
  logic lag_pass_f8;
  logic [LIMIT_W-1:0] pair_limit_f8;
  logic [LIMIT_W-1:0] pair_metric_f8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_f8 <= 1'b0;
    end else begin
      final_valid_f8 <= final_valid_f7;
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_f7) begin
      lag_pass_f8    <= lag_pass_f7;
      pair_limit_f8  <= pair_limit_f7;
      pair_metric_f8 <= LIMIT_W'(counted_pair_f7[0]) + LIMIT_W'(counted_pair_f7[1]);
    end
  end

  // Final stage 9: hit test
  logic metric_pass;

  always_ff @(posedge clk) begin
    if (final_valid_f8) begin
      metric_pass <= lag_pass_f8 || pair_metric_f8 > pair_limit_f8;
    end
  end

  // Residual angle of the winning window
  logic angle_valid;
  // The magnitude output of the CORDIC is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_IN_W:0] angle_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ANGLE_W-1:0] angle;

  blx_cordic_vec #(
      .IN_W   (CORDIC_IN_W),
      .ANGLE_W(ANGLE_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (final_valid_f2),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .out_valid(angle_valid),
      .out_mag  (angle_magnitude),
      .out_angle(angle)
  );

  // Hit test and residual scaling
  logic angle_ok;
  logic hit;
  logic scale_valid;
  logic scale_hit;
  logic signed [RESIDUAL_PRODUCT_W-1:0] residual_product;

  assign angle_ok = angle >= -COLD_ANGLE_LIMIT && angle <= COLD_ANGLE_LIMIT;
  // A window overwritten before the grant is searched all the same, but it can only miss
  assign hit = metric_pass && (in_cold ? angle_ok : best_guard_pass) && in_intact;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= angle_valid;
    end
  end

  // Angle over the 16 samples between the halves to a phase step per sample
  always_ff @(posedge clk) begin
    if (angle_valid) begin
      scale_hit <= hit;
      residual_product <= angle * RESIDUAL_SCALE;
    end
  end

  assign out_valid = scale_valid;
  assign out_hit = scale_hit;
  assign out_index = best_index;
  assign out_pass = best_pass;
  assign out_metric = best_metric;
  assign out_residual_product = residual_product;

endmodule
