// Sync-body correlator of one antenna: one 13-tap matched filter and the sample power.
// The two halves of the sync body are the same 16-sample sequence, so one transposed FIR against
// the first 13 reference samples serves both. Its output is the second-half correlation of a lag,
// and the same output 16 samples earlier is the first-half one. Every output lags its input sample
// by exactly four valid cycles, and the stream must be contiguous within a search for the delay
// line to hold the right samples. The correlations leave in COPIES identical registers, so that
// each group of products downstream has its own.
module blx_acq_corr
  import blx_pkg::*;
  import blx_sync_table_pkg::*;
#(
    parameter int CORR_LEN = 13,
    parameter int PROD_W   = 16,
    parameter int ACC_W    = 19,
    parameter int POWER_W  = 24,
    parameter int COPIES   = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic [   IQ_W-1:0]            in_sample,
    output logic                          out_valid,
    output logic [ COPIES-1:0][ACC_W-1:0] out_c1_re,
    output logic [ COPIES-1:0][ACC_W-1:0] out_c1_im,
    output logic [ COPIES-1:0][ACC_W-1:0] out_c2_re,
    output logic [ COPIES-1:0][ACC_W-1:0] out_c2_im,
    output logic [POWER_W-1:0]            out_power
);

  localparam int HALF_LEN = SYNC_HALF_DELAY;
  localparam int SQUARE_W = 2 * SAMPLE_W - 1;

  logic valid_s0;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s0 <= in_valid;
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // Input register
  logic signed [SAMPLE_W-1:0] sample_re_s0;
  logic signed [SAMPLE_W-1:0] sample_im_s0;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sample_re_s0 <= in_sample[SAMPLE_W-1:0];
      sample_im_s0 <= in_sample[IQ_W-1:SAMPLE_W];
    end
  end

  // Tap products and sample power
  logic signed [PROD_W-1:0] tap_re_s1[CORR_LEN];
  logic signed [PROD_W-1:0] tap_im_s1[CORR_LEN];
  logic [SQUARE_W-1:0] square_re_s1;
  logic [SQUARE_W-1:0] square_im_s1;

  for (genvar m = 0; m < CORR_LEN; m++) begin : g_tap
    // Register m of a transposed FIR holds tap CORR_LEN - 1 - m
    localparam int TAP_RE = SYNC_REF_RE[CORR_LEN-1-m];
    localparam int TAP_IM = SYNC_REF_IM[CORR_LEN-1-m];

    // Multiply by the conjugate of the reference
    always_ff @(posedge clk) begin
      if (valid_s0) begin
        tap_re_s1[m] <= PROD_W'(sample_re_s0 * TAP_RE + sample_im_s0 * TAP_IM);
        tap_im_s1[m] <= PROD_W'(sample_im_s0 * TAP_RE - sample_re_s0 * TAP_IM);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      square_re_s1 <= SQUARE_W'(sample_re_s0 * sample_re_s0);
      square_im_s1 <= SQUARE_W'(sample_im_s0 * sample_im_s0);
    end
  end

  // Transposed accumulator chain
  logic signed [ACC_W-1:0] tap_re_acc[CORR_LEN];
  logic signed [ACC_W-1:0] tap_im_acc[CORR_LEN];
  logic [POWER_W-1:0] power_s2;

  for (genvar m = 0; m < CORR_LEN; m++) begin : g_acc
    if (m == CORR_LEN - 1) begin : g_last
      always_ff @(posedge clk) begin
        if (valid_s1) begin
          tap_re_acc[m] <= ACC_W'(tap_re_s1[m]);
          tap_im_acc[m] <= ACC_W'(tap_im_s1[m]);
        end
      end
    end else begin : g_mid
      always_ff @(posedge clk) begin
        if (valid_s1) begin
          tap_re_acc[m] <= tap_re_acc[m+1] + ACC_W'(tap_re_s1[m]);
          tap_im_acc[m] <= tap_im_acc[m+1] + ACC_W'(tap_im_s1[m]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      power_s2 <= POWER_W'(square_re_s1) + POWER_W'(square_im_s1);
    end
  end

  // First-half delay of 16 samples
  logic signed [ACC_W-1:0] delay_re[HALF_LEN];
  logic signed [ACC_W-1:0] delay_im[HALF_LEN];

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      delay_re[0] <= tap_re_acc[0];
      delay_im[0] <= tap_im_acc[0];
      for (int i = 1; i < HALF_LEN; i++) begin
        delay_re[i] <= delay_re[i-1];
        delay_im[i] <= delay_im[i-1];
      end
    end
  end

  // Aligned output, one register per copy
  (* keep *) logic [COPIES-1:0][ACC_W-1:0] c1_re_s3;
  (* keep *) logic [COPIES-1:0][ACC_W-1:0] c1_im_s3;
  (* keep *) logic [COPIES-1:0][ACC_W-1:0] c2_re_s3;
  (* keep *) logic [COPIES-1:0][ACC_W-1:0] c2_im_s3;
  logic [POWER_W-1:0] power_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        c1_re_s3[copy] <= delay_re[HALF_LEN-1];
        c1_im_s3[copy] <= delay_im[HALF_LEN-1];
        c2_re_s3[copy] <= tap_re_acc[0];
        c2_im_s3[copy] <= tap_im_acc[0];
      end
      power_s3 <= power_s2;
    end
  end

  assign out_valid = valid_s3;
  assign out_c1_re = c1_re_s3;
  assign out_c1_im = c1_im_s3;
  assign out_c2_re = c2_re_s3;
  assign out_c2_im = c2_im_s3;
  assign out_power = power_s3;

endmodule
