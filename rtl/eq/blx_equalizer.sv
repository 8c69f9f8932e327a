// Pilot estimation and equalization unit: channel estimation per antenna symbol, maximal-ratio
// combining in the diversity build, and the one-tap MMSE that feeds the demapper. Beside the MMSE the
// decision unit tests each bin's decision error for the erasure, and its decisions update the
// channel that decision-directed tracking blends into the next symbols.
module blx_equalizer
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic              clk,
    input logic              rst_n,
    // The antenna of every beat comes with the exponent beat, and the FFT sends nothing during the
    // context clear. These inputs are only checked against that, in the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              init_busy,
    input logic              init_clear_valid,
    input logic [LINK_W-1:0] init_clear_index,

    input logic                     fft_est_valid,
    input logic                     fft_est_antenna,
    /* verilator lint_on UNUSEDSIGNAL */
    input blx_raw_bin_t             fft_est_bin,
    input logic                     fft_exp_valid,
    input logic                     fft_exp_antenna,
    input logic         [EXP_W-1:0] fft_exp,
    input blx_fft_job_t             fft_exp_job,
    input logic                     fft_data_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     fft_data_antenna,
    /* verilator lint_on UNUSEDSIGNAL */
    input blx_bin_t                 fft_data_bin,

    output logic                  est_trk_cpe_valid,
    output blx_cpe_t              est_trk_cpe,
    output logic                  est_stats_valid,
    output logic     [LINK_W-1:0] est_stats_link,
    output logic     [      15:0] est_stats_snr,

    output logic         mmse_demap_valid,
    output logic         mmse_demap_first,
    output logic         mmse_demap_last,
    output blx_sym_hdr_t mmse_demap_hdr,
    output blx_eq_bin_t  mmse_demap_bin,

    output logic                    eq_stats_erase_valid,
    output logic [      LINK_W-1:0] eq_stats_erase_link,
    output logic [ERASE_BINS_W-1:0] eq_stats_erase_bins,
    output logic                    eq_stats_erase_burst
);

  logic          est_comb_valid;
  logic          est_comb_first;
  logic          est_comb_last;
  blx_sym_hdr_t  est_comb_hdr;
  blx_eq_erase_t est_comb_erase;
  // The single build has no antenna B and no scale-down to align
  /* verilator lint_off UNUSEDSIGNAL */
  logic          est_comb_antenna;
  blx_eq_term_t  est_comb_term;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          comb_mmse_valid;
  logic          comb_mmse_first;
  logic          comb_mmse_last;
  blx_sym_hdr_t  comb_mmse_hdr;
  blx_eq_erase_t comb_mmse_erase;
  blx_eq_comb_t  comb_mmse_term;

  logic          dec_mmse_valid;
  logic          dec_mmse_over;
  blx_eq_point_t dec_mmse_point;

  blx_eq_step_t                  est_track_step;
  logic          [EQ_PEXP_W-1:0] est_track_exp;
  blx_eq_track_t                 est_track_channel;
  blx_eq_track_t                 track_est_turned;
  logic                          track_est_blend;

  blx_chan_est #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_chan_est (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_clear_valid (init_clear_valid),
      .init_clear_index (init_clear_index),
      .fft_est_valid    (fft_est_valid),
      .fft_est_bin      (fft_est_bin),
      .fft_exp_valid    (fft_exp_valid),
      .fft_exp_antenna  (fft_exp_antenna),
      .fft_exp          (fft_exp),
      .fft_exp_job      (fft_exp_job),
      .fft_data_valid   (fft_data_valid),
      .fft_data_bin     (fft_data_bin),
      .est_trk_cpe_valid(est_trk_cpe_valid),
      .est_trk_cpe      (est_trk_cpe),
      .est_stats_valid  (est_stats_valid),
      .est_stats_link   (est_stats_link),
      .est_stats_snr    (est_stats_snr),
      .est_comb_valid   (est_comb_valid),
      .est_comb_first   (est_comb_first),
      .est_comb_last    (est_comb_last),
      .est_comb_antenna (est_comb_antenna),
      .est_comb_hdr     (est_comb_hdr),
      .est_comb_erase   (est_comb_erase),
      .est_comb_term    (est_comb_term),
      .est_track_step   (est_track_step),
      .est_track_exp    (est_track_exp),
      .est_track_channel(est_track_channel),
      .track_est_turned (track_est_turned),
      .track_est_blend  (track_est_blend)
  );

  if (NUM_ANTENNAS == 2) begin : g_diversity
    blx_combiner u_combiner (
        .clk             (clk),
        .rst_n           (rst_n),
        .est_comb_valid  (est_comb_valid),
        .est_comb_first  (est_comb_first),
        .est_comb_last   (est_comb_last),
        .est_comb_antenna(est_comb_antenna),
        .est_comb_hdr    (est_comb_hdr),
        .est_comb_erase  (est_comb_erase),
        .est_comb_term   (est_comb_term),
        .comb_mmse_valid (comb_mmse_valid),
        .comb_mmse_first (comb_mmse_first),
        .comb_mmse_last  (comb_mmse_last),
        .comb_mmse_hdr   (comb_mmse_hdr),
        .comb_mmse_erase (comb_mmse_erase),
        .comb_mmse_term  (comb_mmse_term)
    );
  end else begin : g_single
    // One antenna: the terms go straight on, and a scale-down needs no alignment
    assign comb_mmse_valid    = est_comb_valid;
    assign comb_mmse_first    = est_comb_first;
    assign comb_mmse_last     = est_comb_last;
    assign comb_mmse_hdr      = est_comb_hdr;
    assign comb_mmse_erase    = est_comb_erase;
    assign comb_mmse_term.csi = EQ_COMB_C_W'(est_comb_term.csi);
    assign comb_mmse_term.re  = EQ_COMB_U_W'(est_comb_term.re);
    assign comb_mmse_term.im  = EQ_COMB_U_W'(est_comb_term.im);
  end

  blx_eq_decision u_decision (
      .clk           (clk),
      .rst_n         (rst_n),
      .comb_dec_valid(comb_mmse_valid),
      .comb_dec_first(comb_mmse_first),
      .comb_dec_term (comb_mmse_term),
      .comb_dec_test (comb_mmse_erase.test),
      .dec_mmse_valid(dec_mmse_valid),
      .dec_mmse_over (dec_mmse_over),
      .dec_mmse_point(dec_mmse_point)
  );

  blx_eq_track #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .fft_exp_valid    (fft_exp_valid),
      .fft_exp_antenna  (fft_exp_antenna),
      .fft_exp          (fft_exp),
      .fft_exp_job      (fft_exp_job),
      .fft_data_valid   (fft_data_valid),
      .fft_data_bin     (fft_data_bin),
      .est_track_step   (est_track_step),
      .est_track_exp    (est_track_exp),
      .bin_track_channel(est_track_channel),
      .track_bin_turned (track_est_turned),
      .track_bin_blend  (track_est_blend),
      .comb_track_valid (comb_mmse_valid),
      .comb_track_first (comb_mmse_first),
      .comb_track_last  (comb_mmse_last),
      .comb_track_burst (comb_mmse_erase.burst),
      .dec_track_valid  (dec_mmse_valid),
      .dec_track_over   (dec_mmse_over),
      .dec_track_point  (dec_mmse_point)
  );

  blx_mmse u_mmse (
      .clk                 (clk),
      .rst_n               (rst_n),
      .comb_mmse_valid     (comb_mmse_valid),
      .comb_mmse_first     (comb_mmse_first),
      .comb_mmse_last      (comb_mmse_last),
      .comb_mmse_hdr       (comb_mmse_hdr),
      .comb_mmse_burst     (comb_mmse_erase.burst),
      .comb_mmse_term      (comb_mmse_term),
      .dec_mmse_valid      (dec_mmse_valid),
      .dec_mmse_over       (dec_mmse_over),
      .mmse_demap_valid    (mmse_demap_valid),
      .mmse_demap_first    (mmse_demap_first),
      .mmse_demap_last     (mmse_demap_last),
      .mmse_demap_hdr      (mmse_demap_hdr),
      .mmse_demap_bin      (mmse_demap_bin),
      .eq_stats_erase_valid(eq_stats_erase_valid),
      .eq_stats_erase_link (eq_stats_erase_link),
      .eq_stats_erase_bins (eq_stats_erase_bins),
      .eq_stats_erase_burst(eq_stats_erase_burst)
  );

endmodule
