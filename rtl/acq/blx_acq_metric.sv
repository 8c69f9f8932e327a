// Correlators and strong-lag window metric of one sync search engine.
// Each antenna's derotated samples run through its own correlator, and the lags -16 to +18 of
// every pass leave one per cycle from window sample 28 to 62, each as one metric (twice the weaker
// of its two halves' powers) and one cross term summed over the antennas. A sliding sum over four
// lags gives one window per cycle, and the lags that hold a quarter of it or more give the
// window's metric S, its cross term and its timing, one past the first of them. The four-lag
// metric M travels alongside for the peak of a cold search.
module blx_acq_metric
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS  = 1,
    parameter int PASS_W        = 2,
    parameter int INDEX_W       = 6,
    parameter int CORR_LEN      = 13,
    parameter int ACC_W         = 19,
    parameter int POWER_W       = 24,
    parameter int CORR_SHIFT    = 4,
    parameter int METRIC_FULL_W = 31,
    parameter int CROSS_W       = 31,
    parameter int WINDOW_W      = 33,
    parameter int ENERGY_W      = 31
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 in_clear,
    input  logic        [         PASS_W-1:0]                    in_last_pass,
    input  logic        [   NUM_ANTENNAS-1:0]                    in_valid,
    input  logic        [   NUM_ANTENNAS-1:0][         IQ_W-1:0] in_sample,
    output logic        [       ENERGY_W-1:0]                    out_energy,
    output logic                                                 out_valid,
    output logic                                                 out_first,
    output logic                                                 out_last,
    output logic        [        INDEX_W-1:0]                    out_timing,
    output logic        [         PASS_W-1:0]                    out_pass,
    output logic        [       WINDOW_W-1:0]                    out_window,
    output logic        [       WINDOW_W-1:0]                    out_metric,
    output logic        [ACQ_WINDOW_LAGS-1:0][METRIC_FULL_W-1:0] out_lag_metric,
    output logic signed [       WINDOW_W-1:0]                    out_cross_re,
    output logic signed [       WINDOW_W-1:0]                    out_cross_im
);

  localparam int PROD_W = 16;
  localparam int TRUNC_W = ACC_W - CORR_SHIFT;
  localparam int SQUARE_W = 2 * TRUNC_W - 2;
  localparam int LAST_INDEX = SYNC_WIN_LEN - 1;
  // Window samples that complete the second-half correlations of lags -16 and +18. The lags +17
  // and +18 past the search span count only in the windows of +15 and +16.
  localparam int FIRST_LAG_INDEX = FFT_LEN - MAX_OFFSET + CORR_LEN - 1;
  localparam int LAST_LAG_INDEX = FIRST_LAG_INDEX + 2 * MAX_OFFSET + ACQ_WINDOW_LAGS - 2;
  localparam int PAIR_W = METRIC_FULL_W + 1;
  localparam int PAIR_CROSS_W = CROSS_W + 1;
  // The window sums of S and X are split at this bit between stages 8 and 9
  localparam int SPLIT_W = PAIR_W / 2;
  localparam int SPLIT_HIGH_W = WINDOW_W - SPLIT_W;
  localparam int WINDOW_LAGS = ACQ_WINDOW_LAGS;
  localparam int LAST_TIMING = 2 * MAX_OFFSET;
  localparam int STRONG_W = $clog2(WINDOW_LAGS);
  // Lag index of the first window that is a candidate, timing -16 with lags -17 to -14
  localparam int FIRST_WINDOW_INDEX = FIRST_LAG_INDEX + 2;
  localparam int CORR_LOW_W = TRUNC_W / 2;
  localparam int CORR_HIGH_W = TRUNC_W - CORR_LOW_W;
  // Cross products in parts of the correlations' halves
  localparam int CROSS_TERMS = 4;
  localparam int CROSS_PARTS = 4;
  localparam int PART_HIGH_HIGH = 0;
  localparam int PART_HIGH_LOW = 1;
  localparam int PART_LOW_HIGH = 2;
  localparam int PART_LOW_LOW = 3;
  localparam int PART_W = CORR_HIGH_W + CORR_LOW_W + 1;
  localparam int TERM_W = 2 * TRUNC_W;
  // Each half's power sums the squares' low and high bits apart, and joins them with the antenna
  // sum
  localparam int METRIC_LOW_W = SQUARE_W / 2;
  localparam int METRIC_HIGH_W = SQUARE_W - METRIC_LOW_W;
  localparam int HALF_LOW_W = METRIC_LOW_W + 1;
  localparam int HALF_HIGH_W = METRIC_HIGH_W + 1;
  localparam int HALF_POWER_W = METRIC_FULL_W - 1;
  // The correlator registers its outputs once for the squares and once for each cross component
  localparam int CORR_COPIES = 3;
  localparam int COPY_SQUARE = 0;
  localparam int COPY_CROSS_RE = 1;
  localparam int COPY_CROSS_IM = 2;
  // Copies of the strong flags for the pair selects of the metric and the two cross components
  localparam int STRONG_COPIES = 3;
  localparam int STRONG_METRIC = 0;
  localparam int STRONG_CROSS_RE = 1;
  localparam int STRONG_CROSS_IM = 2;

  // Correlation per antenna
  // Both antennas run in lockstep, so only antenna A's valid is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_ANTENNAS-1:0] corr_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CORR_COPIES-1:0][ACC_W-1:0] c1_re[MAX_ANTENNAS];
  logic [CORR_COPIES-1:0][ACC_W-1:0] c1_im[MAX_ANTENNAS];
  logic [CORR_COPIES-1:0][ACC_W-1:0] c2_re[MAX_ANTENNAS];
  logic [CORR_COPIES-1:0][ACC_W-1:0] c2_im[MAX_ANTENNAS];
  logic [POWER_W-1:0] power[MAX_ANTENNAS];

  for (genvar a = 0; a < MAX_ANTENNAS; a++) begin : g_antenna
    if (a < NUM_ANTENNAS) begin : g_used
      blx_acq_corr #(
          .CORR_LEN(CORR_LEN),
          .PROD_W  (PROD_W),
          .ACC_W   (ACC_W),
          .POWER_W (POWER_W),
          .COPIES  (CORR_COPIES)
      ) u_corr (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid[a]),
          .in_sample(in_sample[a]),
          .out_valid(corr_valid[a]),
          .out_c1_re(c1_re[a]),
          .out_c1_im(c1_im[a]),
          .out_c2_re(c2_re[a]),
          .out_c2_im(c2_im[a]),
          .out_power(power[a])
      );
    end else begin : g_unused
      assign c1_re[a] = '0;
      assign c1_im[a] = '0;
      assign c2_re[a] = '0;
      assign c2_im[a] = '0;
      assign power[a] = '0;
    end
  end

  // Position of each correlator output within its pass
  logic [INDEX_W-1:0] corr_index;
  logic [ PASS_W-1:0] corr_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_index <= '0;
      corr_pass  <= '0;
    end else if (in_clear) begin
      corr_index <= '0;
      corr_pass  <= '0;
    end else if (corr_valid[0]) begin
      corr_index <= corr_index + 1'b1;
      if (corr_index == INDEX_W'(LAST_INDEX)) begin
        corr_pass <= corr_pass + 1'b1;
      end
    end
  end

  // Window energy over the first pass. The antennas' powers are added a cycle ahead of the
  // accumulator, so that each holds one add.
  logic [ENERGY_W-1:0] energy_q;
  logic [POWER_W:0] power_sum_q;
  logic power_valid_q;
  logic power_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= 1'b0;
    end else begin
      power_valid_q <= corr_valid[0] && corr_pass == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (corr_valid[0] && corr_pass == '0) begin
      power_sum_q   <= (POWER_W + 1)'(power[0]) + (POWER_W + 1)'(power[MAX_ANTENNAS-1]);
      power_first_q <= corr_index == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid_q) begin
      energy_q <= power_first_q ? ENERGY_W'(power_sum_q) : energy_q + ENERGY_W'(power_sum_q);
    end
  end

  assign out_energy = energy_q;

  // Stage 1: products of the truncated correlations
  logic lag_valid_p1;
  logic lag_last_p1;
  logic [INDEX_W-1:0] lag_index_p1;
  logic [PASS_W-1:0] lag_pass_p1;
  logic [SQUARE_W-1:0] square_p1[MAX_ANTENNAS][4];
  logic signed [PART_W-1:0] cross_part_p1[MAX_ANTENNAS][CROSS_TERMS][CROSS_PARTS];
  logic lag_in_range;

  assign lag_in_range = corr_valid[0] && corr_index >= INDEX_W'(FIRST_LAG_INDEX) &&
      corr_index <= INDEX_W'(LAST_LAG_INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_valid_p1 <= 1'b0;
    end else begin
      lag_valid_p1 <= lag_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (lag_in_range) begin
      lag_index_p1 <= corr_index;
      lag_pass_p1  <= corr_pass;
      lag_last_p1  <= corr_pass == in_last_pass && corr_index == INDEX_W'(LAST_LAG_INDEX);
    end
  end

  for (genvar a = 0; a < MAX_ANTENNAS; a++) begin : g_lag_products
    logic signed [TRUNC_W-1:0] c1_re_t[CORR_COPIES];
    logic signed [TRUNC_W-1:0] c1_im_t[CORR_COPIES];
    logic signed [TRUNC_W-1:0] c2_re_t[CORR_COPIES];
    logic signed [TRUNC_W-1:0] c2_im_t[CORR_COPIES];

    for (genvar copy = 0; copy < CORR_COPIES; copy++) begin : g_truncate
      assign c1_re_t[copy] = c1_re[a][copy][ACC_W-1:CORR_SHIFT];
      assign c1_im_t[copy] = c1_im[a][copy][ACC_W-1:CORR_SHIFT];
      assign c2_re_t[copy] = c2_re[a][copy][ACC_W-1:CORR_SHIFT];
      assign c2_im_t[copy] = c2_im[a][copy][ACC_W-1:CORR_SHIFT];
    end

    // Each cross product C2 C1 is taken in four parts, of the halves of C2 and of C1, which
    // stage 2 adds. Terms 0 to 3 are C2_re C1_re, C2_im C1_im, C2_im C1_re and C2_re C1_im.
    logic signed [CORR_HIGH_W-1:0] part_high[CROSS_TERMS][2];
    logic signed [CORR_LOW_W:0] part_low[CROSS_TERMS][2];
    logic signed [TRUNC_W-1:0] term_c2[CROSS_TERMS];
    logic signed [TRUNC_W-1:0] term_c1[CROSS_TERMS];

    assign term_c2[0] = c2_re_t[COPY_CROSS_RE];
    assign term_c1[0] = c1_re_t[COPY_CROSS_RE];
    assign term_c2[1] = c2_im_t[COPY_CROSS_RE];
    assign term_c1[1] = c1_im_t[COPY_CROSS_RE];
    assign term_c2[2] = c2_im_t[COPY_CROSS_IM];
    assign term_c1[2] = c1_re_t[COPY_CROSS_IM];
    assign term_c2[3] = c2_re_t[COPY_CROSS_IM];
    assign term_c1[3] = c1_im_t[COPY_CROSS_IM];

    for (genvar t = 0; t < CROSS_TERMS; t++) begin : g_halves
      assign part_high[t][0] = term_c2[t][TRUNC_W-1:CORR_LOW_W];
      assign part_high[t][1] = term_c1[t][TRUNC_W-1:CORR_LOW_W];
      assign part_low[t][0]  = {1'b0, term_c2[t][CORR_LOW_W-1:0]};
      assign part_low[t][1]  = {1'b0, term_c1[t][CORR_LOW_W-1:0]};
    end

    always_ff @(posedge clk) begin
      if (lag_in_range) begin
        square_p1[a][0] <= SQUARE_W'(c1_re_t[COPY_SQUARE] * c1_re_t[COPY_SQUARE]);
        square_p1[a][1] <= SQUARE_W'(c1_im_t[COPY_SQUARE] * c1_im_t[COPY_SQUARE]);
        square_p1[a][2] <= SQUARE_W'(c2_re_t[COPY_SQUARE] * c2_re_t[COPY_SQUARE]);
        square_p1[a][3] <= SQUARE_W'(c2_im_t[COPY_SQUARE] * c2_im_t[COPY_SQUARE]);
        for (int t = 0; t < CROSS_TERMS; t++) begin
          cross_part_p1[a][t][PART_HIGH_HIGH] <= part_high[t][0] * part_high[t][1];
          cross_part_p1[a][t][PART_HIGH_LOW]  <= part_high[t][0] * part_low[t][1];
          cross_part_p1[a][t][PART_LOW_HIGH]  <= part_low[t][0] * part_high[t][1];
          cross_part_p1[a][t][PART_LOW_LOW]   <= part_low[t][0] * part_low[t][1];
        end
      end
    end
  end

  // Stage 2: per-antenna sums, the powers of the two halves apart, and the cross products
  logic lag_valid_p2;
  logic lag_last_p2;
  logic [INDEX_W-1:0] lag_index_p2;
  logic [PASS_W-1:0] lag_pass_p2;
  logic [HALF_LOW_W-1:0] first_low_p2[MAX_ANTENNAS];
  logic [HALF_HIGH_W-1:0] first_high_p2[MAX_ANTENNAS];
  logic [HALF_LOW_W-1:0] second_low_p2[MAX_ANTENNAS];
  logic [HALF_HIGH_W-1:0] second_high_p2[MAX_ANTENNAS];
  logic signed [TERM_W-1:0] cross_term_p2[MAX_ANTENNAS][CROSS_TERMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_valid_p2 <= 1'b0;
    end else begin
      lag_valid_p2 <= lag_valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (lag_valid_p1) begin
      lag_index_p2 <= lag_index_p1;
      lag_pass_p2  <= lag_pass_p1;
      lag_last_p2  <= lag_last_p1;
      for (int a = 0; a < MAX_ANTENNAS; a++) begin
        first_low_p2[a] <= HALF_LOW_W'(square_p1[a][0][METRIC_LOW_W-1:0]) +
            HALF_LOW_W'(square_p1[a][1][METRIC_LOW_W-1:0]);
        first_high_p2[a] <= HALF_HIGH_W'(square_p1[a][0][SQUARE_W-1:METRIC_LOW_W]) +
            HALF_HIGH_W'(square_p1[a][1][SQUARE_W-1:METRIC_LOW_W]);
        second_low_p2[a] <= HALF_LOW_W'(square_p1[a][2][METRIC_LOW_W-1:0]) +
            HALF_LOW_W'(square_p1[a][3][METRIC_LOW_W-1:0]);
        second_high_p2[a] <= HALF_HIGH_W'(square_p1[a][2][SQUARE_W-1:METRIC_LOW_W]) +
            HALF_HIGH_W'(square_p1[a][3][SQUARE_W-1:METRIC_LOW_W]);
        for (int t = 0; t < CROSS_TERMS; t++) begin
          cross_term_p2[a][t] <=
              (TERM_W'(cross_part_p1[a][t][PART_HIGH_HIGH]) <<< (2 * CORR_LOW_W)) +
              (TERM_W'(cross_part_p1[a][t][PART_HIGH_LOW]) <<< CORR_LOW_W) +
              (TERM_W'(cross_part_p1[a][t][PART_LOW_HIGH]) <<< CORR_LOW_W) +
              TERM_W'(cross_part_p1[a][t][PART_LOW_LOW]);
        end
      end
    end
  end

  // Stage 3: P1 and P2 summed over the antennas, and each antenna's cross term
  logic lag_valid_p3;
  logic lag_last_p3;
  logic [INDEX_W-1:0] lag_index_p3;
  logic [PASS_W-1:0] lag_pass_p3;
  logic [HALF_POWER_W-1:0] first_power_p3;
  logic [HALF_POWER_W-1:0] second_power_p3;
  logic signed [CROSS_W-2:0] cross_re_p3[MAX_ANTENNAS];
  logic signed [CROSS_W-2:0] cross_im_p3[MAX_ANTENNAS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_valid_p3 <= 1'b0;
    end else begin
      lag_valid_p3 <= lag_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (lag_valid_p2) begin
      lag_index_p3 <= lag_index_p2;
      lag_pass_p3 <= lag_pass_p2;
      lag_last_p3 <= lag_last_p2;
      first_power_p3 <= (HALF_POWER_W'(first_high_p2[0]) << METRIC_LOW_W) +
          HALF_POWER_W'(first_low_p2[0]) +
          (HALF_POWER_W'(first_high_p2[MAX_ANTENNAS-1]) << METRIC_LOW_W) +
          HALF_POWER_W'(first_low_p2[MAX_ANTENNAS-1]);
      second_power_p3 <= (HALF_POWER_W'(second_high_p2[0]) << METRIC_LOW_W) +
          HALF_POWER_W'(second_low_p2[0]) +
          (HALF_POWER_W'(second_high_p2[MAX_ANTENNAS-1]) << METRIC_LOW_W) +
          HALF_POWER_W'(second_low_p2[MAX_ANTENNAS-1]);
      for (int a = 0; a < MAX_ANTENNAS; a++) begin
        cross_re_p3[a] <= (CROSS_W - 1)'(cross_term_p2[a][0]) + (CROSS_W - 1)'(cross_term_p2[a][1]);
        cross_im_p3[a] <= (CROSS_W - 1)'(cross_term_p2[a][2]) - (CROSS_W - 1)'(cross_term_p2[a][3]);
      end
    end
  end

  // Stage 4: lag metric, twice the weaker half, and the cross term summed over the antennas. At a
  // sidelobe 16 lags from a path only one half correlates, so the weaker half keeps it low. The
  // metric and cross term are cleared after the last lag of a pass, so that the zero lag that
  // follows needs no gating in front of the window adders.
  logic lag_valid_p4;
  logic lag_start_p4;
  logic lag_last_p4;
  logic [INDEX_W-1:0] lag_index_p4;
  logic [PASS_W-1:0] lag_pass_p4;
  logic [METRIC_FULL_W-1:0] metric_p4;
  logic signed [CROSS_W-1:0] cross_re_p4;
  logic signed [CROSS_W-1:0] cross_im_p4;
  logic [HALF_POWER_W-1:0] weaker_power;

  assign weaker_power = (second_power_p3 < first_power_p3) ? second_power_p3 : first_power_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_valid_p4 <= 1'b0;
    end else begin
      lag_valid_p4 <= lag_valid_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (lag_valid_p3) begin
      lag_index_p4 <= lag_index_p3;
      lag_pass_p4  <= lag_pass_p3;
      lag_start_p4 <= lag_index_p3 == INDEX_W'(FIRST_LAG_INDEX);
      lag_last_p4  <= lag_last_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (lag_valid_p3) begin
      metric_p4   <= {weaker_power, 1'b0};
      cross_re_p4 <= CROSS_W'(cross_re_p3[0]) + CROSS_W'(cross_re_p3[MAX_ANTENNAS-1]);
      cross_im_p4 <= CROSS_W'(cross_im_p3[0]) + CROSS_W'(cross_im_p3[MAX_ANTENNAS-1]);
    end else if (lag_valid_p4) begin
      metric_p4   <= '0;
      cross_re_p4 <= '0;
      cross_im_p4 <= '0;
    end
  end

  // One zero lag in the cycle after the last lag of a pass, which leaves no window
  logic flush;
  logic entry_valid;
  logic pass_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush <= 1'b0;
    end else begin
      flush <= lag_valid_p4 && lag_index_p4 == INDEX_W'(LAST_LAG_INDEX);
    end
  end

  assign entry_valid = lag_valid_p4 || flush;
  // The last lag of a pass leaves lag_start_p4 low through the zero lag
  assign pass_start  = lag_start_p4;

  // Stage 5: the last four lags and the pair sum m(L) + m(L - 1). A pass starts from zero lags.
  // The pair adder takes the newest lag ungated, which stays exact because every pass ends on a
  // zero lag and the newest lag is cleared while the engine is idle. A gate there missed timing.
  logic window_valid_p5;
  logic candidate_p5;
  logic window_first_p5;
  logic window_last_p5;
  logic [INDEX_W-1:0] timing_index_p5;
  logic [PASS_W-1:0] window_pass_p5;
  logic [METRIC_FULL_W-1:0] lag_metric_p5[WINDOW_LAGS];
  logic signed [CROSS_W-1:0] lag_cross_re_p5[WINDOW_LAGS];
  logic signed [CROSS_W-1:0] lag_cross_im_p5[WINDOW_LAGS];
  logic [PAIR_W-1:0] pair_metric_p5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_p5 <= 1'b0;
    end else begin
      window_valid_p5 <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      lag_metric_p5[0]   <= metric_p4;
      lag_cross_re_p5[0] <= cross_re_p4;
      lag_cross_im_p5[0] <= cross_im_p4;
      for (int k = 1; k < WINDOW_LAGS; k++) begin
        lag_metric_p5[k]   <= pass_start ? '0 : lag_metric_p5[k-1];
        lag_cross_re_p5[k] <= pass_start ? '0 : lag_cross_re_p5[k-1];
        lag_cross_im_p5[k] <= pass_start ? '0 : lag_cross_im_p5[k-1];
      end
      pair_metric_p5 <= PAIR_W'(metric_p4) + PAIR_W'(lag_metric_p5[0]);
      window_pass_p5 <= lag_pass_p4;
      candidate_p5 <= lag_valid_p4 && lag_index_p4 >= INDEX_W'(FIRST_WINDOW_INDEX);
      timing_index_p5 <= lag_index_p4 - INDEX_W'(FIRST_WINDOW_INDEX);
      window_first_p5 <= lag_pass_p4 == '0 && lag_index_p4 == INDEX_W'(FIRST_WINDOW_INDEX);
      window_last_p5 <= lag_valid_p4 && lag_last_p4;
    end else if (in_clear) begin
      lag_metric_p5[0] <= '0;
    end
  end

  // Stage 6: window metric pair(L) + pair(L - 2) for the timing L - 2
  logic [PAIR_W-1:0] pair_metric_d1;
  logic [PAIR_W-1:0] pair_metric_d2;
  logic window_valid_p6;
  logic window_first_p6;
  logic window_last_p6;
  logic [INDEX_W-1:0] timing_index_p6;
  logic [PASS_W-1:0] window_pass_p6;
  logic [WINDOW_W-1:0] window_metric_p6;
  logic [METRIC_FULL_W-1:0] lag_metric_p6[WINDOW_LAGS];
  logic signed [CROSS_W-1:0] lag_cross_re_p6[WINDOW_LAGS];
  logic signed [CROSS_W-1:0] lag_cross_im_p6[WINDOW_LAGS];

  always_ff @(posedge clk) begin
    if (window_valid_p5) begin
      pair_metric_d1 <= pair_metric_p5;
      pair_metric_d2 <= pair_metric_d1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_p6 <= 1'b0;
    end else begin
      window_valid_p6 <= window_valid_p5 && candidate_p5;
    end
  end

  always_ff @(posedge clk) begin
    if (window_valid_p5 && candidate_p5) begin
      window_first_p6 <= window_first_p5;
      window_last_p6 <= window_last_p5;
      timing_index_p6 <= timing_index_p5;
      window_pass_p6 <= window_pass_p5;
      window_metric_p6 <= WINDOW_W'(pair_metric_p5) + WINDOW_W'(pair_metric_d2);
      lag_metric_p6 <= lag_metric_p5;
      lag_cross_re_p6 <= lag_cross_re_p5;
      lag_cross_im_p6 <= lag_cross_im_p5;
    end
  end

  // Stage 7: lags that hold at least a quarter of the window metric, and the sums of both lags
  // of each pair. The strong flags leave in one copy for the lags and one for each pair select.
  logic window_valid_p7;
  logic window_first_p7;
  logic window_last_p7;
  logic [INDEX_W-1:0] timing_index_p7;
  logic [PASS_W-1:0] window_pass_p7;
  (* keep *) logic [WINDOW_LAGS-1:0] lag_strong_p7;
  (* keep *) logic [STRONG_COPIES-1:0][WINDOW_LAGS-1:0] pair_strong_p7;
  logic [WINDOW_W-1:0] window_sum_p7;
  logic [METRIC_FULL_W-1:0] lag_metric_p7[WINDOW_LAGS];
  logic signed [CROSS_W-1:0] lag_cross_re_p7[WINDOW_LAGS];
  logic signed [CROSS_W-1:0] lag_cross_im_p7[WINDOW_LAGS];
  logic [PAIR_W-1:0] both_metric_p7[WINDOW_LAGS/2];
  logic signed [PAIR_CROSS_W-1:0] both_cross_re_p7[WINDOW_LAGS/2];
  logic signed [PAIR_CROSS_W-1:0] both_cross_im_p7[WINDOW_LAGS/2];
  logic [WINDOW_LAGS-1:0] lag_strong;

  for (genvar k = 0; k < WINDOW_LAGS; k++) begin : g_strong_test
    assign lag_strong[k] = {lag_metric_p6[k], 2'b00} >= window_metric_p6;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_p7 <= 1'b0;
    end else begin
      window_valid_p7 <= window_valid_p6;
    end
  end

  always_ff @(posedge clk) begin
    if (window_valid_p6) begin
      window_first_p7 <= window_first_p6;
      window_last_p7  <= window_last_p6;
      timing_index_p7 <= timing_index_p6;
      window_pass_p7  <= window_pass_p6;
      lag_strong_p7   <= lag_strong;
      for (int copy = 0; copy < STRONG_COPIES; copy++) begin
        pair_strong_p7[copy] <= lag_strong;
      end
      window_sum_p7   <= window_metric_p6;
      lag_metric_p7   <= lag_metric_p6;
      lag_cross_re_p7 <= lag_cross_re_p6;
      lag_cross_im_p7 <= lag_cross_im_p6;
      for (int k = 0; k < WINDOW_LAGS / 2; k++) begin
        both_metric_p7[k] <= PAIR_W'(lag_metric_p6[2*k]) + PAIR_W'(lag_metric_p6[2*k+1]);
        both_cross_re_p7[k] <= PAIR_CROSS_W'(lag_cross_re_p6[2*k]) +
            PAIR_CROSS_W'(lag_cross_re_p6[2*k+1]);
        both_cross_im_p7[k] <= PAIR_CROSS_W'(lag_cross_im_p6[2*k]) +
            PAIR_CROSS_W'(lag_cross_im_p6[2*k+1]);
      end
    end
  end

  // Stage 8: strong lags in pairs, and the first strong lag. Each pair takes the sum of both
  // lags, one of them or zero, so no adder sits behind the strong flags. The low halves of the
  // pairs are added here and the high halves in stage 9, so that neither stage holds a whole
  // window-wide add.
  logic window_valid_p8;
  logic window_first_p8;
  logic window_last_p8;
  logic [INDEX_W-1:0] timing_index_p8;
  logic [PASS_W-1:0] window_pass_p8;
  logic [STRONG_W-1:0] first_strong_p8;
  logic [WINDOW_W-1:0] window_sum_p8;
  logic [PAIR_W-SPLIT_W-1:0] pair_metric_high_p8[WINDOW_LAGS/2];
  logic signed [PAIR_CROSS_W-SPLIT_W-1:0] pair_cross_re_high_p8[WINDOW_LAGS/2];
  logic signed [PAIR_CROSS_W-SPLIT_W-1:0] pair_cross_im_high_p8[WINDOW_LAGS/2];
  logic [SPLIT_W:0] window_metric_low_p8;
  logic [SPLIT_W:0] window_cross_re_low_p8;
  logic [SPLIT_W:0] window_cross_im_low_p8;
  logic [WINDOW_LAGS-1:0][METRIC_FULL_W-1:0] strong_metric_p8;
  logic [WINDOW_LAGS-1:0][METRIC_FULL_W-1:0] strong_metric;
  logic [PAIR_W-1:0] pair_metric[WINDOW_LAGS/2];
  logic signed [PAIR_CROSS_W-1:0] pair_cross_re[WINDOW_LAGS/2];
  logic signed [PAIR_CROSS_W-1:0] pair_cross_im[WINDOW_LAGS/2];
  logic [STRONG_W-1:0] first_strong;

  for (genvar k = 0; k < WINDOW_LAGS; k++) begin : g_strong
    assign strong_metric[k] = lag_strong_p7[k] ? lag_metric_p7[k] : '0;
  end

  for (genvar k = 0; k < WINDOW_LAGS / 2; k++) begin : g_pair
    always_comb begin
      case (pair_strong_p7[STRONG_METRIC][2*k+:2])
        2'b11:   pair_metric[k] = both_metric_p7[k];
        2'b01:   pair_metric[k] = PAIR_W'(lag_metric_p7[2*k]);
        2'b10:   pair_metric[k] = PAIR_W'(lag_metric_p7[2*k+1]);
        default: pair_metric[k] = '0;
      endcase
      case (pair_strong_p7[STRONG_CROSS_RE][2*k+:2])
        2'b11:   pair_cross_re[k] = both_cross_re_p7[k];
        2'b01:   pair_cross_re[k] = PAIR_CROSS_W'(lag_cross_re_p7[2*k]);
        2'b10:   pair_cross_re[k] = PAIR_CROSS_W'(lag_cross_re_p7[2*k+1]);
        default: pair_cross_re[k] = '0;
      endcase
      case (pair_strong_p7[STRONG_CROSS_IM][2*k+:2])
        2'b11:   pair_cross_im[k] = both_cross_im_p7[k];
        2'b01:   pair_cross_im[k] = PAIR_CROSS_W'(lag_cross_im_p7[2*k]);
        2'b10:   pair_cross_im[k] = PAIR_CROSS_W'(lag_cross_im_p7[2*k+1]);
        default: pair_cross_im[k] = '0;
      endcase
    end
  end

  // Index 0 holds the newest lag, T + 2, so the highest strong index is the first strong lag
  always_comb begin
    first_strong = '0;
    for (int k = 0; k < WINDOW_LAGS; k++) begin
      if (lag_strong_p7[k]) begin
        first_strong = STRONG_W'(WINDOW_LAGS - 1 - k);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_p8 <= 1'b0;
    end else begin
      window_valid_p8 <= window_valid_p7;
    end
  end

  always_ff @(posedge clk) begin
    if (window_valid_p7) begin
      window_first_p8  <= window_first_p7;
      window_last_p8   <= window_last_p7;
      timing_index_p8  <= timing_index_p7;
      window_pass_p8   <= window_pass_p7;
      first_strong_p8  <= first_strong;
      window_sum_p8    <= window_sum_p7;
      strong_metric_p8 <= strong_metric;
      for (int k = 0; k < WINDOW_LAGS / 2; k++) begin
        pair_metric_high_p8[k]   <= pair_metric[k][PAIR_W-1:SPLIT_W];
        pair_cross_re_high_p8[k] <= pair_cross_re[k][PAIR_CROSS_W-1:SPLIT_W];
        pair_cross_im_high_p8[k] <= pair_cross_im[k][PAIR_CROSS_W-1:SPLIT_W];
      end
      window_metric_low_p8 <= (SPLIT_W + 1)'(pair_metric[0][SPLIT_W-1:0]) +
          (SPLIT_W + 1)'(pair_metric[1][SPLIT_W-1:0]);
      window_cross_re_low_p8 <= (SPLIT_W + 1)'(pair_cross_re[0][SPLIT_W-1:0]) +
          (SPLIT_W + 1)'(pair_cross_re[1][SPLIT_W-1:0]);
      window_cross_im_low_p8 <= (SPLIT_W + 1)'(pair_cross_im[0][SPLIT_W-1:0]) +
          (SPLIT_W + 1)'(pair_cross_im[1][SPLIT_W-1:0]);
    end
  end

  // Stage 9: window metric S, cross term and timing
  logic window_valid_p9;
  logic window_first_p9;
  logic window_last_p9;
  // Window position, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_W-1:0] timing_index_p9;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [INDEX_W-1:0] timing_p9;
  logic [PASS_W-1:0] window_pass_p9;
  logic [WINDOW_W-1:0] window_sum_p9;
  logic [WINDOW_W-1:0] window_metric_p9;
  logic signed [WINDOW_W-1:0] window_cross_re_p9;
  logic signed [WINDOW_W-1:0] window_cross_im_p9;
  logic [WINDOW_LAGS-1:0][METRIC_FULL_W-1:0] strong_metric_p9;
  logic [INDEX_W-1:0] first_timing;

  // The window of timing index t starts at lag t - 17, so the first strong lag plus one is t + k
  assign first_timing = timing_index_p8 + INDEX_W'(first_strong_p8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_p9 <= 1'b0;
    end else begin
      window_valid_p9 <= window_valid_p8;
    end
  end

  always_ff @(posedge clk) begin
    if (window_valid_p8) begin
      window_first_p9 <= window_first_p8;
      window_last_p9 <= window_last_p8;
      timing_index_p9 <= timing_index_p8;
      timing_p9 <= (first_timing > INDEX_W'(LAST_TIMING)) ? INDEX_W'(LAST_TIMING) : first_timing;
      window_pass_p9 <= window_pass_p8;
      window_sum_p9 <= window_sum_p8;
      window_metric_p9 <= {
        SPLIT_HIGH_W'(pair_metric_high_p8[0]) + SPLIT_HIGH_W'(pair_metric_high_p8[1]) +
            SPLIT_HIGH_W'(window_metric_low_p8[SPLIT_W]),
        window_metric_low_p8[SPLIT_W-1:0]
      };
      window_cross_re_p9 <= {
        SPLIT_HIGH_W'(pair_cross_re_high_p8[0]) + SPLIT_HIGH_W'(pair_cross_re_high_p8[1]) +
            SPLIT_HIGH_W'(window_cross_re_low_p8[SPLIT_W]),
        window_cross_re_low_p8[SPLIT_W-1:0]
      };
      window_cross_im_p9 <= {
        SPLIT_HIGH_W'(pair_cross_im_high_p8[0]) + SPLIT_HIGH_W'(pair_cross_im_high_p8[1]) +
            SPLIT_HIGH_W'(window_cross_im_low_p8[SPLIT_W]),
        window_cross_im_low_p8[SPLIT_W-1:0]
      };
      strong_metric_p9 <= strong_metric_p8;
    end
  end

  assign out_valid = window_valid_p9;
  assign out_first = window_first_p9;
  assign out_last = window_last_p9;
  assign out_timing = timing_p9;
  assign out_pass = window_pass_p9;
  assign out_window = window_sum_p9;
  assign out_metric = window_metric_p9;
  assign out_lag_metric = strong_metric_p9;
  assign out_cross_re = window_cross_re_p9;
  assign out_cross_im = window_cross_im_p9;

endmodule
