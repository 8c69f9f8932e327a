// Checker binding for the link statistics
`ifndef SYNTHESIS
bind blx_link_stats blx_link_stats_checker #(
    .NUM_LINKS(NUM_LINKS)
) u_link_stats_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pool_result_valid     (pool_result_valid),
    .pool_result           (pool_result),
    .hop_stats_events      (hop_stats_events),
    .sched_stats_dropped   (sched_stats_dropped),
    .demap_stats_lost_valid(demap_stats_lost_valid),
    .demap_stats_lost_link (demap_stats_lost_link),
    .demap_stats_valid     (demap_stats_valid),
    .demap_stats_link      (demap_stats_link),
    .eq_stats_erase_valid  (eq_stats_erase_valid),
    .eq_stats_erase_link   (eq_stats_erase_link),
    .eq_stats_erase_bins   (eq_stats_erase_bins),
    .eq_stats_erase_burst  (eq_stats_erase_burst),
    .regs_stats_clear      (regs_stats_clear),
    .stats_regs_info       (stats_regs_info),
    .stats_regs_irq_pending(stats_regs_irq_pending),
    .irq                   (irq),
    .evm_hit               (evm_hit)
);
`endif
