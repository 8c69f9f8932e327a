// Attach the demapper assertions
`ifndef SYNTHESIS
bind blx_demapper blx_demapper_checker #(
    .FIFO_COUNT_W(FIFO_COUNT_W)
) u_demapper_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_busy             (init_busy),
    .mmse_demap_valid      (mmse_demap_valid),
    .mmse_demap_first      (mmse_demap_first),
    .mmse_demap_last       (mmse_demap_last),
    .sched_demap_drop_valid(sched_demap_drop_valid),
    .sched_demap_drop_ready(sched_demap_drop_ready),
    .demap_sched_credit    (demap_sched_credit),
    .demap_sched_done_valid(demap_sched_done_valid),
    .m_axis_llr_tvalid     (m_axis_llr_tvalid),
    .m_axis_llr_tready     (m_axis_llr_tready),
    .m_axis_llr_tdata      (m_axis_llr_tdata),
    .m_axis_llr_tlast      (m_axis_llr_tlast),
    .m_axis_llr_tuser      (m_axis_llr_tuser),
    .beat_valid            (beat_valid),
    .lost_write            (lost_write),
    .refund_now            (refund_now),
    .fifo_write            (fifo_write),
    .fifo_count            (fifo_count)
);

bind blx_demap_llr blx_demap_llr_checker #(
    .THR_W  (THR_W),
    .AXIS_W (AXIS_W),
    .INNER_W(INNER_W)
) u_demap_llr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s2_valid    (s2_valid),
    .s1_threshold(s1_threshold),
    .re_u        (u_re),
    .re_inner    (inner_re),
    .re_outer    (outer_re),
    .im_u        (u_im),
    .im_inner    (inner_im),
    .im_outer    (outer_im),
    .s3_valid    (s3_valid),
    .s3_mod16    (s3_mod16),
    .in_valid    (in_valid),
    .in_erased   (in_bin.erased),
    .llr_valid   (llr_valid),
    .llr         (llr)
);
`endif
