// Assertions on the register file's AXI4-Lite port, commands and shadow apply
`ifndef SYNTHESIS
module blx_regfile_checker
  import blx_pkg::*;
  import blx_regs_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               init_busy,
    input logic                               s_axil_awvalid,
    input logic                               s_axil_awready,
    input logic             [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic             [     PROT_W-1:0] s_axil_awprot,
    input logic                               s_axil_wvalid,
    input logic                               s_axil_wready,
    input logic             [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic             [   STROBE_W-1:0] s_axil_wstrb,
    input logic                               s_axil_bvalid,
    input logic                               s_axil_bready,
    input logic             [     RESP_W-1:0] s_axil_bresp,
    input logic                               s_axil_arvalid,
    input logic                               s_axil_arready,
    input logic             [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic             [     PROT_W-1:0] s_axil_arprot,
    input logic                               s_axil_rvalid,
    input logic                               s_axil_rready,
    input logic             [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic             [     RESP_W-1:0] s_axil_rresp,
    // Only some fields of the command and status are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_link_cfg_t    [  MAX_LINKS-1:0] regs_cfg_shadow,
    input blx_link_cfg_t    [  MAX_LINKS-1:0] regs_cfg_active,
    input logic                               regs_hop_cmd_valid,
    input blx_cmd_t                           regs_hop_cmd,
    input logic             [  MAX_LINKS-1:0] hop_regs_apply,
    input logic             [  MAX_LINKS-1:0] hop_regs_start,
    input blx_link_status_t [  MAX_LINKS-1:0] hop_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register decode
    input logic                            wr_valid,
    input logic                            quality_wr_hit,
    input logic                            set_wr_mapped,
    input logic          [WORD_ADDR_W-1:0] rd_addr,
    input blx_read_sel_t                   rd_sel
);

  localparam int NUM_LINKS = NUM_STREAMS / NUM_ANTENNAS;
  localparam int READ_GROUPS = 22;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Channel rules of both sides
  blx_axil_checker #(
      .ADDR_W(AXIL_ADDR_W),
      .DATA_W(AXIL_DATA_W)
  ) u_axil_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp)
  );

  // Nothing accepted during the context clear
  a_no_accept_in_init :
  assert property (init_busy |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // The quality and set blocks of the hop-set page never decode the same write. The write
  // address follows AWADDR, which may be unknown between accesses, so we check only accesses.
  a_hopset_write_decode :
  assert property (wr_valid |-> !(quality_wr_hit && set_wr_mapped));

  // The read decode registered from ARADDR is that of the read address in every cycle, and it
  // selects one group of words at most
  logic [READ_GROUPS-1:0] read_groups;
  logic                   read_one_word;

  assign read_groups = {
    rd_sel.page_link != '0,
    rd_sel.id,
    rd_sel.version,
    rd_sel.build,
    rd_sel.scratch,
    rd_sel.global_status,
    rd_sel.irq_summary,
    rd_sel.sample_count,
    rd_sel.score_select,
    rd_sel.score_data,
    rd_sel.erase_active,
    rd_sel.erase_count,
    rd_sel.hopset_cfg,
    rd_sel.hopset_level,
    rd_sel.hopset_return,
    rd_sel.next_low,
    rd_sel.next_arm,
    rd_sel.start_low,
    rd_sel.start_high,
    rd_sel.active_low,
    rd_sel.active_high,
    rd_sel.proposal
  };

  assign read_one_word = $onehot0(
      rd_sel.page_link
  ) && $onehot(
      rd_sel.page_reg
  ) && $onehot(
      rd_sel.index
  );

  a_read_decode :
  assert property (rd_sel == blx_read_decode(rd_addr, NUM_LINKS));
  a_read_one_group :
  assert property ($onehot0(read_groups));
  a_read_one_word :
  assert property (read_one_word);

  // One write and one read outstanding
  a_one_write :
  assert property (s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);
  a_one_read :
  assert property (s_axil_rvalid |-> !s_axil_arready);

  // Responses held until taken
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // No unknown handshake signals
  a_known_ready :
  assert property (!$isunknown({s_axil_awready, s_axil_wready, s_axil_arready}));
  a_known_valid :
  assert property (!$isunknown({s_axil_bvalid, s_axil_rvalid, regs_hop_cmd_valid}));

  // Commands
  a_cmd_pulse :
  assert property (regs_hop_cmd_valid |=> !regs_hop_cmd_valid);
  a_cmd_answered :
  assert property (regs_hop_cmd_valid |-> s_axil_bvalid && s_axil_bresp == 2'b00);
  a_cmd_kind :
  assert property (regs_hop_cmd_valid |-> regs_hop_cmd.cmd != CMD_NONE);
  a_cmd_link :
  assert property (regs_hop_cmd_valid |-> int'(regs_hop_cmd.link) < NUM_LINKS);
  logic [MAX_LINKS-1:0] status_idle;
  logic [MAX_LINKS-1:0] status_idle_q;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_idle
    assign status_idle[link] = hop_regs_status[link].idle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_idle_q <= '0;
    end else begin
      status_idle_q <= status_idle;
    end
  end

  a_start_idle :
  assert property (regs_hop_cmd_valid && regs_hop_cmd.cmd == CMD_START |->
      status_idle_q[regs_hop_cmd.link]);

  // Shadow to active copy, and the start flag exactly on the strobe after this link's start
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic start_sent_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_sent_q <= 1'b0;
      end else begin
        start_sent_q <= regs_hop_cmd_valid && !init_busy && regs_hop_cmd.cmd == CMD_START &&
            regs_hop_cmd.link == LINK_W'(link);
      end
    end

    a_start_flag :
    assert property (hop_regs_start[link] == (hop_regs_apply[link] && start_sent_q));

    a_apply_copy :
    assert property (hop_regs_apply[link] |=> regs_cfg_active[link] == $past(
        regs_cfg_shadow[link]
    ));
    a_active_hold :
    assert property (!hop_regs_apply[link] |=> $stable(regs_cfg_active[link]));
  end

endmodule
`endif
