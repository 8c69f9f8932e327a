// Assertions of the per-hop gathering
module blx_hop_gather_checker
  import blx_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_LINKS = MAX_LINKS
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         eq_stats_erase_valid,
    input logic                                         burst_pop,
    input logic         [                          2:0] burst_fill,
    input logic         [                   LINK_W-1:0] burst_head_link,
    input logic         [                   LINK_W-1:0] stats_link,
    input logic                                         stats_parity,
    input logic         [                MAX_LINKS-1:0] stats_keep,
    input logic         [                MAX_LINKS-1:0] apply,
    input logic         [                MAX_LINKS-1:0] apply_start,
    input logic         [                MAX_LINKS-1:0] end_take,
    input logic         [                MAX_LINKS-1:0] end_skip,
    input logic         [                   LINK_W-1:0] end_link,
    input logic                                         end_parity_in,
    input logic         [                MAX_LINKS-1:0] end_waiting,
    input logic         [                MAX_LINKS-1:0] end_parity,
    input logic         [                MAX_LINKS-1:0] end_pending,
    input logic         [                MAX_LINKS-1:0] held_load,
    input logic         [                MAX_LINKS-1:0] held_valid,
    input logic         [                MAX_LINKS-1:0] held_take,
    input logic         [MAX_LINKS-1:0][HOP_SLOTS-1:0] slot_live,
    input logic         [                MAX_LINKS-1:0] owed_step,
    input logic         [                MAX_LINKS-1:0] owed_any,
    input logic         [                MAX_LINKS-1:0] owed_nonzero,
    input logic         [                MAX_LINKS-1:0] owed_full,
    input logic                                         hop_end_valid,
    input logic                                         hop_end_ready,
    input blx_hop_end_t                                 hop_end
);

  localparam int BURST_DEPTH = 4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Burst verdicts meet the errors of their own jobs
  burst_pairing_empty :
  assert property (burst_pop |-> burst_fill != '0);
  burst_pairing_full :
  assert property (eq_stats_erase_valid && !burst_pop |-> burst_fill < 3'(BURST_DEPTH));
  burst_pairing_link :
  assert property (burst_pop |-> burst_head_link == stats_link);

  // An end that books finds its hop still in its slot, and no other ended hop of the link there
  assert property (end_take[end_link] |-> slot_live[end_link][end_parity_in]);
  assert property (end_take[end_link] |-> !end_waiting[end_link]);

  // An error that is kept goes to an open hop whose end has not come
  error_to_open_hop :
  assert property (burst_pop && stats_keep[stats_link] |-> slot_live[stats_link][stats_parity]);
  assert property (burst_pop && stats_keep[stats_link] |->
                   !(end_waiting[stats_link] && (end_parity[stats_link] == stats_parity)));

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
    // A reclaimed slot finds the held descriptor free or leaving
    assert property (held_load[link] |-> !held_valid[link] || held_take[link]);

    // Every end of the previous run has come before a start, since a start waits for idle
    assert property (apply[link] && apply_start[link] |-> !owed_any[link]);

    // The registered flag follows the count of ends owed
    owed_any_matches_count :
    assert property (owed_any[link] == owed_nonzero[link]);

    // The count of ends owed never wraps
    assert property (owed_step[link] && owed_full[link] |-> end_skip[link]);
  end

  // The descriptor holds until taken and stays within its limits
  assert property (hop_end_valid && !hop_end_ready |=> hop_end_valid && $stable(hop_end));
  assert property (hop_end_valid |-> {1'b0, hop_end.link} < (LINK_W + 1)'(NUM_LINKS));
  assert property (hop_end_valid |-> (5'(hop_end.clean_count) + 5'(hop_end.burst_count)) <=
                   5'(NUM_DATA_SYMBOLS));
  assert property (hop_end_valid |-> hop_end.freq < FREQ_W'(NUM_FREQS));
  assert property (!$isunknown({hop_end_valid, end_pending}));

endmodule
