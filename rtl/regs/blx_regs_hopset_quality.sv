// Quality registers of hop-set blacklisting and the quality table behind them. The HOPSET
// settings are shadow registers that the link's apply point copies into the hop slot of the new
// hop, SCORE_DATA reads one table entry through SCORE_SELECT, and the PROPOSAL words read the
// two-word snapshot. Score and snapshot reads end later than other reads, through rd_long.
module blx_regs_hopset_quality
  import blx_pkg::*;
  import blx_regs_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_LINKS = MAX_LINKS
) (
    input logic clk,
    input logic rst_n,

    // Register access, decoded in the cycle of the slave's strobe
    input  logic                            wr_valid,
    input  logic          [WORD_ADDR_W-1:0] wr_addr,
    input  logic          [AXIL_DATA_W-1:0] wr_data,
    input  logic          [   STROBE_W-1:0] wr_strb,
    output logic                            quality_wr_hit,
    output logic                            quality_wr_error,
    input  logic                            rd_valid,
    input  logic          [WORD_ADDR_W-1:0] rd_addr,
    // Only this block's flags of the read decode are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  blx_read_sel_t                   rd_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            quality_rd_error,
    output logic          [AXIL_DATA_W-1:0] quality_rd_data,
    output logic                            quality_rd_long,
    output logic                            quality_rd_done,

    // Hop boundaries and the set of each link's current hop
    input logic          [MAX_LINKS-1:0] hop_regs_apply,
    input logic          [MAX_LINKS-1:0] hop_regs_start,
    input logic          [MAX_LINKS-1:0] hop_regs_parity,
    input blx_freq_set_t [MAX_LINKS-1:0] hop_regs_set,

    // Badness sources
    input logic                               pool_result_valid,
    input blx_search_result_t                 pool_result,
    input logic                               eq_stats_erase_valid,
    input logic               [   LINK_W-1:0] eq_stats_erase_link,
    input logic                               eq_stats_erase_burst,
    input logic                               demap_stats_valid,
    input logic               [   LINK_W-1:0] demap_stats_link,
    input logic                               demap_stats_hop_parity,
    input logic               [QUALITY_W-1:0] demap_stats_err,
    input logic                               demap_hop_end_valid,
    input logic               [   LINK_W-1:0] demap_hop_end_link,
    input logic                               demap_hop_end_parity,

    output logic [MAX_LINKS-1:0][HOP_SLOTS-1:0][FLOOR_LEVEL_W-1:0] regs_pool_floor_level,
    output logic [MAX_LINKS-1:0]                                   quality_stats_change
);

  localparam int ARRAY_W = WORD_ADDR_W - LINK_W;
  localparam int HOPSET_CFG_ARRAY = int'(REG_HOPSET_CFG) >> (BYTE_OFFSET_W + LINK_W);
  localparam int HOPSET_LEVEL_ARRAY = int'(REG_HOPSET_LEVEL) >> (BYTE_OFFSET_W + LINK_W);
  localparam int HOPSET_RETURN_ARRAY = int'(REG_HOPSET_RETURN) >> (BYTE_OFFSET_W + LINK_W);
  localparam int PROPOSAL_LO_ARRAY = int'(REG_PROPOSAL_LO) >> (BYTE_OFFSET_W + LINK_W);
  localparam int PROPOSAL_HI_ARRAY = int'(REG_PROPOSAL_HI) >> (BYTE_OFFSET_W + LINK_W);
  localparam logic [WORD_ADDR_W-1:0] SCORE_SELECT_WORD = REG_SCORE_SELECT[AXIL_ADDR_W-1:BYTE_OFFSET_W];
  localparam logic [WORD_ADDR_W-1:0] SCORE_DATA_WORD = REG_SCORE_DATA[AXIL_ADDR_W-1:BYTE_OFFSET_W];
  localparam int SNAP_LATENCY = 2;

  typedef struct packed {
    logic                     reserved_high;
    logic [HOLD_W-1:0]        hold_time;
    logic [FLOOR_LEVEL_W-1:0] floor_level;
    logic [SCORE_SHIFT_W-1:0] score_shift;
    logic [2:0]               reserved_low;
    logic                     quality_en;
  } hopset_cfg_word_t;

  typedef struct packed {
    logic [SCORE_W-1:0] good_level;
    logic [SCORE_W-1:0] bad_level;
  } hopset_level_word_t;

  typedef struct packed {
    logic [SCORE_W-1:0] return_score;
    logic [SCORE_W-1:0] margin;
  } hopset_return_word_t;

  typedef struct packed {
    logic [AXIL_DATA_W-15:0] reserved_high;
    logic [FREQ_W-1:0]       freq;
    logic [2:0]              reserved_low;
    logic [LINK_W-1:0]       link;
  } score_select_word_t;

  // Decode
  logic [    ARRAY_W-1:0] wr_array;
  logic [     LINK_W-1:0] wr_link;
  logic                   wr_link_present;
  logic                   wr_select;
  logic                   wr_score_data;
  logic                   wr_cfg;
  logic                   wr_level;
  logic                   wr_return;
  logic                   wr_proposal;
  logic [AXIL_DATA_W-1:0] wr_mask;

  assign wr_array = wr_addr[WORD_ADDR_W-1:LINK_W];
  assign wr_link = wr_addr[LINK_W-1:0];
  assign wr_link_present = {1'b0, wr_link} < (LINK_W + 1)'(NUM_LINKS);
  assign wr_select = wr_addr == SCORE_SELECT_WORD;
  assign wr_score_data = wr_addr == SCORE_DATA_WORD;
  assign wr_cfg = wr_array == ARRAY_W'(HOPSET_CFG_ARRAY);
  assign wr_level = wr_array == ARRAY_W'(HOPSET_LEVEL_ARRAY);
  assign wr_return = wr_array == ARRAY_W'(HOPSET_RETURN_ARRAY);
  assign wr_proposal     = (wr_array == ARRAY_W'(PROPOSAL_LO_ARRAY)) ||
      (wr_array == ARRAY_W'(PROPOSAL_HI_ARRAY));
  assign wr_mask = blx_strobe_mask(wr_strb);

  // Read-only words and absent links answer a write with an error
  assign quality_wr_hit   = wr_select || wr_score_data || wr_cfg || wr_level || wr_return ||
      wr_proposal;
  assign quality_wr_error = wr_score_data || wr_proposal || (!wr_select && !wr_link_present);

  // Write strobes of the three setting arrays, shared by the links and kept, as in the link pages
  localparam int WRITE_ARRAYS = 3;
  localparam int WRITE_CFG = 0;
  localparam int WRITE_LEVEL = 1;
  localparam int WRITE_RETURN = 2;

  (* keep *) logic [WRITE_ARRAYS-1:0] array_write;

  assign array_write[WRITE_CFG]    = wr_valid && wr_cfg;
  assign array_write[WRITE_LEVEL]  = wr_valid && wr_level;
  assign array_write[WRITE_RETURN] = wr_valid && wr_return;

  // The read words come from the register file's decode. The snapshot takes the link and the
  // choice of word from the address bits.
  logic [LINK_W-1:0] rd_link;
  logic              rd_proposal_high;

  assign rd_link          = rd_addr[LINK_W-1:0];
  assign rd_proposal_high = rd_addr[WORD_ADDR_W-1:LINK_W] == ARRAY_W'(PROPOSAL_HI_ARRAY);

  // Score selection
  score_select_word_t select_q;
  // Reserved bits of the merged word are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  score_select_word_t select_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               select_valid;

  assign select_merged = (select_q & ~wr_mask) | (wr_data & wr_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else if (wr_valid && wr_select) begin
      select_q.link <= select_merged.link;
      select_q.freq <= select_merged.freq;
    end
  end

  assign select_valid = ({1'b0, select_q.link} < (LINK_W + 1)'(NUM_LINKS)) &&
      (select_q.freq < FREQ_W'(NUM_FREQS));

  // Per-link shadow settings
  hopset_cfg_word_t     [MAX_LINKS-1:0]                    cfg_word;
  hopset_level_word_t   [MAX_LINKS-1:0]                    level_word;
  hopset_return_word_t  [MAX_LINKS-1:0]                    return_word;
  blx_hop_quality_cfg_t [MAX_LINKS-1:0]                    shadow_cfg;
  logic                 [MAX_LINKS-1:0][FLOOR_LEVEL_W-1:0] shadow_floor_level;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
    if (link < NUM_LINKS) begin : g_used
      (* keep *)logic                 [ WRITE_ARRAYS-1:0] page_write;
      // Reserved bits of the merged word are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      hopset_cfg_word_t                         cfg_merged;
      /* verilator lint_on UNUSEDSIGNAL */
      hopset_level_word_t                       level_merged;
      hopset_return_word_t                      return_merged;
      blx_hop_quality_cfg_t                     shadow_q;
      logic                 [FLOOR_LEVEL_W-1:0] floor_level_q;

      assign page_write = (wr_link == LINK_W'(link)) ? array_write : '0;
      assign cfg_merged = (cfg_word[link] & ~wr_mask) | (wr_data & wr_mask);
      assign level_merged = (level_word[link] & ~wr_mask) | (wr_data & wr_mask);
      assign return_merged = (return_word[link] & ~wr_mask) | (wr_data & wr_mask);

      // The three words hold separate fields, so each has its own enable
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q      <= QUALITY_CFG_RESET;
          floor_level_q <= '0;
        end else begin
          if (page_write[WRITE_CFG]) begin
            shadow_q.quality_en  <= cfg_merged.quality_en;
            shadow_q.score_shift <= cfg_merged.score_shift;
            shadow_q.hold_time   <= cfg_merged.hold_time;
            floor_level_q        <= cfg_merged.floor_level;
          end
          if (page_write[WRITE_LEVEL]) begin
            shadow_q.bad_level  <= level_merged.bad_level;
            shadow_q.good_level <= level_merged.good_level;
          end
          if (page_write[WRITE_RETURN]) begin
            shadow_q.margin       <= return_merged.margin;
            shadow_q.return_score <= return_merged.return_score;
          end
        end
      end

      always_comb begin
        cfg_word[link]             = '0;
        cfg_word[link].quality_en  = shadow_q.quality_en;
        cfg_word[link].score_shift = shadow_q.score_shift;
        cfg_word[link].floor_level = floor_level_q;
        cfg_word[link].hold_time   = shadow_q.hold_time;
      end

      assign level_word[link] = '{good_level: shadow_q.good_level, bad_level: shadow_q.bad_level};
      assign return_word[link] = '{return_score: shadow_q.return_score, margin: shadow_q.margin};
      assign shadow_cfg[link] = shadow_q;
      assign shadow_floor_level[link] = floor_level_q;
    end else begin : g_unused
      assign cfg_word[link] = '0;
      assign level_word[link] = '0;
      assign return_word[link] = '0;
      assign shadow_cfg[link] = QUALITY_CFG_RESET;
      assign shadow_floor_level[link] = '0;
    end
  end

  // Hop slots and hop ends
  logic         hop_end_valid;
  logic         hop_end_ready;
  blx_hop_end_t hop_end;

  blx_hop_gather #(
      .NUM_LINKS(NUM_LINKS)
  ) u_gather (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hop_regs_apply        (hop_regs_apply),
      .apply_start           (hop_regs_start),
      .apply_parity          (hop_regs_parity),
      .apply_cfg             (shadow_cfg),
      .apply_floor_level     (shadow_floor_level),
      .apply_set             (hop_regs_set),
      .slot_floor_level      (regs_pool_floor_level),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result),
      .eq_stats_erase_valid  (eq_stats_erase_valid),
      .eq_stats_erase_link   (eq_stats_erase_link),
      .eq_stats_erase_burst  (eq_stats_erase_burst),
      .demap_stats_valid     (demap_stats_valid),
      .demap_stats_link      (demap_stats_link),
      .demap_stats_hop_parity(demap_stats_hop_parity),
      .demap_stats_err       (demap_stats_err),
      .demap_hop_end_valid   (demap_hop_end_valid),
      .demap_hop_end_link    (demap_hop_end_link),
      .demap_hop_end_parity  (demap_hop_end_parity),
      .hop_end_valid         (hop_end_valid),
      .hop_end_ready         (hop_end_ready),
      .hop_end               (hop_end)
  );

  // Quality table
  logic                              score_read_valid;
  logic                              score_read_data_valid;
  blx_hop_entry_t                    score_read_data;
  logic                              snap_read_valid;
  logic           [            31:0] snap_read_data;
  logic           [SNAP_LATENCY-1:0] snap_pending_q;
  // The table's own busy flag only holds off hop ends inside it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              quality_busy;
  logic                              quality_done_valid;
  logic           [      LINK_W-1:0] quality_done_link;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              quality_change_valid;
  logic           [      LINK_W-1:0] quality_change_link;

  assign score_read_valid = rd_valid && rd_sel.score_data && select_valid;
  assign snap_read_valid  = rd_valid && rd_sel.proposal && !rd_sel.error;

  blx_hop_quality u_quality (
      .clk                  (clk),
      .rst_n                (rst_n),
      .quality_busy         (quality_busy),
      .hop_end_valid        (hop_end_valid),
      .hop_end_ready        (hop_end_ready),
      .hop_end              (hop_end),
      .score_read_valid     (score_read_valid),
      .score_read_link      (select_q.link),
      .score_read_freq      (select_q.freq),
      .score_read_data_valid(score_read_data_valid),
      .score_read_data      (score_read_data),
      .snap_read_valid      (snap_read_valid),
      .snap_read_link       (rd_link),
      .snap_read_high       (rd_proposal_high),
      .snap_read_data       (snap_read_data),
      .quality_done_valid   (quality_done_valid),
      .quality_done_link    (quality_done_link),
      .quality_change_valid (quality_change_valid),
      .quality_change_link  (quality_change_link)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_pending_q <= '0;
    end else begin
      snap_pending_q <= {snap_pending_q[SNAP_LATENCY-2:0], snap_read_valid};
    end
  end

  assign quality_stats_change = quality_change_valid ? MAX_LINKS'(1) << quality_change_link : '0;

  // Read view. Only SCORE_DATA has an answer that the decode cannot give, since SCORE_SELECT may
  // change after the read address is taken.
  localparam int READ_WORDS = 3 * MAX_LINKS + 3;

  logic [MAX_LINKS-1:0][2:0][AXIL_DATA_W-1:0] link_read;

  assign quality_rd_error = rd_sel.score_data && !select_valid;
  assign quality_rd_long  = score_read_valid || snap_read_valid;
  assign quality_rd_done  = score_read_data_valid || snap_pending_q[SNAP_LATENCY-1];

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_read
    assign link_read[link][0] = (rd_sel.hopset_cfg && rd_sel.index[link]) ? cfg_word[link] : '0;
    assign link_read[link][1] = (rd_sel.hopset_level && rd_sel.index[link]) ? level_word[link] : '0;
    assign link_read[link][2] = (rd_sel.hopset_return && rd_sel.index[link]) ?
        return_word[link] : '0;
  end

  blx_regs_read_or #(
      .NUM_WORDS(READ_WORDS)
  ) u_read_or (
      .words({
        link_read,
        rd_sel.score_select ? AXIL_DATA_W'(select_q) : AXIL_DATA_W'(0),
        rd_sel.score_data ? AXIL_DATA_W'(score_read_data) : AXIL_DATA_W'(0),
        rd_sel.proposal ? snap_read_data : AXIL_DATA_W'(0)
      }),
      .data(quality_rd_data)
  );

endmodule
