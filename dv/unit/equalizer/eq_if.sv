// Equalizer ports for one testbench instance
interface eq_if
  import blx_pkg::*;
(
    input logic clk
);
  longint                    cycle;
  logic                      rst_n;
  logic                      init_busy;
  logic                      init_clear_valid;
  logic         [LINK_W-1:0] init_clear_index;
  logic                      fft_est_valid;
  logic                      fft_est_antenna;
  blx_raw_bin_t              fft_est_bin;
  logic                      fft_exp_valid;
  logic                      fft_exp_antenna;
  logic         [ EXP_W-1:0] fft_exp;
  blx_fft_job_t              fft_exp_job;
  logic                      fft_data_valid;
  logic                      fft_data_antenna;
  blx_bin_t                  fft_data_bin;
  logic                      est_trk_cpe_valid;
  blx_cpe_t                  est_trk_cpe;
  logic                      est_stats_valid;
  logic         [LINK_W-1:0] est_stats_link;
  logic         [      15:0] est_stats_snr;
  logic                      eq_stats_erase_valid;
  logic         [LINK_W-1:0] eq_stats_erase_link;
  logic   [ERASE_BINS_W-1:0] eq_stats_erase_bins;
  logic                      eq_stats_erase_burst;
  logic                      mmse_demap_valid;
  logic                      mmse_demap_first;
  logic                      mmse_demap_last;
  blx_sym_hdr_t              mmse_demap_hdr;
  blx_eq_bin_t               mmse_demap_bin;
endinterface
