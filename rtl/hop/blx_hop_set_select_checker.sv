// Assertions for blx_hop_set_select
`ifndef SYNTHESIS
module blx_hop_set_select_checker
  import blx_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int TAG_W = 5
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic          [    DRAW_W-1:0] in_draw,
    input blx_freq_set_t                  in_set,
    input logic          [SET_SIZE_W-1:0] in_size,
    input logic          [     TAG_W-1:0] in_tag,
    input logic                           out_valid,
    input logic          [SET_SIZE_W-1:0] out_rank,
    input logic          [    FREQ_W-1:0] out_freq,
    input logic          [     TAG_W-1:0] out_tag
);

  localparam int LATENCY = 5;

  typedef struct packed {
    logic                  valid;
    logic [DRAW_W-1:0]     draw;
    blx_freq_set_t         set;
    logic [SET_SIZE_W-1:0] size;
    logic [TAG_W-1:0]      tag;
  } request_t;

  request_t history[LATENCY];
  request_t request;
  int members_below;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) history[stage] <= '0;
    end else begin
      history[0] <= '{valid: in_valid, draw: in_draw, set: in_set, size: in_size, tag: in_tag};
      for (int stage = 1; stage < LATENCY; stage++) history[stage] <= history[stage-1];
    end
  end

  assign request = history[LATENCY-1];

  always_comb begin
    members_below = 0;
    for (int index = 0; index < SET_W; index++) begin
      if (index < int'(out_freq)) members_below += int'(request.set[index]);
    end
  end

  a_size_matches_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (in_size == SET_SIZE_W'($countones(
      in_set
  ))) && (in_size != '0))
  else $error("set size %0d for a set of %0d", in_size, $countones(in_set));

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == request.valid)
  else $error("result not five cycles after its request");

  // The defining property of the result: r from the product, a member of the set, r below it
  a_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> 32'(out_rank) == ((32'(request.draw) * 32'(request.size)) >> DRAW_W))
  else $error("rank %0d for draw %h and size %0d", out_rank, request.draw, request.size);

  a_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (int'(out_freq) < SET_W) && request.set[out_freq]
        && (members_below == int'(out_rank)))
  else $error("frequency %0d is not the member of rank %0d", out_freq, out_rank);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == request.tag)
  else $error("tag lost");

endmodule
`endif
