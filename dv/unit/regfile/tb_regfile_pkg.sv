// Register map model of the register file, written from the register map
package tb_regfile_pkg;
  import blx_pkg::*;
  import blx_regs_pkg::NUM_IRQ_CAUSES;
  import link_stats_model_pkg::*;

  typedef enum int {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C
  } access_e;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  localparam bit [31:0] ID_VALUE = 32'h424C_5852;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] CFG_RESET_WORD = 32'h0066_0420;
  localparam bit [31:0] GAIN_RESET_WORD = 32'h0100_0100;
  localparam bit [31:0] CFG_FIELDS = 32'h71FF_0F73;
  localparam bit [31:0] GAIN_FIELDS = 32'h0FFF_0FFF;
  localparam bit [31:0] HOP_FIELDS = 32'h0000_FFFF;
  localparam bit [31:0] IRQ_FIELDS = 32'h0000_007F;
  localparam bit [31:0] ERASE_RESET_WORD = 32'h0000_0340;
  localparam bit [31:0] ERASE_FIELDS = 32'h0000_0771;

  // Link page offsets
  localparam int OFFSET_CFG = 'h00;
  localparam int OFFSET_GAIN = 'h04;
  localparam int OFFSET_CFG_ACTIVE = 'h08;
  localparam int OFFSET_GAIN_ACTIVE = 'h0C;
  localparam int OFFSET_BOUNDARY_A = 'h10;
  localparam int OFFSET_BOUNDARY_B = 'h14;
  localparam int OFFSET_START_HOP = 'h18;
  localparam int OFFSET_SEED = 'h1C;
  localparam int OFFSET_COMMAND = 'h20;
  localparam int OFFSET_STATUS = 'h24;
  localparam int OFFSET_SEARCH_COUNT = 'h28;
  localparam int OFFSET_EVENT_COUNT = 'h2C;
  localparam int OFFSET_QUALITY = 'h30;
  localparam int OFFSET_IRQ_STATUS = 'h34;
  localparam int OFFSET_IRQ_ENABLE = 'h38;
  localparam int OFFSET_ERASE_CFG = 'h3C;

  localparam int ADDR_SCRATCH = 'h00C;
  localparam int ADDR_IRQ_SUMMARY = 'h014;

  // Erasure page, one word per link in each array
  localparam int ADDR_ERASE_ACTIVE = 'h900;
  localparam int ADDR_ERASE_COUNT = 'h980;
  localparam int ADDR_ERASE_END = 'hA00;

  // Hop-set arrays of the active set, the arm and the start set
  localparam int ADDR_NEXT_SET_LO = 'hB80;
  localparam int ADDR_NEXT_SET_ARM = 'hC00;
  localparam int ADDR_START_SET_LO = 'hC80;
  localparam int ADDR_START_SET_HI = 'hD00;
  localparam int ADDR_ACTIVE_SET_LO = 'hD80;
  localparam int ADDR_ACTIVE_SET_HI = 'hE00;
  localparam int ADDR_SET_END = 'hE80;

  function automatic int link_addr(int link, int offset);
    return 'h100 + 'h40 * link + offset;
  endfunction

  function automatic bit is_link_page(int addr);
    return addr >= 'h100 && addr < ADDR_ERASE_ACTIVE;
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  class regfile_model;
    int num_links;
    int num_antennas;
    link_stats_model stats;

    bit [31:0] scratch;
    bit [31:0] cfg[MAX_LINKS];
    bit [31:0] gain[MAX_LINKS];
    bit [31:0] cfg_active[MAX_LINKS];
    bit [31:0] gain_active[MAX_LINKS];
    bit [31:0] erase_cfg[MAX_LINKS];
    bit [31:0] erase_active[MAX_LINKS];
    bit [31:0] boundary_a[MAX_LINKS];
    bit [31:0] boundary_b[MAX_LINKS];
    bit [31:0] start_hop[MAX_LINKS];
    bit [31:0] seed[MAX_LINKS];
    bit start_pending[MAX_LINKS];
    bit [31:0] next_set_lo[MAX_LINKS];
    bit [31:0] next_set_arm[MAX_LINKS];
    bit [31:0] start_set_lo[MAX_LINKS];
    bit [31:0] start_set_hi[MAX_LINKS];
    blx_hopset_pkg::blx_set_status_t set_status[MAX_LINKS];

    // Inputs as the testbench drives them
    blx_link_status_t status[MAX_LINKS];
    bit busy[MAX_LINKS];
    bit trk_locked[MAX_LINKS];
    bit [31:0] sample_count[NUM_STREAMS];

    // Command expected from the last write
    bit cmd_expected;
    blx_cmd_t cmd;
    bit [39:0] cmd_start_set;
    bit arm_expected;
    blx_hopset_pkg::blx_set_arm_t arm;

    function new(int num_antennas);
      this.num_antennas = num_antennas;
      num_links = NUM_STREAMS / num_antennas;
      stats = new(num_links);
      reset();
    endfunction

    function void reset();
      scratch = 0;
      for (int link = 0; link < MAX_LINKS; link++) begin
        cfg[link] = CFG_RESET_WORD;
        gain[link] = GAIN_RESET_WORD;
        cfg_active[link] = CFG_RESET_WORD;
        gain_active[link] = GAIN_RESET_WORD;
        erase_cfg[link] = ERASE_RESET_WORD;
        erase_active[link] = ERASE_RESET_WORD;
        boundary_a[link] = 0;
        boundary_b[link] = 0;
        start_hop[link] = 0;
        seed[link] = 0;
        start_pending[link] = 0;
        next_set_lo[link] = '1;
        next_set_arm[link] = 32'h0000_00FF;
        start_set_lo[link] = '1;
        start_set_hi[link] = 32'h0000_00FF;
      end
      stats.reset();
      cmd_expected = 0;
      arm_expected = 0;
    endfunction

    function access_e access_of(int addr);
      int word;
      int link;
      word = addr & 'hFFC;
      if (word < 'h100) begin
        if (word >= 'h080) return ACCESS_RO;
        case (word)
          'h000, 'h004, 'h008, 'h010, 'h014: return ACCESS_RO;
          'h00C: return ACCESS_RW;
          default: return ACCESS_NONE;
        endcase
      end
      if (word >= ADDR_NEXT_SET_LO && word < ADDR_SET_END) begin
        if ((word % 'h80) / 4 >= num_links) return ACCESS_NONE;
        return (word < ADDR_ACTIVE_SET_LO) ? ACCESS_RW : ACCESS_RO;
      end
      if (word >= ADDR_ERASE_END) return ACCESS_NONE;
      if (word >= ADDR_ERASE_ACTIVE) begin
        return ((word % 'h80) / 4 < num_links) ? ACCESS_RO : ACCESS_NONE;
      end
      link = (word - 'h100) / 'h40;
      if (link >= num_links) return ACCESS_NONE;
      case (word % 'h40)
        OFFSET_CFG, OFFSET_GAIN, OFFSET_BOUNDARY_A, OFFSET_BOUNDARY_B, OFFSET_START_HOP,
        OFFSET_SEED, OFFSET_IRQ_ENABLE, OFFSET_ERASE_CFG:
        return ACCESS_RW;
        OFFSET_COMMAND: return ACCESS_WO;
        OFFSET_IRQ_STATUS: return ACCESS_W1C;
        default: return ACCESS_RO;
      endcase
    endfunction

    function bit link_idle(int link);
      return status[link].idle && !start_pending[link];
    endfunction

    function bit [31:0] status_word(int link);
      bit [31:0] word;
      word = 0;
      word[0] = link_idle(link);
      word[1] = status[link].running;
      word[2] = status[link].locked;
      word[3] = status[link].cold;
      word[4] = status[link].skew_error;
      word[5] = trk_locked[link];
      word[6] = busy[link];
      word[11:8] = status[link].epoch;
      word[31:16] = status[link].hop;
      return word;
    endfunction

    function bit [31:0] irq_summary();
      return 32'(stats.pending_vector());
    endfunction

    function void read(int addr, output bit [31:0] data, output bit [1:0] resp);
      int word;
      int link;
      data = 0;
      resp = OKAY;
      word = addr & 'hFFC;
      if (access_of(addr) == ACCESS_NONE) begin
        resp = SLVERR;
        return;
      end
      if (word < 'h100) begin
        if (word >= 'h080) begin
          data = sample_count[(word-'h080)/4];
          return;
        end
        case (word)
          'h000:   data = ID_VALUE;
          'h004:   data = VERSION_VALUE;
          'h008:   data = 32'(num_links) | (32'(num_antennas) << 8);
          'h00C:   data = scratch;
          'h010:   data = 1;
          'h014:   data = irq_summary();
          default: data = 0;
        endcase
        return;
      end
      if (word >= ADDR_NEXT_SET_LO) begin
        link = (word % 'h80) / 4;
        case (word - word % 'h80)
          ADDR_NEXT_SET_LO: data = next_set_lo[link];
          ADDR_NEXT_SET_ARM: data = next_set_arm[link];
          ADDR_START_SET_LO: data = start_set_lo[link];
          ADDR_START_SET_HI: data = start_set_hi[link];
          ADDR_ACTIVE_SET_LO: data = set_status[link].active[31:0];
          default: begin
            data[7:0] = set_status[link].active[39:32];
            data[13:8] = set_status[link].size;
            data[16] = set_status[link].armed;
            data[18:17] = set_status[link].refusal;
          end
        endcase
        return;
      end
      if (word >= ADDR_ERASE_COUNT) begin
        link = (word - ADDR_ERASE_COUNT) / 4;
        data = {stats.bursts[link], stats.erased_bins[link]};
        return;
      end
      if (word >= ADDR_ERASE_ACTIVE) begin
        data = erase_active[(word-ADDR_ERASE_ACTIVE)/4];
        return;
      end
      link = (word - 'h100) / 'h40;
      case (word % 'h40)
        OFFSET_CFG: data = cfg[link];
        OFFSET_GAIN: data = gain[link];
        OFFSET_CFG_ACTIVE: data = cfg_active[link];
        OFFSET_GAIN_ACTIVE: data = gain_active[link];
        OFFSET_BOUNDARY_A: data = boundary_a[link];
        OFFSET_BOUNDARY_B: data = boundary_b[link];
        OFFSET_START_HOP: data = start_hop[link];
        OFFSET_SEED: data = seed[link];
        OFFSET_COMMAND: data = 0;
        OFFSET_STATUS: data = status_word(link);
        OFFSET_SEARCH_COUNT: data = {stats.misses[link], stats.hits[link]};
        OFFSET_EVENT_COUNT: data = {stats.late[link], stats.dropped[link]};
        OFFSET_QUALITY: data = {stats.evm(link), stats.snr[link]};
        OFFSET_IRQ_STATUS: data = 32'(stats.irq_status[link]);
        OFFSET_IRQ_ENABLE: data = 32'(stats.irq_enable[link]);
        OFFSET_ERASE_CFG: data = erase_cfg[link];
        default: data = 0;
      endcase
    endfunction

    static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe,
                                     bit [31:0] fields);
      bit [31:0] mask;
      mask = strobe_mask(strobe);
      return ((old & ~mask) | (data & mask)) & fields;
    endfunction

    // Write of one cycle; returns the response. Acknowledges of W1C go through stats.irq_cycle
    // by the caller, together with the causes of the same cycle.
    function bit [1:0] write(int addr, bit [31:0] data, bit [3:0] strobe,
                             output bit [NUM_IRQ_CAUSES-1:0] ack);
      int word;
      int link;
      ack = 0;
      cmd_expected = 0;
      arm_expected = 0;
      word = addr & 'hFFC;
      case (access_of(
          addr
      ))
        ACCESS_NONE, ACCESS_RO: return SLVERR;
        default: ;
      endcase
      if (word == ADDR_SCRATCH) begin
        scratch = merge(scratch, data, strobe, '1);
        return OKAY;
      end
      if (word >= ADDR_NEXT_SET_LO) begin
        link = (word % 'h80) / 4;
        case (word - word % 'h80)
          ADDR_NEXT_SET_LO: next_set_lo[link] = merge(next_set_lo[link], data, strobe, '1);
          ADDR_NEXT_SET_ARM: begin
            next_set_arm[link] = merge(next_set_arm[link], data, strobe, 32'hFFFF_00FF);
            if (strobe != 0) begin
              arm_expected = 1;
              arm.link = LINK_W'(link);
              arm.set = {next_set_arm[link][7:0], next_set_lo[link]};
              arm.instant = next_set_arm[link][31:16];
            end
          end
          ADDR_START_SET_LO: start_set_lo[link] = merge(start_set_lo[link], data, strobe, '1);
          default: start_set_hi[link] = merge(start_set_hi[link], data, strobe, 32'h0000_00FF);
        endcase
        return OKAY;
      end
      link = (word - 'h100) / 'h40;
      case (word % 'h40)
        OFFSET_CFG: cfg[link] = merge(cfg[link], data, strobe, CFG_FIELDS);
        OFFSET_GAIN: gain[link] = merge(gain[link], data, strobe, GAIN_FIELDS);
        OFFSET_ERASE_CFG: erase_cfg[link] = merge(erase_cfg[link], data, strobe, ERASE_FIELDS);
        OFFSET_BOUNDARY_A: boundary_a[link] = merge(boundary_a[link], data, strobe, '1);
        OFFSET_BOUNDARY_B: boundary_b[link] = merge(boundary_b[link], data, strobe, '1);
        OFFSET_START_HOP: start_hop[link] = merge(start_hop[link], data, strobe, HOP_FIELDS);
        OFFSET_SEED: seed[link] = merge(seed[link], data, strobe, '1);
        OFFSET_IRQ_ENABLE: begin
          stats.irq_enable[link] = NUM_IRQ_CAUSES'(merge(32'(stats.irq_enable[link]), data, strobe,
                                                         IRQ_FIELDS));
        end
        OFFSET_IRQ_STATUS: begin
          if (strobe[0]) ack = data[NUM_IRQ_CAUSES-1:0];
        end
        OFFSET_COMMAND: begin
          if (strobe[0] && data[1:0] != 2'(CMD_NONE)) begin
            if (data[1:0] == 2'(CMD_START)) begin
              if (!link_idle(link)) return SLVERR;
              start_pending[link] = 1;
              stats.clear(link);
            end
            if (data[1:0] == 2'(CMD_STOP)) start_pending[link] = 0;
            cmd_expected = 1;
            cmd.link = LINK_W'(link);
            cmd.cmd = blx_cmd_e'(data[1:0]);
            cmd.boundary_a = boundary_a[link];
            cmd.boundary_b = boundary_b[link];
            cmd.hop = HOP_W'(start_hop[link]);
            cmd.seed = seed[link];
            cmd_start_set = {start_set_hi[link][7:0], start_set_lo[link]};
          end
        end
        default: ;
      endcase
      return OKAY;
    endfunction

    function void apply(int link);
      cfg_active[link]   = cfg[link];
      gain_active[link]  = gain[link];
      erase_active[link] = erase_cfg[link];
    endfunction

    // The register file sees the hop sequencer's idle bit at every edge
    function void status_edge();
      for (int link = 0; link < num_links; link++) begin
        if (!status[link].idle) start_pending[link] = 0;
      end
    endfunction

    static function blx_link_cfg_t cfg_struct(bit [31:0] cfg_word, bit [31:0] gain_word,
                                              bit [31:0] erase_word);
      blx_link_cfg_t value;
      value.mod16 = cfg_word[0];
      value.smooth_en = cfg_word[1];
      value.smooth_shift = cfg_word[6:4];
      value.miss_limit = cfg_word[11:8];
      value.acq_threshold = cfg_word[23:16];
      value.track_en = cfg_word[24];
      value.track_shift = cfg_word[30:28];
      value.gain_a = gain_word[11:0];
      value.gain_b = gain_word[27:16];
      value.erase_en = erase_word[0];
      value.erase_bin_shift = erase_word[6:4];
      value.erase_burst_shift = erase_word[10:8];
      return value;
    endfunction
  endclass

endpackage
