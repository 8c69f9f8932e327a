// Assertions for one link's timebase
`ifndef SYNTHESIS
module blx_hop_link_checker
  import blx_pkg::*;
  import blx_hop_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic        [      LINK_W-1:0] link_index,
    input logic                           sync_fire,
    input logic                           sync_done_q,
    input logic                           sync_left,
    input logic        [    SYMBOL_W-1:0] new_closed,
    input logic        [    SYMBOL_W-1:0] data_left,
    input logic        [       HOP_W-1:0] pend_data_hop_q,
    input logic        [     EPOCH_W-1:0] pend_data_epoch_q,
    input logic        [    SYMBOL_W-1:0] pend_data_count_q,
    input logic        [    SYMBOL_W-1:0] data_closed_q,
    input logic        [       HOP_W-1:0] cur_hop,
    input logic        [     EPOCH_W-1:0] cur_epoch,
    input logic                           result_valid,
    input logic                           result_take,
    input logic        [       HOP_W-1:0] result_hop,
    input logic        [     EPOCH_W-1:0] result_epoch,
    input logic                           result_hit,
    input logic        [    OFFSET_W-1:0] result_offset,
    input logic                           apply_forced,
    input logic                           running_q,
    input logic                           looking,
    input logic                           cmd_start,
    input logic                           apply_fire,
    input logic                           cold_cmd_q,
    input logic                           regs_apply,
    input logic                           regs_start,
    input logic signed [  LINK_POS_W-1:0] link_pos,
    input logic signed [  LINK_POS_W-1:0] pos_q            [NUM_ANTENNAS],
    input logic signed [    LINK_POS_W:0] close_pos_q,
    input logic signed [    OFFSET_W-1:0] cur_offset,
    input logic                           cur_outcome_known,
    input logic        [       POS_W-1:0] slot_len_q,
    input logic                           slot_short_q,
    input logic                           slot_long_q,
    input logic                           skew_far_q,
    input logic        [NUM_ANTENNAS-1:0] diff_pending_q,
    input logic        [NUM_ANTENNAS-1:0] diff_valid
);

  // Events are queued, never dropped
  a_no_lost_sync :
  assert property (@(posedge clk) disable iff (!rst_n) !(sync_fire && sync_left))
  else $error("link %0d: sync event lost, one still queued", link_index);

  a_no_lost_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    (new_closed != '0 && data_left != '0) |->
        (pend_data_hop_q == cur_hop && pend_data_epoch_q == cur_epoch))
  else $error("link %0d: data event of a newer hop while an older one is queued", link_index);

  a_closed_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_closed_q <= SYMBOL_W'(NUM_DATA_SYMBOLS) && pend_data_count_q <= SYMBOL_W'(NUM_DATA_SYMBOLS));

  // Results belong to the current hop and come once
  a_result_matches :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_take)
  else
    $error(
        "link %0d: search result for hop %0d epoch %0d ignored",
        link_index,
        result_hop,
        result_epoch
    );

  // A result answers this run's own search. A result of an earlier run could carry the same hop
  // counter and epoch, and is kept out only by the idle bit that a start waits for.
  a_result_of_run :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> sync_done_q)
  else
    $error(
        "link %0d: search result for hop %0d epoch %0d before this run's sync window closed",
        link_index,
        result_hop,
        result_epoch
    );

  a_offset_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) result_take && result_hit |-> int'($signed(
      result_offset
  )) >= -MAX_OFFSET && int'($signed(
      result_offset
  )) <= MAX_OFFSET);

  // Every hop has its outcome before its latest apply point
  a_outcome_before_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !apply_forced)
  else
    $error(
        "link %0d: hop %0d reached its apply point without a search outcome", link_index, cur_hop
    );

  // A cold restart stays pending through a stop's tail, so an apply point there takes it
  a_cold_kept_while_looking :
  assert property (@(posedge clk) disable iff (!rst_n)
    cold_cmd_q && looking && !cmd_start && !apply_fire |=> cold_cmd_q)
  else $error("link %0d: pending cold restart dropped while the link still compares", link_index);

  a_start_strobe_is_apply :
  assert property (@(posedge clk) disable iff (!rst_n) regs_start |-> regs_apply);

  a_position_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    running_q |-> link_pos <= LINK_POS_W'(LATEST_DATA_LAST_POS + MAX_OFFSET + 1));

  localparam logic signed [LINK_POS_W-1:0] POS_TOP = {1'b0, {(LINK_POS_W - 1) {1'b1}}};

  // A deferred tick finds its count difference in the next cycle
  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_stream
    a_diff_follows_tick :
    assert property (@(posedge clk) disable iff (!rst_n) diff_pending_q[a] |-> diff_valid[a])
    else $error("link %0d: count difference of stream %0d missing", link_index, a);

    // The later stream and the skew gap are formed before the tick, on the rule that a step adds
    // exactly one, so no stream may step out of the top of the position range
    a_step_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) pos_q[a] != POS_TOP)
    else $error("link %0d: stream %0d at the top of the position range", link_index, a);
  end

  a_link_pos_later_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_pos == ((NUM_ANTENNAS == 1 || pos_q[0] < pos_q[NUM_ANTENNAS-1]) ? pos_q[0] :
        pos_q[NUM_ANTENNAS-1]))
  else $error("link %0d: link position is not that of its later stream", link_index);

  // Registers that stand for a value of other registers
  typedef logic signed [LINK_POS_W:0] wide_pos_t;

  localparam logic signed [LINK_POS_W-1:0] NOT_SEEN = {1'b1, {(LINK_POS_W - 1) {1'b0}}};

  a_close_pos :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_pos_q == wide_pos_t'(link_pos) - wide_pos_t'(cur_offset))
  else $error("link %0d: close position is not the link position less the offset", link_index);

  // The close position subtracts a result's offset in place of the record's until the outcome
  // is known
  a_offset_unknown_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !cur_outcome_known |-> cur_offset == '0)
  else $error("link %0d: offset %0d before the hop's outcome is known", link_index, cur_offset);

  a_slot_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_short_q == (slot_len_q == POS_W'(NOMINAL_SLOT_LEN - 1)) &&
        slot_long_q == (slot_len_q == POS_W'(NOMINAL_SLOT_LEN + 1)) &&
        (slot_short_q || slot_long_q || slot_len_q == POS_W'(NOMINAL_SLOT_LEN)))
  else $error("link %0d: slot length flags disagree with slot length %0d", link_index, slot_len_q);

  // The skew verdict is that of the positions held, a stream with no tick counting as -1
  wide_pos_t seen_first;
  wide_pos_t seen_last;
  wide_pos_t seen_gap;

  assign seen_first = (pos_q[0] == NOT_SEEN) ? -wide_pos_t'(1) : wide_pos_t'(pos_q[0]);
  assign seen_last = (pos_q[NUM_ANTENNAS-1] == NOT_SEEN) ? -wide_pos_t'(1) :
      wide_pos_t'(pos_q[NUM_ANTENNAS-1]);
  assign seen_gap = seen_first - seen_last;

  a_skew_far :
  assert property (@(posedge clk) disable iff (!rst_n)
    skew_far_q == (seen_gap > wide_pos_t'(SKEW_MAX) || seen_gap < -wide_pos_t'(SKEW_MAX)))
  else $error("link %0d: registered skew verdict disagrees with the positions", link_index);

endmodule
`endif
