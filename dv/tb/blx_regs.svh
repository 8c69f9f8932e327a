// CFG and GAIN settings of one link. A field group that a test does not vary keeps the value
// given to follow().
class blx_link_settings;
  rand bit mod16;
  rand bit smooth_en;
  rand bit [2:0] smooth_shift;
  rand bit [3:0] miss_limit;
  rand bit [7:0] acq_threshold;
  rand bit [GAIN_W-1:0] gain_a;
  rand bit [GAIN_W-1:0] gain_b;
  rand bit erase_en;
  rand bit [ERASE_SHIFT_W-1:0] erase_bin_shift;
  rand bit [ERASE_SHIFT_W-1:0] erase_burst_shift;

  // Channel tracking is set per run, never drawn
  bit track_en;
  bit [TRACK_SHIFT_W-1:0] track_shift = TRACK_SHIFT_W'(0);

  bit keep_mod;
  bit keep_smoothing;
  bit keep_acq;
  bit keep_gains;
  bit keep_erase;
  int now_mod16;
  int now_smooth_en;
  int now_smooth_shift;
  int now_miss_limit;
  int now_acq_threshold;
  int now_gain_a;
  int now_gain_b;
  int now_erase_en;
  int now_erase_bin_shift;
  int now_erase_burst_shift;

  // Shifts past 4 are valid, but the pilot estimate then lags the phase loop for most of a hop
  // after a cold search, so the sign check would no longer hold. Gains stay within 0.75 to 1.5.
  constraint c_mod {keep_mod -> mod16 == now_mod16;}
  constraint c_smoothing {
    keep_smoothing -> smooth_en == now_smooth_en && smooth_shift == now_smooth_shift;
    !keep_smoothing -> smooth_shift inside {[1 : 4]};
  }
  constraint c_acq {
    keep_acq -> miss_limit == now_miss_limit && acq_threshold == now_acq_threshold;
    // Thresholds up to the reset value, the range scaled with it from 104 to 124
    !keep_acq -> miss_limit inside {[0 : 8]} && acq_threshold inside {[86 : 102]};
  }
  constraint c_gains {
    keep_gains -> gain_a == now_gain_a && gain_b == now_gain_b;
    !keep_gains -> gain_a inside {[12'h0C0 : 12'h180]} && gain_b inside {[12'h0C0 : 12'h180]};
  }
  constraint c_erase {
    keep_erase -> erase_en == now_erase_en && erase_bin_shift == now_erase_bin_shift &&
        erase_burst_shift == now_erase_burst_shift;
  }

  function void follow(blx_link_cfg_t settings);
    now_mod16 = settings.mod16;
    now_smooth_en = settings.smooth_en;
    now_smooth_shift = settings.smooth_shift;
    now_miss_limit = settings.miss_limit;
    now_acq_threshold = settings.acq_threshold;
    now_gain_a = settings.gain_a;
    now_gain_b = settings.gain_b;
    now_erase_en = settings.erase_en;
    now_erase_bin_shift = settings.erase_bin_shift;
    now_erase_burst_shift = settings.erase_burst_shift;
    track_en = settings.track_en;
    track_shift = settings.track_shift;
    keep_mod = 1;
    keep_smoothing = 1;
    keep_acq = 1;
    keep_gains = 1;
    keep_erase = 1;
  endfunction

  function blx_link_cfg_t value();
    blx_link_cfg_t settings;
    settings = '0;
    settings.mod16 = mod16;
    settings.smooth_en = smooth_en;
    settings.smooth_shift = smooth_shift;
    settings.miss_limit = miss_limit;
    settings.acq_threshold = acq_threshold;
    settings.gain_a = gain_a;
    settings.gain_b = gain_b;
    settings.erase_en = erase_en;
    settings.erase_bin_shift = erase_bin_shift;
    settings.erase_burst_shift = erase_burst_shift;
    settings.track_en = track_en;
    settings.track_shift = track_shift;
    return settings;
  endfunction
endclass

// Arguments of a start, and how long a test waits before it
class blx_start_args;
  rand bit [HOP_W-1:0] hop;
  rand bit [SEED_W-1:0] seed;
  rand int delay_cycles;
  constraint c_delay {delay_cycles inside {[0 : 20000]};}
endclass

// Where in a hop a register access is issued: a slot position, also counted from the hop's
// apply point, which the test sets once the hop's offset is known. A near landing takes
// near_pct percent of the draws. It is rolled and placed in post_randomize, because Verilator's
// solver keeps the share neither of a conditional constraint nor of a constrained roll, so a
// near landing ignores a range that the caller gives the position.
class blx_landing;
  rand int position;
  rand int near_offset;
  int near_roll;
  int from_apply;
  int apply_pos;
  int near_pct;

  constraint c_position {
    position inside {[SYNC_WIN_FIRST_POS : NOMINAL_SLOT_LEN + 2 * MAX_OFFSET]};
  }
  constraint c_near {near_offset inside {[-2 : 2]};}

  function new();
    apply_pos = NOMINAL_SLOT_LEN - 1;
  endfunction

  function void post_randomize();
    near_roll = $urandom_range(99, 0);
    if (near_roll < near_pct) position = apply_pos + near_offset;
    from_apply = position - apply_pos;
  endfunction
endclass

// Timing of an asynchronous reset
class blx_reset_draw;
  rand int low_cycles;
  rand int assert_ps;
  constraint c_low {low_cycles inside {[2 : 20]};}
  constraint c_assert {assert_ps inside {[100 : 900]};}
endclass

// Register access by name, on the AXI4-Lite driver
class blx_regs;
  blx_axil_driver axil;
  blx_tb_cfg cfg;
  rand bit [AXIL_DATA_W-1:0] probe_data;

  // Global page
  localparam bit [AXIL_ADDR_W-1:0] ID = 12'h000;
  localparam bit [AXIL_ADDR_W-1:0] VERSION = 12'h004;
  localparam bit [AXIL_ADDR_W-1:0] BUILD = 12'h008;
  localparam bit [AXIL_ADDR_W-1:0] SCRATCH = 12'h00C;
  localparam bit [AXIL_ADDR_W-1:0] GLOBAL_STATUS = 12'h010;
  localparam bit [AXIL_ADDR_W-1:0] IRQ_SUMMARY = 12'h014;
  localparam bit [AXIL_ADDR_W-1:0] SAMPLE_COUNT = 12'h080;
  localparam bit [AXIL_DATA_W-1:0] ID_VALUE = 32'h424C_5852;

  // Link page
  localparam bit [AXIL_ADDR_W-1:0] LINK_PAGE = 12'h100;
  localparam int LINK_STRIDE = 'h40;
  localparam bit [AXIL_ADDR_W-1:0] CFG = 12'h00;
  localparam bit [AXIL_ADDR_W-1:0] GAIN = 12'h04;
  localparam bit [AXIL_ADDR_W-1:0] CFG_ACTIVE = 12'h08;
  localparam bit [AXIL_ADDR_W-1:0] GAIN_ACTIVE = 12'h0C;
  localparam bit [AXIL_ADDR_W-1:0] BOUNDARY_A = 12'h10;
  localparam bit [AXIL_ADDR_W-1:0] BOUNDARY_B = 12'h14;
  localparam bit [AXIL_ADDR_W-1:0] START_HOP = 12'h18;
  localparam bit [AXIL_ADDR_W-1:0] SEED = 12'h1C;
  localparam bit [AXIL_ADDR_W-1:0] COMMAND = 12'h20;
  localparam bit [AXIL_ADDR_W-1:0] STATUS = 12'h24;
  localparam bit [AXIL_ADDR_W-1:0] SEARCH_COUNT = 12'h28;
  localparam bit [AXIL_ADDR_W-1:0] EVENT_COUNT = 12'h2C;
  localparam bit [AXIL_ADDR_W-1:0] QUALITY = 12'h30;
  localparam bit [AXIL_ADDR_W-1:0] IRQ_STATUS = 12'h34;
  localparam bit [AXIL_ADDR_W-1:0] IRQ_ENABLE = 12'h38;
  localparam bit [AXIL_ADDR_W-1:0] ERASE_CFG = 12'h3C;

  // Erasure page, one word per link in each array
  localparam bit [AXIL_ADDR_W-1:0] ERASE_ACTIVE = 12'h900;
  localparam bit [AXIL_ADDR_W-1:0] ERASE_COUNT = 12'h980;

  // Hop-set arrays of the active set, the arm and the start set
  localparam bit [AXIL_ADDR_W-1:0] NEXT_SET_LO = 12'hB80;
  localparam bit [AXIL_ADDR_W-1:0] NEXT_SET_ARM = 12'hC00;
  localparam bit [AXIL_ADDR_W-1:0] START_SET_LO = 12'hC80;
  localparam bit [AXIL_ADDR_W-1:0] START_SET_HI = 12'hD00;
  localparam bit [AXIL_ADDR_W-1:0] ACTIVE_SET_LO = 12'hD80;
  localparam bit [AXIL_ADDR_W-1:0] ACTIVE_SET_HI = 12'hE00;

  localparam int STATUS_IDLE = 0;
  localparam int STATUS_RUNNING = 1;
  localparam int STATUS_SKEW_ERROR = 4;
  localparam int STATUS_BUSY = 6;
  localparam int IRQ_DROPPED = 2;
  localparam int IRQ_RETUNE_LATE = 3;
  localparam int IRQ_SKEW_ERROR = 4;
  localparam int IRQ_BURST = 5;
  localparam int IRQ_SET_REFUSED = 6;

  function new(blx_axil_driver axil, blx_tb_cfg cfg);
    this.axil = axil;
    this.cfg  = cfg;
  endfunction

  static function bit [AXIL_ADDR_W-1:0] link_reg(int link, bit [AXIL_ADDR_W-1:0] offset);
    return LINK_PAGE + AXIL_ADDR_W'(LINK_STRIDE * link) + offset;
  endfunction

  static function bit [AXIL_DATA_W-1:0] cfg_word(blx_link_cfg_t settings);
    bit [AXIL_DATA_W-1:0] word;
    word = '0;
    word[0] = settings.mod16;
    word[1] = settings.smooth_en;
    word[6:4] = settings.smooth_shift;
    word[11:8] = settings.miss_limit;
    word[23:16] = settings.acq_threshold;
    word[24] = settings.track_en;
    word[30:28] = settings.track_shift;
    return word;
  endfunction

  static function bit [AXIL_DATA_W-1:0] erase_word(blx_link_cfg_t settings);
    bit [AXIL_DATA_W-1:0] word;
    word = '0;
    word[0] = settings.erase_en;
    word[6:4] = settings.erase_bin_shift;
    word[10:8] = settings.erase_burst_shift;
    return word;
  endfunction

  static function bit [AXIL_ADDR_W-1:0] erase_reg(bit [AXIL_ADDR_W-1:0] array, int link);
    return array + AXIL_ADDR_W'(4 * link);
  endfunction

  static function bit [AXIL_DATA_W-1:0] gain_word(blx_link_cfg_t settings);
    bit [AXIL_DATA_W-1:0] word;
    word = '0;
    word[11:0] = settings.gain_a;
    word[27:16] = settings.gain_b;
    return word;
  endfunction

  function int start_margin();
    return 24;
  endfunction

  function bit [AXIL_ADDR_W-1:0] id_addr();
    return ID;
  endfunction

  function bit [AXIL_DATA_W-1:0] id_value();
    return ID_VALUE;
  endfunction

  // The two words may land on different sides of an apply point, so each has its own hook
  task write_link_cfg(int link, blx_link_cfg_t settings, output bit [1:0] resp,
                      input blx_write_hook cfg_hook = null, input blx_write_hook gain_hook = null);
    bit [1:0] gain_resp;
    axil.write(link_reg(link, CFG), cfg_word(settings), resp, cfg_hook);
    axil.write(link_reg(link, GAIN), gain_word(settings), gain_resp, gain_hook);
    if (resp == 2'b00) resp = gain_resp;
  endtask

  task write_erase_cfg(int link, blx_link_cfg_t settings, output bit [1:0] resp,
                       input blx_write_hook hook = null);
    axil.write(link_reg(link, ERASE_CFG), erase_word(settings), resp, hook);
  endtask

  // Erased bins by the bin test and burst symbols of a link
  task read_erase_count(int link, output int erased, output int bursts, output bit [1:0] resp);
    bit [AXIL_DATA_W-1:0] word;
    axil.read(erase_reg(ERASE_COUNT, link), word, resp);
    erased = int'(word[15:0]);
    bursts = int'(word[31:16]);
  endtask

  task start(int link, bit [COUNT_W-1:0] boundary_a, bit [COUNT_W-1:0] boundary_b,
             bit [HOP_W-1:0] hop, bit [SEED_W-1:0] seed, output bit [1:0] resp);
    bit [1:0] each[5];
    axil.write(link_reg(link, BOUNDARY_A), boundary_a, each[0]);
    axil.write(link_reg(link, BOUNDARY_B), boundary_b, each[1]);
    axil.write(link_reg(link, START_HOP), 32'(hop), each[2]);
    axil.write(link_reg(link, SEED), seed, each[3]);
    axil.write(link_reg(link, COMMAND), 32'(CMD_START), each[4]);
    resp = 2'b00;
    foreach (each[i]) if (each[i] != 2'b00) resp = each[i];
  endtask

  // The set that the next start of the link loads
  task write_start_set(int link, bit [NUM_FREQS-1:0] set, output bit [1:0] resp);
    bit [1:0] each[2];
    axil.write(erase_reg(START_SET_LO, link), set[31:0], each[0]);
    axil.write(erase_reg(START_SET_HI, link), 32'(set[NUM_FREQS-1:32]), each[1]);
    resp = (each[0] != 2'b00) ? each[0] : each[1];
  endtask

  // An arm: the set's low word, then the word with its high bits and the instant, which arms
  task arm_set(int link, bit [NUM_FREQS-1:0] set, bit [HOP_W-1:0] instant, output bit [1:0] resp,
               input blx_write_hook hook = null);
    bit [1:0] low_resp;
    axil.write(erase_reg(NEXT_SET_LO, link), set[31:0], low_resp);
    axil.write(erase_reg(NEXT_SET_ARM, link), {instant, 8'h00, 8'(set[NUM_FREQS-1:32])}, resp, hook);
    if (low_resp != 2'b00) resp = low_resp;
  endtask

  // The active set with its size, armed bit and refusal code
  task read_active_set(int link, output bit [NUM_FREQS-1:0] set, output int size, output bit armed,
                       output int refusal, output bit [1:0] resp);
    bit [AXIL_DATA_W-1:0] low;
    bit [AXIL_DATA_W-1:0] high;
    bit [1:0] low_resp;
    axil.read(erase_reg(ACTIVE_SET_LO, link), low, low_resp);
    axil.read(erase_reg(ACTIVE_SET_HI, link), high, resp);
    set = {high[7:0], low};
    size = int'(high[13:8]);
    armed = high[16];
    refusal = int'(high[18:17]);
    if (low_resp != 2'b00) resp = low_resp;
  endtask

  task command(int link, blx_cmd_e cmd, output bit [1:0] resp, input blx_write_hook hook = null);
    axil.write(link_reg(link, COMMAND), 32'(cmd), resp, hook);
  endtask

  task read_status(int link, output bit [AXIL_DATA_W-1:0] status, output bit [1:0] resp);
    axil.read(link_reg(link, STATUS), status, resp);
  endtask

  task read_late_count(int link, output int late, output bit [1:0] resp);
    bit [AXIL_DATA_W-1:0] word;
    axil.read(link_reg(link, EVENT_COUNT), word, resp);
    late = int'(word[31:16]);
  endtask

  function void reset_probe(int link, output bit [AXIL_ADDR_W-1:0] addr,
                            output bit [AXIL_DATA_W-1:0] data);
    addr = SCRATCH;
    if (!randomize()) $fatal(1, "regs: no probe word");
    data = probe_data;
  endfunction

  // The write taken at release must have landed
  task check_probe(int link, bit [AXIL_ADDR_W-1:0] addr, bit [AXIL_DATA_W-1:0] data,
                   inout int errors);
    bit [AXIL_DATA_W-1:0] word;
    bit [1:0] resp;
    axil.read(addr, word, resp);
    if (resp != 2'b00 || word != data) begin
      errors++;
      $error("regs: %h reads %h (resp %b) after writing %h at release", addr, word, resp, data);
    end
  endtask
endclass
