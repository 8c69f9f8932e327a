// Probes and monitors of the top-level tests, bound into the design from the testbench
bind blx_scheduler blx_sched_probe u_sched_probe (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sched_trk_job_valid   (sched_trk_job_valid),
    .sched_trk_job         (sched_trk_job),
    .fft_sched_ready       (fft_sched_ready),
    .demap_sched_done_valid(demap_sched_done_valid),
    .demap_sched_done_link (demap_sched_done_link)
);

bind blx_scheduler blx_admission_monitor #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_admission_monitor (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_busy             (init_busy),
    .hop_sched_event_valid (hop_sched_event_valid),
    .hop_sched_event       (hop_sched_event),
    .hop_sched_event_num   (hop_sched_event_num),
    .hop_info_cur          (hop_info_cur),
    .hop_info_prev         (hop_info_prev),
    .ingest_count          (ingest_count),
    .pool_result_valid     (pool_result_valid),
    .pool_result           (pool_result),
    .sched_pool_grant_valid(sched_pool_grant_valid),
    .sched_pool_grant      (sched_pool_grant),
    .pool_sched_ready      (pool_sched_ready),
    .sched_trk_job_valid   (sched_trk_job_valid),
    .sched_trk_job         (sched_trk_job),
    .fft_sched_ready       (fft_sched_ready),
    .demap_sched_credit    (demap_sched_credit),
    .demap_sched_done_valid(demap_sched_done_valid),
    .demap_sched_done_link (demap_sched_done_link),
    .sched_demap_drop_valid(sched_demap_drop_valid),
    .sched_demap_drop_ready(sched_demap_drop_ready),
    .sched_demap_drop      (sched_demap_drop),
    .sched_stats_dropped   (sched_stats_dropped)
);

bind blx_hop_seq blx_hop_probe u_hop_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .hop_regs_apply(hop_regs_apply)
);

bind blx_hop_quality blx_quality_probe u_quality_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .hop_end_valid(hop_end_valid),
    .hop_end_ready(hop_end_ready),
    .hop_end      (hop_end)
);

bind blx_regfile blx_regfile_probe u_regfile_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .hop_regs_apply(hop_regs_apply)
);

bind blx_fft_core blx_core_probe u_core_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid)
);

bind blx_demapper blx_demap_probe u_demap_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tlast (m_axis_llr_tlast)
);
