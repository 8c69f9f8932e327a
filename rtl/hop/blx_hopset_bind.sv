// Attach the hop-set assertions
`ifndef SYNTHESIS
bind blx_hop_set_select blx_hop_set_select_checker #(
    .TAG_W(TAG_W)
) u_hop_set_select_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_draw  (in_draw),
    .in_set   (in_set),
    .in_size  (in_size),
    .in_tag   (in_tag),
    .out_valid(out_valid),
    .out_rank (out_rank),
    .out_freq (out_freq),
    .out_tag  (out_tag)
);

bind blx_hop_quality blx_hop_quality_checker u_hop_quality_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .quality_busy        (quality_busy),
    .hop_end_valid       (hop_end_valid),
    .hop_end_ready       (hop_end_ready),
    .hop_end             (hop_end),
    .score_read_valid    (score_read_valid),
    .score_read_freq     (score_read_freq),
    .quality_done_valid  (quality_done_valid),
    .quality_done_link   (quality_done_link),
    .quality_change_valid(quality_change_valid),
    .quality_change_link (quality_change_link),
    .table_wr_en         (table_wr_en),
    .table_wr_addr       (table_wr_addr),
    .table_wr_data       (table_wr_data),
    .entry_f_read        (hop_end_take),
    .entry_p_read        (valid_d1),
    .table_rd_addr       (table_rd_addr),
    .update_done         (valid_d8),
    .freq_write          (freq_write),
    .pointer_write       (valid_d8 && enabled_d8),
    .proposal            (proposal_q),
    .size                (size_q),
    .score_sum           (score_sum_q),
    .pointer             (pointer_q),
    .sum_valid           (valid_d2),
    .symbol_sum          (symbol_sum_d2),
    .symbol_sum_copy     (symbol_sum_copy_d2),
    .recip               (recip_d2),
    .recip_copy          (recip_copy_d2),
    .level_valid         (valid_d5),
    .level_size          (size_d5),
    .level_size_copy     (size_copy_d5),
    .step_valid          (valid_d7),
    .step_pointer        (pointer_d7),
    .step_freq           (freq_d7),
    .step_on_freq        (pointer_on_freq_d7)
);

bind blx_hop_gather blx_hop_gather_checker #(
    .NUM_LINKS(NUM_LINKS)
) u_hop_gather_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .eq_stats_erase_valid(eq_stats_erase_valid),
    .burst_pop           (burst_pop),
    .burst_fill          (burst_fill_q),
    .burst_head_link     (burst_head.link),
    .stats_link          (stats_link_q),
    .stats_parity        (stats_parity_q),
    .stats_keep          (stats_keep),
    .apply               (hop_regs_apply),
    .apply_start         (apply_start),
    .end_take            (end_take),
    .end_skip            (end_skip),
    .end_link            (end_link_d2),
    .end_parity_in       (end_parity_d2),
    .end_waiting         (waiting),
    .end_parity          (end_parity),
    .end_pending         (end_pending),
    .held_load           (held_load),
    .held_valid          (held_valid),
    .held_take           (held_take),
    .slot_live           (slot_live),
    .owed_step           (owed_step),
    .owed_any            (owed_any),
    .owed_nonzero        (owed_nonzero),
    .owed_full           (owed_full),
    .hop_end_valid       (hop_end_valid),
    .hop_end_ready       (hop_end_ready),
    .hop_end             (hop_end)
);
`endif
