// Hop-set registers of the active set, the arm and the start set, one word per link in each array
module blx_regs_hopset_set
  import blx_pkg::*;
  import blx_regs_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_LINKS = MAX_LINKS
) (
    input logic clk,
    input logic rst_n,

    input logic                            wr_valid,
    input logic          [WORD_ADDR_W-1:0] wr_addr,
    input logic          [AXIL_DATA_W-1:0] wr_data,
    input logic          [   STROBE_W-1:0] wr_strb,
    // Only this block's flags of the read decode are used
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_read_sel_t                   rd_sel,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                   set_wr_mapped,
    output logic [AXIL_DATA_W-1:0] set_rd_data,

    // Links 16 to 31 are absent in the diversity build
    /* verilator lint_off UNUSEDSIGNAL */
    input  blx_set_status_t [MAX_LINKS-1:0] hop_regs_set_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output blx_freq_set_t   [MAX_LINKS-1:0] set_start_set,
    output logic                            regs_hop_arm_valid,
    output blx_set_arm_t                    regs_hop_arm
);

  localparam int ARRAY_W = WORD_ADDR_W - LINK_W;
  localparam int SET_HIGH_W = SET_W - AXIL_DATA_W;

  typedef struct packed {
    logic [HOP_W-1:0]                    instant;
    logic [AXIL_DATA_W-HOP_W-BYTE_W-1:0] reserved;
    logic [BYTE_W-1:0]                   set_high;
  } arm_word_t;

  typedef struct packed {
    logic [AXIL_DATA_W-20:0] reserved_high;
    blx_set_refusal_e        refusal;
    logic                    armed;
    logic [1:0]              reserved_low;
    logic [SET_SIZE_W-1:0]   size;
    logic [BYTE_W-1:0]       set_high;
  } active_high_word_t;

  // Array index of each register, above the link number
  localparam int ARRAY_LSB = BYTE_OFFSET_W + LINK_W;
  localparam logic [ARRAY_W-1:0] ARRAY_NEXT_LOW = REG_NEXT_SET_LO[AXIL_ADDR_W-1:ARRAY_LSB];
  localparam logic [ARRAY_W-1:0] ARRAY_NEXT_ARM = REG_NEXT_SET_ARM[AXIL_ADDR_W-1:ARRAY_LSB];
  localparam logic [ARRAY_W-1:0] ARRAY_START_LOW = REG_START_SET_LO[AXIL_ADDR_W-1:ARRAY_LSB];
  localparam logic [ARRAY_W-1:0] ARRAY_START_HIGH = REG_START_SET_HI[AXIL_ADDR_W-1:ARRAY_LSB];

  // Decode
  logic [    ARRAY_W-1:0] wr_array;
  logic [     LINK_W-1:0] wr_link;
  logic                   wr_link_present;
  logic [AXIL_DATA_W-1:0] wr_mask;

  assign wr_array        = wr_addr[WORD_ADDR_W-1:LINK_W];
  assign wr_link         = wr_addr[LINK_W-1:0];
  assign wr_link_present = ({1'b0, wr_link} < (LINK_W + 1)'(NUM_LINKS));
  assign wr_mask         = blx_strobe_mask(wr_strb);

  logic wr_next_low;
  logic wr_next_arm;
  logic wr_start_low;
  logic wr_start_high;

  assign wr_next_low = (wr_array == ARRAY_NEXT_LOW);
  assign wr_next_arm = (wr_array == ARRAY_NEXT_ARM);
  assign wr_start_low = (wr_array == ARRAY_START_LOW);
  assign wr_start_high = (wr_array == ARRAY_START_HIGH);
  assign set_wr_mapped = wr_link_present && (wr_next_low || wr_next_arm || wr_start_low || wr_start_high);

  // Write strobes of the four arrays, shared by the links and kept, as in the link pages
  localparam int WRITE_ARRAYS = 4;
  localparam int WRITE_NEXT_LOW = 0;
  localparam int WRITE_NEXT_ARM = 1;
  localparam int WRITE_START_LOW = 2;
  localparam int WRITE_START_HIGH = 3;

  (* keep *) logic [WRITE_ARRAYS-1:0] array_write;

  assign array_write[WRITE_NEXT_LOW]   = wr_valid && wr_next_low;
  assign array_write[WRITE_NEXT_ARM]   = wr_valid && wr_next_arm;
  assign array_write[WRITE_START_LOW]  = wr_valid && wr_start_low;
  assign array_write[WRITE_START_HIGH] = wr_valid && wr_start_high;

  // Per-link words
  logic [MAX_LINKS-1:0][AXIL_DATA_W-1:0] next_low;
  arm_word_t [MAX_LINKS-1:0] next_arm;
  logic [MAX_LINKS-1:0][AXIL_DATA_W-1:0] start_low;
  logic [MAX_LINKS-1:0][BYTE_W-1:0] start_high;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
    if (link < NUM_LINKS) begin : g_used
      (* keep *) logic [WRITE_ARRAYS-1:0] link_write;
      logic [AXIL_DATA_W-1:0] next_low_q;
      arm_word_t next_arm_q;
      logic [AXIL_DATA_W-1:0] start_low_q;
      logic [BYTE_W-1:0] start_high_q;

      assign link_write = (wr_link == LINK_W'(link)) ? array_write : '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_low_q <= '1;
        end else if (link_write[WRITE_NEXT_LOW]) begin
          next_low_q <= (next_low_q & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_arm_q <= '{instant: '0, reserved: '0, set_high: '1};
        end else if (link_write[WRITE_NEXT_ARM]) begin
          next_arm_q.instant  <= (next_arm_q.instant & ~wr_mask[AXIL_DATA_W-1-:HOP_W]) |
              (wr_data[AXIL_DATA_W-1-:HOP_W] & wr_mask[AXIL_DATA_W-1-:HOP_W]);
          next_arm_q.set_high <= (next_arm_q.set_high & ~wr_mask[BYTE_W-1:0]) |
              (wr_data[BYTE_W-1:0] & wr_mask[BYTE_W-1:0]);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          start_low_q <= '1;
        end else if (link_write[WRITE_START_LOW]) begin
          start_low_q <= (start_low_q & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          start_high_q <= '1;
        end else if (link_write[WRITE_START_HIGH]) begin
          start_high_q <= (start_high_q & ~wr_mask[BYTE_W-1:0]) | (wr_data[BYTE_W-1:0] & wr_mask[BYTE_W-1:0]);
        end
      end

      assign next_low[link]      = next_low_q;
      assign next_arm[link]      = next_arm_q;
      assign start_low[link]     = start_low_q;
      assign start_high[link]    = start_high_q;
      assign set_start_set[link] = {start_high_q[SET_HIGH_W-1:0], start_low_q};
    end else begin : g_unused
      assign next_low[link]      = '0;
      assign next_arm[link]      = '0;
      assign start_low[link]     = '0;
      assign start_high[link]    = '0;
      assign set_start_set[link] = FULL_SET;
    end
  end

  // Arm, one cycle after the write cycle with the word as the write leaves it. A write with no
  // strobes changes nothing and does not arm.
  // Reserved bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  arm_word_t arm_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign arm_merged = (next_arm[wr_link] & ~wr_mask) | (wr_data & wr_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_hop_arm_valid <= 1'b0;
    end else begin
      regs_hop_arm_valid <= wr_valid && set_wr_mapped && wr_next_arm && (wr_strb != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_hop_arm <= '0;
    end else if (array_write[WRITE_NEXT_ARM]) begin
      regs_hop_arm.link <= wr_link;
      regs_hop_arm.set <= {arm_merged.set_high[SET_HIGH_W-1:0], next_low[wr_link]};
      regs_hop_arm.instant <= arm_merged.instant;
    end
  end

  // Read view, one word per link in each of the six arrays, each gated by its select. The
  // refusal strobe goes to the interrupt causes, not to a register.
  localparam int READ_ARRAYS = 6;

  logic [MAX_LINKS-1:0][READ_ARRAYS-1:0][AXIL_DATA_W-1:0] read_word;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_read
    // The refusal strobe and the upper set bits of the active word are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    blx_set_status_t   status;
    /* verilator lint_on UNUSEDSIGNAL */
    active_high_word_t active_high;
    logic              link_read;

    assign status    = hop_regs_set_status[link];
    assign link_read = rd_sel.index[link] && (link < NUM_LINKS);

    always_comb begin
      active_high          = '0;
      active_high.set_high = BYTE_W'(status.active[SET_W-1:AXIL_DATA_W]);
      active_high.size     = status.size;
      active_high.armed    = status.armed;
      active_high.refusal  = status.refusal;
    end

    assign read_word[link][0] = (link_read && rd_sel.next_low) ? next_low[link] : '0;
    assign read_word[link][1] = (link_read && rd_sel.next_arm) ? next_arm[link] : '0;
    assign read_word[link][2] = (link_read && rd_sel.start_low) ? start_low[link] : '0;
    assign read_word[link][3] = (link_read && rd_sel.start_high) ?
        AXIL_DATA_W'(start_high[link]) : '0;
    assign read_word[link][4] = (link_read && rd_sel.active_low) ?
        status.active[AXIL_DATA_W-1:0] : '0;
    assign read_word[link][5] = (link_read && rd_sel.active_high) ? active_high : '0;
  end

  blx_regs_read_or #(
      .NUM_WORDS(MAX_LINKS * READ_ARRAYS)
  ) u_read_or (
      .words(read_word),
      .data (set_rd_data)
  );

endmodule
