// Assertions for blx_hop_quality
`ifndef SYNTHESIS
module blx_hop_quality_checker
  import blx_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int SCORE_SPLIT  = SCORE_W / 2,
    parameter int LEVEL_PART_W = SCORE_W - SCORE_SPLIT + SET_SIZE_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              quality_busy,
    input logic                              hop_end_valid,
    input logic                              hop_end_ready,
    input blx_hop_end_t                      hop_end,
    input logic                              score_read_valid,
    input logic           [      FREQ_W-1:0] score_read_freq,
    input logic                              quality_done_valid,
    input logic           [      LINK_W-1:0] quality_done_link,
    input logic                              quality_change_valid,
    input logic           [      LINK_W-1:0] quality_change_link,
    input logic                              table_wr_en,
    input logic           [TABLE_ADDR_W-1:0] table_wr_addr,
    input blx_hop_entry_t                    table_wr_data,
    input logic                              entry_f_read,
    input logic                              entry_p_read,
    input logic           [TABLE_ADDR_W-1:0] table_rd_addr,
    input logic                              update_done,
    input logic                              freq_write,
    input logic                              pointer_write,
    input blx_freq_set_t                     proposal            [MAX_LINKS],
    input logic           [  SET_SIZE_W-1:0] size                [MAX_LINKS],
    input logic           [ SCORE_SUM_W-1:0] score_sum           [MAX_LINKS],
    input logic           [      FREQ_W-1:0] pointer             [MAX_LINKS],
    input logic                              sum_valid,
    input logic           [   ERR_SUM_W-1:0] symbol_sum,
    input logic           [   ERR_SUM_W-1:0] symbol_sum_copy,
    input logic           [     RECIP_W-1:0] recip,
    input logic           [     RECIP_W-1:0] recip_copy,
    input logic                              margin_valid,
    input logic           [  SET_SIZE_W-1:0] margin_size,
    input logic           [  SET_SIZE_W-1:0] margin_size_high,
    input logic           [  SET_SIZE_W-1:0] margin_size_low,
    input logic                              margin_join_valid,
    input logic           [     SCORE_W-1:0] margin_join_margin,
    input logic           [  SET_SIZE_W-1:0] margin_join_size,
    input logic           [LEVEL_PART_W-1:0] margin_join_high,
    input logic           [LEVEL_PART_W-1:0] margin_join_low,
    input logic                              level_valid,
    input logic           [     SCORE_W-1:0] level_score,
    input logic           [     SCORE_W-1:0] level_score_copy,
    input logic           [  SET_SIZE_W-1:0] level_size,
    input logic           [  SET_SIZE_W-1:0] level_size_high,
    input logic           [  SET_SIZE_W-1:0] level_size_low,
    input logic                              level_join_valid,
    input logic           [     SCORE_W-1:0] level_join_score,
    input logic           [  SET_SIZE_W-1:0] level_join_size,
    input logic           [LEVEL_PART_W-1:0] level_join_high,
    input logic           [LEVEL_PART_W-1:0] level_join_low,
    input logic                              step_valid,
    input logic           [      FREQ_W-1:0] step_pointer,
    input logic           [      FREQ_W-1:0] step_freq,
    input logic                              step_on_freq
);

  localparam int MIN_LINK_SPACING = 16;
  localparam int SCORE_READ_SPACING = 3;
  localparam int SUM_BOUND_W = SCORE_W + SYMBOL_COUNT_W;
  localparam int LEVEL_W = SCORE_W + SET_SIZE_W;

  // Entries of the updates in flight, in a ring from the oldest
  localparam int FLIGHT_DEPTH = 8;
  localparam int FLIGHT_W = $clog2(FLIGHT_DEPTH);

  logic [TABLE_ADDR_W:0] flight_freq[FLIGHT_DEPTH];
  logic [TABLE_ADDR_W:0] flight_pointer[FLIGHT_DEPTH];
  logic [FLIGHT_DEPTH-1:0] flight_valid;
  logic [FLIGHT_W-1:0] flight_head;
  logic [FLIGHT_W-1:0] flight_tail;
  logic [FLIGHT_W-1:0] flight_newest;
  logic [TABLE_ADDR_W:0] read_addr;
  logic entry_f_busy;
  logic entry_p_busy;

  assign flight_newest = flight_tail - 1'b1;
  assign read_addr = {1'b0, table_rd_addr};

  // The newest update's entry P may be its own entry f
  always_comb begin
    entry_f_busy = 1'b0;
    entry_p_busy = 1'b0;
    for (int slot = 0; slot < FLIGHT_DEPTH; slot++) begin
      if (flight_valid[slot]
          && (flight_freq[slot] == read_addr || flight_pointer[slot] == read_addr)) begin
        entry_f_busy = 1'b1;
        if (FLIGHT_W'(slot) != flight_newest) entry_p_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid <= '0;
      flight_head  <= '0;
      flight_tail  <= '0;
    end else begin
      if (update_done) begin
        flight_valid[flight_head] <= 1'b0;
        flight_head <= flight_head + 1'b1;
      end
      if (entry_f_read) begin
        flight_valid[flight_tail] <= 1'b1;
        flight_freq[flight_tail] <= read_addr;
        flight_pointer[flight_tail] <= {1'b1, TABLE_ADDR_W'(0)};
        flight_tail <= flight_tail + 1'b1;
      end
      if (entry_p_read) flight_pointer[flight_newest] <= read_addr;
    end
  end

  a_entry_f_free :
  assert property (@(posedge clk) disable iff (!rst_n) entry_f_read |-> !entry_f_busy)
  else
    $error(
        "entry %0d read for an update while an earlier update of it is in flight", table_rd_addr
    );

  a_entry_p_free :
  assert property (@(posedge clk) disable iff (!rst_n) entry_p_read |-> !entry_p_busy)
  else $error("pointer entry %0d read while an earlier update of it is in flight", table_rd_addr);

  // Shadow of the table from its writes, for the score sum and the proposal
  blx_hop_entry_t shadow[TABLE_DEPTH];
  logic [SCORE_SUM_W-1:0] shadow_sum;
  blx_freq_set_t shadow_members;

  always_ff @(posedge clk) begin
    if (table_wr_en) shadow[table_wr_addr] <= table_wr_data;
  end

  always_comb begin
    shadow_sum = '0;
    shadow_members = '0;
    for (int freq = 0; freq < NUM_FREQS; freq++) begin
      logic member;
      logic [SCORE_W-1:0] score;
      member = shadow[int'(quality_done_link)*NUM_FREQS+freq].member;
      score = shadow[int'(quality_done_link)*NUM_FREQS+freq].score;
      shadow_members[freq] = member;
      if (member) shadow_sum += SCORE_SUM_W'(score);
    end
  end

  a_sum_matches_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    quality_done_valid |-> score_sum[quality_done_link] == shadow_sum)
  else
    $error(
        "link %0d score sum %0d, table gives %0d",
        quality_done_link,
        score_sum[quality_done_link],
        shadow_sum
    );

  a_proposal_matches_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    quality_done_valid |-> proposal[quality_done_link] == shadow_members)
  else $error("link %0d proposal differs from the table's member bits", quality_done_link);

  // Every link's size, floor and pointer
  logic link_state_ok;

  always_comb begin
    link_state_ok = 1'b1;
    for (int link = 0; link < MAX_LINKS; link++) begin
      if (size[link] < SET_SIZE_W'(MIN_SET_SIZE) || size[link] > SET_SIZE_W'(SET_W)) begin
        link_state_ok = 1'b0;
      end
      if (size[link] != SET_SIZE_W'($countones(proposal[link]))) link_state_ok = 1'b0;
      if (int'(pointer[link]) >= NUM_FREQS) link_state_ok = 1'b0;
    end
  end

  a_link_state :
  assert property (@(posedge clk) disable iff (!rst_n) link_state_ok)
  else $error("a link's size is off its proposal or the floor, or its pointer is past 39");

  // Writes and the hop-end handshake
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(freq_write && pointer_write))
  else $error("entry f and entry P written in one cycle");

  a_no_update_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
    quality_busy |-> !hop_end_ready && !freq_write && !pointer_write)
  else $error("hop end or update during the table clear");

  a_hop_end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_end_valid && !hop_end_ready |=> hop_end_valid && $stable(
      hop_end
  ))
  else $error("hop end withdrawn or changed before it was taken");

  a_hop_end_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_end_valid |-> (int'(hop_end.freq) < NUM_FREQS)
        && (int'(hop_end.clean_count) + int'(hop_end.burst_count) <= NUM_DATA_SYMBOLS))
  else
    $error(
        "hop end with frequency %0d or %0d symbols",
        hop_end.freq,
        int'(hop_end.clean_count) + int'(hop_end.burst_count)
    );

  // The mean's product stays below 2^36, which the stage that takes the score off it relies on,
  // only while the error sum is that of the clean symbols
  a_hop_end_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_end_valid |-> SUM_BOUND_W'(hop_end.err_sum) <=
        SUM_BOUND_W'(hop_end.clean_count) * SUM_BOUND_W'(BADNESS_CEILING))
  else
    $error(
        "hop end with an error sum of %0d over %0d symbols", hop_end.err_sum, hop_end.clean_count
    );

  // Operand copies of the products, the products' halves, and the pointer test made a stage
  // early
  a_sum_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_valid |-> symbol_sum_copy == symbol_sum && recip_copy == recip)
  else $error("the copies of the symbol sum or its reciprocal differ");

  a_margin_size_high :
  assert property (@(posedge clk) disable iff (!rst_n)
    margin_valid |-> margin_size_high == margin_size)
  else $error("the size's copy for the margin product's high half differs");

  a_margin_size_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    margin_valid |-> margin_size_low == margin_size)
  else $error("the size's copy for the margin product's low half differs");

  // The halves that the limit's sum joins
  a_margin_join :
  assert property (@(posedge clk) disable iff (!rst_n)
    margin_join_valid |-> (LEVEL_W'(margin_join_high) << SCORE_SPLIT) + LEVEL_W'(margin_join_low)
        == LEVEL_W'(margin_join_margin) * LEVEL_W'(margin_join_size))
  else $error("the halves of the margin product do not add up to the margin times the size");

  a_level_score_copy :
  assert property (@(posedge clk) disable iff (!rst_n) level_valid |-> level_score_copy == level_score)
  else $error("the score's copy for the level product differs");

  a_level_size_high :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_valid |-> level_size_high == level_size)
  else $error("the size's copy for the level product's high half differs");

  a_level_size_low :
  assert property (@(posedge clk) disable iff (!rst_n) level_valid |-> level_size_low == level_size)
  else $error("the size's copy for the level product's low half differs");

  // The halves that the mean test joins
  a_level_join :
  assert property (@(posedge clk) disable iff (!rst_n)
    level_join_valid |-> (LEVEL_W'(level_join_high) << SCORE_SPLIT) + LEVEL_W'(level_join_low)
        == LEVEL_W'(level_join_score) * LEVEL_W'(level_join_size))
  else $error("the halves of the level product do not add up to the score times the size");

  a_pointer_on_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid |-> step_on_freq == (step_pointer == step_freq))
  else $error("the registered pointer test differs from the pointer and frequency");

  // Spacing of one link's hop ends and of score reads
  longint cycle;
  longint last_take[MAX_LINKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int link = 0; link < MAX_LINKS; link++) last_take[link] <= -longint'(MIN_LINK_SPACING);
    end else begin
      cycle <= cycle + 1;
      if (hop_end_valid && hop_end_ready) last_take[hop_end.link] <= cycle;
    end
  end

  a_link_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_end_valid && hop_end_ready |-> cycle - last_take[hop_end.link] >= longint'(MIN_LINK_SPACING))
  else
    $error(
        "hop ends of link %0d only %0d cycles apart", hop_end.link, cycle - last_take[hop_end.link]
    );

  a_score_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    score_read_valid |=> !score_read_valid [* (SCORE_READ_SPACING - 1)])
  else $error("score reads closer than %0d cycles", SCORE_READ_SPACING);

  a_score_read_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
    score_read_valid |-> int'(score_read_freq) < NUM_FREQS)
  else $error("score read of frequency %0d", score_read_freq);

  a_change_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    quality_change_valid |-> quality_done_valid && quality_change_link == quality_done_link)
  else $error("proposal change without its update");

endmodule
`endif
