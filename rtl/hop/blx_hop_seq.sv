// Hop sequencer and timebase.
// Ticks from the ingest are turned into a position within the receiving stream's slot, first as a
// count difference against the slot base (needed until a started stream reaches its boundary) and
// then by one per-link timebase each. Links queue their own window events and retune requests, and
// two rotating arbiters hand them out one per cycle on the event port and the retune stream.
// Every link keeps its hop set beside its timebase, and one set select, shared in rotating order,
// finds each link's next frequency during the hop before.
module blx_hop_seq
  import blx_pkg::*;
  import blx_hop_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    input logic      ingest_hop_tick_valid,
    input blx_tick_t ingest_hop_tick,

    input logic                          regs_hop_cmd_valid,
    input blx_cmd_t                      regs_hop_cmd,
    // Links 16 to 31 are absent in the diversity build
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_link_cfg_t [MAX_LINKS-1:0] regs_cfg_shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    input blx_freq_set_t                 regs_hop_start_set,
    input logic                          regs_hop_arm_valid,
    input blx_set_arm_t                  regs_hop_arm,

    input logic               pool_result_valid,
    input blx_search_result_t pool_result,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_LINKS-1:0] sched_link_busy,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                             hop_sched_event_valid,
    output blx_event_t                       hop_sched_event,
    output logic             [ SYMBOL_W-1:0] hop_sched_event_num,
    output blx_hop_info_t    [MAX_LINKS-1:0] hop_info_cur,
    output blx_hop_info_t    [MAX_LINKS-1:0] hop_info_prev,
    output logic             [MAX_LINKS-1:0] hop_regs_apply,
    output logic             [MAX_LINKS-1:0] hop_regs_start,
    output blx_link_status_t [MAX_LINKS-1:0] hop_regs_status,
    output blx_link_events_t [MAX_LINKS-1:0] hop_stats_events,
    output blx_set_status_t  [MAX_LINKS-1:0] hop_regs_set_status,
    output logic                             hop_run_start_valid,
    output logic             [   LINK_W-1:0] hop_run_start_link,

    output logic        m_axis_retune_tvalid,
    input  logic        m_axis_retune_tready,
    output logic [31:0] m_axis_retune_tdata
);

  localparam int NUM_LINKS = MAX_LINKS / NUM_ANTENNAS;
  localparam int BASE_PARTS = 2;
  localparam int BASE_PART_W = COUNT_W / BASE_PARTS;
  localparam int DIFF_LOW_W = $clog2(DIFF_LIMIT + 1);
  localparam int DIFF_PART_W = (COUNT_W - DIFF_LOW_W) / 2;

  typedef logic signed [LINK_POS_W-1:0] pos_t;

  // Rotating arbitration: the lowest requesting link, and the links after a granted one, or all
  // of them after the last link
  function automatic logic [LINK_W-1:0] lowest_link(input logic [MAX_LINKS-1:0] request);
    lowest_link = '0;
    for (int link = MAX_LINKS - 1; link >= 0; link--) begin
      if (request[link]) begin
        lowest_link = LINK_W'(link);
      end
    end
  endfunction

  function automatic logic [MAX_LINKS-1:0] links_after(input logic [LINK_W-1:0] granted);
    for (int link = 0; link < MAX_LINKS; link++) begin
      links_after[link] = (LINK_W'(link) > granted) || (granted == LINK_W'(MAX_LINKS - 1));
    end
  endfunction

  // Inputs are ignored during the context clear
  logic tick_valid;
  logic cmd_valid;
  logic result_valid;

  assign tick_valid   = ingest_hop_tick_valid && !init_busy;
  assign cmd_valid    = regs_hop_cmd_valid && !init_busy;
  assign result_valid = pool_result_valid && !init_busy;

  // Arm stage. The arm is registered with its set's size before any link judges it, so the count
  // and the instant's range check sit in separate cycles.
  logic                          arm_valid_s1;
  blx_set_arm_t                  arm_s1;
  logic         [SET_SIZE_W-1:0] arm_size_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_s1 <= 1'b0;
    end else begin
      arm_valid_s1 <= regs_hop_arm_valid && !init_busy;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_hop_arm_valid) begin
      arm_s1      <= regs_hop_arm;
      arm_size_s1 <= blx_set_count(regs_hop_arm.set);
    end
  end

  // Tick decode
  logic [LINK_W-1:0] tick_link;
  logic              tick_antenna;

  if (NUM_ANTENNAS == 2) begin : g_pair_decode
    assign tick_link    = LINK_W'(ingest_hop_tick.stream >> 1);
    assign tick_antenna = ingest_hop_tick.stream[0];
  end else begin : g_single_decode
    assign tick_link    = ingest_hop_tick.stream;
    assign tick_antenna = 1'b0;
  end

  // Tick stage: the port is registered before any logic, and a link steps its reached streams
  // from here. The tick is kept as one strobe per stream, so that a link steps from flops of its
  // own and not from a compare of registers that every link shares. The stream is also registered
  // as one select bit per slot base, in one copy for each half of the base, so the base is picked
  // by one level of gates and an OR tree rather than a decoder.
  logic                                  tick_valid_s1;
  logic [NUM_STREAMS-1:0]                tick_stream_s1;
  logic [    COUNT_W-1:0]                tick_count_s1;

  (* keep *)logic [ BASE_PARTS-1:0][MAX_LINKS-1:0] tick_select_a_s1;
  (* keep *)logic [ BASE_PARTS-1:0][MAX_LINKS-1:0] tick_select_b_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_valid_s1  <= 1'b0;
      tick_stream_s1 <= '0;
    end else begin
      tick_valid_s1  <= tick_valid;
      tick_stream_s1 <= tick_valid ? (NUM_STREAMS'(1) << ingest_hop_tick.stream) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_valid) begin
      tick_count_s1    <= ingest_hop_tick.count;
      tick_select_a_s1 <= {BASE_PARTS{(MAX_LINKS'(1) << tick_link) & {MAX_LINKS{!tick_antenna}}}};
      tick_select_b_s1 <= {BASE_PARTS{(MAX_LINKS'(1) << tick_link) & {MAX_LINKS{tick_antenna}}}};
    end
  end

  // Count difference to the slot base of the ticking stream, saturated to the position range. A
  // start taken in the cycle of the tick has already written its base here, and a start taken
  // in this cycle discards the difference in the link.
  logic [COUNT_W-1:0] tick_base;
  logic [DIFF_LOW_W:0] tick_diff_low;
  logic [DIFF_PART_W:0] tick_diff_middle[2];
  logic [DIFF_PART_W:0] tick_diff_top[2];
  logic [1:0] tick_diff_middle_zero;
  logic [1:0] tick_diff_middle_ones;
  logic [1:0] tick_diff_top_zero;
  logic [1:0] tick_diff_top_ones;
  logic tick_diff_low_borrow;
  logic tick_diff_middle_borrow;
  logic [DIFF_PART_W:0] tick_diff_middle_taken;
  logic [DIFF_PART_W:0] tick_diff_top_taken;
  logic tick_diff_above;
  logic tick_diff_below;
  pos_t tick_diff;

  always_comb begin
    tick_base = '0;
    for (int part = 0; part < BASE_PARTS; part++) begin
      for (int link = 0; link < MAX_LINKS; link++) begin
        tick_base[part*BASE_PART_W+:BASE_PART_W] |=
            {BASE_PART_W{tick_select_a_s1[part][link]}}
            & hop_info_cur[link].slot_base_a[part*BASE_PART_W+:BASE_PART_W];
        tick_base[part*BASE_PART_W+:BASE_PART_W] |=
            {BASE_PART_W{tick_select_b_s1[part][link]}}
            & hop_info_cur[link].slot_base_b[part*BASE_PART_W+:BASE_PART_W];
      end
    end
  end

  // The difference is split above the bits that the saturation keeps, and the rest in a middle
  // and a top part that are each formed for both borrows. The range check is made on each part's
  // result beside its subtraction, so the borrows only pick among finished results: the whole
  // difference is above the limit when the two parts together are positive and not 0, and below
  // it when they are negative and not -1. A whole-width subtraction does not fit behind the base
  // select.
  localparam int MIDDLE_FIRST = DIFF_LOW_W;
  localparam int TOP_FIRST = DIFF_LOW_W + DIFF_PART_W;

  assign tick_diff_low = {1'b0, tick_count_s1[DIFF_LOW_W-1:0]} - {1'b0, tick_base[DIFF_LOW_W-1:0]};

  for (genvar borrow = 0; borrow < 2; borrow++) begin : g_diff_borrow
    assign tick_diff_middle[borrow] = {1'b0, tick_count_s1[MIDDLE_FIRST+:DIFF_PART_W]} -
        {1'b0, tick_base[MIDDLE_FIRST+:DIFF_PART_W]} - (DIFF_PART_W + 1)'(borrow);
    assign tick_diff_top[borrow] = {1'b0, tick_count_s1[TOP_FIRST+:DIFF_PART_W]} -
        {1'b0, tick_base[TOP_FIRST+:DIFF_PART_W]} - (DIFF_PART_W + 1)'(borrow);
    assign tick_diff_middle_zero[borrow] = tick_diff_middle[borrow][DIFF_PART_W-1:0] == '0;
    assign tick_diff_middle_ones[borrow] = tick_diff_middle[borrow][DIFF_PART_W-1:0] == '1;
    assign tick_diff_top_zero[borrow] = tick_diff_top[borrow][DIFF_PART_W-1:0] == '0;
    assign tick_diff_top_ones[borrow] = tick_diff_top[borrow][DIFF_PART_W-1:0] == '1;
  end

  assign tick_diff_low_borrow = tick_diff_low[DIFF_LOW_W];
  assign tick_diff_middle_taken = tick_diff_middle[tick_diff_low_borrow];
  assign tick_diff_middle_borrow = tick_diff_middle_taken[DIFF_PART_W];
  assign tick_diff_top_taken = tick_diff_top[tick_diff_middle_borrow];

  assign tick_diff_above = !tick_diff_top_taken[DIFF_PART_W-1] &&
      !(tick_diff_top_zero[tick_diff_middle_borrow] && tick_diff_middle_zero[tick_diff_low_borrow]);
  assign tick_diff_below = tick_diff_top_taken[DIFF_PART_W-1] &&
      !(tick_diff_top_ones[tick_diff_middle_borrow] && tick_diff_middle_ones[tick_diff_low_borrow]);

  always_comb begin
    if (tick_diff_above) begin
      tick_diff = pos_t'(DIFF_LIMIT);
    end else if (tick_diff_below) begin
      tick_diff = -pos_t'(DIFF_LIMIT + 1);
    end else begin
      tick_diff = {
        tick_diff_middle_taken[LINK_POS_W-DIFF_LOW_W-1:0], tick_diff_low[DIFF_LOW_W-1:0]
      };
    end
  end

  // Difference stage: streams that have not yet reached their slot take their position from here
  logic [NUM_STREAMS-1:0] diff_stream_s2;
  pos_t                   tick_diff_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_stream_s2 <= '0;
    end else begin
      diff_stream_s2 <= tick_stream_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_valid_s1) begin
      tick_diff_s2 <= tick_diff;
    end
  end

  // Count of the start set, and generator state and first frequency of a start. They are formed
  // in one copy for each group of eight links, because a single copy would reach all links only
  // through a buffer tree that takes as long as the count or the product before it.
  localparam int GROUP_LINKS = 8;
  localparam int LINK_GROUPS = NUM_LINKS / GROUP_LINKS;
  localparam logic [SEED_W-1:0] SEED_ONE_GEN = blx_hop_gen_step(SEED_W'(1));
  localparam logic [FREQ_W-1:0] SEED_ONE_FREQ = blx_hop_freq(SEED_ONE_GEN[SEED_W-1:SEED_HALF_W]);

  (* dont_touch *)logic [SET_SIZE_W-1:0] start_count_copy[LINK_GROUPS];
  (* dont_touch *)logic [    SEED_W-1:0] start_gen_copy  [LINK_GROUPS];
  (* dont_touch *)logic [    FREQ_W-1:0] start_freq_copy [LINK_GROUPS];

  for (genvar group = 0; group < LINK_GROUPS; group++) begin : g_start_group
    logic              seed_zero;
    logic [SEED_W-1:0] seed_gen;

    assign start_count_copy[group] = blx_set_count(regs_hop_start_set);

    // A seed of 0 runs as 1, whose state and frequency are picked last so that the zero check
    // runs beside the generator rather than ahead of it
    assign seed_zero = (regs_hop_cmd.seed == '0);
    assign seed_gen = blx_hop_gen_step(regs_hop_cmd.seed);
    assign start_gen_copy[group] = seed_zero ? SEED_ONE_GEN : seed_gen;
    assign start_freq_copy[group] = seed_zero ? SEED_ONE_FREQ :
        blx_hop_freq(seed_gen[SEED_W-1:SEED_HALF_W]);
  end

  // Per-link timebases
  logic             [MAX_LINKS-1:0]                 event_pending;
  blx_event_t       [MAX_LINKS-1:0]                 event_head;
  logic             [MAX_LINKS-1:0][  SYMBOL_W-1:0] event_num;
  logic             [MAX_LINKS-1:0]                 retune_pending;
  // Grants to absent links never occur, because they never request
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [MAX_LINKS-1:0]                 event_grant;
  logic             [MAX_LINKS-1:0]                 retune_load;
  logic             [MAX_LINKS-1:0]                 retune_done;
  /* verilator lint_on UNUSEDSIGNAL */

  blx_retune_t                                      retune_q;

  // Set select requests and answers
  logic             [MAX_LINKS-1:0]                 select_request;
  blx_select_kind_e [MAX_LINKS-1:0]                 select_kind;
  logic             [MAX_LINKS-1:0]                 select_generation;
  logic             [MAX_LINKS-1:0][    DRAW_W-1:0] select_draw;
  blx_freq_set_t    [MAX_LINKS-1:0]                 select_set;
  logic             [MAX_LINKS-1:0][SET_SIZE_W-1:0] select_size;
  // Absent links never request, so their grants never occur
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [MAX_LINKS-1:0]                 select_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             answer_valid;
  blx_select_tag_t                                  answer_tag;
  logic             [   FREQ_W-1:0]                 answer_freq;

  for (genvar k = 0; k < MAX_LINKS; k++) begin : g_link
    if (k < NUM_LINKS) begin : g_present
      logic              event_presented;
      (* keep *)logic    link_cmd_valid;
      logic              start_full;
      logic              start_freq_valid;
      logic [FREQ_W-1:0] start_freq;
      logic              start_waiting;
      logic [FREQ_W-1:0] next_freq;
      logic              apply_point;
      logic [SEED_W-1:0] gen_state;
      // The checker reads it
      /* verilator lint_off UNUSEDSIGNAL */
      logic              next_freq_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      // Each link decodes its command from the ports into a net of its own. A decode through
      // one enable shared by every link reached the links' registers far too late.
      assign event_presented = hop_sched_event_valid && (hop_sched_event.link == LINK_W'(k));
      assign link_cmd_valid  = regs_hop_cmd_valid && !init_busy &&
          (regs_hop_cmd.link == LINK_W'(k));

      blx_hop_set_ctrl u_set_ctrl (
          .clk              (clk),
          .rst_n            (rst_n),
          .start_valid      (link_cmd_valid && (regs_hop_cmd.cmd == CMD_START)),
          .start_hop        (regs_hop_cmd.hop),
          .start_set        (regs_hop_start_set),
          .start_count      (start_count_copy[k/GROUP_LINKS]),
          .arm_valid        (arm_valid_s1 && (arm_s1.link == LINK_W'(k))),
          .arm_set          (arm_s1.set),
          .arm_size         (arm_size_s1),
          .arm_instant      (arm_s1.instant),
          .apply_fire       (apply_point),
          .cur_hop          (hop_info_cur[k].hop),
          .gen_state        (gen_state),
          .select_request   (select_request[k]),
          .select_kind      (select_kind[k]),
          .select_generation(select_generation[k]),
          .select_draw      (select_draw[k]),
          .select_set       (select_set[k]),
          .select_size      (select_size[k]),
          .select_grant     (select_grant[k]),
          .answer_valid     (answer_valid && (answer_tag.link == LINK_W'(k))),
          .answer_generation(answer_tag.generation),
          .answer_kind      (answer_tag.kind),
          .answer_freq      (answer_freq),
          .start_full       (start_full),
          .start_freq_valid (start_freq_valid),
          .start_freq       (start_freq),
          .start_waiting    (start_waiting),
          .next_freq        (next_freq),
          .next_freq_ready  (next_freq_ready),
          .status           (hop_regs_set_status[k])
      );

      blx_hop_link #(
          .NUM_ANTENNAS(NUM_ANTENNAS)
      ) u_link (
          .clk                 (clk),
          .rst_n               (rst_n),
          .link_index          (LINK_W'(k)),
          .tick_valid          (tick_stream_s1[k*NUM_ANTENNAS+:NUM_ANTENNAS]),
          .diff_valid          (diff_stream_s2[k*NUM_ANTENNAS+:NUM_ANTENNAS]),
          .tick_diff           (tick_diff_s2),
          .cmd_valid           (link_cmd_valid),
          .cmd                 (regs_hop_cmd),
          .start_gen           (start_gen_copy[k/GROUP_LINKS]),
          .start_freq          (start_freq_copy[k/GROUP_LINKS]),
          .cfg_shadow          (regs_cfg_shadow[k]),
          .result_valid        (result_valid && (pool_result.link == LINK_W'(k))),
          .result              (pool_result),
          .sched_busy          (sched_link_busy[k]),
          .event_presented     (event_presented),
          .event_grant         (event_grant[k]),
          .event_pending       (event_pending[k]),
          .event_head          (event_head[k]),
          .event_num           (event_num[k]),
          .retune_load         (retune_load[k]),
          .retune_done         (retune_done[k]),
          .retune_pending      (retune_pending[k]),
          .set_start_full      (start_full),
          .set_start_freq_valid(start_freq_valid),
          .set_start_freq      (start_freq),
          .set_start_waiting   (start_waiting),
          .set_next_freq       (next_freq),
          .apply_point         (apply_point),
          .gen_state           (gen_state),
          .info_cur            (hop_info_cur[k]),
          .info_prev           (hop_info_prev[k]),
          .regs_apply          (hop_regs_apply[k]),
          .regs_start          (hop_regs_start[k]),
          .status              (hop_regs_status[k]),
          .events              (hop_stats_events[k])
      );
    end else begin : g_absent
      assign event_pending[k]       = 1'b0;
      assign event_head[k]          = '0;
      assign event_num[k]           = '0;
      assign retune_pending[k]      = 1'b0;
      assign hop_info_cur[k]        = '0;
      assign hop_info_prev[k]       = '0;
      assign hop_regs_apply[k]      = 1'b0;
      assign hop_regs_start[k]      = 1'b0;
      assign hop_regs_status[k]     = '0;
      assign hop_stats_events[k]    = '0;
      assign hop_regs_set_status[k] = SET_STATUS_RESET;
      assign select_request[k]      = 1'b0;
      assign select_kind[k]         = SELECT_NONE;
      assign select_generation[k]   = 1'b0;
      assign select_draw[k]         = '0;
      assign select_set[k]          = FULL_SET;
      assign select_size[k]         = SET_SIZE_W'(SET_W);
    end
  end

  // Shared set select. The links' requests are served in rotating order, one per cycle, and the
  // answer comes back five cycles later with the link, kind and generation bit in its tag. The
  // rotation is kept as a mask register, as for the event port.
  logic                             select_any;
  logic            [    LINK_W-1:0] select_index;
  logic            [ MAX_LINKS-1:0] select_mask_q;
  logic            [ MAX_LINKS-1:0] select_request_high;
  blx_select_tag_t                  select_tag;
  logic            [SET_SIZE_W-1:0] answer_rank;

  assign select_request_high = select_request & select_mask_q;
  assign select_any = select_request != '0;
  assign select_index = (select_request_high != '0) ? lowest_link(
      select_request_high
  ) : lowest_link(
      select_request
  );
  assign select_grant = select_any ? (MAX_LINKS'(1) << select_index) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_mask_q <= '1;
    end else if (select_any) begin
      select_mask_q <= links_after(select_index);
    end
  end

  assign select_tag.generation = select_generation[select_index];
  assign select_tag.kind       = select_kind[select_index];
  assign select_tag.link       = select_index;

  blx_hop_set_select #(
      .TAG_W(SELECT_TAG_W)
  ) u_set_select (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (select_any),
      .in_draw  (select_draw[select_index]),
      .in_set   (select_set[select_index]),
      .in_size  (select_size[select_index]),
      .in_tag   (select_tag),
      .out_valid(answer_valid),
      .out_rank (answer_rank),
      .out_freq (answer_freq),
      .out_tag  (answer_tag)
  );

  logic unused_answer_rank;
  assign unused_answer_rank = ^answer_rank;

  // Event port. Links are served in rotating order, starting from the link after the last one
  // granted. The links from that one up are kept as a mask register, so the grant starts from
  // flops and no compare against a pointer comes first.
  logic                 event_any;
  logic [   LINK_W-1:0] event_index;
  logic [MAX_LINKS-1:0] event_mask_q;
  logic [MAX_LINKS-1:0] event_pending_high;

  assign event_pending_high = event_pending & event_mask_q;
  assign event_any = event_pending != '0;
  assign event_index = (event_pending_high != '0) ? lowest_link(
      event_pending_high
  ) : lowest_link(
      event_pending
  );
  assign event_grant = event_any ? (MAX_LINKS'(1) << event_index) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_mask_q <= '1;
    end else if (event_any) begin
      event_mask_q <= links_after(event_index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_sched_event_valid <= 1'b0;
    end else begin
      hop_sched_event_valid <= event_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_sched_event     <= '0;
      hop_sched_event_num <= '0;
    end else if (event_any) begin
      hop_sched_event     <= event_head[event_index];
      hop_sched_event_num <= event_num[event_index];
    end
  end

  // Run starts. The scheduler's last admitted job, tracking's result slots and the checker's
  // event order are emptied by them, because a restart can repeat the hop counter and epoch of the
  // link's last job. The start is taken only on an idle link, so nothing of the old run is left
  // to write them afterwards.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_run_start_valid <= 1'b0;
      hop_run_start_link  <= '0;
    end else begin
      hop_run_start_valid <= cmd_valid && (regs_hop_cmd.cmd == CMD_START) &&
          ({1'b0, regs_hop_cmd.link} < (LINK_W + 1)'(NUM_LINKS));
      if (cmd_valid) begin
        hop_run_start_link <= regs_hop_cmd.link;
      end
    end
  end

  // Retune stream
  logic                 retune_free;
  logic                 retune_any;
  logic [   LINK_W-1:0] retune_index;
  logic                 retune_valid_q;
  logic [MAX_LINKS-1:0] retune_load_grant;

  assign retune_free = !retune_valid_q || m_axis_retune_tready;

  blx_rr_arbiter #(
      .N(MAX_LINKS)
  ) u_retune_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (retune_pending),
      .grant_accept(retune_free),
      .grant       (retune_load_grant),
      .grant_valid (retune_any),
      .grant_index (retune_index)
  );

  assign retune_load = retune_free ? retune_load_grant : '0;

  for (genvar k = 0; k < MAX_LINKS; k++) begin : g_retune_done
    assign retune_done[k] = retune_valid_q && m_axis_retune_tready && (retune_q.link == LINK_W'(k));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retune_valid_q <= 1'b0;
    end else if (retune_free) begin
      retune_valid_q <= retune_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retune_q <= '0;
    end else if (retune_free && retune_any) begin
      retune_q.reserved <= '0;
      retune_q.hop      <= hop_info_cur[retune_index].hop;
      retune_q.freq     <= hop_info_cur[retune_index].freq;
      retune_q.link     <= retune_index;
    end
  end

  assign m_axis_retune_tvalid = retune_valid_q;
  assign m_axis_retune_tdata  = retune_q;

endmodule
