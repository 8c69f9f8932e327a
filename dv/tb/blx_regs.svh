// Register access by name, on the AXI4-Lite driver
class blx_regs;
  blx_axil_driver axil;
  blx_tb_cfg cfg;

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

  localparam int STATUS_IDLE = 0;
  localparam int STATUS_RUNNING = 1;
  localparam int STATUS_SKEW_ERROR = 4;
  localparam int STATUS_BUSY = 6;
  localparam int IRQ_DROPPED = 2;
  localparam int IRQ_RETUNE_LATE = 3;
  localparam int IRQ_SKEW_ERROR = 4;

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
    return word;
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

  task write_link_cfg(int link, blx_link_cfg_t settings, output bit [1:0] resp);
    bit [1:0] gain_resp;
    axil.write(link_reg(link, CFG), cfg_word(settings), resp);
    axil.write(link_reg(link, GAIN), gain_word(settings), gain_resp);
    if (resp == 2'b00) resp = gain_resp;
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

  task command(int link, blx_cmd_e cmd, output bit [1:0] resp);
    axil.write(link_reg(link, COMMAND), 32'(cmd), resp);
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
    data = $urandom();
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
