// Correlators and lag metric of one sync search engine.
// Each antenna's derotated samples run through its own correlator, and every lag from -16 to +16
// of every pass leaves as one metric and one cross term per cycle, summed over the antennas. The
// window energy is summed over the samples of the first pass.
module blx_acq_metric
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS  = 1,
    parameter int PASS_W        = 2,
    parameter int INDEX_W       = 6,
    parameter int ACC_W         = 20,
    parameter int POWER_W       = 24,
    parameter int CORR_SHIFT    = 4,
    parameter int METRIC_FULL_W = 33,
    parameter int CROSS_W       = 33,
    parameter int ENERGY_W      = 31
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_clear,
    input  logic        [       PASS_W-1:0]           in_last_pass,
    input  logic        [ NUM_ANTENNAS-1:0]           in_valid,
    input  logic        [ NUM_ANTENNAS-1:0][IQ_W-1:0] in_sample,
    output logic        [     ENERGY_W-1:0]           out_energy,
    output logic                                      out_valid,
    output logic                                      out_first,
    output logic                                      out_last,
    output logic        [      INDEX_W-1:0]           out_index,
    output logic        [       PASS_W-1:0]           out_pass,
    output logic        [METRIC_FULL_W-1:0]           out_metric,
    output logic signed [      CROSS_W-1:0]           out_cross_re,
    output logic signed [      CROSS_W-1:0]           out_cross_im
);

  localparam int PROD_W = 16;
  localparam int TRUNC_W = ACC_W - CORR_SHIFT;
  localparam int SQUARE_W = 2 * TRUNC_W - 2;
  localparam int LAST_INDEX = SYNC_WIN_LEN - 1;
  localparam int FIRST_LAG_INDEX = FFT_LEN - 1;
  localparam int CORR_LOW_W = TRUNC_W / 2;
  localparam int CORR_HIGH_W = TRUNC_W - CORR_LOW_W;
  // The lag metric sums the squares' low and high bits apart, and joins them with the antenna sum
  localparam int METRIC_LOW_W = SQUARE_W / 2;
  localparam int METRIC_HIGH_W = SQUARE_W - METRIC_LOW_W;
  // The correlator registers its outputs once for the squares and once for each cross component
  localparam int CORR_COPIES = 3;
  localparam int COPY_SQUARE = 0;
  localparam int COPY_CROSS_RE = 1;
  localparam int COPY_CROSS_IM = 2;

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
          .PROD_W (PROD_W),
          .ACC_W  (ACC_W),
          .POWER_W(POWER_W),
          .COPIES (CORR_COPIES)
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

  // Window energy over the first pass
  logic [ENERGY_W-1:0] energy_q;
  logic [POWER_W:0] power_sum;

  assign power_sum = (POWER_W + 1)'(power[0]) + (POWER_W + 1)'(power[MAX_ANTENNAS-1]);

  always_ff @(posedge clk) begin
    if (corr_valid[0] && corr_pass == '0) begin
      energy_q <= (corr_index == '0) ? ENERGY_W'(power_sum) : energy_q + ENERGY_W'(power_sum);
    end
  end

  assign out_energy = energy_q;

  // Stage 1: products of the truncated correlations
  logic lag_valid_p1;
  logic lag_last_p1;
  logic lag_first_p1;
  logic [INDEX_W-1:0] lag_index_p1;
  logic [PASS_W-1:0] lag_pass_p1;
  logic [SQUARE_W-1:0] square_p1[MAX_ANTENNAS][4];
  logic signed [TRUNC_W+CORR_HIGH_W-1:0] cross_high_p1[MAX_ANTENNAS][4];
  logic signed [TRUNC_W+CORR_LOW_W:0] cross_low_p1[MAX_ANTENNAS][4];
  logic lag_in_range;

  assign lag_in_range = corr_valid[0] && corr_index >= INDEX_W'(FIRST_LAG_INDEX);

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
      lag_first_p1 <= corr_pass == '0 && corr_index == INDEX_W'(FIRST_LAG_INDEX);
      lag_last_p1  <= corr_pass == in_last_pass && corr_index == INDEX_W'(LAST_INDEX);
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

    // The cross products are taken in two halves of C1, which stage 2 adds
    logic signed [CORR_HIGH_W-1:0] c1_re_high[CORR_COPIES];
    logic signed [CORR_HIGH_W-1:0] c1_im_high[CORR_COPIES];
    logic signed [CORR_LOW_W:0] c1_re_low[CORR_COPIES];
    logic signed [CORR_LOW_W:0] c1_im_low[CORR_COPIES];

    for (genvar copy = 0; copy < CORR_COPIES; copy++) begin : g_halves
      assign c1_re_high[copy] = c1_re_t[copy][TRUNC_W-1:CORR_LOW_W];
      assign c1_im_high[copy] = c1_im_t[copy][TRUNC_W-1:CORR_LOW_W];
      assign c1_re_low[copy]  = {1'b0, c1_re_t[copy][CORR_LOW_W-1:0]};
      assign c1_im_low[copy]  = {1'b0, c1_im_t[copy][CORR_LOW_W-1:0]};
    end

    always_ff @(posedge clk) begin
      if (lag_in_range) begin
        square_p1[a][0] <= SQUARE_W'(c1_re_t[COPY_SQUARE] * c1_re_t[COPY_SQUARE]);
        square_p1[a][1] <= SQUARE_W'(c1_im_t[COPY_SQUARE] * c1_im_t[COPY_SQUARE]);
        square_p1[a][2] <= SQUARE_W'(c2_re_t[COPY_SQUARE] * c2_re_t[COPY_SQUARE]);
        square_p1[a][3] <= SQUARE_W'(c2_im_t[COPY_SQUARE] * c2_im_t[COPY_SQUARE]);
        cross_high_p1[a][0] <= c2_re_t[COPY_CROSS_RE] * c1_re_high[COPY_CROSS_RE];
        cross_high_p1[a][1] <= c2_im_t[COPY_CROSS_RE] * c1_im_high[COPY_CROSS_RE];
        cross_high_p1[a][2] <= c2_im_t[COPY_CROSS_IM] * c1_re_high[COPY_CROSS_IM];
        cross_high_p1[a][3] <= c2_re_t[COPY_CROSS_IM] * c1_im_high[COPY_CROSS_IM];
        cross_low_p1[a][0] <= c2_re_t[COPY_CROSS_RE] * c1_re_low[COPY_CROSS_RE];
        cross_low_p1[a][1] <= c2_im_t[COPY_CROSS_RE] * c1_im_low[COPY_CROSS_RE];
        cross_low_p1[a][2] <= c2_im_t[COPY_CROSS_IM] * c1_re_low[COPY_CROSS_IM];
        cross_low_p1[a][3] <= c2_re_t[COPY_CROSS_IM] * c1_im_low[COPY_CROSS_IM];
      end
    end
  end

  // Stage 2: per-antenna sums
  logic lag_valid_p2;
  logic lag_last_p2;
  logic lag_first_p2;
  logic [INDEX_W-1:0] lag_index_p2;
  logic [PASS_W-1:0] lag_pass_p2;
  logic [METRIC_LOW_W+1:0] metric_low_p2[MAX_ANTENNAS];
  logic [METRIC_HIGH_W+1:0] metric_high_p2[MAX_ANTENNAS];
  logic signed [CROSS_W-2:0] cross_re_p2[MAX_ANTENNAS];
  logic signed [CROSS_W-2:0] cross_im_p2[MAX_ANTENNAS];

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
      lag_first_p2 <= lag_first_p1;
      lag_last_p2  <= lag_last_p1;
      for (int a = 0; a < MAX_ANTENNAS; a++) begin
        metric_low_p2[a] <= (METRIC_LOW_W + 2)'(square_p1[a][0][METRIC_LOW_W-1:0]) +
            (METRIC_LOW_W + 2)'(square_p1[a][1][METRIC_LOW_W-1:0]) +
            (METRIC_LOW_W + 2)'(square_p1[a][2][METRIC_LOW_W-1:0]) +
            (METRIC_LOW_W + 2)'(square_p1[a][3][METRIC_LOW_W-1:0]);
        metric_high_p2[a] <= (METRIC_HIGH_W + 2)'(square_p1[a][0][SQUARE_W-1:METRIC_LOW_W]) +
            (METRIC_HIGH_W + 2)'(square_p1[a][1][SQUARE_W-1:METRIC_LOW_W]) +
            (METRIC_HIGH_W + 2)'(square_p1[a][2][SQUARE_W-1:METRIC_LOW_W]) +
            (METRIC_HIGH_W + 2)'(square_p1[a][3][SQUARE_W-1:METRIC_LOW_W]);
        cross_re_p2[a] <= ((CROSS_W - 1)'(cross_high_p1[a][0]) <<< CORR_LOW_W) +
            (CROSS_W - 1)'(cross_low_p1[a][0]) + ((CROSS_W - 1)'(cross_high_p1[a][1]) <<< CORR_LOW_W) +
            (CROSS_W - 1)'(cross_low_p1[a][1]);
        cross_im_p2[a] <= ((CROSS_W - 1)'(cross_high_p1[a][2]) <<< CORR_LOW_W) +
            (CROSS_W - 1)'(cross_low_p1[a][2]) - ((CROSS_W - 1)'(cross_high_p1[a][3]) <<< CORR_LOW_W) -
            (CROSS_W - 1)'(cross_low_p1[a][3]);
      end
    end
  end

  // Stage 3: sum over antennas
  logic lag_valid_p3;
  logic lag_last_p3;
  logic lag_first_p3;
  logic [INDEX_W-1:0] lag_index_p3;
  logic [PASS_W-1:0] lag_pass_p3;
  logic [METRIC_FULL_W-1:0] metric_p3;
  logic signed [CROSS_W-1:0] cross_re_p3;
  logic signed [CROSS_W-1:0] cross_im_p3;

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
      lag_first_p3 <= lag_first_p2;
      lag_last_p3 <= lag_last_p2;
      metric_p3 <= (METRIC_FULL_W'(metric_high_p2[0]) << METRIC_LOW_W) +
          METRIC_FULL_W'(metric_low_p2[0]) +
          (METRIC_FULL_W'(metric_high_p2[MAX_ANTENNAS-1]) << METRIC_LOW_W) +
          METRIC_FULL_W'(metric_low_p2[MAX_ANTENNAS-1]);
      cross_re_p3 <= CROSS_W'(cross_re_p2[0]) + CROSS_W'(cross_re_p2[MAX_ANTENNAS-1]);
      cross_im_p3 <= CROSS_W'(cross_im_p2[0]) + CROSS_W'(cross_im_p2[MAX_ANTENNAS-1]);
    end
  end

  assign out_valid = lag_valid_p3;
  assign out_first = lag_first_p3;
  assign out_last = lag_last_p3;
  assign out_index = lag_index_p3;
  assign out_pass = lag_pass_p3;
  assign out_metric = metric_p3;
  assign out_cross_re = cross_re_p3;
  assign out_cross_im = cross_im_p3;

endmodule
