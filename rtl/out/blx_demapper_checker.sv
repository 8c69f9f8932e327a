// Assertions for the demapper and the LLR stream
`ifndef SYNTHESIS
module blx_demapper_checker
  import blx_pkg::*;
#(
    parameter int FIFO_COUNT_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    input logic mmse_demap_valid,
    input logic mmse_demap_first,
    input logic mmse_demap_last,

    input logic sched_demap_drop_valid,
    input logic sched_demap_drop_ready,

    input logic demap_sched_credit,
    input logic demap_sched_done_valid,

    input logic                  m_axis_llr_tvalid,
    input logic                  m_axis_llr_tready,
    input logic [LLR_DATA_W-1:0] m_axis_llr_tdata,
    input logic                  m_axis_llr_tlast,
    input logic [LLR_USER_W-1:0] m_axis_llr_tuser,

    input logic                    beat_valid,
    input logic                    lost_write,
    input logic                    refund_now,
    input logic                    fifo_write,
    input logic [FIFO_COUNT_W-1:0] fifo_count
);

  logic [4:0] bin_index;
  logic in_packet;
  logic [3:0] packet_beats;
  blx_llr_user_t packet_user;
  blx_llr_user_t stream_user;

  assign stream_user = m_axis_llr_tuser;

  // Input framing: 20 consecutive bins per symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_index <= '0;
    end else if (mmse_demap_valid) begin
      bin_index <= mmse_demap_last ? '0 : bin_index + 1'b1;
    end
  end

  a_first_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmse_demap_valid |-> (mmse_demap_first == (bin_index == '0)))
  else $error("mmse_demap_first not on bin 0");

  a_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmse_demap_valid |-> (mmse_demap_last == (bin_index == 5'(NUM_DATA_BINS - 1))))
  else $error("mmse_demap_last not on bin 19");

  a_bins_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    mmse_demap_valid && !mmse_demap_last |=> mmse_demap_valid)
  else $error("gap inside a symbol's bins");

  // FIFO space is reserved by the scheduler, so a write never finds it full
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_write |-> fifo_count < FIFO_COUNT_W'(OUT_FIFO_DEPTH))
  else $error("output FIFO written while holding %0d beats", fifo_count);

  a_drop_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_demap_drop_valid && sched_demap_drop_ready |-> fifo_write)
  else $error("dropped symbol taken but not written");

  a_drop_not_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_demap_drop_ready |-> !beat_valid && !lost_write)
  else $error("dropped symbol accepted while a beat is written");

  a_lost_not_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) lost_write |-> !beat_valid)
  else $error("lost symbol written together with a packed beat");

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_busy |-> !m_axis_llr_tvalid && !sched_demap_drop_ready)
  else $error("LLR stream active during the context clear");

  a_done_with_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    demap_sched_done_valid |-> beat_valid || lost_write)
  else $error("completion without a written beat");

  // Stream rules
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && !m_axis_llr_tready
    |=> m_axis_llr_tvalid && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tlast
  ) && $stable(
      m_axis_llr_tuser
  ))
  else $error("LLR beat changed before it was accepted");

  a_credit_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) demap_sched_credit == $past(
      (m_axis_llr_tvalid && m_axis_llr_tready) || refund_now
  ))
  else $error("credit does not follow the accepted beat");

  a_top_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> m_axis_llr_tdata[LLR_DATA_W-1:LLRS_PER_BEAT*LLR_W] == '0)
  else $error("LLR beat bits 63:60 not zero");

  a_user_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> stream_user.reserved == '0)
  else $error("TUSER reserved bits not zero");

  for (genvar index = 0; index < LLRS_PER_BEAT; index++) begin : g_llr
    a_llr_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid |-> m_axis_llr_tdata[index*LLR_W+:LLR_W] != 6'b100000)
    else $error("LLR %0d is -32", index);
  end

  // Packet length and constant TUSER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      packet_beats <= '0;
      packet_user <= '0;
    end else if (m_axis_llr_tvalid && m_axis_llr_tready) begin
      in_packet <= !m_axis_llr_tlast;
      packet_beats <= m_axis_llr_tlast ? '0 : packet_beats + 1'b1;
      packet_user <= stream_user;
    end
  end

  a_user_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && in_packet |-> stream_user == packet_user)
  else $error("TUSER changed inside a packet");

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && m_axis_llr_tlast
    |-> (32'(packet_beats) + 1) == (stream_user.dropped ? BEATS_DROPPED
        : stream_user.mod16 ? BEATS_QAM16 : BEATS_QPSK))
  else $error("packet of %0d beats", packet_beats + 1);

  a_dropped_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && stream_user.dropped
    |-> m_axis_llr_tdata == '0 && !stream_user.mod16 && !stream_user.acq_miss)
  else $error("dropped packet with nonzero fields");

endmodule
`endif
