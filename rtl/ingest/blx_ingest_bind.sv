// Attach the ingest and sample buffer assertions
`ifndef SYNTHESIS
bind blx_ingest blx_ingest_checker u_ingest_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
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

bind blx_sample_buf blx_sample_buf_checker #(
    .NUM_CLIENTS(NUM_CLIENTS)
) u_sample_buf_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ingest_buf_wr_valid (ingest_buf_wr_valid),
    .ingest_buf_wr_stream(ingest_buf_wr_stream),
    .ingest_buf_wr_addr  (ingest_buf_wr_addr),
    .ingest_buf_wr_data  (ingest_buf_wr_data),
    .client_buf_rd_valid (client_buf_rd_valid),
    .client_buf_rd_req   (client_buf_rd_req),
    .buf_client_rd_data  (buf_client_rd_data)
);
`endif
