// Assertions for the sample ingest
`ifndef SYNTHESIS
module blx_ingest_checker
  import blx_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     init_busy,
    input logic                                     s_axis_sample_tvalid,
    input logic                                     s_axis_sample_tready,
    input logic      [   STREAM_W-1:0]              s_axis_sample_tdest,
    input logic                                     ingest_hop_tick_valid,
    input blx_tick_t                                ingest_hop_tick,
    input logic      [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    input logic                                     ingest_buf_wr_valid,
    input logic      [   STREAM_W-1:0]              ingest_buf_wr_stream,
    input logic      [TILE_ADDR_W-1:0]              ingest_buf_wr_addr
);

  // Held off during the context clear
  a_no_ready_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !s_axis_sample_tready);

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(init_busy) |-> s_axis_sample_tready);

  // Tick and write travel together
  a_tick_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_hop_tick_valid == ingest_buf_wr_valid);

  a_tick_matches_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buf_wr_valid |-> (ingest_hop_tick.stream == ingest_buf_wr_stream) &&
                            (ingest_hop_tick.count[TILE_ADDR_W-1:0] == ingest_buf_wr_addr));

  // Count already includes the sample being written
  a_count_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buf_wr_valid |-> ingest_count[ingest_buf_wr_stream] == ingest_hop_tick.count + 1);

  // Every accepted beat reaches the write port two cycles later
  a_accept_to_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_sample_tvalid && s_axis_sample_tready |-> ##2 ingest_buf_wr_valid &&
                            ingest_buf_wr_stream == $past(
      s_axis_sample_tdest, 2
  ));

endmodule
`endif
