// Assertions for one link's hop set
`ifndef SYNTHESIS
module blx_hop_set_ctrl_checker
  import blx_pkg::*;
  import blx_hopset_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apply_fire,
    input logic                           next_freq_ready,
    input logic                           start_waiting,
    input logic          [     HOP_W-1:0] cur_hop,
    input blx_freq_set_t                  active,
    input logic          [SET_SIZE_W-1:0] active_size,
    input logic                           armed,
    input blx_freq_set_t                  armed_set,
    input logic          [SET_SIZE_W-1:0] armed_size,
    input logic          [     HOP_W-1:0] instant
);

  logic [HOP_W-1:0] instant_ahead;

  assign instant_ahead = instant - cur_hop;

  // The next hop's frequency is in before its apply point
  a_next_freq_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apply_fire |-> next_freq_ready)
  else $error("apply point before the set select answered");

  a_start_answered :
  assert property (@(posedge clk) disable iff (!rst_n) apply_fire |-> !start_waiting)
  else $error("apply point before the start's frequency came back");

  // Sets are never drawn from below the floor, and their sizes are their counts
  a_active_size :
  assert property (@(posedge clk) disable iff (!rst_n) (active_size == blx_set_count(
      active
  )) && (active_size >= SET_SIZE_W'(MIN_SET_SIZE)))
  else $error("active set size %0d for a set of %0d", active_size, blx_set_count(active));

  a_armed_size :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> (armed_size == blx_set_count(
      armed_set
  )) && (armed_size >= SET_SIZE_W'(MIN_SET_SIZE)))
  else $error("armed set size %0d for a set of %0d", armed_size, blx_set_count(armed_set));

  // An armed instant always lies ahead of the current hop
  a_instant_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> (instant_ahead != '0) && (instant_ahead <= HOP_W'(INSTANT_MAX_AHEAD)))
  else $error("armed instant %0d is not ahead of hop %0d", instant, cur_hop);

endmodule
`endif
