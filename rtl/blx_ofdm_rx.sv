// Bellatrix-OFDM receiver baseband top.
// Samples of 32 streams are written into per-stream tiles, and the timebase raises window events
// per link. The scheduler admits sync searches to the engine pool and FFT jobs to the shared path,
// which runs FFT, channel estimation, optional diversity combining, MMSE and the demapper without
// stalls. Every closed data window leaves as one LLR packet, processed or dropped.
module blx_ofdm_rx
  import blx_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    // Sample input
    input  logic                     s_axis_sample_tvalid,
    output logic                     s_axis_sample_tready,
    input  logic [SAMPLE_DATA_W-1:0] s_axis_sample_tdata,
    input  logic [     STREAM_W-1:0] s_axis_sample_tdest,

    // LLR output
    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic [LLR_DATA_W-1:0] m_axis_llr_tdata,
    output logic                  m_axis_llr_tlast,
    output logic [LLR_USER_W-1:0] m_axis_llr_tuser,

    // Retune requests
    output logic                     m_axis_retune_tvalid,
    input  logic                     m_axis_retune_tready,
    output logic [RETUNE_DATA_W-1:0] m_axis_retune_tdata,

    // Control
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [AXIL_PROT_W-1:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [AXIL_RESP_W-1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [AXIL_PROT_W-1:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [AXIL_RESP_W-1:0] s_axil_rresp,

    output logic irq
);

  // Reset and context clear
  logic rst_sync_n;
  logic init_busy;
  logic init_clear_valid;
  logic [LINK_W-1:0] init_clear_index;

  // Register file outputs
  blx_link_cfg_t [MAX_LINKS-1:0] regs_cfg_shadow;
  logic regs_hop_cmd_valid;
  blx_cmd_t regs_hop_cmd;
  blx_hopset_pkg::blx_freq_set_t regs_hop_start_set;
  logic regs_hop_arm_valid;
  blx_hopset_pkg::blx_set_arm_t regs_hop_arm;
  blx_hopset_pkg::blx_set_status_t [MAX_LINKS-1:0] hop_regs_set_status;

  // Ingest
  logic ingest_hop_tick_valid;
  blx_tick_t ingest_hop_tick;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count;
  logic ingest_buf_wr_valid;
  logic [STREAM_W-1:0] ingest_buf_wr_stream;
  logic [TILE_ADDR_W-1:0] ingest_buf_wr_addr;
  logic [IQ_W-1:0] ingest_buf_wr_data;

  // Sample buffer read clients: two FFT feed lanes, then two per engine
  localparam int FFT_LANES = 2;
  localparam int ACQ_CLIENTS = NUM_ENGINES * MAX_ANTENNAS;
  localparam int BUF_CLIENTS = FFT_LANES + ACQ_CLIENTS;

  logic               [  FFT_LANES-1:0]                                   fft_buf_rd_valid;
  blx_tile_req_t      [  FFT_LANES-1:0]                                   fft_buf_rd_req;
  logic               [  FFT_LANES-1:0][     IQ_W-1:0]                    buf_fft_rd_data;
  logic               [ACQ_CLIENTS-1:0]                                   acq_buf_rd_valid;
  blx_tile_req_t      [ACQ_CLIENTS-1:0]                                   acq_buf_rd_req;
  logic               [ACQ_CLIENTS-1:0][     IQ_W-1:0]                    buf_acq_rd_data;

  // Timebase
  logic                                                                   hop_sched_event_valid;
  blx_event_t                                                             hop_sched_event;
  logic               [   SYMBOL_W-1:0]                                   hop_sched_event_num;
  blx_hop_info_t      [  MAX_LINKS-1:0]                                   hop_info_cur;
  blx_hop_info_t      [  MAX_LINKS-1:0]                                   hop_info_prev;
  logic               [  MAX_LINKS-1:0]                                   hop_regs_apply;
  logic               [  MAX_LINKS-1:0]                                   hop_regs_start;
  blx_link_status_t   [  MAX_LINKS-1:0]                                   hop_regs_status;
  blx_link_events_t   [  MAX_LINKS-1:0]                                   hop_stats_events;
  logic                                                                   hop_run_start_valid;
  logic               [     LINK_W-1:0]                                   hop_run_start_link;

  // Scheduler
  logic                                                                   sched_pool_grant_valid;
  blx_search_t                                                            sched_pool_grant;
  logic                                                                   pool_sched_ready;
  logic                                                                   sched_trk_job_valid;
  blx_job_t                                                               sched_trk_job;
  logic                                                                   fft_sched_ready;
  logic                                                                   sched_demap_drop_valid;
  logic                                                                   sched_demap_drop_ready;
  blx_drop_t                                                              sched_demap_drop;
  logic               [  MAX_LINKS-1:0]                                   sched_link_busy;
  logic               [  MAX_LINKS-1:0]                                   sched_stats_dropped;

  // Acquisition pool
  logic                                                                   pool_result_valid;
  blx_search_result_t                                                     pool_result;

  // Tracking
  logic                                                                   trk_fft_job_valid;
  blx_fft_job_t                                                           trk_fft_job;
  logic               [  MAX_LINKS-1:0][    CFO_W-1:0]                    trk_cfo_norm;
  logic               [  MAX_LINKS-1:0]                                   trk_regs_locked;

  // FFT
  logic                                                                   fft_trk_cp_valid;
  blx_cp_beat_t                                                           fft_trk_cp;
  logic                                                                   fft_est_valid;
  logic                                                                   fft_est_antenna;
  blx_raw_bin_t                                                           fft_est_bin;
  logic                                                                   fft_exp_valid;
  logic                                                                   fft_exp_antenna;
  logic               [      EXP_W-1:0]                                   fft_exp;
  blx_fft_job_t                                                           fft_exp_job;
  logic                                                                   fft_data_valid;
  logic                                                                   fft_data_antenna;
  blx_bin_t                                                               fft_data_bin;

  // Estimation, combining, equalization
  logic                                                                   est_trk_cpe_valid;
  blx_cpe_t                                                               est_trk_cpe;
  logic                                                                   est_stats_valid;
  logic               [     LINK_W-1:0]                                   est_stats_link;
  logic               [    STATS_W-1:0]                                   est_stats_snr;
  logic                                                                   mmse_demap_valid;
  logic                                                                   mmse_demap_first;
  logic                                                                   mmse_demap_last;
  blx_sym_hdr_t                                                           mmse_demap_hdr;
  blx_eq_bin_t                                                            mmse_demap_bin;

  // Demapper and output
  logic                                                                   demap_sched_credit;
  logic                                                                   demap_sched_done_valid;
  logic               [     LINK_W-1:0]                                   demap_sched_done_link;
  logic                                                                   demap_stats_valid;
  logic               [     LINK_W-1:0]                                   demap_stats_link;
  logic               [    STATS_W-1:0]                                   demap_stats_err;
  logic                                                                   demap_stats_hop_parity;
  logic                                                                   demap_stats_lost_valid;
  logic               [     LINK_W-1:0]                                   demap_stats_lost_link;
  logic                                                                   demap_hop_end_valid;
  logic               [     LINK_W-1:0]                                   demap_hop_end_link;
  logic                                                                   demap_hop_end_parity;
  logic               [  MAX_LINKS-1:0][HOP_SLOTS-1:0][FLOOR_LEVEL_W-1:0] regs_pool_floor_level;
  blx_freq_set_t      [  MAX_LINKS-1:0]                                   hop_regs_set;

  // The hop sequencer's active set already holds the new hop's set in the apply cycle
  for (genvar k = 0; k < MAX_LINKS; k++) begin : g_hop_set
    assign hop_regs_set[k] = hop_regs_set_status[k].active;
  end

  // Port handshakes before the reset gate
  logic demap_port_llr_tvalid;
  logic hop_port_retune_tvalid;
  logic regs_port_awready;
  logic regs_port_wready;
  logic regs_port_bvalid;
  logic regs_port_arready;
  logic regs_port_rvalid;
  logic regs_port_irq;

  // Reset synchronizer, then the context clear and the reset gate of every handshake output
  blx_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  blx_rx_ctrl #(
      .NUM_GATED(8)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .init_busy       (init_busy),
      .init_clear_valid(init_clear_valid),
      .init_clear_index(init_clear_index),
      .gate_in         ({demap_port_llr_tvalid, hop_port_retune_tvalid, regs_port_awready,
                         regs_port_wready, regs_port_bvalid, regs_port_arready, regs_port_rvalid,
                         regs_port_irq}),
      .gate_out        ({m_axis_llr_tvalid, m_axis_retune_tvalid, s_axil_awready, s_axil_wready,
                         s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq})
  );

  // Erasure report of each job, from the equalizer to link statistics
  logic                    eq_stats_erase_valid;
  logic [      LINK_W-1:0] eq_stats_erase_link;
  logic [ERASE_BINS_W-1:0] eq_stats_erase_bins;
  logic                    eq_stats_erase_burst;

  blx_regfile #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_regfile (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .init_busy             (init_busy),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (regs_port_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (regs_port_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (regs_port_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (regs_port_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_rvalid         (regs_port_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .regs_cfg_shadow       (regs_cfg_shadow),
      .regs_cfg_active       (),
      .regs_hop_cmd_valid    (regs_hop_cmd_valid),
      .regs_hop_cmd          (regs_hop_cmd),
      .hop_regs_apply        (hop_regs_apply),
      .hop_regs_start        (hop_regs_start),
      .hop_regs_status       (hop_regs_status),
      .sched_link_busy       (sched_link_busy),
      .trk_regs_locked       (trk_regs_locked),
      .ingest_count          (ingest_count),
      .hop_regs_set_status   (hop_regs_set_status),
      .regs_hop_start_set    (regs_hop_start_set),
      .regs_hop_arm_valid    (regs_hop_arm_valid),
      .regs_hop_arm          (regs_hop_arm),
      .hop_stats_events      (hop_stats_events),
      .sched_stats_dropped   (sched_stats_dropped),
      .demap_stats_lost_valid(demap_stats_lost_valid),
      .demap_stats_lost_link (demap_stats_lost_link),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result),
      .est_stats_valid       (est_stats_valid),
      .est_stats_link        (est_stats_link),
      .est_stats_snr         (est_stats_snr),
      .demap_stats_valid     (demap_stats_valid),
      .demap_stats_link      (demap_stats_link),
      .demap_stats_err       (demap_stats_err),
      .demap_stats_hop_parity(demap_stats_hop_parity),
      .demap_hop_end_valid   (demap_hop_end_valid),
      .demap_hop_end_link    (demap_hop_end_link),
      .demap_hop_end_parity  (demap_hop_end_parity),
      .hop_regs_set          (hop_regs_set),
      .regs_pool_floor_level (regs_pool_floor_level),
      .eq_stats_erase_valid  (eq_stats_erase_valid),
      .eq_stats_erase_link   (eq_stats_erase_link),
      .eq_stats_erase_bins   (eq_stats_erase_bins),
      .eq_stats_erase_burst  (eq_stats_erase_burst),
      .irq                   (regs_port_irq)
  );

  blx_ingest u_ingest (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .init_busy            (init_busy),
      .s_axis_sample_tvalid (s_axis_sample_tvalid),
      .s_axis_sample_tready (s_axis_sample_tready),
      .s_axis_sample_tdata  (s_axis_sample_tdata),
      .s_axis_sample_tdest  (s_axis_sample_tdest),
      .ingest_hop_tick_valid(ingest_hop_tick_valid),
      .ingest_hop_tick      (ingest_hop_tick),
      .ingest_count         (ingest_count),
      .ingest_buf_wr_valid  (ingest_buf_wr_valid),
      .ingest_buf_wr_stream (ingest_buf_wr_stream),
      .ingest_buf_wr_addr   (ingest_buf_wr_addr),
      .ingest_buf_wr_data   (ingest_buf_wr_data)
  );

  blx_sample_buf #(
      .NUM_CLIENTS(BUF_CLIENTS)
  ) u_sample_buf (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ingest_buf_wr_valid (ingest_buf_wr_valid),
      .ingest_buf_wr_stream(ingest_buf_wr_stream),
      .ingest_buf_wr_addr  (ingest_buf_wr_addr),
      .ingest_buf_wr_data  (ingest_buf_wr_data),
      .client_buf_rd_valid ({acq_buf_rd_valid, fft_buf_rd_valid}),
      .client_buf_rd_req   ({acq_buf_rd_req, fft_buf_rd_req}),
      .buf_client_rd_data  ({buf_acq_rd_data, buf_fft_rd_data})
  );

  blx_hop_seq #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_hop_seq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .init_busy            (init_busy),
      .ingest_hop_tick_valid(ingest_hop_tick_valid),
      .ingest_hop_tick      (ingest_hop_tick),
      .regs_hop_cmd_valid   (regs_hop_cmd_valid),
      .regs_hop_cmd         (regs_hop_cmd),
      .regs_cfg_shadow      (regs_cfg_shadow),
      .regs_hop_start_set   (regs_hop_start_set),
      .regs_hop_arm_valid   (regs_hop_arm_valid),
      .regs_hop_arm         (regs_hop_arm),
      .pool_result_valid    (pool_result_valid),
      .pool_result          (pool_result),
      .sched_link_busy      (sched_link_busy),
      .hop_sched_event_valid(hop_sched_event_valid),
      .hop_sched_event      (hop_sched_event),
      .hop_sched_event_num  (hop_sched_event_num),
      .hop_info_cur         (hop_info_cur),
      .hop_info_prev        (hop_info_prev),
      .hop_regs_apply       (hop_regs_apply),
      .hop_regs_start       (hop_regs_start),
      .hop_regs_status      (hop_regs_status),
      .hop_stats_events     (hop_stats_events),
      .hop_regs_set_status  (hop_regs_set_status),
      .hop_run_start_valid  (hop_run_start_valid),
      .hop_run_start_link   (hop_run_start_link),
      .m_axis_retune_tvalid (hop_port_retune_tvalid),
      .m_axis_retune_tready (m_axis_retune_tready),
      .m_axis_retune_tdata  (m_axis_retune_tdata)
  );

  blx_scheduler #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_scheduler (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .init_busy             (init_busy),
      .hop_sched_event_valid (hop_sched_event_valid),
      .hop_sched_event       (hop_sched_event),
      .hop_sched_event_num   (hop_sched_event_num),
      .hop_info_cur          (hop_info_cur),
      .hop_info_prev         (hop_info_prev),
      .ingest_count          (ingest_count),
      .trk_cfo_norm          (trk_cfo_norm),
      .hop_run_start_valid   (hop_run_start_valid),
      .hop_run_start_link    (hop_run_start_link),
      .sched_pool_grant_valid(sched_pool_grant_valid),
      .sched_pool_grant      (sched_pool_grant),
      .pool_sched_ready      (pool_sched_ready),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result),
      .sched_trk_job_valid   (sched_trk_job_valid),
      .sched_trk_job         (sched_trk_job),
      .fft_sched_ready       (fft_sched_ready),
      .demap_sched_credit    (demap_sched_credit),
      .demap_sched_done_valid(demap_sched_done_valid),
      .demap_sched_done_link (demap_sched_done_link),
      .sched_demap_drop_valid(sched_demap_drop_valid),
      .sched_demap_drop_ready(sched_demap_drop_ready),
      .sched_demap_drop      (sched_demap_drop),
      .sched_link_busy       (sched_link_busy),
      .sched_stats_dropped   (sched_stats_dropped)
  );

  blx_acq_pool #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_acq_pool (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .init_busy             (init_busy),
      .sched_pool_grant_valid(sched_pool_grant_valid),
      .sched_pool_grant      (sched_pool_grant),
      .regs_pool_floor_level (regs_pool_floor_level),
      .ingest_count          (ingest_count),
      .pool_sched_ready      (pool_sched_ready),
      .acq_buf_rd_valid      (acq_buf_rd_valid),
      .acq_buf_rd_req        (acq_buf_rd_req),
      .buf_acq_rd_data       (buf_acq_rd_data),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result)
  );

  blx_tracking #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_tracking (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .init_busy          (init_busy),
      .sched_trk_job_valid(sched_trk_job_valid),
      .sched_trk_job      (sched_trk_job),
      .trk_fft_job_valid  (trk_fft_job_valid),
      .trk_fft_job        (trk_fft_job),
      .pool_result_valid  (pool_result_valid),
      .pool_result        (pool_result),
      .hop_run_start_valid(hop_run_start_valid),
      .hop_run_start_link (hop_run_start_link),
      .fft_trk_cp_valid   (fft_trk_cp_valid),
      .fft_trk_cp         (fft_trk_cp),
      .est_trk_cpe_valid  (est_trk_cpe_valid),
      .est_trk_cpe        (est_trk_cpe),
      .trk_cfo_norm       (trk_cfo_norm),
      .trk_regs_locked    (trk_regs_locked)
  );

  blx_fft #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_fft (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .init_busy        (init_busy),
      .trk_fft_job_valid(trk_fft_job_valid),
      .trk_fft_job      (trk_fft_job),
      .fft_sched_ready  (fft_sched_ready),
      .fft_buf_rd_valid (fft_buf_rd_valid),
      .fft_buf_rd_req   (fft_buf_rd_req),
      .buf_fft_rd_data  (buf_fft_rd_data),
      .ingest_count     (ingest_count),
      .fft_trk_cp_valid (fft_trk_cp_valid),
      .fft_trk_cp       (fft_trk_cp),
      .fft_est_valid    (fft_est_valid),
      .fft_est_antenna  (fft_est_antenna),
      .fft_est_bin      (fft_est_bin),
      .fft_exp_valid    (fft_exp_valid),
      .fft_exp_antenna  (fft_exp_antenna),
      .fft_exp          (fft_exp),
      .fft_exp_job      (fft_exp_job),
      .fft_data_valid   (fft_data_valid),
      .fft_data_antenna (fft_data_antenna),
      .fft_data_bin     (fft_data_bin)
  );

  blx_equalizer #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_equalizer (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .init_busy           (init_busy),
      .init_clear_valid    (init_clear_valid),
      .init_clear_index    (init_clear_index),
      .fft_est_valid       (fft_est_valid),
      .fft_est_antenna     (fft_est_antenna),
      .fft_est_bin         (fft_est_bin),
      .fft_exp_valid       (fft_exp_valid),
      .fft_exp_antenna     (fft_exp_antenna),
      .fft_exp             (fft_exp),
      .fft_exp_job         (fft_exp_job),
      .fft_data_valid      (fft_data_valid),
      .fft_data_antenna    (fft_data_antenna),
      .fft_data_bin        (fft_data_bin),
      .est_trk_cpe_valid   (est_trk_cpe_valid),
      .est_trk_cpe         (est_trk_cpe),
      .est_stats_valid     (est_stats_valid),
      .est_stats_link      (est_stats_link),
      .est_stats_snr       (est_stats_snr),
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

  blx_demapper u_demapper (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .init_busy             (init_busy),
      .mmse_demap_valid      (mmse_demap_valid),
      .mmse_demap_first      (mmse_demap_first),
      .mmse_demap_last       (mmse_demap_last),
      .mmse_demap_hdr        (mmse_demap_hdr),
      .mmse_demap_bin        (mmse_demap_bin),
      .sched_demap_drop_valid(sched_demap_drop_valid),
      .sched_demap_drop_ready(sched_demap_drop_ready),
      .sched_demap_drop      (sched_demap_drop),
      .demap_sched_credit    (demap_sched_credit),
      .demap_sched_done_valid(demap_sched_done_valid),
      .demap_sched_done_link (demap_sched_done_link),
      .demap_stats_valid     (demap_stats_valid),
      .demap_stats_link      (demap_stats_link),
      .demap_stats_err       (demap_stats_err),
      .demap_stats_hop_parity(demap_stats_hop_parity),
      .demap_stats_lost_valid(demap_stats_lost_valid),
      .demap_stats_lost_link (demap_stats_lost_link),
      .demap_hop_end_valid   (demap_hop_end_valid),
      .demap_hop_end_link    (demap_hop_end_link),
      .demap_hop_end_parity  (demap_hop_end_parity),
      .m_axis_llr_tvalid     (demap_port_llr_tvalid),
      .m_axis_llr_tready     (m_axis_llr_tready),
      .m_axis_llr_tdata      (m_axis_llr_tdata),
      .m_axis_llr_tlast      (m_axis_llr_tlast),
      .m_axis_llr_tuser      (m_axis_llr_tuser)
  );

endmodule
