// One build of the register file with its stimulus and checks
module tb_regfile_bench
  import blx_pkg::*;
  import blx_regs_pkg::NUM_IRQ_CAUSES;
  import blx_hopset_pkg::HOP_SLOTS;
  import blx_hopset_pkg::FLOOR_LEVEL_W;
  import link_stats_model_pkg::*;
  import tb_regfile_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input  logic clk,
    output bit   done,
    output int   errors
);

  localparam int NUM_LINKS = NUM_STREAMS / NUM_ANTENNAS;
  localparam int INIT_CYCLES = 32;
  localparam int NUM_WORDS = 1024;

  logic                                              rst_n;
  logic                                              init_busy;
  logic                                              s_axil_awvalid;
  logic                                              s_axil_awready;
  logic               [AXIL_ADDR_W-1:0]              s_axil_awaddr;
  logic               [            2:0]              s_axil_awprot;
  logic                                              s_axil_wvalid;
  logic                                              s_axil_wready;
  logic               [AXIL_DATA_W-1:0]              s_axil_wdata;
  logic               [            3:0]              s_axil_wstrb;
  logic                                              s_axil_bvalid;
  logic                                              s_axil_bready;
  logic               [            1:0]              s_axil_bresp;
  logic                                              s_axil_arvalid;
  logic                                              s_axil_arready;
  logic               [AXIL_ADDR_W-1:0]              s_axil_araddr;
  logic               [            2:0]              s_axil_arprot;
  logic                                              s_axil_rvalid;
  logic                                              s_axil_rready;
  logic               [AXIL_DATA_W-1:0]              s_axil_rdata;
  logic               [            1:0]              s_axil_rresp;
  blx_link_cfg_t      [  MAX_LINKS-1:0]              regs_cfg_shadow;
  blx_link_cfg_t      [  MAX_LINKS-1:0]              regs_cfg_active;
  logic                                              regs_hop_cmd_valid;
  blx_cmd_t                                          regs_hop_cmd;
  logic               [  MAX_LINKS-1:0]              hop_regs_apply;
  logic               [  MAX_LINKS-1:0]              hop_regs_start;
  blx_link_status_t   [  MAX_LINKS-1:0]              hop_regs_status;
  logic               [  MAX_LINKS-1:0]              sched_link_busy;
  logic               [  MAX_LINKS-1:0]              trk_regs_locked;
  logic               [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count;
  blx_link_events_t   [  MAX_LINKS-1:0]              hop_stats_events;
  logic               [  MAX_LINKS-1:0]              sched_stats_dropped;
  logic                                              demap_stats_lost_valid;
  logic               [     LINK_W-1:0]              demap_stats_lost_link;
  logic                                              pool_result_valid;
  blx_search_result_t                                pool_result;
  logic                                              est_stats_valid;
  logic               [     LINK_W-1:0]              est_stats_link;
  logic               [           15:0]              est_stats_snr;
  logic                                              demap_stats_valid;
  logic               [     LINK_W-1:0]              demap_stats_link;
  logic               [           15:0]              demap_stats_err;
  logic                                              eq_stats_erase_valid;
  logic                                 [LINK_W-1:0] eq_stats_erase_link;
  logic                           [ERASE_BINS_W-1:0] eq_stats_erase_bins;
  logic                                              eq_stats_erase_burst;
  logic                                              demap_stats_hop_parity;
  logic                                              demap_hop_end_valid;
  logic                                 [LINK_W-1:0] demap_hop_end_link;
  logic                                              demap_hop_end_parity;
  logic [MAX_LINKS-1:0][HOP_SLOTS-1:0][FLOOR_LEVEL_W-1:0] regs_pool_floor_level;
  logic                                              irq;
  blx_hopset_pkg::blx_set_status_t [MAX_LINKS-1:0]   hop_regs_set_status;
  blx_hopset_pkg::blx_freq_set_t                     regs_hop_start_set;
  logic                                              regs_hop_arm_valid;
  blx_hopset_pkg::blx_set_arm_t                      regs_hop_arm;

  blx_regfile #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_busy          (init_busy),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .regs_cfg_shadow    (regs_cfg_shadow),
      .regs_cfg_active    (regs_cfg_active),
      .regs_hop_cmd_valid (regs_hop_cmd_valid),
      .regs_hop_cmd       (regs_hop_cmd),
      .hop_regs_apply     (hop_regs_apply),
      .hop_regs_start     (hop_regs_start),
      .hop_regs_status    (hop_regs_status),
      .sched_link_busy    (sched_link_busy),
      .trk_regs_locked    (trk_regs_locked),
      .ingest_count       (ingest_count),
      .hop_regs_set_status(hop_regs_set_status),
      .regs_hop_start_set (regs_hop_start_set),
      .regs_hop_arm_valid (regs_hop_arm_valid),
      .regs_hop_arm       (regs_hop_arm),
      .hop_stats_events   (hop_stats_events),
      .sched_stats_dropped(sched_stats_dropped),
      .demap_stats_lost_valid(demap_stats_lost_valid),
      .demap_stats_lost_link(demap_stats_lost_link),
      .pool_result_valid  (pool_result_valid),
      .pool_result        (pool_result),
      .est_stats_valid    (est_stats_valid),
      .est_stats_link     (est_stats_link),
      .est_stats_snr      (est_stats_snr),
      .demap_stats_valid  (demap_stats_valid),
      .demap_stats_link   (demap_stats_link),
      .demap_stats_err    (demap_stats_err),
      .eq_stats_erase_valid(eq_stats_erase_valid),
      .eq_stats_erase_link(eq_stats_erase_link),
      .eq_stats_erase_bins(eq_stats_erase_bins),
      .eq_stats_erase_burst(eq_stats_erase_burst),
      .hop_regs_set       ('1),
      .demap_stats_hop_parity(demap_stats_hop_parity),
      .demap_hop_end_valid(demap_hop_end_valid),
      .demap_hop_end_link (demap_hop_end_link),
      .demap_hop_end_parity(demap_hop_end_parity),
      .regs_pool_floor_level(regs_pool_floor_level),
      .irq                (irq)
  );

  regfile_model model;
  blx_cmd_t     seen_cmds  [$];
  blx_hopset_pkg::blx_freq_set_t seen_start_sets[$];
  blx_hopset_pkg::blx_set_arm_t seen_arms[$];
  string        build_name;

  function automatic void fail(string message);
    errors++;
    $error("[%s] %s", build_name, message);
  endfunction

  // Monitors
  always @(posedge clk) begin
    if (regs_hop_cmd_valid === 1'b1) begin
      seen_cmds.push_back(regs_hop_cmd);
      seen_start_sets.push_back(regs_hop_start_set);
    end
    if (regs_hop_arm_valid === 1'b1) seen_arms.push_back(regs_hop_arm);
    if (rst_n === 1'b1 && init_busy === 1'b1 &&
        (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0)) begin
      fail("AXI4-Lite ready high while init_busy is high");
    end
    if (model != null) model.status_edge();
  end

  // AXI4-Lite master
  task automatic axi_write(input int addr, input bit [31:0] data, input bit [3:0] strobe,
                           input int aw_delay, input int w_delay, input int b_delay,
                           output bit [1:0] resp);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = AXIL_ADDR_W'(addr);
        s_axil_awprot  = 3'($urandom());
        do @(posedge clk); while (s_axil_awready !== 1'b1);
        @(negedge clk);
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = AXIL_ADDR_W'($urandom());
      end
      begin
        repeat (w_delay) @(negedge clk);
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = data;
        s_axil_wstrb  = strobe;
        do @(posedge clk); while (s_axil_wready !== 1'b1);
        @(negedge clk);
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = $urandom();
      end
    join
    repeat (b_delay) @(negedge clk);
    s_axil_bready = 1'b1;
    do @(posedge clk); while (s_axil_bvalid !== 1'b1);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axi_read(input int addr, input int ar_delay, input int r_delay,
                          output bit [31:0] data, output bit [1:0] resp);
    repeat (ar_delay) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = AXIL_ADDR_W'(addr);
    s_axil_arprot  = 3'($urandom());
    do @(posedge clk); while (s_axil_arready !== 1'b1);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = AXIL_ADDR_W'($urandom());
    repeat (r_delay) @(negedge clk);
    s_axil_rready = 1'b1;
    do @(posedge clk); while (s_axil_rvalid !== 1'b1);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Write with random channel order and delays, checked against the model
  task automatic write_check(input int addr, input bit [31:0] data, input bit [3:0] strobe);
    bit [1:0] resp;
    bit [1:0] expected_resp;
    bit [NUM_IRQ_CAUSES-1:0] ack;
    axi_write(addr, data, strobe, $urandom_range(2), $urandom_range(2), $urandom_range(2), resp);
    expected_resp = model.write(addr, data, strobe, ack);
    if (addr >= 'h100 && expected_resp == OKAY) begin
      model.stats.irq_cycle((addr - 'h100) / 'h40, '0, ack);
    end
    if (resp !== expected_resp) begin
      fail($sformatf(
           "write 0x%03h data 0x%08h strobe %04b: resp %0d, expected %0d",
           addr,
           data,
           strobe,
           resp,
           expected_resp
           ));
    end
    check_command();
  endtask

  task automatic read_check(input int addr);
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [31:0] expected_data;
    bit [ 1:0] expected_resp;
    axi_read(addr, $urandom_range(2), $urandom_range(2), data, resp);
    model.read(addr, expected_data, expected_resp);
    if (resp !== expected_resp || data !== expected_data) begin
      fail($sformatf(
           "read 0x%03h: data 0x%08h resp %0d, expected 0x%08h resp %0d",
           addr,
           data,
           resp,
           expected_data,
           expected_resp
           ));
    end
  endtask

  // Exactly the command the model expects, or none
  task automatic check_command();
    repeat (2) @(negedge clk);
    if (model.cmd_expected) begin
      if (seen_cmds.size() != 1) begin
        fail($sformatf("expected one command pulse, saw %0d", seen_cmds.size()));
      end else if (seen_cmds[0] !== model.cmd) begin
        fail($sformatf("command %p, expected %p", seen_cmds[0], model.cmd));
      end else if (model.cmd.cmd == CMD_START && seen_start_sets[0] !== model.cmd_start_set) begin
        fail($sformatf("start set %h, expected %h", seen_start_sets[0], model.cmd_start_set));
      end
    end else if (seen_cmds.size() != 0) begin
      fail($sformatf("unexpected command pulse %p", seen_cmds[0]));
    end
    if (model.arm_expected) begin
      if (seen_arms.size() != 1) begin
        fail($sformatf("expected one arm pulse, saw %0d", seen_arms.size()));
      end else if (seen_arms[0] !== model.arm) begin
        fail($sformatf("arm %p, expected %p", seen_arms[0], model.arm));
      end
    end else if (seen_arms.size() != 0) begin
      fail($sformatf("unexpected arm pulse %p", seen_arms[0]));
    end
    seen_cmds.delete();
    seen_start_sets.delete();
    seen_arms.delete();
    model.cmd_expected = 0;
    model.arm_expected = 0;
  endtask

  task automatic check_cfg_ports();
    for (int link = 0; link < MAX_LINKS; link++) begin
      blx_link_cfg_t shadow;
      blx_link_cfg_t active;
      shadow = regfile_model::cfg_struct(model.cfg[link], model.gain[link], model.erase_cfg[link]);
      active = regfile_model::cfg_struct(model.cfg_active[link], model.gain_active[link],
                                         model.erase_active[link]);
      if (regs_cfg_shadow[link] !== shadow) begin
        fail($sformatf("regs_cfg_shadow[%0d] %p, expected %p", link, regs_cfg_shadow[link], shadow
             ));
      end
      if (regs_cfg_active[link] !== active) begin
        fail($sformatf("regs_cfg_active[%0d] %p, expected %p", link, regs_cfg_active[link], active
             ));
      end
      for (int slot = 0; slot < HOP_SLOTS; slot++) begin
        if (regs_pool_floor_level[link][slot] !== model.slot_floor[link][slot]) begin
          fail($sformatf("floor level of link %0d slot %0d is %0d, expected %0d", link, slot,
                         regs_pool_floor_level[link][slot], model.slot_floor[link][slot]));
        end
      end
    end
  endtask

  // Cycles from the read address handshake to RVALID, and the response
  task automatic timed_read(input int addr, output int cycles, output bit [31:0] data,
                            output bit [1:0] resp);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = AXIL_ADDR_W'(addr);
    do @(posedge clk); while (s_axil_arready !== 1'b1);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (s_axil_rvalid !== 1'b1);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Hop-set quality registers: settings reach the hop slot of the applied hop's parity, and
  // table reads answer later than other reads
  task automatic hopset_quality();
    int link;
    int base_cycles;
    int cycles;
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] expected_data;
    bit [1:0] expected_resp;
    blx_link_status_t status;
    link = $urandom_range(NUM_LINKS - 1);
    for (int hop = 6; hop < 10; hop++) begin
      write_check(ADDR_HOPSET_CFG + 4 * link, $urandom(), 4'hF);
      write_check(ADDR_HOPSET_LEVEL + 4 * link, $urandom(), 4'($urandom()));
      write_check(ADDR_HOPSET_RETURN + 4 * link, $urandom(), 4'($urandom()));
      read_check(ADDR_HOPSET_CFG + 4 * link);
      check_cfg_ports();
      status = hop_regs_status[link];
      status.hop = HOP_W'(hop);
      set_status(link, status);
      apply_pulse(link);
      check_cfg_ports();
    end

    timed_read(ADDR_SCRATCH, base_cycles, data, resp);
    write_check(ADDR_SCORE_SELECT, {18'h0, 6'(NUM_FREQS - 1), 3'h0, 5'(link)}, 4'hF);
    timed_read(ADDR_SCORE_DATA, cycles, data, resp);
    model.read(ADDR_SCORE_DATA, expected_data, expected_resp);
    if (cycles != base_cycles + 4 || data !== expected_data || resp !== expected_resp)
      fail($sformatf("SCORE_DATA read in %0d cycles gave 0x%08h resp %0d, expected %0d cycles",
                     cycles, data, resp, base_cycles + 4));
    write_check(ADDR_SCORE_SELECT, {18'h0, 6'(NUM_FREQS), 3'h0, 5'(link)}, 4'hF);
    timed_read(ADDR_SCORE_DATA, cycles, data, resp);
    if (cycles != base_cycles || resp !== SLVERR)
      fail($sformatf("SCORE_DATA read of frequency 40 in %0d cycles gave resp %0d", cycles, resp));
    for (int high = 0; high < 2; high++) begin
      int addr;
      addr = (high == 0 ? ADDR_PROPOSAL_LO : ADDR_PROPOSAL_HI) + 4 * link;
      timed_read(addr, cycles, data, resp);
      model.read(addr, expected_data, expected_resp);
      if (cycles != base_cycles + 2 || data !== expected_data || resp !== expected_resp)
        fail($sformatf("read 0x%03h in %0d cycles gave 0x%08h resp %0d, expected 0x%08h in %0d",
                       addr, cycles, data, resp, expected_data, base_cycles + 2));
    end
  endtask

  // Inputs from the other units
  task automatic quiet_inputs();
    hop_regs_apply      = '0;
    hop_regs_start      = '0;
    hop_stats_events    = '0;
    sched_stats_dropped = '0;
    demap_stats_lost_valid = 1'b0;
    demap_stats_lost_link = '0;
    pool_result_valid   = 1'b0;
    pool_result         = '0;
    est_stats_valid     = 1'b0;
    est_stats_link      = '0;
    est_stats_snr       = '0;
    demap_stats_valid   = 1'b0;
    demap_stats_link    = '0;
    demap_stats_err     = '0;
    eq_stats_erase_valid = 1'b0;
    eq_stats_erase_link = '0;
    eq_stats_erase_bins = '0;
    eq_stats_erase_burst = 1'b0;
    demap_stats_hop_parity = 1'b0;
    demap_hop_end_valid  = 1'b0;
    demap_hop_end_link   = '0;
    demap_hop_end_parity = 1'b0;
    for (int link = 0; link < MAX_LINKS; link++) begin
      hop_regs_set_status[link] = blx_hopset_pkg::SET_STATUS_RESET;
      model.set_status[link] = blx_hopset_pkg::SET_STATUS_RESET;
    end
  endtask

  task automatic randomize_levels();
    for (int link = 0; link < MAX_LINKS; link++) begin
      blx_link_status_t status;
      status = blx_link_status_t'({$urandom(), $urandom()});
      status.idle = 1'b1;
      set_status(link, status);
      sched_link_busy[link] = 1'($urandom_range(1));
      trk_regs_locked[link] = 1'($urandom_range(1));
      model.busy[link] = sched_link_busy[link];
      model.trk_locked[link] = trk_regs_locked[link];
    end
    for (int link = 0; link < MAX_LINKS; link++) begin
      blx_hopset_pkg::blx_set_status_t set_status;
      set_status = blx_hopset_pkg::blx_set_status_t'({$urandom(), $urandom()});
      set_status.refused = 1'b0;
      hop_regs_set_status[link] = set_status;
      model.set_status[link] = set_status;
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      ingest_count[stream] = $urandom();
      model.sample_count[stream] = ingest_count[stream];
    end
  endtask

  task automatic set_status(input int link, input blx_link_status_t status);
    hop_regs_status[link] = status;
    if (link < NUM_LINKS) model.status[link] = status;
  endtask

  // One cycle of statistics events on one link, applied to the model with its acknowledge
  task automatic pulse_events(input int link, input blx_link_events_t events, input bit drop,
                              input int result_kind, input bit refused = 1'b0);
    hop_stats_events[link]    = events;
    sched_stats_dropped[link] = drop;
    hop_regs_set_status[link].refused = refused;
    if (result_kind >= 0) begin
      pool_result_valid = 1'b1;
      pool_result.link  = LINK_W'(link);
      pool_result.hit   = result_kind[0];
      model.stats.search_result(link, result_kind[0]);
    end
    if (drop) model.stats.symbol_dropped(link);
    if (events.retune_late) model.stats.retune_late(link);
    model.stats.irq_cycle(link, link_stats_model::causes_of(events, drop, 1'b0, refused), '0);
    @(negedge clk);
    hop_regs_set_status[link].refused = 1'b0;
    hop_stats_events[link]    = '0;
    sched_stats_dropped[link] = 1'b0;
    pool_result_valid         = 1'b0;
  endtask

  // One job's erasure report on one link
  task automatic erase_report(input int link, input int bin_count, input bit burst);
    eq_stats_erase_valid = 1'b1;
    eq_stats_erase_link  = LINK_W'(link);
    eq_stats_erase_bins  = ERASE_BINS_W'(bin_count);
    eq_stats_erase_burst = burst;
    model.stats.erase_report(link, bin_count, burst);
    model.stats.irq_cycle(link, link_stats_model::causes_of('0, 1'b0, burst), '0);
    @(negedge clk);
    eq_stats_erase_valid = 1'b0;
    eq_stats_erase_burst = 1'b0;
  endtask

  task automatic random_events(input int count);
    repeat (count) begin
      blx_link_events_t events;
      events = blx_link_events_t'($urandom());
      pulse_events($urandom_range(NUM_LINKS - 1), events, 1'($urandom_range(1)), $urandom_range(2
                   ) - 1, ($urandom_range(3) == 0));
      if ($urandom_range(1)) begin
        bit burst;
        burst = ($urandom_range(3) == 0);
        erase_report($urandom_range(NUM_LINKS - 1), burst ? 0 : $urandom_range(20), burst);
      end
    end
  endtask

  // Reset, with accesses waiting from the first cycle of the context clear
  task automatic reset_and_init(input bit mid_traffic);
    bit [NUM_IRQ_CAUSES-1:0] ack;
    bit [ 1:0] resp;
    bit [31:0] data;
    bit [31:0] expected_data;
    bit [ 1:0] expected_resp;

    if (mid_traffic) begin
      // A write with only its address in and a read whose data is not taken
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = AXIL_ADDR_W'(ADDR_SCRATCH);
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = 12'h000;
      s_axil_rready  = 1'b0;
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      @(negedge clk);
    end

    rst_n = 1'b0;
    init_busy = 1'b1;
    @(negedge clk);
    if (s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0 || regs_hop_cmd_valid !== 1'b0 ||
        irq !== 1'b0) begin
      fail("outputs not idle in reset");
    end
    model.reset();
    quiet_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    s_axil_awvalid = 1'b1;
    s_axil_awaddr = AXIL_ADDR_W'(ADDR_SCRATCH);
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'hA5C3_5A3C;
    s_axil_wstrb = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = 12'h000;
    repeat (INIT_CYCLES) @(negedge clk);
    init_busy = 1'b0;

    // The access must be taken in the first cycle after the clear
    @(posedge clk);
    if (s_axil_awready !== 1'b1 || s_axil_wready !== 1'b1 || s_axil_arready !== 1'b1) begin
      fail("access not accepted in the first cycle after init_busy fell");
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    @(posedge clk);
    if (s_axil_bvalid !== 1'b1 || s_axil_bresp !== OKAY) fail("no OKAY response to first write");
    @(negedge clk);
    s_axil_bready = 1'b0;

    // The read data follows one cycle after the write response
    @(posedge clk);
    if (s_axil_rvalid !== 1'b1 || s_axil_rresp !== OKAY || s_axil_rdata !== ID_VALUE) begin
      fail($sformatf("first read returned 0x%08h resp %0d", s_axil_rdata, s_axil_rresp));
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
    void'(model.write(ADDR_SCRATCH, 32'hA5C3_5A3C, 4'hF, ack));
    model.cmd_expected = 0;
    axi_read(ADDR_SCRATCH, 0, 0, data, resp);
    model.read(ADDR_SCRATCH, expected_data, expected_resp);
    if (data !== expected_data) fail("scratch write in the first cycle was lost");
  endtask

  // Every word address: reset value, or the response of an unmapped one
  task automatic sweep_reads();
    for (int word = 0; word < NUM_WORDS; word++) read_check(word * 4 + $urandom_range(3));
  endtask

  // Every word address except the command registers: random write, then read back
  task automatic sweep_writes();
    for (int word = 0; word < NUM_WORDS; word++) begin
      int addr;
      addr = word * 4;
      if (addr >= 'h100 && (addr - 'h100) % 'h40 == OFFSET_COMMAND) continue;
      write_check(addr, $urandom(), 4'($urandom()));
      read_check(addr);
    end
  endtask

  task automatic strobe_lanes();
    write_check(ADDR_SCRATCH, 32'hFFFF_FFFF, 4'hF);
    for (int lane = 0; lane < 4; lane++) begin
      write_check(ADDR_SCRATCH, 32'h0, 4'(1 << lane));
      read_check(ADDR_SCRATCH);
    end
    write_check(ADDR_SCRATCH, 32'h1234_5678, 4'h0);
    read_check(ADDR_SCRATCH);
    write_check(link_addr(1, OFFSET_GAIN), 32'h0ABC_0DEF, 4'b0110);
    read_check(link_addr(1, OFFSET_GAIN));
  endtask

  task automatic apply_pulse(input int link);
    hop_regs_apply[link] = 1'b1;
    model.apply(link);
    @(negedge clk);
    hop_regs_apply[link] = 1'b0;
  endtask

  // Shadow values reach the active set only at the link's apply strobe
  task automatic shadow_apply();
    int link;
    link = $urandom_range(NUM_LINKS - 1);
    write_check(link_addr(link, OFFSET_CFG), $urandom(), 4'hF);
    write_check(link_addr(link, OFFSET_GAIN), $urandom(), 4'hF);
    write_check(link_addr(link, OFFSET_ERASE_CFG), $urandom(), 4'hF);
    read_check(link_addr(link, OFFSET_ERASE_CFG));
    read_check(link_addr(link, OFFSET_CFG_ACTIVE));
    read_check(link_addr(link, OFFSET_GAIN_ACTIVE));
    read_check(ADDR_ERASE_ACTIVE + 4 * link);
    check_cfg_ports();
    apply_pulse((link + 1) % NUM_LINKS);
    check_cfg_ports();
    read_check(ADDR_ERASE_ACTIVE + 4 * link);
    apply_pulse(link);
    read_check(link_addr(link, OFFSET_CFG_ACTIVE));
    read_check(link_addr(link, OFFSET_GAIN_ACTIVE));
    read_check(ADDR_ERASE_ACTIVE + 4 * link);
    check_cfg_ports();

    // Erasure on with both shifts at their ends, then the reset values again
    write_check(link_addr(link, OFFSET_ERASE_CFG), 32'h0000_0771, 4'hF);
    apply_pulse(link);
    read_check(ADDR_ERASE_ACTIVE + 4 * link);
    check_cfg_ports();
    write_check(link_addr(link, OFFSET_ERASE_CFG), 32'h0000_0001, 4'h1);
    apply_pulse(link);
    read_check(ADDR_ERASE_ACTIVE + 4 * link);
    check_cfg_ports();
    write_check(link_addr(link, OFFSET_ERASE_CFG), ERASE_RESET_WORD, 4'hF);
    apply_pulse(link);
    read_check(ADDR_ERASE_ACTIVE + 4 * link);
    check_cfg_ports();
  endtask

  // Shadow write whose handshake completes one cycle before, in, or after the apply cycle
  task automatic write_near_apply(input int link, input int apply_offset,
                                  input int offset = OFFSET_CFG);
    bit [31:0] data;
    bit [NUM_IRQ_CAUSES-1:0] ack;
    data = $urandom();
    if (apply_offset < 0) apply_pulse(link);

    // Both channels at once, so the handshake is at the next edge
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = AXIL_ADDR_W'(link_addr(link, offset));
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    if (apply_offset == 0) begin
      hop_regs_apply[link] = 1'b1;
      model.apply(link);
    end
    @(posedge clk);
    if (s_axil_awready !== 1'b1 || s_axil_wready !== 1'b1) fail("write not taken at once");
    void'(model.write(link_addr(link, offset), data, 4'hF, ack));
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    hop_regs_apply[link] = 1'b0;
    if (apply_offset > 0) apply_pulse(link);
    s_axil_bready = 1'b1;
    do @(posedge clk); while (s_axil_bvalid !== 1'b1);
    if (s_axil_bresp !== OKAY) fail("write near apply answered SLVERR");
    @(negedge clk);
    s_axil_bready = 1'b0;
    check_cfg_ports();
    read_check(link_addr(link, OFFSET_CFG_ACTIVE));
    read_check(ADDR_ERASE_ACTIVE + 4 * link);
    apply_pulse(link);
    check_cfg_ports();
    read_check(link_addr(link, OFFSET_CFG_ACTIVE));
    read_check(ADDR_ERASE_ACTIVE + 4 * link);
  endtask

  task automatic apply_cycle_writes();
    int link;
    link = $urandom_range(NUM_LINKS - 1);
    for (int offset = -1; offset <= 1; offset++) write_near_apply(link, offset);
    for (int offset = -1; offset <= 1; offset++) write_near_apply(link, offset, OFFSET_ERASE_CFG);
  endtask

  // Start arguments, every command, and start refused while not idle
  task automatic commands();
    int link;
    bit [31:0] command_word;
    blx_link_status_t status;
    link = $urandom_range(NUM_LINKS - 1);
    write_check(link_addr(link, OFFSET_BOUNDARY_A), $urandom(), 4'hF);
    write_check(link_addr(link, OFFSET_BOUNDARY_B), $urandom(), 4'hF);
    write_check(link_addr(link, OFFSET_START_HOP), $urandom(), 4'hF);
    write_check(link_addr(link, OFFSET_SEED), $urandom(), 4'hF);
    random_events(20);
    repeat (4) pulse_events(link, '0, 1'b1, 1);

    // Start on an idle link, then again before the hop sequencer shows it
    status = hop_regs_status[link];
    status.idle = 1'b1;
    set_status(link, status);
    erase_report(link, 7, 1'b0);
    erase_report(link, 0, 1'b1);
    read_check(ADDR_ERASE_COUNT + 4 * link);
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_START), 4'hF);
    read_check(link_addr(link, OFFSET_STATUS));
    read_check(link_addr(link, OFFSET_SEARCH_COUNT));
    read_check(link_addr(link, OFFSET_EVENT_COUNT));
    read_check(ADDR_ERASE_COUNT + 4 * link);
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_START), 4'hF);

    // Running link: start refused, stop and cold restart taken
    status.idle = 1'b0;
    status.running = 1'b1;
    set_status(link, status);
    @(negedge clk);
    read_check(link_addr(link, OFFSET_STATUS));
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_START), 4'hF);
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_COLD), 4'hF);
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_STOP), 4'hF);
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_NONE), 4'hF);
    command_word = $urandom() & ~32'h3 | 32'(CMD_STOP);
    write_check(link_addr(link, OFFSET_COMMAND), command_word, 4'hE);
    read_check(link_addr(link, OFFSET_COMMAND));

    // Idle again after the stop: start taken with fresh arguments
    status.idle = 1'b1;
    status.running = 1'b0;
    set_status(link, status);
    write_check(link_addr(link, OFFSET_SEED), $urandom(), 4'hF);
    write_check(link_addr(link, OFFSET_COMMAND), $urandom() & ~32'h3 | 32'(CMD_START), 4'h1);

    // Stop clears a start the hop sequencer has not shown yet
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_STOP), 4'hF);
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_START), 4'hF);
    status.idle = 1'b0;
    set_status(link, status);
    @(negedge clk);
    status.idle = 1'b1;
    set_status(link, status);
  endtask

  // A read whose read cycle, the one after its address handshake, is the cycle a counter increments
  task automatic read_in_increment_cycle(input int offset);
    int link;
    bit [31:0] expected_data;
    bit [1:0] expected_resp;
    blx_link_events_t events;
    link = $urandom_range(NUM_LINKS - 1);
    model.read(link_addr(link, offset), expected_data, expected_resp);
    events = '0;
    events.retune_late = 1'b1;

    s_axil_arvalid = 1'b1;
    s_axil_araddr = AXIL_ADDR_W'(link_addr(link, offset));
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    if (offset == OFFSET_SEARCH_COUNT) pulse_events(link, '0, 1'b0, 1);
    else pulse_events(link, events, 1'b1, -1);
    s_axil_rready = 1'b1;
    do @(posedge clk); while (s_axil_rvalid !== 1'b1);
    if (s_axil_rdata !== expected_data) begin
      fail($sformatf(
           "read in increment cycle returned 0x%08h, expected 0x%08h", s_axil_rdata, expected_data
           ));
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
    read_check(link_addr(link, offset));
  endtask

  // W1C write committing in the cycle the same cause sets again
  task automatic w1c_in_set_cycle();
    int link;
    blx_link_events_t events;
    bit [NUM_IRQ_CAUSES-1:0] ack;
    link = $urandom_range(NUM_LINKS - 1);
    events = '0;
    events.search_miss = 1'b1;
    events.went_cold = 1'b1;
    pulse_events(link, events, 1'b0, -1);
    read_check(link_addr(link, OFFSET_IRQ_STATUS));

    s_axil_awvalid = 1'b1;
    s_axil_awaddr = AXIL_ADDR_W'(link_addr(link, OFFSET_IRQ_STATUS));
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h7F;
    s_axil_wstrb = 4'hF;
    events = '0;
    events.search_miss = 1'b1;
    hop_stats_events[link] = events;
    @(posedge clk);
    if (s_axil_awready !== 1'b1 || s_axil_wready !== 1'b1) fail("W1C write not taken at once");
    void'(model.write(link_addr(link, OFFSET_IRQ_STATUS), 32'h7F, 4'hF, ack));
    model.stats.irq_cycle(link, link_stats_model::causes_of(events, 1'b0), ack);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    hop_stats_events[link] = '0;
    s_axil_bready = 1'b1;
    do @(posedge clk); while (s_axil_bvalid !== 1'b1);
    @(negedge clk);
    s_axil_bready = 1'b0;
    read_check(link_addr(link, OFFSET_IRQ_STATUS));
    if (model.stats.irq_status[link] != NUM_IRQ_CAUSES'(1)) fail("model: W1C in set cycle");
  endtask

  // irq is the registered OR over links of status and enable
  task automatic interrupt_line();
    int link;
    blx_link_events_t events;
    link = $urandom_range(NUM_LINKS - 1);

    // Clear every status and enable
    for (int other = 0; other < NUM_LINKS; other++) begin
      write_check(link_addr(other, OFFSET_IRQ_ENABLE), 32'h0, 4'hF);
      write_check(link_addr(other, OFFSET_IRQ_STATUS), 32'h3F, 4'hF);
    end
    @(negedge clk);
    if (irq !== 1'b0) fail("irq high with nothing enabled");

    // Cause without enable, then enabled
    events = '0;
    events.skew_error = 1'b1;
    pulse_events(link, events, 1'b0, -1);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq high for a cause that is not enabled");
    read_check(ADDR_IRQ_SUMMARY);
    write_check(link_addr(link, OFFSET_IRQ_ENABLE), 32'h10, 4'hF);
    read_check(ADDR_IRQ_SUMMARY);
    if (irq !== 1'b1) fail("irq low with an enabled cause pending");

    // Timing of the line against the status bit
    write_check(link_addr(link, OFFSET_IRQ_STATUS), 32'h10, 4'hF);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq still high after W1C");
    write_check(link_addr(link, OFFSET_IRQ_ENABLE), 32'h1F, 4'hF);
    events = '0;
    events.retune_late = 1'b1;
    pulse_events(link, events, 1'b0, -1);
    if (irq !== 1'b0) fail("irq rose in the cycle the status bit set");
    @(negedge clk);
    if (irq !== 1'b1) fail("irq did not rise one cycle after the status bit");
    read_check(link_addr(link, OFFSET_IRQ_STATUS));
    read_check(ADDR_IRQ_SUMMARY);
    write_check(link_addr(link, OFFSET_IRQ_STATUS), 32'h08, 4'hF);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq still high after the last W1C");

    // The burst cause alone, enabled and then cleared
    write_check(link_addr(link, OFFSET_IRQ_ENABLE), 32'h20, 4'hF);
    erase_report(link, 0, 1'b1);
    if (irq !== 1'b0) fail("irq rose in the cycle the burst cause set");
    @(negedge clk);
    if (irq !== 1'b1) fail("irq did not rise one cycle after the burst cause");
    read_check(link_addr(link, OFFSET_IRQ_STATUS));
    read_check(ADDR_IRQ_SUMMARY);
    erase_report(link, 20, 1'b0);
    write_check(link_addr(link, OFFSET_IRQ_STATUS), 32'h20, 4'hF);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq still high after the burst cause was cleared");
    read_check(link_addr(link, OFFSET_IRQ_STATUS));
  endtask

  // Write and read of one register, the write handshakes in the cycle of the read's address
  // handshake (the read sees the write) or in the read cycle after it (the read sees the old value)
  task automatic write_and_read_together(input bit write_in_read_cycle);
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit [31:0] expected;
    bit [NUM_IRQ_CAUSES-1:0] ack;
    bit [ 1:0] resp;
    model.read(ADDR_SCRATCH, old_value, resp);
    new_value = ~old_value;
    expected = write_in_read_cycle ? old_value : new_value;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = AXIL_ADDR_W'(ADDR_SCRATCH);
    if (write_in_read_cycle) begin
      @(posedge clk);
      if (s_axil_arready !== 1'b1) fail("read address not taken at once");
      @(negedge clk);
      s_axil_arvalid = 1'b0;
    end
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = AXIL_ADDR_W'(ADDR_SCRATCH);
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = new_value;
    s_axil_wstrb   = 4'hF;
    @(posedge clk);
    if (s_axil_awready !== 1'b1 || s_axil_wready !== 1'b1 ||
        (!write_in_read_cycle && s_axil_arready !== 1'b1)) begin
      fail("write and read not taken together");
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    do @(posedge clk); while (s_axil_rvalid !== 1'b1);
    if (s_axil_rdata !== expected) begin
      fail($sformatf("read beside a write gave 0x%08h, not 0x%08h", s_axil_rdata, expected));
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    void'(model.write(ADDR_SCRATCH, new_value, 4'hF, ack));
    read_check(ADDR_SCRATCH);
  endtask

  // The register map's example: 3 bins erased in one symbol, then a burst symbol, after a start
  task automatic erase_counts();
    int link;
    blx_link_status_t status;
    link = $urandom_range(NUM_LINKS - 1);
    status = hop_regs_status[link];
    status.idle = 1'b1;
    set_status(link, status);
    erase_report(link, 20, 1'b0);
    write_check(link_addr(link, OFFSET_COMMAND), 32'(CMD_START), 4'hF);
    erase_report(link, 0, 1'b0);
    erase_report(link, 3, 1'b0);
    erase_report(link, 0, 1'b1);
    read_check(ADDR_ERASE_COUNT + 4 * link);
    if ({model.stats.bursts[link], model.stats.erased_bins[link]} != 32'h0001_0003) begin
      fail("model: erasure counts of the register map's example");
    end
    // A read whose read cycle, the one after its address handshake, is the cycle the bin count
    // moves
    begin
      bit [31:0] expected_data;
      bit [ 1:0] expected_resp;
      model.read(ADDR_ERASE_COUNT + 4 * link, expected_data, expected_resp);
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = AXIL_ADDR_W'(ADDR_ERASE_COUNT + 4 * link);
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      erase_report(link, 5, 1'b0);
      s_axil_rready  = 1'b1;
      do @(posedge clk); while (s_axil_rvalid !== 1'b1);
      if (s_axil_rdata !== expected_data) begin
        fail($sformatf("erasure count read in its increment cycle returned 0x%08h, expected 0x%08h",
                       s_axil_rdata, expected_data));
      end
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
    read_check(ADDR_ERASE_COUNT + 4 * link);
    status.idle = 1'b0;
    set_status(link, status);
    @(negedge clk);
    status.idle = 1'b1;
    set_status(link, status);
  endtask

  // Apply strobe of a start or of an apply point. The hop slots must be told which one it is.
  task automatic hop_strobe(input int link, input bit start);
    hop_regs_apply[link] = 1'b1;
    hop_regs_start[link] = start;
    model.apply(link);
    @(posedge clk);
    if (u_dut.u_hopset_quality.u_gather.apply_start[link] !== start) begin
      fail($sformatf("link %0d: hop slots took the strobe of hop %0d as %s", link,
                     hop_regs_status[link].hop, start ? "an apply point" : "a start"));
    end
    @(negedge clk);
    hop_regs_apply[link] = 1'b0;
    hop_regs_start[link] = 1'b0;
  endtask

  // One equalized symbol of a hop: its burst verdict, then its decision error
  task automatic hop_symbol(input int link, input bit parity);
    erase_report(link, 0, 1'b0);
    demap_stats_valid      = 1'b1;
    demap_stats_link       = LINK_W'(link);
    demap_stats_hop_parity = parity;
    demap_stats_err        = 16'($urandom_range(4000));
    model.stats.decision_error(link, demap_stats_err);
    @(negedge clk);
    demap_stats_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  task automatic hop_end(input int link, input bit parity);
    demap_hop_end_valid  = 1'b1;
    demap_hop_end_link   = LINK_W'(link);
    demap_hop_end_parity = parity;
    @(negedge clk);
    demap_hop_end_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // A command write that the model judges first, because the hop sequencer's answer to it may
  // change the link's status before the write response comes back
  task automatic command_write(input int link, input blx_cmd_e code);
    bit [1:0] resp;
    bit [1:0] expected_resp;
    bit [NUM_IRQ_CAUSES-1:0] ack;
    expected_resp = model.write(link_addr(link, OFFSET_COMMAND), 32'(code), 4'hF, ack);
    model.stats.irq_cycle(link, '0, ack);
    axi_write(link_addr(link, OFFSET_COMMAND), 32'(code), 4'hF, 0, 0, 0, resp);
    if (resp !== expected_resp) begin
      fail($sformatf("link %0d: command %0d answered %0d, expected %0d", link, code, resp,
                     expected_resp));
    end
  endtask

  // A stop written two cycles after the apply sample of a running link. The hop sequencer still
  // makes that apply point in the cycle after the stop's pulse, with the running bit already low,
  // and the hop that ended there must stay open for its last errors and its end.
  task automatic stop_beside_apply(input bit quality_en);
    int link;
    bit [HOP_W-1:0] hop;
    blx_link_status_t status;
    link = $urandom_range(NUM_LINKS - 1);
    hop = HOP_W'($urandom());
    write_check(ADDR_HOPSET_CFG + 4 * link, 32'h0E10_0050 | 32'(quality_en), 4'hF);
    status = hop_regs_status[link];
    status.idle = 1'b1;
    status.running = 1'b0;
    set_status(link, status);
    @(negedge clk);

    // Start, with its strobe and the new hop in the cycle after the command
    fork
      command_write(link, CMD_START);
      begin
        do @(posedge clk); while (regs_hop_cmd_valid !== 1'b1);
        @(negedge clk);
        status.idle = 1'b0;
        status.running = 1'b1;
        status.hop = hop;
        set_status(link, status);
        hop_strobe(link, 1'b1);
      end
    join
    check_command();
    repeat (2) hop_symbol(link, hop[0]);
    hop_end(link, hop[0]);

    // Apply point of the running link
    status.hop = hop + 1'b1;
    set_status(link, status);
    hop_strobe(link, 1'b0);
    repeat (2) hop_symbol(link, status.hop[0]);

    // Stop, then the apply point of the stop's tail
    fork
      command_write(link, CMD_STOP);
      begin
        do @(posedge clk); while (regs_hop_cmd_valid !== 1'b1);
        @(negedge clk);
        status.running = 1'b0;
        set_status(link, status);
        @(negedge clk);
        status.hop = hop + 2'd2;
        set_status(link, status);
        hop_strobe(link, 1'b0);
      end
    join
    check_command();
    if (u_dut.u_hopset_quality.u_gather.slot_live[link][!status.hop[0]] !== 1'b1) begin
      fail($sformatf("link %0d: hop %0d closed at the stop's apply point", link, hop + 1'b1));
    end

    // The last symbols and the end of the hop that ended there
    repeat (2) hop_symbol(link, !status.hop[0]);
    hop_end(link, !status.hop[0]);
    repeat (40) @(negedge clk);
    status.idle = 1'b1;
    set_status(link, status);
    repeat (5) model.stats.evm_edge();
    read_check(link_addr(link, OFFSET_QUALITY));
    read_check(link_addr(link, OFFSET_STATUS));
  endtask

  // Pilot SNR and the EVM filter through the registers
  task automatic quality();
    int link;
    link = $urandom_range(NUM_LINKS - 1);
    repeat (40) begin
      est_stats_valid   = 1'b1;
      est_stats_link    = LINK_W'(link);
      est_stats_snr     = 16'($urandom());
      demap_stats_valid = 1'b1;
      demap_stats_link  = LINK_W'(link);
      demap_stats_err   = 16'($urandom_range(4000));
      model.stats.pilot_snr(link, est_stats_snr);
      model.stats.decision_error(link, demap_stats_err);
      @(negedge clk);
      est_stats_valid   = 1'b0;
      demap_stats_valid = 1'b0;
      repeat (3) @(negedge clk);
    end
    repeat (5) model.stats.evm_edge();
    read_check(link_addr(link, OFFSET_QUALITY));
  endtask

  initial begin
    build_name = $sformatf("NUM_ANTENNAS=%0d", NUM_ANTENNAS);
    done = 1'b0;
    errors = 0;
    model = new(NUM_ANTENNAS);
    // A falling edge after time 0, so flops that start from a random state see the reset
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    init_busy = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
    quiet_inputs();

    // This bench drives decision errors and burst verdicts on their own and outside any hop, which
    // the datapath never does, so the checks that pair them in job order and place them in an open
    // hop are left to the gathering's own test
    $assertoff(0, u_dut.u_hopset_quality.u_gather.u_hop_gather_checker.burst_pairing_empty);
    $assertoff(0, u_dut.u_hopset_quality.u_gather.u_hop_gather_checker.burst_pairing_full);
    $assertoff(0, u_dut.u_hopset_quality.u_gather.u_hop_gather_checker.burst_pairing_link);
    $assertoff(0, u_dut.u_hopset_quality.u_gather.u_hop_gather_checker.error_to_open_hop);
    @(negedge clk);
    randomize_levels();

    reset_and_init(1'b0);
    sweep_reads();
    sweep_writes();
    sweep_reads();
    strobe_lanes();
    shadow_apply();
    apply_cycle_writes();
    commands();
    read_in_increment_cycle(OFFSET_SEARCH_COUNT);
    read_in_increment_cycle(OFFSET_EVENT_COUNT);
    w1c_in_set_cycle();
    interrupt_line();
    write_and_read_together(1'b0);
    write_and_read_together(1'b1);
    erase_counts();
    quality();
    hopset_quality();
    randomize_levels();
    sweep_reads();

    // Reset in mid-traffic, then the reset values again
    reset_and_init(1'b1);
    sweep_reads();
    check_cfg_ports();

    // With the bench's own errors out of the way, errors and ends come only inside hops
    $asserton(0, u_dut.u_hopset_quality.u_gather.u_hop_gather_checker.burst_pairing_empty);
    $asserton(0, u_dut.u_hopset_quality.u_gather.u_hop_gather_checker.burst_pairing_full);
    $asserton(0, u_dut.u_hopset_quality.u_gather.u_hop_gather_checker.burst_pairing_link);
    $asserton(0, u_dut.u_hopset_quality.u_gather.u_hop_gather_checker.error_to_open_hop);
    stop_beside_apply(1'b1);
    stop_beside_apply(1'b0);
    check_cfg_ports();

    $display("[%s] done, %0d errors", build_name, errors);
    done = 1'b1;
  end

endmodule
