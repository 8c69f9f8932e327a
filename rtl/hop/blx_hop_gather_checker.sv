// Assertions of the per-hop gathering
module blx_hop_gather_checker
  import blx_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_LINKS = MAX_LINKS
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         eq_stats_erase_valid,
    input logic                         burst_pop,
    input logic         [          2:0] burst_fill,
    input logic         [   LINK_W-1:0] burst_head_link,
    input logic         [   LINK_W-1:0] stats_link,
    input logic                         stats_parity,
    input logic                         end_valid,
    input logic         [   LINK_W-1:0] end_link,
    input logic         [MAX_LINKS-1:0] end_pending,
    input logic         [MAX_LINKS-1:0] end_parity,
    input logic                         hop_end_valid,
    input logic                         hop_end_ready,
    input blx_hop_end_t                 hop_end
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

  // A link's next hop end never comes before its last one has left
  assert property (end_valid |-> !end_pending[end_link]);

  // No error of a hop arrives once its hop end waits
  assert property (burst_pop |-> !(end_pending[stats_link] &&
                                   (end_parity[stats_link] == stats_parity)));

  // The descriptor holds until taken and stays within its limits
  assert property (hop_end_valid && !hop_end_ready |=> hop_end_valid && $stable(hop_end));
  assert property (hop_end_valid |-> {1'b0, hop_end.link} < (LINK_W + 1)'(NUM_LINKS));
  assert property (hop_end_valid |-> (5'(hop_end.clean_count) + 5'(hop_end.burst_count)) <=
                   5'(NUM_DATA_SYMBOLS));
  assert property (hop_end_valid |-> hop_end.freq < FREQ_W'(NUM_FREQS));
  assert property (!$isunknown({hop_end_valid, end_pending}));

endmodule
