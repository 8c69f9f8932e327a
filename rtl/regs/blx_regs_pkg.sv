// Register map, field layouts and statistics types of the register file
package blx_regs_pkg;
  import blx_pkg::*;

  localparam int BYTE_OFFSET_W = 2;
  localparam int WORD_ADDR_W = AXIL_ADDR_W - BYTE_OFFSET_W;
  localparam int PAGE_REG_W = 4;
  localparam int GLOBAL_WORD_W = 6;
  localparam int BYTE_W = 8;
  localparam int STROBE_W = AXIL_DATA_W / BYTE_W;
  localparam int RESP_W = 2;
  localparam int PROT_W = 3;
  localparam int QUALITY_W = 16;

  // Identification
  localparam logic [AXIL_DATA_W-1:0] BLX_ID_VALUE = 32'h424C_5852;
  localparam logic [AXIL_DATA_W-1:0] BLX_VERSION_VALUE = 32'h0001_0000;

  // Global page, byte offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRATCH = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_GLOBAL_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_SUMMARY = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCORE_SELECT = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCORE_DATA = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAMPLE_COUNT = 12'h080;

  // Erasure page, one word per link in each array
  localparam logic [AXIL_ADDR_W-1:0] REG_ERASE_ACTIVE = 12'h900;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERASE_COUNT = 12'h980;

  // Hop-set page, one word per link in each array
  localparam logic [AXIL_ADDR_W-1:0] REG_HOPSET_CFG = 12'hA00;
  localparam logic [AXIL_ADDR_W-1:0] REG_HOPSET_LEVEL = 12'hA80;
  localparam logic [AXIL_ADDR_W-1:0] REG_HOPSET_RETURN = 12'hB00;
  localparam logic [AXIL_ADDR_W-1:0] REG_NEXT_SET_LO = 12'hB80;
  localparam logic [AXIL_ADDR_W-1:0] REG_NEXT_SET_ARM = 12'hC00;
  localparam logic [AXIL_ADDR_W-1:0] REG_START_SET_LO = 12'hC80;
  localparam logic [AXIL_ADDR_W-1:0] REG_START_SET_HI = 12'hD00;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACTIVE_SET_LO = 12'hD80;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACTIVE_SET_HI = 12'hE00;
  localparam logic [AXIL_ADDR_W-1:0] REG_PROPOSAL_LO = 12'hE80;
  localparam logic [AXIL_ADDR_W-1:0] REG_PROPOSAL_HI = 12'hF00;

  // Link pages
  localparam logic [AXIL_ADDR_W-1:0] LINK_PAGE_BASE = 12'h100;
  localparam int LINK_PAGE_STRIDE = 'h40;
  localparam int LINK_PAGE_FIRST = int'(LINK_PAGE_BASE) / LINK_PAGE_STRIDE;

  // Link page registers, word index within the page
  typedef enum logic [PAGE_REG_W-1:0] {
    LREG_CFG          = 4'h0,
    LREG_GAIN         = 4'h1,
    LREG_CFG_ACTIVE   = 4'h2,
    LREG_GAIN_ACTIVE  = 4'h3,
    LREG_BOUNDARY_A   = 4'h4,
    LREG_BOUNDARY_B   = 4'h5,
    LREG_START_HOP    = 4'h6,
    LREG_SEED         = 4'h7,
    LREG_COMMAND      = 4'h8,
    LREG_STATUS       = 4'h9,
    LREG_SEARCH_COUNT = 4'hA,
    LREG_EVENT_COUNT  = 4'hB,
    LREG_QUALITY      = 4'hC,
    LREG_IRQ_STATUS   = 4'hD,
    LREG_IRQ_ENABLE   = 4'hE,
    LREG_ERASE_CFG    = 4'hF
  } blx_link_reg_e;

  // Configuration reset values
  localparam logic [2:0] SMOOTH_SHIFT_RESET = 3'd2;
  localparam logic [3:0] MISS_LIMIT_RESET = 4'd4;
  localparam logic [7:0] ACQ_THRESHOLD_RESET = 8'h66;
  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(1 << GAIN_FRAC);
  localparam logic [ERASE_SHIFT_W-1:0] ERASE_BIN_SHIFT_RESET = ERASE_SHIFT_W'(4);
  localparam logic [ERASE_SHIFT_W-1:0] ERASE_BURST_SHIFT_RESET = ERASE_SHIFT_W'(3);
  localparam logic [TRACK_SHIFT_W-1:0] TRACK_SHIFT_RESET = TRACK_SHIFT_W'(0);

  localparam blx_link_cfg_t CFG_RESET = '{
      mod16: 1'b0,
      smooth_en: 1'b0,
      smooth_shift: SMOOTH_SHIFT_RESET,
      gain_a: GAIN_RESET,
      gain_b: GAIN_RESET,
      acq_threshold: ACQ_THRESHOLD_RESET,
      miss_limit: MISS_LIMIT_RESET,
      erase_en: 1'b0,
      erase_bin_shift: ERASE_BIN_SHIFT_RESET,
      erase_burst_shift: ERASE_BURST_SHIFT_RESET,
      track_en: 1'b0,
      track_shift: TRACK_SHIFT_RESET
  };

  // Interrupt causes, bit order of IRQ_STATUS and IRQ_ENABLE
  localparam int NUM_IRQ_CAUSES = 8;

  typedef struct packed {
    logic proposal_change;
    logic set_refused;
    logic burst;
    logic skew_error;
    logic retune_late;
    logic dropped;
    logic went_cold;
    logic search_miss;
  } blx_irq_causes_t;

  // Statistics of one link
  localparam int STAT_COUNT_W = 16;
  localparam int EVM_FRAC = 4;
  localparam int EVM_SHIFT = 4;
  localparam int EVM_STATE_W = QUALITY_W + EVM_FRAC;

  typedef struct packed {
    logic [STAT_COUNT_W-1:0] search_hits;
    logic [STAT_COUNT_W-1:0] search_misses;
    logic [STAT_COUNT_W-1:0] dropped;
    logic [STAT_COUNT_W-1:0] retunes_late;
    logic [QUALITY_W-1:0]    snr;
    logic [QUALITY_W-1:0]    evm;
    logic [STAT_COUNT_W-1:0] erased_bins;
    logic [STAT_COUNT_W-1:0] bursts;
  } blx_link_stats_t;

  // Register words with their fields
  typedef struct packed {
    logic                     reserved_track;
    logic [TRACK_SHIFT_W-1:0] track_shift;
    logic [2:0]               reserved_enable;
    logic                     track_en;
    logic [7:0]               acq_threshold;
    logic [3:0]               reserved_miss;
    logic [3:0]               miss_limit;
    logic                     reserved_shift;
    logic [2:0]               smooth_shift;
    logic [1:0]               reserved_low;
    logic                     smooth_en;
    logic                     mod16;
  } blx_cfg_word_t;

  typedef struct packed {
    logic [AXIL_DATA_W-12:0]  reserved_high;
    logic [ERASE_SHIFT_W-1:0] erase_burst_shift;
    logic                     reserved_burst;
    logic [ERASE_SHIFT_W-1:0] erase_bin_shift;
    logic [2:0]               reserved_low;
    logic                     erase_en;
  } blx_erase_word_t;

  typedef struct packed {
    logic [AXIL_DATA_W/2-GAIN_W-1:0] reserved_high;
    logic [GAIN_W-1:0]               gain_b;
    logic [AXIL_DATA_W/2-GAIN_W-1:0] reserved_low;
    logic [GAIN_W-1:0]               gain_a;
  } blx_gain_word_t;

  typedef struct packed {
    logic [AXIL_DATA_W-11:0] reserved;
    logic [1:0]              antennas;
    logic [7:0]              links;
  } blx_build_word_t;

  typedef struct packed {
    logic [HOP_W-1:0]   hop;
    logic [3:0]         reserved_epoch;
    logic [EPOCH_W-1:0] epoch;
    logic               reserved_flags;
    logic               busy;
    logic               trk_locked;
    logic               skew_error;
    logic               cold;
    logic               locked;
    logic               running;
    logic               idle;
  } blx_status_word_t;

  // Each configuration word holds only part of the set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic blx_cfg_word_t blx_cfg_word(input blx_link_cfg_t cfg);
    blx_cfg_word_t word;
    word = '0;
    word.mod16 = cfg.mod16;
    word.smooth_en = cfg.smooth_en;
    word.smooth_shift = cfg.smooth_shift;
    word.miss_limit = cfg.miss_limit;
    word.acq_threshold = cfg.acq_threshold;
    word.track_en = cfg.track_en;
    word.track_shift = cfg.track_shift;
    return word;
  endfunction

  function automatic blx_gain_word_t blx_gain_word(input blx_link_cfg_t cfg);
    blx_gain_word_t word;
    word = '0;
    word.gain_a = cfg.gain_a;
    word.gain_b = cfg.gain_b;
    return word;
  endfunction

  function automatic blx_erase_word_t blx_erase_word(input blx_link_cfg_t cfg);
    blx_erase_word_t word;
    word = '0;
    word.erase_en = cfg.erase_en;
    word.erase_bin_shift = cfg.erase_bin_shift;
    word.erase_burst_shift = cfg.erase_burst_shift;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Read decode. The register file registers it with the read address, so the read cycle's data
  // path starts from one-hot selects. A word is selected by its group's flag, with page_link and
  // page_reg together in the link pages, and with the low five address bits (index) in the
  // per-link and per-stream arrays. Every flag is clear in a link page and page_link is clear
  // outside one, so one word at most is selected. error is the answer of every address but
  // SCORE_DATA, whose answer depends on SCORE_SELECT in the read cycle.
  localparam int NUM_PAGE_REGS = 2 ** PAGE_REG_W;

  typedef struct packed {
    logic                     error;
    logic [MAX_LINKS-1:0]     page_link;
    logic [NUM_PAGE_REGS-1:0] page_reg;
    logic [MAX_LINKS-1:0]     index;
    logic                     id;
    logic                     version;
    logic                     build;
    logic                     scratch;
    logic                     global_status;
    logic                     irq_summary;
    logic                     sample_count;
    logic                     score_select;
    logic                     score_data;
    logic                     erase_active;
    logic                     erase_count;
    logic                     hopset_cfg;
    logic                     hopset_level;
    logic                     hopset_return;
    logic                     next_low;
    logic                     next_arm;
    logic                     start_low;
    logic                     start_high;
    logic                     active_low;
    logic                     active_high;
    logic                     proposal;
  } blx_read_sel_t;

  function automatic blx_read_sel_t blx_read_decode(input logic [WORD_ADDR_W-1:0] addr,
                                                    input int num_links);
    localparam int PAGE_INDEX_W = WORD_ADDR_W - PAGE_REG_W;
    localparam int ARRAY_W = WORD_ADDR_W - LINK_W;
    localparam int ARRAY_LSB = BYTE_OFFSET_W + LINK_W;
    blx_read_sel_t sel;
    logic [PAGE_INDEX_W-1:0] page;
    logic [ARRAY_W-1:0] array;
    logic [LINK_W-1:0] index;
    logic present;
    logic in_links;

    page = addr[WORD_ADDR_W-1:PAGE_REG_W];
    array = addr[WORD_ADDR_W-1:LINK_W];
    index = addr[LINK_W-1:0];
    present = {1'b0, index} < (LINK_W + 1)'(num_links);
    in_links = (page >= PAGE_INDEX_W'(LINK_PAGE_FIRST)) &&
        (page < PAGE_INDEX_W'(LINK_PAGE_FIRST + num_links));

    sel = '0;
    sel.index[index] = 1'b1;
    sel.page_reg[addr[PAGE_REG_W-1:0]] = 1'b1;

    // Hop-set quality words, two of them in the global page
    if (addr == REG_SCORE_SELECT[AXIL_ADDR_W-1:BYTE_OFFSET_W]) begin
      sel.score_select = 1'b1;
    end else if (addr == REG_SCORE_DATA[AXIL_ADDR_W-1:BYTE_OFFSET_W]) begin
      sel.score_data = 1'b1;
    end else if (array == REG_HOPSET_CFG[AXIL_ADDR_W-1:ARRAY_LSB]) begin
      sel.hopset_cfg = 1'b1;
      sel.error = !present;
    end else if (array == REG_HOPSET_LEVEL[AXIL_ADDR_W-1:ARRAY_LSB]) begin
      sel.hopset_level = 1'b1;
      sel.error = !present;
    end else if (array == REG_HOPSET_RETURN[AXIL_ADDR_W-1:ARRAY_LSB]) begin
      sel.hopset_return = 1'b1;
      sel.error = !present;
    end else if ((array == REG_PROPOSAL_LO[AXIL_ADDR_W-1:ARRAY_LSB]) ||
                 (array == REG_PROPOSAL_HI[AXIL_ADDR_W-1:ARRAY_LSB])) begin
      sel.proposal = 1'b1;
      sel.error = !present;

      // Global page, the sample counts in its upper half
    end else if (addr[WORD_ADDR_W-1:GLOBAL_WORD_W] == '0) begin
      if (addr[STREAM_W] == REG_SAMPLE_COUNT[BYTE_OFFSET_W+STREAM_W]) begin
        sel.sample_count = 1'b1;
      end else begin
        unique case (addr[STREAM_W-1:0])
          REG_ID[BYTE_OFFSET_W+:STREAM_W]:            sel.id = 1'b1;
          REG_VERSION[BYTE_OFFSET_W+:STREAM_W]:       sel.version = 1'b1;
          REG_BUILD[BYTE_OFFSET_W+:STREAM_W]:         sel.build = 1'b1;
          REG_SCRATCH[BYTE_OFFSET_W+:STREAM_W]:       sel.scratch = 1'b1;
          REG_GLOBAL_STATUS[BYTE_OFFSET_W+:STREAM_W]: sel.global_status = 1'b1;
          REG_IRQ_SUMMARY[BYTE_OFFSET_W+:STREAM_W]:   sel.irq_summary = 1'b1;
          default:                                    sel.error = 1'b1;
        endcase
      end

      // Erasure page, the active settings in its lower half and the counters in its upper half
    end else if (addr[WORD_ADDR_W-1:LINK_W+1] == REG_ERASE_ACTIVE[AXIL_ADDR_W-1:ARRAY_LSB+1]) begin
      sel.erase_count = addr[LINK_W] == REG_ERASE_COUNT[ARRAY_LSB];
      sel.erase_active = !sel.erase_count;
      sel.error = !present;

      // Set registers of the hop-set page
    end else if (present && (array == REG_NEXT_SET_LO[AXIL_ADDR_W-1:ARRAY_LSB])) begin
      sel.next_low = 1'b1;
    end else if (present && (array == REG_NEXT_SET_ARM[AXIL_ADDR_W-1:ARRAY_LSB])) begin
      sel.next_arm = 1'b1;
    end else if (present && (array == REG_START_SET_LO[AXIL_ADDR_W-1:ARRAY_LSB])) begin
      sel.start_low = 1'b1;
    end else if (present && (array == REG_START_SET_HI[AXIL_ADDR_W-1:ARRAY_LSB])) begin
      sel.start_high = 1'b1;
    end else if (present && (array == REG_ACTIVE_SET_LO[AXIL_ADDR_W-1:ARRAY_LSB])) begin
      sel.active_low = 1'b1;
    end else if (present && (array == REG_ACTIVE_SET_HI[AXIL_ADDR_W-1:ARRAY_LSB])) begin
      sel.active_high = 1'b1;

      // Link pages
    end else if (in_links) begin
      sel.page_link[LINK_W'(page-PAGE_INDEX_W'(LINK_PAGE_FIRST))] = 1'b1;
    end else begin
      sel.error = 1'b1;
    end
    return sel;
  endfunction

  function automatic logic [AXIL_DATA_W-1:0] blx_strobe_mask(input logic [STROBE_W-1:0] strobe);
    logic [AXIL_DATA_W-1:0] mask;
    for (int lane = 0; lane < STROBE_W; lane++) begin
      mask[BYTE_W*lane+:BYTE_W] = {BYTE_W{strobe[lane]}};
    end
    return mask;
  endfunction

endpackage
