// Quality table of hop-set blacklisting: a score, a hold count and a proposal bit per link and
// frequency, with each link's proposal, size, score sum, pointer and change count in flops. A hop
// end books the hop's badness into its frequency's score and judges that frequency against the
// link's mean score, then steps the link's pointer, which counts down and returns frequencies held
// out of the proposal. Each hop end is a read-modify-write of two entries over nine stages, and hop
// ends of different links follow each other every two cycles.
module blx_hop_quality
  import blx_pkg::*;
  import blx_hopset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic quality_busy,

    input  logic         hop_end_valid,
    output logic         hop_end_ready,
    input  blx_hop_end_t hop_end,

    input  logic                        score_read_valid,
    input  logic           [LINK_W-1:0] score_read_link,
    input  logic           [FREQ_W-1:0] score_read_freq,
    output logic                        score_read_data_valid,
    output blx_hop_entry_t              score_read_data,

    input  logic              snap_read_valid,
    input  logic [LINK_W-1:0] snap_read_link,
    input  logic              snap_read_high,
    output logic [      31:0] snap_read_data,

    output logic              quality_done_valid,
    output logic [LINK_W-1:0] quality_done_link,
    output logic              quality_change_valid,
    output logic [LINK_W-1:0] quality_change_link
);

  localparam int DIFF_W = SCORE_W + 1;
  localparam int PRODUCT_W = RECIP_FRAC + SCORE_W;
  localparam int MEAN_DIFF_W = PRODUCT_W + 1;
  localparam int SUM_SPLIT = ERR_SUM_W / 2;
  localparam int RECIP_SPLIT = RECIP_W / 2;
  localparam int PARTIAL_W = ERR_SUM_W - SUM_SPLIT + RECIP_W - RECIP_SPLIT;
  localparam int SCORE_SPLIT = SCORE_W / 2;
  localparam int LEVEL_PARTIAL_W = SCORE_W - SCORE_SPLIT + SET_SIZE_W;
  localparam int LIMIT_W = SCORE_SUM_W + 1;
  localparam int DELTA_W = SCORE_W + 2;
  localparam logic [SET_SIZE_W-1:0] FULL_SIZE = SET_SIZE_W'(SET_W);
  localparam logic [SET_SIZE_W-1:0] FLOOR_SIZE = SET_SIZE_W'(MIN_SET_SIZE);
  localparam logic [FREQ_W-1:0] LAST_FREQ = FREQ_W'(NUM_FREQS - 1);
  localparam int SCORE_READ_LATENCY = 4;

  typedef logic [TABLE_ADDR_W-1:0] table_addr_t;

  function automatic table_addr_t table_addr(input logic [LINK_W-1:0] link,
                                             input logic [FREQ_W-1:0] freq);
    return table_addr_t'({link, 5'b0}) + table_addr_t'({link, 3'b0}) + table_addr_t'(freq);
  endfunction

  // Four partial products of the symbol sum and its reciprocal, each of two halves. Each operand
  // comes in two copies, and every bit of a copy feeds one product only.
  function automatic logic [3:0][PARTIAL_W-1:0] mean_parts(
      input logic [ERR_SUM_W-1:0] sum_a, input logic [ERR_SUM_W-1:0] sum_b,
      input logic [RECIP_W-1:0] recip_a, input logic [RECIP_W-1:0] recip_b);
    logic [PARTIAL_W-1:0] sum_high_a;
    logic [PARTIAL_W-1:0] sum_high_b;
    logic [PARTIAL_W-1:0] sum_low_a;
    logic [PARTIAL_W-1:0] sum_low_b;
    logic [PARTIAL_W-1:0] recip_high_a;
    logic [PARTIAL_W-1:0] recip_high_b;
    logic [PARTIAL_W-1:0] recip_low_a;
    logic [PARTIAL_W-1:0] recip_low_b;
    sum_high_a = PARTIAL_W'(sum_a[ERR_SUM_W-1:SUM_SPLIT]);
    sum_high_b = PARTIAL_W'(sum_b[ERR_SUM_W-1:SUM_SPLIT]);
    sum_low_a = PARTIAL_W'(sum_a[SUM_SPLIT-1:0]);
    sum_low_b = PARTIAL_W'(sum_b[SUM_SPLIT-1:0]);
    recip_high_a = PARTIAL_W'(recip_a[RECIP_W-1:RECIP_SPLIT]);
    recip_high_b = PARTIAL_W'(recip_b[RECIP_W-1:RECIP_SPLIT]);
    recip_low_a = PARTIAL_W'(recip_a[RECIP_SPLIT-1:0]);
    recip_low_b = PARTIAL_W'(recip_b[RECIP_SPLIT-1:0]);
    return {
      sum_high_a * recip_high_a,
      sum_high_b * recip_low_a,
      sum_low_a * recip_high_b,
      sum_low_b * recip_low_b
    };
  endfunction

  function automatic logic [SCORE_W-1:0] contribution(input logic member,
                                                      input logic [SCORE_W-1:0] score);
    return member ? score : '0;
  endfunction

  // Per-link state
  blx_freq_set_t                       proposal_q    [MAX_LINKS];
  logic           [    SET_SIZE_W-1:0] size_q        [MAX_LINKS];
  logic           [   SCORE_SUM_W-1:0] score_sum_q   [MAX_LINKS];
  logic           [        FREQ_W-1:0] pointer_q     [MAX_LINKS];
  logic           [CHANGE_COUNT_W-1:0] change_count_q[MAX_LINKS];

  // Table RAM
  logic                                table_wr_en;
  table_addr_t                         table_wr_addr;
  blx_hop_entry_t                      table_wr_data;
  logic                                table_rd_en;
  table_addr_t                         table_rd_addr;
  blx_hop_entry_t                      table_rd_data;

  blx_ram_1r1w #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH($bits(blx_hop_entry_t))
  ) u_table (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_data),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_data)
  );

  // Table clear after reset
  logic        clear_active_q;
  table_addr_t clear_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b1;
      clear_addr_q   <= '0;
    end else if (clear_active_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == table_addr_t'(TABLE_DEPTH - 1)) clear_active_q <= 1'b0;
    end
  end

  assign quality_busy = clear_active_q;

  // Read port: an update's two reads first, then a waiting score read
  logic        hop_end_take;
  logic        valid_d1;
  logic        score_pending_q;
  table_addr_t score_pending_addr_q;
  logic        score_request;
  table_addr_t score_request_addr;
  logic        score_go;
  table_addr_t pointer_addr;

  assign hop_end_ready = !clear_active_q && !valid_d1 && !score_pending_q;
  assign hop_end_take = hop_end_valid && hop_end_ready;

  assign score_request = score_read_valid || score_pending_q;
  assign score_request_addr = score_pending_q ? score_pending_addr_q : table_addr(
      score_read_link, score_read_freq
  );
  assign score_go = score_request && !hop_end_take && !valid_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) score_pending_q <= 1'b0;
    else score_pending_q <= score_request && !score_go;
  end

  always_ff @(posedge clk) begin
    if (score_request && !score_go) score_pending_addr_q <= score_request_addr;
  end

  // A score read of the word being written takes the write data instead, so the RAM is never
  // read at an address in its write cycle
  logic score_collides;

  assign score_collides = table_wr_en && (table_wr_addr == score_request_addr);

  // Nothing is read while the clear runs, because a score read then returns the reset entry and
  // the clear writes a word every cycle
  always_comb begin
    table_rd_en = !clear_active_q && (hop_end_take || valid_d1 || (score_go && !score_collides));
    if (hop_end_take) table_rd_addr = table_addr(hop_end.link, hop_end.freq);
    else if (valid_d1) table_rd_addr = pointer_addr;
    else table_rd_addr = score_request_addr;
  end

  // Stage 1: the hop end
  blx_hop_end_t end_d1;
  table_addr_t  freq_addr_d1;
  table_addr_t  link_base_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d1 <= 1'b0;
    else valid_d1 <= hop_end_take;
  end

  always_ff @(posedge clk) begin
    if (hop_end_take) begin
      end_d1       <= hop_end;
      freq_addr_d1 <= table_addr(hop_end.link, hop_end.freq);
      link_base_d1 <= table_addr(hop_end.link, '0);
    end
  end

  assign pointer_addr = link_base_d1 + table_addr_t'(pointer_q[end_d1.link]);

  // Stage 2: entry f, the link's state, the symbol sum and its reciprocal
  logic                                      valid_d2;
  logic                 [        LINK_W-1:0] link_d2;
  logic                 [        FREQ_W-1:0] freq_d2;
  blx_hop_quality_cfg_t                      cfg_d2;
  logic                                      booked_d2;
  logic                                      miss_d2;
  logic                 [     ERR_SUM_W-1:0] symbol_sum_d2;
  (* keep *)logic                 [     ERR_SUM_W-1:0] symbol_sum_copy_d2;
  logic                 [       RECIP_W-1:0] recip_d2;
  (* keep *)logic                 [       RECIP_W-1:0] recip_copy_d2;
  blx_hop_entry_t                            entry_f_d2;
  table_addr_t                               freq_addr_d2;
  table_addr_t                               pointer_addr_d2;
  logic                 [        FREQ_W-1:0] pointer_d2;
  blx_freq_set_t                             proposal_d2;
  logic                 [    SET_SIZE_W-1:0] size_d2;
  // Each half of the margin product reads a copy of the size of its own
  (* keep *)logic                 [    SET_SIZE_W-1:0] size_high_copy_d2;
  (* keep *)logic                 [    SET_SIZE_W-1:0] size_low_copy_d2;
  logic                 [   SCORE_SUM_W-1:0] score_sum_d2;
  logic                 [CHANGE_COUNT_W-1:0] change_count_d2;
  logic                 [SYMBOL_COUNT_W-1:0] symbol_count;
  logic                                      booked;
  logic                 [   (1<<FREQ_W)-1:0] end_set_padded;

  assign end_set_padded = (1 << FREQ_W)'(end_d1.set);
  assign symbol_count = end_d1.clean_count + end_d1.burst_count;
  assign booked = end_d1.cfg.quality_en && end_set_padded[end_d1.freq] && end_d1.warm
      && (end_d1.acq_miss ? !end_d1.quiet : (symbol_count != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d2 <= 1'b0;
    else valid_d2 <= valid_d1;
  end

  always_ff @(posedge clk) begin
    if (valid_d1) begin
      link_d2 <= end_d1.link;
      freq_d2 <= end_d1.freq;
      cfg_d2 <= end_d1.cfg;
      booked_d2 <= booked;
      miss_d2 <= end_d1.acq_miss;
      symbol_sum_d2   <= end_d1.err_sum
          + ERR_SUM_W'(end_d1.burst_count) * ERR_SUM_W'(BADNESS_CEILING);
      symbol_sum_copy_d2 <= end_d1.err_sum
          + ERR_SUM_W'(end_d1.burst_count) * ERR_SUM_W'(BADNESS_CEILING);
      recip_d2 <= blx_badness_recip(symbol_count);
      recip_copy_d2 <= blx_badness_recip(symbol_count);
      entry_f_d2 <= table_rd_data;
      freq_addr_d2 <= freq_addr_d1;
      pointer_addr_d2 <= pointer_addr;
      pointer_d2 <= pointer_q[end_d1.link];
      proposal_d2 <= proposal_q[end_d1.link];
      size_d2 <= size_q[end_d1.link];
      size_high_copy_d2 <= size_q[end_d1.link];
      size_low_copy_d2 <= size_q[end_d1.link];
      score_sum_d2 <= score_sum_q[end_d1.link];
      change_count_d2 <= change_count_q[end_d1.link];
    end
  end

  // Stage 3: entry P, the mean's product in two halves of the sum, and the margin over the size in
  // two halves of the margin
  logic                                                      valid_d3;
  logic                 [         LINK_W-1:0]                link_d3;
  logic                 [         FREQ_W-1:0]                freq_d3;
  blx_hop_quality_cfg_t                                      cfg_d3;
  logic                                                      booked_d3;
  logic                                                      miss_d3;
  logic                 [                3:0][PARTIAL_W-1:0] mean_part_d3;
  logic                 [LEVEL_PARTIAL_W-1:0]                margin_high_d3;
  logic                 [LEVEL_PARTIAL_W-1:0]                margin_low_d3;
  blx_hop_entry_t                                            entry_f_d3;
  blx_hop_entry_t                                            entry_p_d3;
  table_addr_t                                               freq_addr_d3;
  table_addr_t                                               pointer_addr_d3;
  logic                 [         FREQ_W-1:0]                pointer_d3;
  blx_freq_set_t                                             proposal_d3;
  logic                 [     SET_SIZE_W-1:0]                size_d3;
  logic                 [    SCORE_SUM_W-1:0]                score_sum_d3;
  logic                 [ CHANGE_COUNT_W-1:0]                change_count_d3;
  logic                 [    SCORE_SPLIT-1:0]                margin_high;
  logic                 [    SCORE_SPLIT-1:0]                margin_low;

  assign margin_high = cfg_d2.margin[SCORE_W-1:SCORE_SPLIT];
  assign margin_low  = cfg_d2.margin[SCORE_SPLIT-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d3 <= 1'b0;
    else valid_d3 <= valid_d2;
  end

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      link_d3         <= link_d2;
      freq_d3         <= freq_d2;
      cfg_d3          <= cfg_d2;
      booked_d3       <= booked_d2;
      miss_d3         <= miss_d2;
      mean_part_d3    <= mean_parts(symbol_sum_d2, symbol_sum_copy_d2, recip_d2, recip_copy_d2);
      margin_high_d3  <= LEVEL_PARTIAL_W'(margin_high) * LEVEL_PARTIAL_W'(size_high_copy_d2);
      margin_low_d3   <= LEVEL_PARTIAL_W'(margin_low) * LEVEL_PARTIAL_W'(size_low_copy_d2);
      entry_f_d3      <= entry_f_d2;
      entry_p_d3      <= table_rd_data;
      freq_addr_d3    <= freq_addr_d2;
      pointer_addr_d3 <= pointer_addr_d2;
      pointer_d3      <= pointer_d2;
      proposal_d3     <= proposal_d2;
      size_d3         <= size_d2;
      score_sum_d3    <= score_sum_d2;
      change_count_d3 <= change_count_d2;
    end
  end

  // Stage 4: badness less the score, and the limit of the mean test
  logic                                      valid_d4;
  logic                 [        LINK_W-1:0] link_d4;
  logic                 [        FREQ_W-1:0] freq_d4;
  blx_hop_quality_cfg_t                      cfg_d4;
  logic                                      booked_d4;
  logic signed          [        DIFF_W-1:0] score_diff_d4;
  logic                 [       LIMIT_W-1:0] limit_d4;
  blx_hop_entry_t                            entry_f_d4;
  blx_hop_entry_t                            entry_p_d4;
  table_addr_t                               freq_addr_d4;
  table_addr_t                               pointer_addr_d4;
  logic                 [        FREQ_W-1:0] pointer_d4;
  blx_freq_set_t                             proposal_d4;
  logic                 [    SET_SIZE_W-1:0] size_d4;
  logic                 [   SCORE_SUM_W-1:0] score_sum_d4;
  logic                 [CHANGE_COUNT_W-1:0] change_count_d4;
  // The product of a sum of n errors of at most 65,535 and ceil(2^20 / n) stays below 2^36, and
  // its low 20 bits are the fraction that the mean drops. The score, shifted up past that
  // fraction, is taken off in the same sum, so the next stage has the difference at once and
  // bits 36 to 20 of the sum are the mean less the score.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 [   MEAN_DIFF_W-1:0] mean_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 [        DIFF_W-1:0] score_diff;
  logic                 [       LIMIT_W-1:0] limit;

  assign mean_diff = (MEAN_DIFF_W'(mean_part_d3[3]) << (SUM_SPLIT + RECIP_SPLIT))
      + (MEAN_DIFF_W'(mean_part_d3[2]) << SUM_SPLIT)
      + (MEAN_DIFF_W'(mean_part_d3[1]) << RECIP_SPLIT) + MEAN_DIFF_W'(mean_part_d3[0])
      - (MEAN_DIFF_W'(entry_f_d3.score) << RECIP_FRAC);
  assign score_diff = miss_d3 ? DIFF_W'(BADNESS_CEILING - entry_f_d3.score) :
      mean_diff[RECIP_FRAC+:DIFF_W];
  assign limit = LIMIT_W'(score_sum_d3) + (LIMIT_W'(margin_high_d3) << SCORE_SPLIT)
      + LIMIT_W'(margin_low_d3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d4 <= 1'b0;
    else valid_d4 <= valid_d3;
  end

  always_ff @(posedge clk) begin
    if (valid_d3) begin
      link_d4         <= link_d3;
      freq_d4         <= freq_d3;
      cfg_d4          <= cfg_d3;
      booked_d4       <= booked_d3;
      score_diff_d4   <= score_diff;
      limit_d4        <= limit;
      entry_f_d4      <= entry_f_d3;
      entry_p_d4      <= entry_p_d3;
      freq_addr_d4    <= freq_addr_d3;
      pointer_addr_d4 <= pointer_addr_d3;
      pointer_d4      <= pointer_d3;
      proposal_d4     <= proposal_d3;
      size_d4         <= size_d3;
      score_sum_d4    <= score_sum_d3;
      change_count_d4 <= change_count_d3;
    end
  end

  // Stage 5: the new score
  logic                                      valid_d5;
  logic                 [        LINK_W-1:0] link_d5;
  logic                 [        FREQ_W-1:0] freq_d5;
  blx_hop_quality_cfg_t                      cfg_d5;
  logic                                      booked_d5;
  logic                 [       SCORE_W-1:0] score_d5;
  logic                 [       LIMIT_W-1:0] limit_d5;
  blx_hop_entry_t                            entry_f_d5;
  blx_hop_entry_t                            entry_p_d5;
  table_addr_t                               freq_addr_d5;
  table_addr_t                               pointer_addr_d5;
  logic                 [        FREQ_W-1:0] pointer_d5;
  blx_freq_set_t                             proposal_d5;
  logic                 [    SET_SIZE_W-1:0] size_d5;
  // The level product's halves read a copy of the score, and each half a copy of the size of its
  // own
  (* keep *)logic                 [       SCORE_W-1:0] score_copy_d5;
  (* keep *)logic                 [    SET_SIZE_W-1:0] size_high_copy_d5;
  (* keep *)logic                 [    SET_SIZE_W-1:0] size_low_copy_d5;
  logic                 [   SCORE_SUM_W-1:0] score_sum_d5;
  logic                 [CHANGE_COUNT_W-1:0] change_count_d5;
  logic signed          [        DIFF_W-1:0] score_step;

  assign score_step = score_diff_d4 >>> cfg_d4.score_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d5 <= 1'b0;
    else valid_d5 <= valid_d4;
  end

  // The step lies between 0 and b - s, so the sum never leaves the score's range
  always_ff @(posedge clk) begin
    if (valid_d4) begin
      link_d5           <= link_d4;
      freq_d5           <= freq_d4;
      cfg_d5            <= cfg_d4;
      booked_d5         <= booked_d4;
      score_d5          <= SCORE_W'(DIFF_W'(entry_f_d4.score) + score_step);
      score_copy_d5     <= SCORE_W'(DIFF_W'(entry_f_d4.score) + score_step);
      limit_d5          <= limit_d4;
      entry_f_d5        <= entry_f_d4;
      entry_p_d5        <= entry_p_d4;
      freq_addr_d5      <= freq_addr_d4;
      pointer_addr_d5   <= pointer_addr_d4;
      pointer_d5        <= pointer_d4;
      proposal_d5       <= proposal_d4;
      size_d5           <= size_d4;
      size_high_copy_d5 <= size_d4;
      size_low_copy_d5  <= size_d4;
      score_sum_d5      <= score_sum_d4;
      change_count_d5   <= change_count_d4;
    end
  end

  // Stage 6: the new score against the levels, and the level product in halves of the score
  logic                                       valid_d6;
  logic                 [         LINK_W-1:0] link_d6;
  logic                 [         FREQ_W-1:0] freq_d6;
  // The settings travel whole, and synthesis drops the fields that no later stage reads
  /* verilator lint_off UNUSEDSIGNAL */
  blx_hop_quality_cfg_t                       cfg_d6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       booked_d6;
  logic                 [        SCORE_W-1:0] score_d6;
  logic                 [        LIMIT_W-1:0] limit_d6;
  logic                 [LEVEL_PARTIAL_W-1:0] level_high_d6;
  logic                 [LEVEL_PARTIAL_W-1:0] level_low_d6;
  logic                                       above_bad_d6;
  logic                                       below_good_d6;
  logic signed          [        DELTA_W-1:0] stay_delta_d6;
  logic signed          [        DELTA_W-1:0] leave_delta_d6;
  blx_hop_entry_t                             entry_f_d6;
  blx_hop_entry_t                             entry_p_d6;
  table_addr_t                                freq_addr_d6;
  table_addr_t                                pointer_addr_d6;
  logic                 [         FREQ_W-1:0] pointer_d6;
  blx_freq_set_t                              proposal_d6;
  logic                 [     SET_SIZE_W-1:0] size_d6;
  logic                 [    SCORE_SUM_W-1:0] score_sum_d6;
  logic                 [ CHANGE_COUNT_W-1:0] change_count_d6;
  logic                 [        SCORE_W-1:0] stay_score;
  logic                                       stay_member;
  logic signed          [        DELTA_W-1:0] stay_delta;
  logic                 [    SCORE_SPLIT-1:0] score_high;
  logic                 [    SCORE_SPLIT-1:0] score_low;

  assign score_high = score_copy_d5[SCORE_W-1:SCORE_SPLIT];
  assign score_low = score_copy_d5[SCORE_SPLIT-1:0];

  // The score sum's step for either verdict of the mean test, which stage 7 only picks. A
  // frequency can leave only as a member, and then its whole score leaves the sum.
  assign stay_score = booked_d5 ? score_d5 : entry_f_d5.score;
  assign stay_member = entry_f_d5.member || (booked_d5 && (score_d5 < cfg_d5.good_level));
  assign stay_delta = DELTA_W'(contribution(
      stay_member, stay_score
  )) - DELTA_W'(contribution(
      entry_f_d5.member, entry_f_d5.score
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d6 <= 1'b0;
    else valid_d6 <= valid_d5;
  end

  always_ff @(posedge clk) begin
    if (valid_d5) begin
      link_d6         <= link_d5;
      freq_d6         <= freq_d5;
      cfg_d6          <= cfg_d5;
      booked_d6       <= booked_d5;
      score_d6        <= score_d5;
      limit_d6        <= limit_d5;
      level_high_d6   <= LEVEL_PARTIAL_W'(score_high) * LEVEL_PARTIAL_W'(size_high_copy_d5);
      level_low_d6    <= LEVEL_PARTIAL_W'(score_low) * LEVEL_PARTIAL_W'(size_low_copy_d5);
      above_bad_d6    <= score_d5 > cfg_d5.bad_level;
      below_good_d6   <= score_d5 < cfg_d5.good_level;
      stay_delta_d6   <= stay_delta;
      leave_delta_d6  <= -DELTA_W'(entry_f_d5.score);
      entry_f_d6      <= entry_f_d5;
      entry_p_d6      <= entry_p_d5;
      freq_addr_d6    <= freq_addr_d5;
      pointer_addr_d6 <= pointer_addr_d5;
      pointer_d6      <= pointer_d5;
      proposal_d6     <= proposal_d5;
      size_d6         <= size_d5;
      score_sum_d6    <= score_sum_d5;
      change_count_d6 <= change_count_d5;
    end
  end

  // Stage 7: entry f after the measurement
  logic                                valid_d7;
  logic           [        LINK_W-1:0] link_d7;
  // Only the checker reads the frequency past the pointer test
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [        FREQ_W-1:0] freq_d7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                enabled_d7;
  logic           [       SCORE_W-1:0] return_score_d7;
  logic                                booked_d7;
  logic                                left_d7;
  blx_hop_entry_t                      entry_f_d7;
  blx_hop_entry_t                      entry_p_d7;
  logic signed    [       DELTA_W-1:0] sum_delta_d7;
  table_addr_t                         freq_addr_d7;
  table_addr_t                         pointer_addr_d7;
  logic           [        FREQ_W-1:0] pointer_d7;
  logic                                pointer_on_freq_d7;
  blx_freq_set_t                       proposal_d7;
  blx_freq_set_t                       proposal_before_d7;
  logic           [    SET_SIZE_W-1:0] size_d7;
  logic           [   SCORE_SUM_W-1:0] score_sum_d7;
  logic           [CHANGE_COUNT_W-1:0] change_count_d7;
  logic                                leave;
  logic                                rejoin;
  blx_hop_entry_t                      measured;
  logic           [    SET_SIZE_W-1:0] measured_size;
  blx_freq_set_t                       measured_proposal;

  // The halves of the level product are joined in the mean test's compare
  assign leave = booked_d6 && entry_f_d6.member && above_bad_d6
      && ((LIMIT_W'(level_high_d6) << SCORE_SPLIT) + LIMIT_W'(level_low_d6) > limit_d6)
      && (size_d6 > FLOOR_SIZE);
  assign rejoin = booked_d6 && !entry_f_d6.member && below_good_d6;

  always_comb begin
    measured = entry_f_d6;
    measured_size = size_d6;
    measured_proposal = proposal_d6;
    if (booked_d6) measured.score = score_d6;
    if (leave) begin
      measured.member = 1'b0;
      measured.hold   = cfg_d6.hold_time;
      measured_size   = size_d6 - 1'b1;
    end
    if (rejoin) begin
      measured.member = 1'b1;
      measured.hold   = '0;
      measured_size   = size_d6 + 1'b1;
    end
    measured_proposal[freq_d6] = measured.member;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d7 <= 1'b0;
    else valid_d7 <= valid_d6;
  end

  always_ff @(posedge clk) begin
    if (valid_d6) begin
      link_d7 <= link_d6;
      freq_d7 <= freq_d6;
      enabled_d7 <= cfg_d6.quality_en;
      return_score_d7 <= cfg_d6.return_score;
      booked_d7 <= booked_d6;
      left_d7 <= leave;
      entry_f_d7 <= measured;
      entry_p_d7 <= entry_p_d6;
      sum_delta_d7 <= leave ? leave_delta_d6 : stay_delta_d6;
      freq_addr_d7 <= freq_addr_d6;
      pointer_addr_d7 <= pointer_addr_d6;
      pointer_d7 <= pointer_d6;
      pointer_on_freq_d7 <= pointer_d6 == freq_d6;
      proposal_d7 <= measured_proposal;
      proposal_before_d7 <= proposal_d6;
      size_d7 <= measured_size;
      score_sum_d7 <= score_sum_d6;
      change_count_d7 <= change_count_d6;
    end
  end

  // Stage 8: write entry f, and the pointer step on entry P
  logic                                valid_d8;
  logic           [        LINK_W-1:0] link_d8;
  logic                                enabled_d8;
  logic                                returned_d8;
  logic           [       SCORE_W-1:0] return_score_d8;
  blx_hop_entry_t                      entry_p_d8;
  table_addr_t                         pointer_addr_d8;
  logic           [        FREQ_W-1:0] pointer_d8;
  blx_freq_set_t                       proposal_d8;
  blx_freq_set_t                       proposal_before_d8;
  logic           [    SET_SIZE_W-1:0] size_d8;
  logic           [   SCORE_SUM_W-1:0] score_sum_d8;
  logic           [CHANGE_COUNT_W-1:0] change_count_d8;
  logic                                pointer_on_freq;
  logic                                freq_write;
  blx_hop_entry_t                      visited;
  blx_hop_entry_t                      stepped;
  logic                                returned;

  assign pointer_on_freq = pointer_on_freq_d7;
  assign freq_write = valid_d7 && booked_d7 && !pointer_on_freq;
  assign visited = pointer_on_freq ? entry_f_d7 : entry_p_d7;

  always_comb begin
    stepped  = visited;
    returned = 1'b0;
    if (!visited.member && (visited.hold != '0) && !(pointer_on_freq && left_d7)) begin
      stepped.hold = visited.hold - 1'b1;
      if (visited.hold == HOLD_W'(1)) begin
        returned = 1'b1;
        stepped.member = 1'b1;
        stepped.score = return_score_d7;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d8 <= 1'b0;
    else valid_d8 <= valid_d7;
  end

  always_ff @(posedge clk) begin
    if (valid_d7) begin
      link_d8            <= link_d7;
      enabled_d8         <= enabled_d7;
      returned_d8        <= enabled_d7 && returned;
      return_score_d8    <= return_score_d7;
      entry_p_d8         <= stepped;
      pointer_addr_d8    <= pointer_addr_d7;
      pointer_d8         <= pointer_d7;
      proposal_d8        <= proposal_d7;
      proposal_before_d8 <= proposal_before_d7;
      size_d8            <= size_d7;
      score_sum_d8       <= SCORE_SUM_W'($signed({1'b0, score_sum_d7}) + sum_delta_d7);
      change_count_d8    <= change_count_d7;
    end
  end

  // Stage 9: write entry P and the link's state
  blx_freq_set_t                   final_proposal;
  logic          [ SET_SIZE_W-1:0] final_size;
  logic          [SCORE_SUM_W-1:0] final_score_sum;
  logic          [     FREQ_W-1:0] next_pointer;
  logic                            proposal_changed;

  always_comb begin
    final_proposal = proposal_d8;
    final_size = size_d8;
    final_score_sum = score_sum_d8;
    if (returned_d8) begin
      final_proposal[pointer_d8] = 1'b1;
      final_size = size_d8 + 1'b1;
      final_score_sum = score_sum_d8 + SCORE_SUM_W'(return_score_d8);
    end
    next_pointer = (pointer_d8 == LAST_FREQ) ? '0 : pointer_d8 + 1'b1;
    proposal_changed = final_proposal != proposal_before_d8;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < MAX_LINKS; link++) begin
        proposal_q[link]     <= '1;
        size_q[link]         <= FULL_SIZE;
        score_sum_q[link]    <= '0;
        pointer_q[link]      <= '0;
        change_count_q[link] <= '0;
      end
    end else if (valid_d8 && enabled_d8) begin
      proposal_q[link_d8]  <= final_proposal;
      size_q[link_d8]      <= final_size;
      score_sum_q[link_d8] <= final_score_sum;
      pointer_q[link_d8]   <= next_pointer;
      if (proposal_changed) change_count_q[link_d8] <= change_count_d8 + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quality_done_valid   <= 1'b0;
      quality_change_valid <= 1'b0;
    end else begin
      quality_done_valid   <= valid_d8;
      quality_change_valid <= valid_d8 && enabled_d8 && proposal_changed;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d8) begin
      quality_done_link   <= link_d8;
      quality_change_link <= link_d8;
    end
  end

  // Write port: the clear, entry f in stage 8, entry P in stage 9
  always_comb begin
    table_wr_en   = 1'b0;
    table_wr_addr = freq_addr_d7;
    table_wr_data = entry_f_d7;
    if (clear_active_q) begin
      table_wr_en   = 1'b1;
      table_wr_addr = clear_addr_q;
      table_wr_data = RESET_ENTRY;
    end else if (valid_d8 && enabled_d8) begin
      table_wr_en   = 1'b1;
      table_wr_addr = pointer_addr_d8;
      table_wr_data = entry_p_d8;
    end else if (freq_write) begin
      table_wr_en = 1'b1;
    end
  end

  // Score reads: the word of the read cycle, or the word written in it
  logic                                    score_read_d1;
  logic                                    score_forward_d1;
  logic                                    score_clearing_d1;
  blx_hop_entry_t                          score_forward_data_d1;
  blx_hop_entry_t                          score_hold_q;
  logic           [SCORE_READ_LATENCY-1:0] score_request_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_read_d1        <= 1'b0;
      score_request_pipe_q <= '0;
    end else begin
      score_read_d1        <= score_go;
      score_request_pipe_q <= {score_request_pipe_q[SCORE_READ_LATENCY-2:0], score_read_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (score_go) begin
      score_forward_d1      <= score_collides;
      score_clearing_d1     <= clear_active_q;
      score_forward_data_d1 <= table_wr_data;
    end
  end

  blx_hop_entry_t score_word;

  always_comb begin
    if (score_clearing_d1) score_word = RESET_ENTRY;
    else if (score_forward_d1) score_word = score_forward_data_d1;
    else score_word = table_rd_data;
  end

  always_ff @(posedge clk) begin
    if (score_read_d1) score_hold_q <= score_word;
  end

  // A read made two cycles late has its word only now, so it bypasses the hold register
  always_ff @(posedge clk) begin
    if (score_request_pipe_q[SCORE_READ_LATENCY-2]) begin
      score_read_data <= score_read_d1 ? score_word : score_hold_q;
    end
  end

  assign score_read_data_valid = score_request_pipe_q[SCORE_READ_LATENCY-1];

  // Proposal snapshot
  blx_snapshot_high_t live_high;

  assign live_high = '{
          change_count: change_count_q[snap_read_link],
          reserved_high: '0,
          size: size_q[snap_read_link],
          set_high: proposal_q[snap_read_link][SET_W-1:32]
      };

  blx_hop_snapshot u_snapshot (
      .clk            (clk),
      .rst_n          (rst_n),
      .snap_read_valid(snap_read_valid),
      .snap_read_link (snap_read_link),
      .snap_read_high (snap_read_high),
      .live_low       (proposal_q[snap_read_link][31:0]),
      .live_high      (live_high),
      .snap_read_data (snap_read_data)
  );

endmodule
