// Shared FFT unit: feed, radix-2^2 core and block-floating-point output.
// Jobs arrive from tracking after a grant in an offer cycle. The feed reads, scales and derotates
// each antenna's window into the core, and the output stage turns each pass into 12 raw
// estimation bins, one exponent beat and 20 data mantissas.
module blx_fft
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1,
    parameter int GRANT_LATENCY_MAX = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         init_busy,
    input  logic                                         trk_fft_job_valid,
    input  blx_fft_job_t                                 trk_fft_job,
    output logic                                         fft_sched_ready,
    output logic          [            1:0]              fft_buf_rd_valid,
    output blx_tile_req_t [            1:0]              fft_buf_rd_req,
    input  logic          [            1:0][   IQ_W-1:0] buf_fft_rd_data,
    input  logic          [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    output logic                                         fft_trk_cp_valid,
    output blx_cp_beat_t                                 fft_trk_cp,
    output logic                                         fft_est_valid,
    output logic                                         fft_est_antenna,
    output blx_raw_bin_t                                 fft_est_bin,
    output logic                                         fft_exp_valid,
    output logic                                         fft_exp_antenna,
    output logic          [      EXP_W-1:0]              fft_exp,
    output blx_fft_job_t                                 fft_exp_job,
    output logic                                         fft_data_valid,
    output logic                                         fft_data_antenna,
    output blx_bin_t                                     fft_data_bin
);

  logic feed_core_valid;
  logic [BIN_IDX_W-1:0] feed_core_index;
  logic feed_core_antenna;
  logic signed [SAMPLE_W-1:0] feed_core_re;
  logic signed [SAMPLE_W-1:0] feed_core_im;
  logic feed_lost_valid;
  logic feed_lost;

  logic core_bfp_valid;
  logic [BIN_IDX_W-1:0] core_bfp_index;
  logic core_bfp_antenna;
  logic signed [RAW_BIN_W-1:0] core_bfp_re;
  logic signed [RAW_BIN_W-1:0] core_bfp_im;

  blx_fft_feed #(
      .NUM_ANTENNAS     (NUM_ANTENNAS),
      .GRANT_LATENCY_MAX(GRANT_LATENCY_MAX)
  ) u_feed (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (init_busy),
      .trk_fft_job_valid(trk_fft_job_valid),
      .trk_fft_job      (trk_fft_job),
      .fft_sched_ready  (fft_sched_ready),
      .fft_buf_rd_valid (fft_buf_rd_valid),
      .fft_buf_rd_req   (fft_buf_rd_req),
      .buf_fft_rd_data  (buf_fft_rd_data),
      .ingest_count     (ingest_count),
      .feed_core_valid  (feed_core_valid),
      .feed_core_index  (feed_core_index),
      .feed_core_antenna(feed_core_antenna),
      .feed_core_re     (feed_core_re),
      .feed_core_im     (feed_core_im),
      .fft_trk_cp_valid (fft_trk_cp_valid),
      .fft_trk_cp       (fft_trk_cp),
      .feed_lost_valid  (feed_lost_valid),
      .feed_lost        (feed_lost)
  );

  blx_fft_core u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (feed_core_valid),
      .in_index   (feed_core_index),
      .in_antenna (feed_core_antenna),
      .in_re      (feed_core_re),
      .in_im      (feed_core_im),
      .out_valid  (core_bfp_valid),
      .out_index  (core_bfp_index),
      .out_antenna(core_bfp_antenna),
      .out_re     (core_bfp_re),
      .out_im     (core_bfp_im)
  );

  blx_fft_bfp #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_bfp (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (trk_fft_job_valid),
      .job             (trk_fft_job),
      .lost_valid      (feed_lost_valid),
      .lost            (feed_lost),
      .core_valid      (core_bfp_valid),
      .core_index      (core_bfp_index),
      .core_antenna    (core_bfp_antenna),
      .core_re         (core_bfp_re),
      .core_im         (core_bfp_im),
      .fft_est_valid   (fft_est_valid),
      .fft_est_antenna (fft_est_antenna),
      .fft_est_bin     (fft_est_bin),
      .fft_exp_valid   (fft_exp_valid),
      .fft_exp_antenna (fft_exp_antenna),
      .fft_exp         (fft_exp),
      .fft_exp_job     (fft_exp_job),
      .fft_data_valid  (fft_data_valid),
      .fft_data_antenna(fft_data_antenna),
      .fft_data_bin    (fft_data_bin)
  );

endmodule
