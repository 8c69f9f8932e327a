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
  localparam logic [AXIL_ADDR_W-1:0] REG_SAMPLE_COUNT = 12'h080;

  // Erasure page, one word per link in each array
  localparam logic [AXIL_ADDR_W-1:0] REG_ERASE_ACTIVE = 12'h900;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERASE_COUNT = 12'h980;

  // Hop-set page, one word per link in each array
  localparam logic [AXIL_ADDR_W-1:0] REG_NEXT_SET_LO = 12'hB80;
  localparam logic [AXIL_ADDR_W-1:0] REG_NEXT_SET_ARM = 12'hC00;
  localparam logic [AXIL_ADDR_W-1:0] REG_START_SET_LO = 12'hC80;
  localparam logic [AXIL_ADDR_W-1:0] REG_START_SET_HI = 12'hD00;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACTIVE_SET_LO = 12'hD80;
  localparam logic [AXIL_ADDR_W-1:0] REG_ACTIVE_SET_HI = 12'hE00;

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
  localparam int NUM_IRQ_CAUSES = 7;

  typedef struct packed {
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

  function automatic logic [AXIL_DATA_W-1:0] blx_strobe_mask(input logic [STROBE_W-1:0] strobe);
    logic [AXIL_DATA_W-1:0] mask;
    for (int lane = 0; lane < STROBE_W; lane++) begin
      mask[BYTE_W*lane+:BYTE_W] = {BYTE_W{strobe[lane]}};
    end
    return mask;
  endfunction

endpackage
