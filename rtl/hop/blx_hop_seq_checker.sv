// Assertions for the hop sequencer ports
`ifndef SYNTHESIS
module blx_hop_seq_checker
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         hop_sched_event_valid,
    // The epoch of an event is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_event_t                   hop_sched_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [   SYMBOL_W-1:0] hop_sched_event_num,
    input logic                         m_axis_retune_tvalid,
    input logic                         m_axis_retune_tready,
    input logic       [           31:0] m_axis_retune_tdata,
    input logic                         select_valid,
    input logic       [     LINK_W-1:0] select_link,
    input logic                         run_start_valid,
    input logic       [     LINK_W-1:0] run_start_link,
    input logic                         event_any,
    input logic       [     LINK_W-1:0] event_index,
    input logic       [  MAX_LINKS-1:0] event_mask_q,
    input logic       [  MAX_LINKS-1:0] select_mask_q,
    input logic                         tick_valid,
    input logic       [   STREAM_W-1:0] tick_stream,
    input logic       [NUM_STREAMS-1:0] tick_stream_s1,
    input logic       [NUM_STREAMS-1:0] diff_stream_s2
);

  localparam int NUM_LINKS = MAX_LINKS / NUM_ANTENNAS;

  // A rotation mask holds the links from one past the last grant up, or all links after a grant
  // of the last link and after reset
  function automatic logic [MAX_LINKS-1:0] mask_after(input logic [LINK_W-1:0] granted);
    return (granted == LINK_W'(MAX_LINKS - 1)) ? '1 : ~((MAX_LINKS'(2) << granted) - 1'b1);
  endfunction

  a_event_mask_follows :
  assert property (@(posedge clk) disable iff (!rst_n) event_any |=> event_mask_q == mask_after(
      $past(event_index)
  ))
  else $error("event rotation mask %b does not follow grant %0d", event_mask_q, $past(event_index));

  a_event_mask_held :
  assert property (@(posedge clk) disable iff (!rst_n) !event_any |=> $stable(event_mask_q))
  else $error("event rotation mask moved without a grant");

  a_select_mask_follows :
  assert property (@(posedge clk) disable iff (!rst_n) select_valid |=> select_mask_q == mask_after(
      $past(select_link)
  ))
  else
    $error("select rotation mask %b does not follow grant %0d", select_mask_q, $past(select_link));

  a_select_mask_held :
  assert property (@(posedge clk) disable iff (!rst_n) !select_valid |=> $stable(select_mask_q))
  else $error("select rotation mask moved without a grant");

  // The shared set select serves present links only
  a_select_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    select_valid |-> ({1'b0, select_link} < (LINK_W + 1)'(NUM_LINKS)))
  else $error("set select granted to absent link %0d", select_link);

  // A tick taken in one cycle reaches exactly the strobe of its stream in the next
  logic [NUM_STREAMS-1:0] tick_stream_taken;

  assign tick_stream_taken = tick_valid ? (NUM_STREAMS'(1) << tick_stream) : '0;

  a_tick_stream :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> tick_stream_s1 == $past(
      tick_stream_taken
  ))
  else $error("tick strobes %b do not follow the tick taken", tick_stream_s1);

  // The difference stage's strobes follow the tick strobes a cycle later and leave reset clear
  a_diff_stream :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> diff_stream_s2 == $past(
      tick_stream_s1
  ))
  else $error("difference strobes %b do not follow the tick strobes", diff_stream_s2);

  a_diff_stream_reset :
  assert property (@(posedge clk) !$past(rst_n) && rst_n |-> diff_stream_s2 == '0)
  else $error("difference strobes set as reset ends");

  // Retune stream handshake
  a_retune_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_retune_tvalid && !m_axis_retune_tready |=> m_axis_retune_tvalid);

  a_retune_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_retune_tvalid && !m_axis_retune_tready |=> $stable(
      m_axis_retune_tdata
  ));

  a_retune_link :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_retune_tvalid |-> int'(m_axis_retune_tdata[LINK_W-1:0]) < NUM_LINKS);

  // Window events
  a_event_link :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_sched_event_valid |-> int'(hop_sched_event.link) < NUM_LINKS);

  a_event_num :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_sched_event_valid |->
        (hop_sched_event.kind == EV_SYNC && hop_sched_event_num == SYMBOL_W'(1)) ||
        (hop_sched_event.kind == EV_DATA && hop_sched_event_num != '0 &&
         hop_sched_event.symbol + hop_sched_event_num <= SYMBOL_W'(NUM_DATA_SYMBOLS)));

  // Data events of a link follow symbol order within a run. A cold restart steps the epoch at an
  // apply point, after every window of the hop has closed, so the order runs on across it.
  logic [MAX_LINKS-1:0]               order_valid;
  logic [MAX_LINKS-1:0][   HOP_W-1:0] next_hop;
  logic [MAX_LINKS-1:0][SYMBOL_W-1:0] next_symbol;

  logic [   LINK_W-1:0]               link;
  logic [          4:0]               symbol_end;
  logic                               data_event;

  assign link = hop_sched_event.link;
  assign symbol_end = 5'(hop_sched_event.symbol) + 5'(hop_sched_event_num);
  assign data_event = hop_sched_event_valid && hop_sched_event.kind == EV_DATA &&
      int'(link) < NUM_LINKS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid <= '0;
    end else begin
      if (data_event) begin
        order_valid[link] <= 1'b1;
        if (symbol_end == 5'(NUM_DATA_SYMBOLS)) begin
          next_hop[link]    <= hop_sched_event.hop + 1'b1;
          next_symbol[link] <= '0;
        end else begin
          next_hop[link]    <= hop_sched_event.hop;
          next_symbol[link] <= SYMBOL_W'(symbol_end);
        end
      end
      if (run_start_valid) begin
        order_valid[run_start_link] <= 1'b0;
      end
    end
  end

  a_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_event && order_valid[link] |->
        hop_sched_event.hop == next_hop[link] && hop_sched_event.symbol == next_symbol[link])
  else
    $error(
        "link %0d: data event hop %0d symbol %0d out of order",
        link,
        hop_sched_event.hop,
        hop_sched_event.symbol
    );

  // A start is taken on an idle link, so no event of the old run follows it
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_start_valid |-> !(hop_sched_event_valid && hop_sched_event.link == run_start_link))
  else $error("link %0d: event of the old run beside its start", run_start_link);

endmodule
`endif
