// Attach the hop sequencer assertions
`ifndef SYNTHESIS
bind blx_hop_seq blx_hop_seq_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_hop_seq_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .hop_sched_event_valid(hop_sched_event_valid),
    .hop_sched_event      (hop_sched_event),
    .hop_sched_event_num  (hop_sched_event_num),
    .m_axis_retune_tvalid (m_axis_retune_tvalid),
    .m_axis_retune_tready (m_axis_retune_tready),
    .m_axis_retune_tdata  (m_axis_retune_tdata),
    .select_valid         (select_any),
    .select_link          (select_index),
    .run_start_valid      (hop_run_start_valid),
    .run_start_link       (hop_run_start_link),
    .event_any            (event_any),
    .event_index          (event_index),
    .event_mask_q         (event_mask_q),
    .select_mask_q        (select_mask_q),
    .tick_valid           (tick_valid),
    .tick_stream          (ingest_hop_tick.stream),
    .tick_stream_s1       (tick_stream_s1),
    .diff_stream_s2       (diff_stream_s2)
);

// The event port and the set select arbitrate in rotating order, as the shared arbiter does
bind blx_hop_seq blx_rr_arbiter_checker #(
    .N(MAX_LINKS)
) u_event_arbiter_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (event_pending),
    .grant_accept(1'b1),
    .grant       (event_grant),
    .grant_valid (event_any),
    .grant_index (event_index)
);

bind blx_hop_seq blx_rr_arbiter_checker #(
    .N(MAX_LINKS)
) u_select_arbiter_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (select_request),
    .grant_accept(1'b1),
    .grant       (select_grant),
    .grant_valid (select_any),
    .grant_index (select_index)
);

bind blx_hop_link blx_hop_link_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_hop_link_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_index       (link_index),
    .sync_fire        (sync_fire),
    .sync_done_q      (sync_done_q),
    .sync_left        (sync_left),
    .new_closed       (new_closed),
    .data_left        (data_left),
    .pend_data_hop_q  (pend_data_hop_q),
    .pend_data_epoch_q(pend_data_epoch_q),
    .pend_data_count_q(pend_data_count_q),
    .data_closed_q    (data_closed_q),
    .cur_hop          (cur_q.hop),
    .cur_epoch        (cur_q.epoch),
    .result_valid     (result_valid),
    .result_take      (result_take),
    .result_hop       (result.hop),
    .result_epoch     (result.epoch),
    .result_hit       (result.hit),
    .result_offset    (result.offset),
    .apply_forced     (apply_forced),
    .running_q        (running_q),
    .looking          (looking),
    .cmd_start        (cmd_start),
    .apply_fire       (apply_fire),
    .cold_cmd_q       (cold_cmd_q),
    .regs_apply       (apply_q),
    .regs_start       (start_q),
    .link_pos         (link_pos),
    .pos_q            (pos_q),
    .close_pos_q      (close_pos_q),
    .cur_offset       (cur_q.offset),
    .cur_outcome_known(cur_q.outcome_known),
    .slot_len_q       (slot_len_q),
    .slot_short_q     (slot_short_q),
    .slot_long_q      (slot_long_q),
    .skew_far_q       (skew_far_q),
    .diff_pending_q   (diff_pending_q),
    .diff_valid       (diff_valid)
);
`endif

`ifndef SYNTHESIS
bind blx_hop_set_ctrl blx_hop_set_ctrl_checker u_hop_set_ctrl_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .apply_fire     (apply_fire),
    .next_freq_ready(next_freq_ready),
    .start_waiting  (start_wait_q),
    .cur_hop        (cur_hop),
    .active         (active_q),
    .active_size    (active_size_q),
    .armed          (armed_q),
    .armed_set      (armed_set_q),
    .armed_size     (armed_size_q),
    .instant        (instant_q)
);

`endif
