// Channel estimation for one antenna symbol at a time: null and pilot capture, the per-stream noise and
// pilot state, the common-phase correlation, and the per-bin channel, weight and CSI terms.
module blx_chan_est
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_clear_valid,
    input logic [LINK_W-1:0] init_clear_index,

    input logic                     fft_est_valid,
    input blx_raw_bin_t             fft_est_bin,
    input logic                     fft_exp_valid,
    input logic                     fft_exp_antenna,
    input logic         [EXP_W-1:0] fft_exp,
    input blx_fft_job_t             fft_exp_job,
    input logic                     fft_data_valid,
    input blx_bin_t                 fft_data_bin,

    output logic                  est_trk_cpe_valid,
    output blx_cpe_t              est_trk_cpe,
    output logic                  est_stats_valid,
    output logic     [LINK_W-1:0] est_stats_link,
    output logic     [      15:0] est_stats_snr,

    output logic          est_comb_valid,
    output logic          est_comb_first,
    output logic          est_comb_last,
    output logic          est_comb_antenna,
    output blx_sym_hdr_t  est_comb_hdr,
    output blx_eq_erase_t est_comb_erase,
    output blx_eq_term_t  est_comb_term,

    output blx_eq_step_t                 est_track_step,
    output logic         [EQ_PEXP_W-1:0] est_track_exp,
    output blx_eq_track_t                est_track_channel,
    input  blx_eq_track_t                track_est_turned,
    input  logic                         track_est_blend
);

  logic                             cap_prep_valid;
  blx_eq_capture_t                  cap_prep_symbol;
  // The pilot load strobe is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             prep_bin_pilot_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  blx_eq_pm_t      [NUM_PILOTS-1:0] prep_bin_pilot;
  blx_eq_pm_t      [NUM_PILOTS-1:0] prep_bin_pilot_im;
  blx_eq_sym_t                      prep_bin_symbol;
  logic            [EQ_RECIP_W-1:0] prep_bin_recip_im;
  logic                             prep_cpe_valid;
  blx_eq_ls_t      [NUM_PILOTS-1:0] prep_cpe_ls;
  blx_eq_ref_t     [NUM_PILOTS-1:0] prep_cpe_ref;
  logic            [EQ_RECIP_W-1:0] prep_cpe_recip;
  logic            [ EQ_LEAD_W-1:0] prep_cpe_lead;
  logic                             prep_cpe_antenna;
  blx_eq_job_id_t                   prep_cpe_job;
  logic            [    LINK_W-1:0] prep_step_link;
  blx_eq_step_t                     step_prep_state;

  assign est_track_step = step_prep_state;

  blx_eq_capture u_capture (
      .clk            (clk),
      .rst_n          (rst_n),
      .fft_est_valid  (fft_est_valid),
      .fft_est_bin    (fft_est_bin),
      .fft_exp_valid  (fft_exp_valid),
      .fft_exp_antenna(fft_exp_antenna),
      .fft_exp        (fft_exp),
      .fft_exp_job    (fft_exp_job),
      .cap_prep_valid (cap_prep_valid),
      .cap_prep_symbol(cap_prep_symbol)
  );

  blx_eq_prep #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_prep (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_clear_valid    (init_clear_valid),
      .init_clear_index    (init_clear_index),
      .fft_exp_valid       (fft_exp_valid),
      .fft_exp_antenna     (fft_exp_antenna),
      .fft_exp_job         (fft_exp_job),
      .prep_step_link      (prep_step_link),
      .step_prep_state     (step_prep_state),
      .cap_prep_valid      (cap_prep_valid),
      .cap_prep_symbol     (cap_prep_symbol),
      .prep_bin_pilot_valid(prep_bin_pilot_valid),
      .prep_bin_pilot      (prep_bin_pilot),
      .prep_bin_pilot_im   (prep_bin_pilot_im),
      .prep_bin_symbol     (prep_bin_symbol),
      .prep_bin_recip_im   (prep_bin_recip_im),
      .prep_track_exp      (est_track_exp),
      .prep_cpe_valid      (prep_cpe_valid),
      .prep_cpe_ls         (prep_cpe_ls),
      .prep_cpe_ref        (prep_cpe_ref),
      .prep_cpe_recip      (prep_cpe_recip),
      .prep_cpe_lead       (prep_cpe_lead),
      .prep_cpe_antenna    (prep_cpe_antenna),
      .prep_cpe_job        (prep_cpe_job)
  );

  blx_eq_cpe #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_cpe (
      .clk              (clk),
      .rst_n            (rst_n),
      .prep_cpe_valid   (prep_cpe_valid),
      .prep_cpe_ls      (prep_cpe_ls),
      .prep_cpe_ref     (prep_cpe_ref),
      .prep_cpe_recip   (prep_cpe_recip),
      .prep_cpe_lead    (prep_cpe_lead),
      .prep_cpe_antenna (prep_cpe_antenna),
      .prep_cpe_job     (prep_cpe_job),
      .est_trk_cpe_valid(est_trk_cpe_valid),
      .est_trk_cpe      (est_trk_cpe),
      .est_stats_valid  (est_stats_valid),
      .est_stats_link   (est_stats_link),
      .est_stats_snr    (est_stats_snr)
  );

  blx_eq_step #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_step (
      .clk              (clk),
      .rst_n            (rst_n),
      .prep_step_link   (prep_step_link),
      .step_prep_state  (step_prep_state),
      .est_trk_cpe_valid(est_trk_cpe_valid),
      .est_trk_cpe      (est_trk_cpe),
      .cpe_step_follows (prep_cpe_job.follows),
      .cpe_step_burst   (prep_cpe_job.burst),
      .cpe_step_lost    (prep_cpe_job.lost)
  );

  blx_eq_bin_path u_bin_path (
      .clk              (clk),
      .rst_n            (rst_n),
      .fft_exp_valid    (fft_exp_valid),
      .fft_data_valid   (fft_data_valid),
      .fft_data_bin     (fft_data_bin),
      .prep_bin_pilot   (prep_bin_pilot),
      .prep_bin_pilot_im(prep_bin_pilot_im),
      .prep_bin_symbol  (prep_bin_symbol),
      .prep_bin_recip_im(prep_bin_recip_im),
      .track_bin_turned (track_est_turned),
      .track_bin_blend  (track_est_blend),
      .bin_track_channel(est_track_channel),
      .bin_term_valid   (est_comb_valid),
      .bin_term_first   (est_comb_first),
      .bin_term_last    (est_comb_last),
      .bin_term_antenna (est_comb_antenna),
      .bin_term_hdr     (est_comb_hdr),
      .bin_term_erase   (est_comb_erase),
      .bin_term         (est_comb_term)
  );

endmodule
