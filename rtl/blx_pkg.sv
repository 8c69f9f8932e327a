// Shared parameters, types and the structs passed between units
package blx_pkg;

  // Streams and links
  localparam int NUM_STREAMS = 32;
  localparam int STREAM_W = 5;
  localparam int MAX_LINKS = 32;
  localparam int LINK_W = 5;
  localparam int MAX_ANTENNAS = 2;

  // Samples and the sample buffer
  localparam int SAMPLE_W = 12;
  localparam int IQ_W = 2 * SAMPLE_W;
  localparam int TILE_DEPTH = 128;
  localparam int TILE_ADDR_W = 7;
  localparam int COUNT_W = 32;
  localparam int SAMPLE_DATA_W = 32;

  // Slot numerology
  localparam int FFT_LEN = 32;
  localparam int CP_LEN = 8;
  localparam int SYMBOL_LEN = 40;
  localparam int SLOT_SYMBOLS = 16;
  localparam int SLOT_LEN = 640;
  localparam int NUM_DATA_SYMBOLS = 14;
  localparam int POS_W = 10;
  localparam int SYMBOL_W = 4;
  localparam int HOP_W = 16;
  localparam int EPOCH_W = 4;
  localparam int NUM_FREQS = 40;
  localparam int FREQ_W = 6;
  localparam int SEED_W = 32;

  // Slot positions, relative to the slot's first sample
  localparam int SYNC_WIN_FIRST_POS = 32;
  localparam int SYNC_WIN_LAST_POS = 95;
  localparam int SYNC_WIN_LEN = 64;
  localparam int DATA0_LAST_POS = 119;
  localparam int FFT_BACKOFF = 2;

  // Timing offsets and fine timing
  localparam int OFFSET_W = 6;
  localparam int MAX_OFFSET = 16;
  localparam int NUM_LAGS = 33;
  localparam int SHIFT_W = 3;
  localparam int MAX_SHIFT = 2;
  localparam int SHIFT_STEP_W = 2;
  localparam int CP_BEAT_INDEX_W = 5;

  // Input rate and skew limits, in samples
  localparam int MIN_CYCLES_PER_SAMPLE = 64;
  localparam int BURST_SAMPLES = 8;
  localparam int SKEW_MAX = 8;
  localparam int INTACT_MARGIN = 16;

  // NCO and CFO
  localparam int PHASE_W = 24;
  localparam int CFO_W = 24;
  localparam int HYP_W = 3;
  localparam int GAIN_W = 12;
  localparam int GAIN_FRAC = 8;

  // FFT and bins
  localparam int RAW_BIN_W = 18;
  localparam int BIN_W = 16;
  localparam int EXP_W = 3;
  localparam int BIN_IDX_W = 5;
  localparam int NUM_USED = 24;
  localparam int NUM_PILOTS = 4;
  localparam int NUM_DATA_BINS = 20;
  localparam int NUM_NULLS = 8;

  // Equalized bins
  localparam int EQ_W = 16;
  localparam int CSI_W = 16;

  // LLR output
  localparam int LLR_W = 6;
  localparam int LLRS_PER_BEAT = 10;
  localparam int LLR_DATA_W = 64;
  localparam int OUT_FIFO_DEPTH = 64;
  localparam int CREDIT_W = 7;
  localparam int BEATS_QPSK = 4;
  localparam int BEATS_QAM16 = 8;
  localparam int BEATS_DROPPED = 1;
  localparam int BEATS_W = 4;
  localparam int LLR_USER_W = 32;
  localparam int LLR_USER_RESERVED_W = 4;

  // Retune requests
  localparam int RETUNE_DATA_W = 32;
  localparam int RETUNE_RESERVED_W = 5;

  // Acquisition pool
  localparam int NUM_ENGINES = 4;
  localparam int ENGINE_W = 2;
  localparam int METRIC_W = 16;
  localparam int ACQ_WINDOW_LAGS = 4;
  localparam int WARM_SEARCH_CYCLES = 160;
  localparam int COLD_SEARCH_CYCLES = 300;

  // Per-link settings and statistics
  localparam int SMOOTH_SHIFT_W = 3;
  localparam int ACQ_THRESHOLD_W = 8;
  localparam int MISS_LIMIT_W = 4;
  localparam int ERASE_SHIFT_W = 3;
  localparam int ERASE_BINS_W = 5;
  localparam int TRACK_SHIFT_W = 3;
  localparam int STATS_W = 16;

  // Register interface
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int AXIL_PROT_W = 3;
  localparam int AXIL_RESP_W = 2;

  // Per-link configuration held in shadow and active registers
  typedef struct packed {
    logic                       mod16;
    logic                       smooth_en;
    logic [SMOOTH_SHIFT_W-1:0]  smooth_shift;
    logic [GAIN_W-1:0]          gain_a;
    logic [GAIN_W-1:0]          gain_b;
    logic [ACQ_THRESHOLD_W-1:0] acq_threshold;
    logic [MISS_LIMIT_W-1:0]    miss_limit;
    logic                       erase_en;
    logic [ERASE_SHIFT_W-1:0]   erase_bin_shift;
    logic [ERASE_SHIFT_W-1:0]   erase_burst_shift;
    logic                       track_en;
    logic [TRACK_SHIFT_W-1:0]   track_shift;
  } blx_link_cfg_t;

  // Command to one link, written through the register file
  typedef enum logic [1:0] {
    CMD_NONE  = 2'd0,
    CMD_START = 2'd1,
    CMD_STOP  = 2'd2,
    CMD_COLD  = 2'd3
  } blx_cmd_e;

  typedef struct packed {
    logic [LINK_W-1:0]  link;
    blx_cmd_e           cmd;
    logic [COUNT_W-1:0] boundary_a;
    logic [COUNT_W-1:0] boundary_b;
    logic [HOP_W-1:0]   hop;
    logic [SEED_W-1:0]  seed;
  } blx_cmd_t;

  // One accepted input sample, as the ingest hands it on
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [COUNT_W-1:0]  count;
  } blx_tick_t;

  // Window-closed event from the timebase to the scheduler
  typedef enum logic {
    EV_SYNC = 1'b0,
    EV_DATA = 1'b1
  } blx_event_kind_e;

  typedef struct packed {
    logic [LINK_W-1:0]   link;
    blx_event_kind_e     kind;
    logic [HOP_W-1:0]    hop;
    logic [SYMBOL_W-1:0] symbol;
    logic [EPOCH_W-1:0]  epoch;
  } blx_event_t;

  // What the timebase keeps of one hop, for the current and the previous hop of each link
  typedef struct packed {
    logic                       valid;
    logic [HOP_W-1:0]           hop;
    logic [EPOCH_W-1:0]         epoch;
    logic [FREQ_W-1:0]          freq;
    logic                       cold;
    logic [HYP_W-1:0]           cold_round;
    logic                       outcome_known;
    logic                       acq_miss;
    logic signed [OFFSET_W-1:0] offset;
    logic [COUNT_W-1:0]         slot_base_a;
    logic [COUNT_W-1:0]         slot_base_b;
    blx_link_cfg_t              cfg;
  } blx_hop_info_t;

  // Search grant from the scheduler to the pool
  typedef struct packed {
    logic [LINK_W-1:0]          link;
    logic [EPOCH_W-1:0]         epoch;
    logic [HOP_W-1:0]           hop;
    logic [FREQ_W-1:0]          freq;
    logic                       cold;
    logic [HYP_W-1:0]           cold_round;
    logic [COUNT_W-1:0]         win_start_a;
    logic [COUNT_W-1:0]         win_start_b;
    logic [GAIN_W-1:0]          gain_a;
    logic [GAIN_W-1:0]          gain_b;
    logic [ACQ_THRESHOLD_W-1:0] threshold;
    logic signed [CFO_W-1:0]    cfo_norm;
    logic                       intact;
  } blx_search_t;

  // Search outcome from the pool
  typedef struct packed {
    logic [LINK_W-1:0]          link;
    logic [EPOCH_W-1:0]         epoch;
    logic [HOP_W-1:0]           hop;
    logic [FREQ_W-1:0]          freq;
    logic                       hit;
    logic                       cold;
    logic signed [OFFSET_W-1:0] offset;
    logic signed [HYP_W-1:0]    int_cfo;
    logic signed [PHASE_W-1:0]  residual_inc;
    logic [METRIC_W-1:0]        metric;
    logic                       quiet;
  } blx_search_result_t;

  // FFT job as admitted by the scheduler
  typedef struct packed {
    logic [LINK_W-1:0]   link;
    logic [EPOCH_W-1:0]  epoch;
    logic [HOP_W-1:0]    hop;
    logic [SYMBOL_W-1:0] symbol;
    logic [FREQ_W-1:0]   freq;
    logic                first_of_hop;
    logic                acq_miss;
    blx_link_cfg_t       cfg;
    logic [COUNT_W-1:0]  win_start_a;
    logic [COUNT_W-1:0]  win_start_b;
  } blx_job_t;

  // FFT job after tracking has added its terms at grant
  typedef struct packed {
    blx_job_t                       job;
    logic signed [SHIFT_W-1:0]      shift;
    logic signed [SHIFT_STEP_W-1:0] shift_step;
    logic [PHASE_W-1:0]             nco_phase;
    logic [PHASE_W-1:0]             nco_inc;
    logic                           lost;
  } blx_fft_job_t;

  // Tile read request, one client each. A tile word holds Q in [23:12] and I in [11:0].
  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    logic [TILE_ADDR_W-1:0] addr;
  } blx_tile_req_t;

  // Raw core output bin, captured for estimation
  typedef struct packed {
    logic [BIN_IDX_W-1:0]        bin;
    logic signed [RAW_BIN_W-1:0] re;
    logic signed [RAW_BIN_W-1:0] im;
  } blx_raw_bin_t;

  // Data bin as a mantissa of the symbol's block exponent
  typedef struct packed {
    logic [BIN_IDX_W-1:0]    bin;
    logic signed [BIN_W-1:0] re;
    logic signed [BIN_W-1:0] im;
  } blx_bin_t;

  // Cyclic-prefix samples from the FFT feed to tracking
  typedef struct packed {
    logic [LINK_W-1:0]          link;
    logic [EPOCH_W-1:0]         epoch;
    logic [HOP_W-1:0]           hop;
    logic                       antenna;
    logic [CP_BEAT_INDEX_W-1:0] index;
    logic [IQ_W-1:0] sample;
    logic                       last;
    logic                       lost;
  } blx_cp_beat_t;

  // Common-phase measurement from the estimator to tracking
  typedef struct packed {
    logic [LINK_W-1:0]       link;
    logic [EPOCH_W-1:0]      epoch;
    logic [HOP_W-1:0]        hop;
    logic [SYMBOL_W-1:0]     symbol;
    logic                    first_of_hop;
    logic signed [BIN_W-1:0] corr_re;
    logic signed [BIN_W-1:0] corr_im;
    logic                    burst;
  } blx_cpe_t;

  // Per-symbol header that travels with the equalized bins
  typedef struct packed {
    logic [LINK_W-1:0]   link;
    logic [EPOCH_W-1:0]  epoch;
    logic [HOP_W-1:0]    hop;
    logic [SYMBOL_W-1:0] symbol;
    logic                mod16;
    logic                acq_miss;
    logic                lost;
  } blx_sym_hdr_t;

  // Equalized data bin with its channel-state weight
  typedef struct packed {
    logic signed [EQ_W-1:0] re;
    logic signed [EQ_W-1:0] im;
    logic [CSI_W-1:0]       csi;
    logic                   erased;
  } blx_eq_bin_t;

  // Dropped symbol, written straight into the output FIFO
  typedef struct packed {
    logic [LINK_W-1:0]   link;
    logic [EPOCH_W-1:0]  epoch;
    logic [HOP_W-1:0]    hop;
    logic [SYMBOL_W-1:0] symbol;
  } blx_drop_t;

  // LLR stream TUSER
  typedef struct packed {
    logic [LLR_USER_RESERVED_W-1:0] reserved;
    logic                           dropped;
    logic                           acq_miss;
    logic                           mod16;
    logic [HOP_W-1:0]               hop;
    logic [SYMBOL_W-1:0]            symbol;
    logic [LINK_W-1:0]              link;
  } blx_llr_user_t;

  // Retune request payload
  typedef struct packed {
    logic [RETUNE_RESERVED_W-1:0] reserved;
    logic [HOP_W-1:0] hop;
    logic [FREQ_W-1:0] freq;
    logic [LINK_W-1:0] link;
  } blx_retune_t;

  // Per-link events for statistics and interrupts
  typedef struct packed {
    logic search_hit;
    logic search_miss;
    logic went_cold;
    logic dropped;
    logic retune_late;
    logic skew_error;
  } blx_link_events_t;

  // Per-link status shown in the register file
  typedef struct packed {
    logic               idle;
    logic               running;
    logic               locked;
    logic               cold;
    logic               skew_error;
    logic [EPOCH_W-1:0] epoch;
    logic [HOP_W-1:0]   hop;
  } blx_link_status_t;

  // Beats a symbol takes in the output FIFO
  function automatic logic [BEATS_W-1:0] blx_beats(input logic mod16);
    return mod16 ? BEATS_W'(BEATS_QAM16) : BEATS_W'(BEATS_QPSK);
  endfunction

endpackage
