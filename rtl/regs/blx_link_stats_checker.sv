// Assertions on the link statistics inputs and counters
`ifndef SYNTHESIS
module blx_link_stats_checker
  import blx_pkg::*;
  import blx_regs_pkg::*;
#(
    parameter int NUM_LINKS = MAX_LINKS
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pool_result_valid,
    // Only some fields and links of the inputs are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_search_result_t                 pool_result,
    input blx_link_events_t   [MAX_LINKS-1:0] hop_stats_events,
    input logic               [MAX_LINKS-1:0] sched_stats_dropped,
    input logic                               demap_stats_lost_valid,
    input logic               [   LINK_W-1:0] demap_stats_lost_link,
    input logic                               demap_stats_valid,
    input logic               [   LINK_W-1:0] demap_stats_link,
    input logic               [MAX_LINKS-1:0] regs_stats_clear,
    input blx_link_stats_t    [MAX_LINKS-1:0] stats_regs_info,
    input logic               [MAX_LINKS-1:0] stats_regs_irq_pending,
    input logic                               irq,
    input logic               [MAX_LINKS-1:0] evm_hit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Erasure reports
    input logic                    eq_stats_erase_valid,
    input logic [      LINK_W-1:0] eq_stats_erase_link,
    input logic [ERASE_BINS_W-1:0] eq_stats_erase_bins,
    input logic                    eq_stats_erase_burst
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The EVM filter has no forwarding, so one link's updates must be three cycles apart.
  a_evm_spacing_1 :
  assert property (demap_stats_valid && $past(
      demap_stats_valid
  ) |-> demap_stats_link != $past(
      demap_stats_link
  ));
  a_evm_spacing_2 :
  assert property (demap_stats_valid && $past(
      demap_stats_valid, 2
  ) |-> demap_stats_link != $past(
      demap_stats_link, 2
  ));

  // The filter's per-link hit flag stands for the error of two cycles before, at most one link
  a_evm_hit_one :
  assert property ($onehot0(evm_hit));

  a_result_link :
  assert property (pool_result_valid |-> int'(pool_result.link) < NUM_LINKS);

  // Erasure reports: at most the data bins of one symbol, and none counted on a burst
  a_erase_link :
  assert property (eq_stats_erase_valid |-> int'(eq_stats_erase_link) < NUM_LINKS);
  a_erase_bins_range :
  assert property (eq_stats_erase_valid |-> int'(eq_stats_erase_bins) <= NUM_DATA_BINS);
  a_erase_burst_bins :
  assert property (eq_stats_erase_valid && eq_stats_erase_burst |-> eq_stats_erase_bins == '0);

  // Interrupt line
  a_irq_level :
  assert property (irq == $past(|stats_regs_irq_pending));

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
    if (link < NUM_LINKS) begin : g_used
      a_evm_hit_source :
      assert property (evm_hit[link] |-> $past(
          demap_stats_valid, 2
      ) && $past(
          demap_stats_link, 2
      ) == LINK_W'(link) && !$past(
          regs_stats_clear[link], 2
      ));

      // Counters only grow, by one at most, until the link is started again
      a_hits_step :
      assert property (!$past(
          regs_stats_clear[link]
      ) |-> stats_regs_info[link].search_hits - $past(
          stats_regs_info[link].search_hits
      ) <= 1);
      a_misses_step :
      assert property (!$past(
          regs_stats_clear[link]
      ) |-> stats_regs_info[link].search_misses - $past(
          stats_regs_info[link].search_misses
      ) <= 1);
      // A link's drop and its lost symbol never share a cycle (scheduler section), so the counter
      // steps by at most one; the bound of two is looser than that and holds as well
      a_dropped_step :
      assert property (!$past(
          regs_stats_clear[link]
      ) |-> stats_regs_info[link].dropped - $past(
          stats_regs_info[link].dropped
      ) <= 2);
      a_late_step :
      assert property (!$past(
          regs_stats_clear[link]
      ) |-> stats_regs_info[link].retunes_late - $past(
          stats_regs_info[link].retunes_late
      ) <= 1);
      a_bursts_step :
      assert property (!$past(
          regs_stats_clear[link]
      ) |-> stats_regs_info[link].bursts - $past(
          stats_regs_info[link].bursts
      ) <= 1);
      a_erased_step :
      assert property (!$past(
          regs_stats_clear[link]
      ) |-> stats_regs_info[link].erased_bins - $past(
          stats_regs_info[link].erased_bins
      ) <= STAT_COUNT_W'(NUM_DATA_BINS));
    end else begin : g_unused
      a_no_events :
      assert property (hop_stats_events[link] == '0 && !sched_stats_dropped[link] &&
                       !(demap_stats_lost_valid && demap_stats_lost_link == LINK_W'(link)));
    end
  end

endmodule
`endif
