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
    // Bits 15:12 and 31:28 of a beat carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [           31:0]              s_axis_sample_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [   STREAM_W-1:0]              s_axis_sample_tdest,
    input logic                                     ingest_hop_tick_valid,
    input blx_tick_t                                ingest_hop_tick,
    input logic      [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    input logic                                     ingest_buf_wr_valid,
    input logic      [   STREAM_W-1:0]              ingest_buf_wr_stream,
    input logic      [TILE_ADDR_W-1:0]              ingest_buf_wr_addr,
    input logic      [       IQ_W-1:0]              ingest_buf_wr_data
);

  localparam int Q_LSB = 16;

  logic                                accept;
  logic                                accept_valid_s1;
  logic [   STREAM_W-1:0]              accept_stream_s1;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] accepted;

  assign accept = s_axis_sample_tvalid && s_axis_sample_tready;

  // Beats accepted per stream, counted from the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_valid_s1 <= 1'b0;
      accept_stream_s1 <= '0;
      accepted <= '0;
    end else begin
      accept_valid_s1  <= accept;
      accept_stream_s1 <= s_axis_sample_tdest;
      if (accept) begin
        accepted[s_axis_sample_tdest] <= accepted[s_axis_sample_tdest] + COUNT_W'(1);
      end
    end
  end

  // Held off in reset itself
  // This one has no disable iff, because the cycles it checks are the reset cycles.
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_sample_tready)
  else $error("TREADY high during reset");

  a_ready_outside_init :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !init_busy |-> s_axis_sample_tready)
  else $error("TREADY low outside reset and the context clear");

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

  // Each beat counts once, against its own stream only
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    a_counted_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      ingest_count[s] + COUNT_W'(accept_valid_s1 && (accept_stream_s1 == STREAM_W'(s)))
          == accepted[s])
    else $error("stream %0d count %0d, %0d beats accepted", s, ingest_count[s], accepted[s]);
  end

  // Writes and ticks only for beats, with the beat's own sample
  a_write_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_buf_wr_valid || ingest_hop_tick_valid |-> $past(
      accept, 2
  ))
  else $error("write or tick without an accepted beat");

  a_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##2 ingest_buf_wr_data == $past(
      {s_axis_sample_tdata[Q_LSB+:SAMPLE_W], s_axis_sample_tdata[0+:SAMPLE_W]}, 2
  ))
  else $error("written sample %h differs from the beat", ingest_buf_wr_data);

  // Every accepted beat reaches the write port two cycles later
  a_accept_to_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_sample_tvalid && s_axis_sample_tready |-> ##2 ingest_buf_wr_valid &&
                            ingest_buf_wr_stream == $past(
      s_axis_sample_tdest, 2
  ));

endmodule
`endif
