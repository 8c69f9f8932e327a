// Frequency of a hop from a set of N frequencies: the rank r = (draw x N) >> 16 and the set's
// member of rank r, counted from the lowest index. The prefix count over the 40 bits is taken in
// groups of eight, so each stage only adds a few small counts: group counts beside the multiply,
// the groups' running bases, the group that holds r, and the member inside it. It takes one request
// per cycle and returns the result exactly five cycles later.
module blx_hop_set_select
  import blx_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int TAG_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                           in_valid,
    input logic          [    DRAW_W-1:0] in_draw,
    input blx_freq_set_t                  in_set,
    input logic          [SET_SIZE_W-1:0] in_size,
    input logic          [     TAG_W-1:0] in_tag,

    output logic                  out_valid,
    output logic [SET_SIZE_W-1:0] out_rank,
    output logic [    FREQ_W-1:0] out_freq,
    output logic [     TAG_W-1:0] out_tag
);

  localparam int GROUP_COUNT_W = $clog2(SET_GROUP_W + 1);
  localparam int GROUP_INDEX_W = $clog2(SET_GROUPS);
  localparam int POSITION_W = $clog2(SET_GROUP_W);
  localparam int PRODUCT_W = DRAW_W + SET_SIZE_W;

  typedef logic [SET_GROUP_W-1:0] group_bits_t;

  // Stage 1: inputs
  logic                           valid_d1;
  logic          [    DRAW_W-1:0] draw_d1;
  blx_freq_set_t                  set_d1;
  logic          [SET_SIZE_W-1:0] size_d1;
  logic          [     TAG_W-1:0] tag_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d1 <= 1'b0;
    else valid_d1 <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      draw_d1 <= in_draw;
      set_d1  <= in_set;
      size_d1 <= in_size;
      tag_d1  <= in_tag;
    end
  end

  // Stage 2: rank and group counts
  logic                                              valid_d2;
  logic          [SET_SIZE_W-1:0]                    rank_d2;
  logic          [SET_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_d2;
  blx_freq_set_t                                     set_d2;
  logic          [     TAG_W-1:0]                    tag_d2;
  logic          [ PRODUCT_W-1:0]                    rank_product;
  logic          [SET_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;

  assign rank_product = PRODUCT_W'(draw_d1) * PRODUCT_W'(size_d1);

  always_comb begin
    for (int group = 0; group < SET_GROUPS; group++) begin
      group_count[group] = '0;
      for (int bit_index = 0; bit_index < SET_GROUP_W; bit_index++) begin
        group_count[group] += GROUP_COUNT_W'(set_d1[group*SET_GROUP_W+bit_index]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d2 <= 1'b0;
    else valid_d2 <= valid_d1;
  end

  always_ff @(posedge clk) begin
    if (valid_d1) begin
      rank_d2        <= SET_SIZE_W'(rank_product >> DRAW_W);
      group_count_d2 <= group_count;
      set_d2         <= set_d1;
      tag_d2         <= tag_d1;
    end
  end

  // Stage 3: running bases, the members below each group
  logic                                           valid_d3;
  logic          [SET_SIZE_W-1:0]                 rank_d3;
  logic          [SET_GROUPS-1:0][SET_SIZE_W-1:0] group_base_d3;
  logic          [SET_GROUPS-1:0][SET_SIZE_W-1:0] group_end_d3;
  blx_freq_set_t                                  set_d3;
  logic          [     TAG_W-1:0]                 tag_d3;
  logic          [SET_GROUPS-1:0][SET_SIZE_W-1:0] group_base;

  always_comb begin
    logic [SET_SIZE_W-1:0] running;
    running = '0;
    for (int group = 0; group < SET_GROUPS; group++) begin
      group_base[group] = running;
      running += SET_SIZE_W'(group_count_d2[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d3 <= 1'b0;
    else valid_d3 <= valid_d2;
  end

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      rank_d3 <= rank_d2;
      for (int group = 0; group < SET_GROUPS; group++) begin
        group_base_d3[group] <= group_base[group];
        group_end_d3[group]  <= group_base[group] + SET_SIZE_W'(group_count_d2[group]);
      end
      set_d3 <= set_d2;
      tag_d3 <= tag_d2;
    end
  end

  // Stage 4: the group that holds the rank, and the rank inside it
  logic                            valid_d4;
  logic        [   SET_SIZE_W-1:0] rank_d4;
  logic        [GROUP_INDEX_W-1:0] group_d4;
  group_bits_t                     group_bits_d4;
  logic        [   POSITION_W-1:0] local_rank_d4;
  logic        [        TAG_W-1:0] tag_d4;
  logic        [   SET_GROUPS-1:0] group_hit;
  logic        [GROUP_INDEX_W-1:0] group_index;
  group_bits_t                     group_bits;
  logic        [   SET_SIZE_W-1:0] group_base_hit;

  always_comb begin
    group_index = '0;
    group_bits = '0;
    group_base_hit = '0;
    for (int group = 0; group < SET_GROUPS; group++) begin
      group_hit[group] = (rank_d3 >= group_base_d3[group]) && (rank_d3 < group_end_d3[group]);
      group_index |= group_hit[group] ? GROUP_INDEX_W'(group) : '0;
      group_bits |= group_hit[group] ? set_d3[group*SET_GROUP_W+:SET_GROUP_W] : '0;
      group_base_hit |= group_hit[group] ? group_base_d3[group] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d4 <= 1'b0;
    else valid_d4 <= valid_d3;
  end

  always_ff @(posedge clk) begin
    if (valid_d3) begin
      rank_d4       <= rank_d3;
      group_d4      <= group_index;
      group_bits_d4 <= group_bits;
      local_rank_d4 <= POSITION_W'(rank_d3 - group_base_hit);
      tag_d4        <= tag_d3;
    end
  end

  // Stage 5: the member inside the group
  logic [GROUP_COUNT_W-1:0] below;
  logic [   POSITION_W-1:0] position;

  always_comb begin
    below = '0;
    position = '0;
    for (int bit_index = 0; bit_index < SET_GROUP_W; bit_index++) begin
      if (group_bits_d4[bit_index] && (below == GROUP_COUNT_W'(local_rank_d4))) begin
        position = POSITION_W'(bit_index);
      end
      below += GROUP_COUNT_W'(group_bits_d4[bit_index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_d4;
  end

  always_ff @(posedge clk) begin
    if (valid_d4) begin
      out_rank <= rank_d4;
      out_freq <= FREQ_W'({group_d4, position});
      out_tag  <= tag_d4;
    end
  end

endmodule
