// Hop-set blacklisting formats
package blx_hopset_pkg;
  import blx_pkg::*;

  // Sets and ranks
  localparam int SET_W = NUM_FREQS;
  localparam int SET_SIZE_W = 6;
  localparam int MIN_SET_SIZE = 20;
  localparam int DRAW_W = 16;
  localparam int SET_GROUP_W = 8;
  localparam int SET_GROUPS = SET_W / SET_GROUP_W;

  // Scores and badness
  localparam int SCORE_W = 16;
  localparam int SCORE_SHIFT_W = 4;
  localparam int HOLD_W = 15;
  localparam int ERR_SUM_W = 20;
  localparam int SYMBOL_COUNT_W = 4;
  localparam logic [SCORE_W-1:0] BADNESS_CEILING = 16'hFFFF;
  localparam int RECIP_W = 21;
  localparam int RECIP_FRAC = 20;

  // Per-link state
  localparam int SCORE_SUM_W = 22;
  localparam int CHANGE_COUNT_W = 16;
  localparam int TABLE_DEPTH = MAX_LINKS * NUM_FREQS;
  localparam int TABLE_ADDR_W = $clog2(TABLE_DEPTH);

  typedef logic [SET_W-1:0] blx_freq_set_t;

  // Active set, arm and start
  localparam int REFUSAL_W = 2;
  localparam int INSTANT_MAX_AHEAD = 2 ** (HOP_W - 1) - 1;
  localparam blx_freq_set_t FULL_SET = '1;

  typedef enum logic [REFUSAL_W-1:0] {
    REFUSAL_NONE    = 2'd0,
    REFUSAL_SIZE    = 2'd1,
    REFUSAL_INSTANT = 2'd2,
    REFUSAL_START   = 2'd3
  } blx_set_refusal_e;

  typedef struct packed {
    logic [LINK_W-1:0] link;
    blx_freq_set_t     set;
    logic [HOP_W-1:0]  instant;
  } blx_set_arm_t;

  typedef struct packed {
    blx_freq_set_t         active;
    logic [SET_SIZE_W-1:0] size;
    logic                  armed;
    blx_set_refusal_e      refusal;
    logic                  refused;
  } blx_set_status_t;

  localparam blx_set_status_t SET_STATUS_RESET = '{
      active: FULL_SET,
      size: SET_SIZE_W'(SET_W),
      armed: 1'b0,
      refusal: REFUSAL_NONE,
      refused: 1'b0
  };

  // Requests of a link to the shared set select
  typedef enum logic [1:0] {
    SELECT_NONE   = 2'd0,
    SELECT_START  = 2'd1,
    SELECT_ACTIVE = 2'd2,
    SELECT_ARMED  = 2'd3
  } blx_select_kind_e;

  typedef struct packed {
    logic              generation;
    blx_select_kind_e  kind;
    logic [LINK_W-1:0] link;
  } blx_select_tag_t;

  localparam int SELECT_TAG_W = $bits(blx_select_tag_t);

  // Counted in groups of eight and then summed, so that synthesis builds a tree and not a chain
  function automatic logic [SET_SIZE_W-1:0] blx_set_count(input blx_freq_set_t set);
    logic [SET_SIZE_W-1:0] total;
    logic [SET_SIZE_W-1:0] group_total;
    total = '0;
    for (int group = 0; group < SET_GROUPS; group++) begin
      group_total = '0;
      for (int bit_index = 0; bit_index < SET_GROUP_W; bit_index++) begin
        group_total = group_total + SET_SIZE_W'(set[group*SET_GROUP_W+bit_index]);
      end
      total = total + group_total;
    end
    return total;
  endfunction

  typedef struct packed {
    logic                     quality_en;
    logic [SCORE_SHIFT_W-1:0] score_shift;
    logic [SCORE_W-1:0]       bad_level;
    logic [SCORE_W-1:0]       good_level;
    logic [SCORE_W-1:0]       margin;
    logic [HOLD_W-1:0]        hold_time;
    logic [SCORE_W-1:0]       return_score;
  } blx_hop_quality_cfg_t;

  typedef struct packed {
    logic [LINK_W-1:0]         link;
    logic [FREQ_W-1:0]         freq;
    blx_freq_set_t             set;
    blx_hop_quality_cfg_t      cfg;
    logic [ERR_SUM_W-1:0]      err_sum;
    logic [SYMBOL_COUNT_W-1:0] clean_count;
    logic [SYMBOL_COUNT_W-1:0] burst_count;
    logic                      acq_miss;
    logic                      quiet;
    logic                      warm;
  } blx_hop_end_t;

  typedef struct packed {
    logic               member;
    logic [HOLD_W-1:0]  hold;
    logic [SCORE_W-1:0] score;
  } blx_hop_entry_t;

  localparam blx_hop_entry_t RESET_ENTRY = '{member: 1'b1, hold: '0, score: '0};

  // Proposal snapshot, high word
  typedef struct packed {
    logic [CHANGE_COUNT_W-1:0] change_count;
    logic [1:0]                reserved_high;
    logic [SET_SIZE_W-1:0]     size;
    logic [SET_W-33:0]         set_high;
  } blx_snapshot_high_t;

  // ceil(2^20 / n), so that a sum of n equal errors gives the error back exactly
  function automatic logic [RECIP_W-1:0] blx_badness_recip(input logic [SYMBOL_COUNT_W-1:0] n);
    case (n)
      4'd1:    return 21'd1048576;
      4'd2:    return 21'd524288;
      4'd3:    return 21'd349526;
      4'd4:    return 21'd262144;
      4'd5:    return 21'd209716;
      4'd6:    return 21'd174763;
      4'd7:    return 21'd149797;
      4'd8:    return 21'd131072;
      4'd9:    return 21'd116509;
      4'd10:   return 21'd104858;
      4'd11:   return 21'd95326;
      4'd12:   return 21'd87382;
      4'd13:   return 21'd80660;
      4'd14:   return 21'd74899;
      default: return '0;
    endcase
  endfunction

endpackage
