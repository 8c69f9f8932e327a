// Register file: AXI4-Lite control of the block, one global page and one page per link.
// Each link's settings are written into a shadow set that is copied to the active set in the
// cycle the hop sequencer raises hop_regs_apply for the link, so a write never changes the hop
// in progress. Command writes become one regs_hop_cmd_valid pulse carrying the start arguments.
// Statistics and interrupt causes are kept by blx_link_stats below this module. The erasure page
// above the link pages shows each link's active erasure settings and erasure counters. The
// hop-set quality registers and the quality table sit in blx_regs_hopset_quality, and the set
// registers of the arm, the start set and the active set in blx_regs_hopset_set.
module blx_regfile
  import blx_pkg::*;
  import blx_regs_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    // AXI4-Lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [     PROT_W-1:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [   STROBE_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [     RESP_W-1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [     PROT_W-1:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [     RESP_W-1:0] s_axil_rresp,

    // Configuration and commands
    output blx_link_cfg_t    [  MAX_LINKS-1:0]              regs_cfg_shadow,
    output blx_link_cfg_t    [  MAX_LINKS-1:0]              regs_cfg_active,
    output logic                                            regs_hop_cmd_valid,
    output blx_cmd_t                                        regs_hop_cmd,
    input  logic             [  MAX_LINKS-1:0]              hop_regs_apply,
    input  logic             [  MAX_LINKS-1:0]              hop_regs_start,
    input  blx_link_status_t [  MAX_LINKS-1:0]              hop_regs_status,
    input  logic             [  MAX_LINKS-1:0]              sched_link_busy,
    input  logic             [  MAX_LINKS-1:0]              trk_regs_locked,
    input  logic             [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,

    // Hop sets
    input  blx_hopset_pkg::blx_set_status_t [MAX_LINKS-1:0] hop_regs_set_status,
    output blx_hopset_pkg::blx_freq_set_t                   regs_hop_start_set,
    output logic                                            regs_hop_arm_valid,
    output blx_hopset_pkg::blx_set_arm_t                    regs_hop_arm,

    // Statistics sources
    input blx_link_events_t   [MAX_LINKS-1:0] hop_stats_events,
    input logic               [MAX_LINKS-1:0] sched_stats_dropped,
    input logic                               demap_stats_lost_valid,
    input logic               [   LINK_W-1:0] demap_stats_lost_link,
    input logic                               pool_result_valid,
    input blx_search_result_t                 pool_result,
    input logic                               est_stats_valid,
    input logic               [   LINK_W-1:0] est_stats_link,
    input logic               [QUALITY_W-1:0] est_stats_snr,
    input logic                               demap_stats_valid,
    input logic               [   LINK_W-1:0] demap_stats_link,
    input logic               [QUALITY_W-1:0] demap_stats_err,

    // Erasure reports of the equalizer
    input logic                    eq_stats_erase_valid,
    input logic [      LINK_W-1:0] eq_stats_erase_link,
    input logic [ERASE_BINS_W-1:0] eq_stats_erase_bins,
    input logic                    eq_stats_erase_burst,

    // Hop quality sources
    input  blx_freq_set_t [MAX_LINKS-1:0]                                   hop_regs_set,
    input  logic                                                            demap_stats_hop_parity,
    input  logic                                                            demap_hop_end_valid,
    input  logic          [   LINK_W-1:0]                                   demap_hop_end_link,
    input  logic                                                            demap_hop_end_parity,
    output logic          [MAX_LINKS-1:0][HOP_SLOTS-1:0][FLOOR_LEVEL_W-1:0] regs_pool_floor_level,

    output logic irq
);

  localparam int NUM_LINKS = NUM_STREAMS / NUM_ANTENNAS;
  localparam int PAGE_INDEX_W = WORD_ADDR_W - PAGE_REG_W;
  localparam int PAGE_LANE_W = 2;
  localparam int PAGE_LANES = 2 ** PAGE_LANE_W;
  localparam int PAGE_GROUPS = 2 ** (PAGE_INDEX_W - PAGE_LANE_W);

  // Register access from the slave
  logic                   wr_valid;
  logic [WORD_ADDR_W-1:0] wr_addr;
  logic [AXIL_DATA_W-1:0] wr_data;
  logic [   STROBE_W-1:0] wr_strb;
  logic                   wr_error;
  logic                   rd_take;
  logic                   rd_valid;
  logic [WORD_ADDR_W-1:0] rd_addr;
  logic [AXIL_DATA_W-1:0] rd_data;
  logic                   rd_error;
  logic                   rd_long;
  logic                   rd_done;

  blx_axil_slave u_axil_slave (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_busy          (init_busy),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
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
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .slave_regs_wr_valid(wr_valid),
      .slave_regs_wr_addr (wr_addr),
      .slave_regs_wr_data (wr_data),
      .slave_regs_wr_strb (wr_strb),
      .regs_slave_wr_error(wr_error),
      .slave_regs_rd_take (rd_take),
      .slave_regs_rd_valid(rd_valid),
      .slave_regs_rd_addr (rd_addr),
      .regs_slave_rd_data (rd_data),
      .regs_slave_rd_error(rd_error),
      .regs_slave_rd_long (rd_long),
      .regs_slave_rd_done (rd_done)
  );

  // Protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // Read decode, taken from s_axil_araddr with the slave's ar_addr_q, so the read cycle starts
  // from one-hot selects instead of decoding the address across the whole map
  localparam blx_read_sel_t READ_SEL_RESET = blx_read_decode('0, NUM_LINKS);

  blx_read_sel_t rd_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_sel_q <= READ_SEL_RESET;
    end else if (rd_take) begin
      rd_sel_q <= blx_read_decode(s_axil_araddr[AXIL_ADDR_W-1:BYTE_OFFSET_W], NUM_LINKS);
    end
  end

  // Statistics
  logic            [MAX_LINKS-1:0] set_refused;
  blx_link_stats_t [MAX_LINKS-1:0] stats_info;
  blx_irq_causes_t [MAX_LINKS-1:0] stats_irq_status;
  logic            [MAX_LINKS-1:0] stats_irq_pending;
  logic            [MAX_LINKS-1:0] stats_clear;
  blx_irq_causes_t [MAX_LINKS-1:0] stats_irq_ack;
  blx_irq_causes_t [MAX_LINKS-1:0] irq_enable;
  logic            [MAX_LINKS-1:0] quality_change;

  blx_link_stats #(
      .NUM_LINKS(NUM_LINKS)
  ) u_link_stats (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result),
      .hop_stats_events      (hop_stats_events),
      .sched_stats_dropped   (sched_stats_dropped),
      .demap_stats_lost_valid(demap_stats_lost_valid),
      .demap_stats_lost_link (demap_stats_lost_link),
      .est_stats_valid       (est_stats_valid),
      .est_stats_link        (est_stats_link),
      .est_stats_snr         (est_stats_snr),
      .demap_stats_valid     (demap_stats_valid),
      .demap_stats_link      (demap_stats_link),
      .demap_stats_err       (demap_stats_err),
      .set_stats_refused     (set_refused),
      .eq_stats_erase_valid  (eq_stats_erase_valid),
      .eq_stats_erase_link   (eq_stats_erase_link),
      .eq_stats_erase_bins   (eq_stats_erase_bins),
      .eq_stats_erase_burst  (eq_stats_erase_burst),
      .quality_stats_change  (quality_change),
      .regs_stats_clear      (stats_clear),
      .regs_stats_irq_ack    (stats_irq_ack),
      .regs_stats_irq_enable (irq_enable),
      .stats_regs_info       (stats_info),
      .stats_regs_irq_status (stats_irq_status),
      .stats_regs_irq_pending(stats_irq_pending),
      .irq                   (irq)
  );

  // Hop-set quality registers
  logic                   quality_wr_hit;
  logic                   quality_wr_error;
  logic                   quality_rd_error;
  logic [AXIL_DATA_W-1:0] quality_rd_data;
  logic [  MAX_LINKS-1:0] hop_parity;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_parity
    assign hop_parity[link] = hop_regs_status[link].hop[0];
  end

  blx_regs_hopset_quality #(
      .NUM_LINKS(NUM_LINKS)
  ) u_hopset_quality (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wr_valid              (wr_valid),
      .wr_addr               (wr_addr),
      .wr_data               (wr_data),
      .wr_strb               (wr_strb),
      .quality_wr_hit        (quality_wr_hit),
      .quality_wr_error      (quality_wr_error),
      .rd_valid              (rd_valid),
      .rd_addr               (rd_addr),
      .rd_sel                (rd_sel_q),
      .quality_rd_error      (quality_rd_error),
      .quality_rd_data       (quality_rd_data),
      .quality_rd_long       (rd_long),
      .quality_rd_done       (rd_done),
      .hop_regs_apply        (hop_regs_apply),
      .hop_regs_start        (hop_regs_start),
      .hop_regs_parity       (hop_parity),
      .hop_regs_set          (hop_regs_set),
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
      .regs_pool_floor_level (regs_pool_floor_level),
      .quality_stats_change  (quality_change)
  );

  // Hop-set set registers
  blx_hopset_pkg::blx_freq_set_t [  MAX_LINKS-1:0] set_start_set;
  logic                                            set_wr_mapped;
  logic                          [AXIL_DATA_W-1:0] set_rd_data;

  blx_regs_hopset_set #(
      .NUM_LINKS(NUM_LINKS)
  ) u_regs_hopset_set (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_valid           (wr_valid),
      .wr_addr            (wr_addr),
      .wr_data            (wr_data),
      .wr_strb            (wr_strb),
      .rd_sel             (rd_sel_q),
      .set_wr_mapped      (set_wr_mapped),
      .set_rd_data        (set_rd_data),
      .hop_regs_set_status(hop_regs_set_status),
      .set_start_set      (set_start_set),
      .regs_hop_arm_valid (regs_hop_arm_valid),
      .regs_hop_arm       (regs_hop_arm)
  );

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_set_refused
    assign set_refused[link] = hop_regs_set_status[link].refused;
  end

  // Write decode
  logic                             wr_global;
  logic          [PAGE_INDEX_W-1:0] wr_page;
  logic                             wr_in_links;
  logic          [      LINK_W-1:0] wr_link;
  blx_link_reg_e                    wr_reg;
  logic                             wr_link_writable;
  logic                             wr_command;
  blx_cmd_e                         wr_cmd_code;
  logic                             wr_start_refused;
  logic                             wr_ok;
  logic          [ AXIL_DATA_W-1:0] wr_mask;
  logic          [   MAX_LINKS-1:0] link_idle;

  assign wr_global = (wr_addr[WORD_ADDR_W-1:GLOBAL_WORD_W] == '0);
  assign wr_page = wr_addr[WORD_ADDR_W-1:PAGE_REG_W];
  assign wr_in_links = (wr_page >= PAGE_INDEX_W'(LINK_PAGE_FIRST)) &&
      (wr_page < PAGE_INDEX_W'(LINK_PAGE_FIRST + NUM_LINKS));
  assign wr_link = LINK_W'(wr_page - PAGE_INDEX_W'(LINK_PAGE_FIRST));
  assign wr_reg = blx_link_reg_e'(wr_addr[PAGE_REG_W-1:0]);
  assign wr_mask = blx_strobe_mask(wr_strb);

  always_comb begin
    unique case (wr_reg)
      LREG_CFG, LREG_GAIN, LREG_BOUNDARY_A, LREG_BOUNDARY_B, LREG_START_HOP, LREG_SEED,
      LREG_COMMAND, LREG_IRQ_STATUS, LREG_IRQ_ENABLE, LREG_ERASE_CFG:
      wr_link_writable = 1'b1;
      default: wr_link_writable = 1'b0;
    endcase
  end

  // Commands use byte 0, so a write without that strobe issues none. The word index alone also
  // matches in the hop-set page, so the link pages are checked too.
  assign wr_command       = wr_in_links && (wr_reg == LREG_COMMAND) && wr_strb[0];
  assign wr_cmd_code      = blx_cmd_e'(wr_data[1:0]);
  assign wr_start_refused = wr_command && (wr_cmd_code == CMD_START) && !link_idle[wr_link];

  always_comb begin
    if (quality_wr_hit) begin
      wr_error = quality_wr_error;
    end else if (wr_global) begin
      wr_error = (wr_addr != REG_SCRATCH[AXIL_ADDR_W-1:BYTE_OFFSET_W]);
    end else begin
      wr_error = !((wr_in_links && wr_link_writable) || set_wr_mapped) || wr_start_refused;
    end
  end

  assign wr_ok = wr_valid && !wr_error;

  // Link page writes. The write handshake and address arrive late in the cycle, and the 32 links'
  // registers take most of the block's write enables. The handshake therefore meets the register
  // index once, in a write strobe per register that every link shares, and each link matches its
  // page from a decode of the page number in groups of four. The strobes and each link's enables
  // are kept nets, so synthesis builds this tree rather than one net of the handshake to every
  // register.
  (* keep *) logic [NUM_PAGE_REGS-1:0] reg_write;
  logic [  PAGE_GROUPS-1:0] page_group_hit;
  logic [   PAGE_LANES-1:0] page_lane_hit;

  always_comb begin
    reg_write = '0;
    reg_write[wr_reg] = wr_valid;
    page_group_hit = '0;
    page_group_hit[wr_page[PAGE_INDEX_W-1:PAGE_LANE_W]] = 1'b1;
    page_lane_hit = '0;
    page_lane_hit[wr_page[PAGE_LANE_W-1:0]] = 1'b1;
  end

  // Global scratch register. Its address is the one writable word of the global page, so the
  // enable is that address alone, without the error decode of the whole map.
  localparam logic [WORD_ADDR_W-1:0] SCRATCH_WORD = REG_SCRATCH[AXIL_ADDR_W-1:BYTE_OFFSET_W];

  logic [AXIL_DATA_W-1:0] scratch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= '0;
    end else if (wr_valid && (wr_addr == SCRATCH_WORD)) begin
      scratch_q <= (scratch_q & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  // Per-link registers
  logic [MAX_LINKS-1:0][      COUNT_W-1:0]                  boundary_a;
  logic [MAX_LINKS-1:0][      COUNT_W-1:0]                  boundary_b;
  logic [MAX_LINKS-1:0][        HOP_W-1:0]                  start_hop;
  logic [MAX_LINKS-1:0][       SEED_W-1:0]                  seed;
  logic [MAX_LINKS-1:0][NUM_PAGE_REGS-1:0][AXIL_DATA_W-1:0] page_word;
  logic [MAX_LINKS-1:0][  AXIL_DATA_W-1:0]                  erase_active_word;
  logic [MAX_LINKS-1:0][  AXIL_DATA_W-1:0]                  erase_count_word;
  logic [MAX_LINKS-1:0]                                     start_issue;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
    if (link < NUM_LINKS) begin : g_used
      localparam int PAGE = LINK_PAGE_FIRST + link;

      logic                                 page_hit;
      // Read-only words take no write
      /* verilator lint_off UNUSEDSIGNAL */
      (* keep *)logic             [NUM_PAGE_REGS-1:0] page_write;
      /* verilator lint_on UNUSEDSIGNAL */
      // Reserved bits of the merged words are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      blx_cfg_word_t                        cfg_merged;
      blx_gain_word_t                       gain_merged;
      blx_erase_word_t                      erase_merged;
      /* verilator lint_on UNUSEDSIGNAL */
      blx_link_cfg_t                        shadow_q;
      blx_link_cfg_t                        active_q;
      logic             [      COUNT_W-1:0] boundary_a_q;
      logic             [      COUNT_W-1:0] boundary_b_q;
      logic             [        HOP_W-1:0] start_hop_q;
      logic             [       SEED_W-1:0] seed_q;
      blx_irq_causes_t                      irq_enable_q;
      logic                                 start_pending_q;
      logic                                 stop_issue;
      blx_status_word_t                     status_word;
      blx_link_stats_t                      info;

      // A refused start writes nothing but the command, so the page is selected without it and
      // the start checks this link's own idle bit
      assign page_hit = page_group_hit[PAGE/PAGE_LANES] && page_lane_hit[PAGE%PAGE_LANES];
      assign page_write = page_hit ? reg_write : '0;
      assign cfg_merged = (blx_cfg_word(shadow_q) & ~wr_mask) | (wr_data & wr_mask);
      assign gain_merged = (blx_gain_word(shadow_q) & ~wr_mask) | (wr_data & wr_mask);
      assign erase_merged = (blx_erase_word(shadow_q) & ~wr_mask) | (wr_data & wr_mask);

      // Shadow set. The three words hold separate fields, so each has its own enable.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= CFG_RESET;
        end else begin
          if (page_write[LREG_CFG]) begin
            shadow_q.mod16         <= cfg_merged.mod16;
            shadow_q.smooth_en     <= cfg_merged.smooth_en;
            shadow_q.smooth_shift  <= cfg_merged.smooth_shift;
            shadow_q.miss_limit    <= cfg_merged.miss_limit;
            shadow_q.acq_threshold <= cfg_merged.acq_threshold;
            shadow_q.track_en      <= cfg_merged.track_en;
            shadow_q.track_shift   <= cfg_merged.track_shift;
          end
          if (page_write[LREG_GAIN]) begin
            shadow_q.gain_a <= gain_merged.gain_a;
            shadow_q.gain_b <= gain_merged.gain_b;
          end
          if (page_write[LREG_ERASE_CFG]) begin
            shadow_q.erase_en          <= erase_merged.erase_en;
            shadow_q.erase_bin_shift   <= erase_merged.erase_bin_shift;
            shadow_q.erase_burst_shift <= erase_merged.erase_burst_shift;
          end
        end
      end

      // Active set, copied at the apply point before any write of this cycle lands
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q <= CFG_RESET;
        end else if (hop_regs_apply[link]) begin
          active_q <= shadow_q;
        end
      end

      // Start arguments
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          boundary_a_q <= '0;
        end else if (page_write[LREG_BOUNDARY_A]) begin
          boundary_a_q <= (boundary_a_q & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          boundary_b_q <= '0;
        end else if (page_write[LREG_BOUNDARY_B]) begin
          boundary_b_q <= (boundary_b_q & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          start_hop_q <= '0;
        end else if (page_write[LREG_START_HOP]) begin
          start_hop_q <= (start_hop_q & ~wr_mask[HOP_W-1:0]) | (wr_data[HOP_W-1:0] & wr_mask[HOP_W-1:0]);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seed_q <= '0;
        end else if (page_write[LREG_SEED]) begin
          seed_q <= (seed_q & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      // Interrupt enables
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          irq_enable_q <= '0;
        end else if (page_write[LREG_IRQ_ENABLE] && wr_strb[0]) begin
          irq_enable_q <= wr_data[NUM_IRQ_CAUSES-1:0];
        end
      end

      assign stats_irq_ack[link] = (page_write[LREG_IRQ_STATUS] && wr_strb[0]) ?
          wr_data[NUM_IRQ_CAUSES-1:0] : '0;

      // Commands
      assign start_issue[link] = page_write[LREG_COMMAND] && wr_strb[0] &&
          (wr_cmd_code == CMD_START) && link_idle[link];
      assign stop_issue = page_write[LREG_COMMAND] && wr_strb[0] && (wr_cmd_code == CMD_STOP);

      // The hop sequencer shows a start one or two cycles after the pulse, so we hold the link
      // busy here until its idle bit has dropped to keep a second start from slipping through.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          start_pending_q <= 1'b0;
        end else if (start_issue[link] || stop_issue || !hop_regs_status[link].idle) begin
          start_pending_q <= start_issue[link];
        end
      end

      assign link_idle[link] = hop_regs_status[link].idle && !start_pending_q;

      // Read view
      always_comb begin
        status_word            = '0;
        status_word.idle       = link_idle[link];
        status_word.running    = hop_regs_status[link].running;
        status_word.locked     = hop_regs_status[link].locked;
        status_word.cold       = hop_regs_status[link].cold;
        status_word.skew_error = hop_regs_status[link].skew_error;
        status_word.trk_locked = trk_regs_locked[link];
        status_word.busy       = sched_link_busy[link];
        status_word.epoch      = hop_regs_status[link].epoch;
        status_word.hop        = hop_regs_status[link].hop;
      end

      assign info = stats_info[link];

      // Words of the link page, where the command word reads as zero
      always_comb begin
        page_word[link]                    = '0;
        page_word[link][LREG_CFG]          = blx_cfg_word(shadow_q);
        page_word[link][LREG_GAIN]         = blx_gain_word(shadow_q);
        page_word[link][LREG_CFG_ACTIVE]   = blx_cfg_word(active_q);
        page_word[link][LREG_GAIN_ACTIVE]  = blx_gain_word(active_q);
        page_word[link][LREG_BOUNDARY_A]   = boundary_a_q;
        page_word[link][LREG_BOUNDARY_B]   = boundary_b_q;
        page_word[link][LREG_START_HOP]    = AXIL_DATA_W'(start_hop_q);
        page_word[link][LREG_SEED]         = seed_q;
        page_word[link][LREG_STATUS]       = status_word;
        page_word[link][LREG_SEARCH_COUNT] = {info.search_misses, info.search_hits};
        page_word[link][LREG_EVENT_COUNT]  = {info.retunes_late, info.dropped};
        page_word[link][LREG_QUALITY]      = {info.evm, info.snr};
        page_word[link][LREG_IRQ_STATUS]   = AXIL_DATA_W'(stats_irq_status[link]);
        page_word[link][LREG_IRQ_ENABLE]   = AXIL_DATA_W'(irq_enable_q);
        page_word[link][LREG_ERASE_CFG]    = blx_erase_word(shadow_q);
      end

      assign regs_cfg_shadow[link]   = shadow_q;
      assign regs_cfg_active[link]   = active_q;
      assign boundary_a[link]        = boundary_a_q;
      assign boundary_b[link]        = boundary_b_q;
      assign start_hop[link]         = start_hop_q;
      assign seed[link]              = seed_q;
      assign irq_enable[link]        = irq_enable_q;
      assign stats_clear[link]       = start_issue[link];

      // Erasure page words
      assign erase_active_word[link] = blx_erase_word(active_q);
      assign erase_count_word[link]  = {info.bursts, info.erased_bins};
    end else begin : g_unused
      logic unused_link_inputs;
      assign unused_link_inputs = ^{sched_link_busy[link], trk_regs_locked[link], stats_info[link],
          stats_irq_status[link], stats_irq_pending[link], start_issue[link], hop_regs_apply[link],
          hop_regs_status[link]};

      assign regs_cfg_shadow[link] = CFG_RESET;
      assign regs_cfg_active[link] = CFG_RESET;
      assign boundary_a[link] = '0;
      assign boundary_b[link] = '0;
      assign start_hop[link] = '0;
      assign seed[link] = '0;
      assign irq_enable[link] = '0;
      assign stats_irq_ack[link] = '0;
      assign stats_clear[link] = 1'b0;
      assign start_issue[link] = 1'b0;
      assign link_idle[link] = 1'b0;
      assign page_word[link] = '0;
      assign erase_active_word[link] = '0;
      assign erase_count_word[link] = '0;
    end
  end

  // Command pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_hop_cmd_valid <= 1'b0;
    end else begin
      regs_hop_cmd_valid <= wr_ok && wr_in_links && wr_command && (wr_cmd_code != CMD_NONE);
    end
  end

  // The arguments load on every write, which keeps the command decode out of their enable. The
  // hop sequencer reads them only with the valid pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_hop_cmd       <= '0;
      regs_hop_start_set <= '1;
    end else if (wr_valid) begin
      regs_hop_cmd.link       <= wr_link;
      regs_hop_cmd.cmd        <= wr_cmd_code;
      regs_hop_cmd.boundary_a <= boundary_a[wr_link];
      regs_hop_cmd.boundary_b <= boundary_b[wr_link];
      regs_hop_cmd.hop        <= start_hop[wr_link];
      regs_hop_cmd.seed       <= seed[wr_link];
      regs_hop_start_set      <= set_start_set[wr_link];
    end
  end

  // Read view. Every word is gated by its select, and one OR tree joins them, since the decode
  // selects one word at most.
  localparam int INDEX_ARRAYS = 3;
  localparam int GLOBAL_WORDS = 6;
  localparam int READ_WORDS = MAX_LINKS * NUM_PAGE_REGS + MAX_LINKS * INDEX_ARRAYS + GLOBAL_WORDS + 2;

  logic            [   MAX_LINKS-1:0][NUM_PAGE_REGS-1:0][AXIL_DATA_W-1:0] page_read;
  logic            [   MAX_LINKS-1:0][ INDEX_ARRAYS-1:0][AXIL_DATA_W-1:0] index_read;
  logic            [GLOBAL_WORDS-1:0][  AXIL_DATA_W-1:0]                  global_read;
  blx_build_word_t                                                        build_word;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_page_read
    for (genvar word = 0; word < NUM_PAGE_REGS; word++) begin : g_word
      assign page_read[link][word] = (rd_sel_q.page_link[link] && rd_sel_q.page_reg[word]) ?
          page_word[link][word] : '0;
    end
  end

  // Erasure page and sample counts, one word per link or stream
  for (genvar index = 0; index < MAX_LINKS; index++) begin : g_index_read
    assign index_read[index][0] = (rd_sel_q.erase_active && rd_sel_q.index[index]) ?
        erase_active_word[index] : '0;
    assign index_read[index][1] = (rd_sel_q.erase_count && rd_sel_q.index[index]) ?
        erase_count_word[index] : '0;
    assign index_read[index][2] = (rd_sel_q.sample_count && rd_sel_q.index[index]) ?
        AXIL_DATA_W'(ingest_count[index]) : '0;
  end

  always_comb begin
    build_word          = '0;
    build_word.links    = 8'(NUM_LINKS);
    build_word.antennas = 2'(NUM_ANTENNAS);
  end

  assign global_read[0] = rd_sel_q.id ? BLX_ID_VALUE : '0;
  assign global_read[1] = rd_sel_q.version ? BLX_VERSION_VALUE : '0;
  assign global_read[2] = rd_sel_q.build ? AXIL_DATA_W'(build_word) : '0;
  assign global_read[3] = rd_sel_q.scratch ? scratch_q : '0;
  assign global_read[4] = AXIL_DATA_W'(rd_sel_q.global_status && !init_busy);
  assign global_read[5] = rd_sel_q.irq_summary ? AXIL_DATA_W'(stats_irq_pending) : '0;

  blx_regs_read_or #(
      .NUM_WORDS(READ_WORDS)
  ) u_read_or (
      .words({page_read, index_read, global_read, set_rd_data, quality_rd_data}),
      .data (rd_data)
  );

  assign rd_error = rd_sel_q.error || quality_rd_error;

endmodule
