// Timebase of one link.
// Each stream's position advances on its own ticks, and the link sits at its later stream. Every
// cycle the registered position is compared against the sync close, the data closes of the current
// hop (once its search outcome is in) and the apply point, and whatever fires is queued here until
// the event port takes it. The search outcome, the drift filter, the hop generator, the hop records
// and the retune request of the link are kept here as well. We keep the position less the hop's
// offset and the skew check's verdict in registers of their own, so that the closes, the apply
// point and the skew check each start from a flop.
module blx_hop_link
  import blx_pkg::*;
  import blx_hop_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [LINK_W-1:0] link_index,

    input logic        [NUM_ANTENNAS-1:0] tick_valid,
    input logic        [NUM_ANTENNAS-1:0] diff_valid,
    input logic signed [  LINK_POS_W-1:0] tick_diff,

    input logic          cmd_valid,
    // The link field is decoded by the parent, and boundary_b is unused in the single build
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_cmd_t      cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SEED_W-1:0] start_gen,
    input logic [FREQ_W-1:0] start_freq,
    input blx_link_cfg_t cfg_shadow,

    input logic               result_valid,
    // Only the fields that concern the timebase are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_search_result_t result,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic sched_busy,
    input logic event_presented,

    input  logic                      event_grant,
    output logic                      event_pending,
    output blx_event_t                event_head,
    output logic       [SYMBOL_W-1:0] event_num,

    input  logic retune_load,
    input  logic retune_done,
    output logic retune_pending,

    input  logic              set_start_full,
    input  logic              set_start_freq_valid,
    input  logic [FREQ_W-1:0] set_start_freq,
    input  logic              set_start_waiting,
    input  logic [FREQ_W-1:0] set_next_freq,
    output logic              apply_point,
    output logic [SEED_W-1:0] gen_state,

    output blx_hop_info_t    info_cur,
    output blx_hop_info_t    info_prev,
    output logic             regs_apply,
    output logic             regs_start,
    output blx_link_status_t status,
    output blx_link_events_t events
);

  typedef logic signed [LINK_POS_W-1:0] pos_t;
  typedef logic signed [LINK_POS_W:0] wide_pos_t;

  localparam pos_t NOT_SEEN = {1'b1, {(LINK_POS_W - 1) {1'b0}}};
  localparam pos_t SYNC_CLOSE_POS = pos_t'(SYNC_WIN_LAST_POS);
  localparam pos_t LATEST_APPLY_POS = pos_t'(LATEST_DATA_LAST_POS + MAX_OFFSET);
  localparam logic [SYMBOL_W-1:0] ALL_DATA = SYMBOL_W'(NUM_DATA_SYMBOLS);

  // Link state
  logic                                running_q;
  logic                                skew_q;
  logic             [NUM_ANTENNAS-1:0] reached_q;
  logic             [NUM_ANTENNAS-1:0] diff_pending_q;
  pos_t                                pos_q             [NUM_ANTENNAS];
  pos_t                                pos_base          [NUM_ANTENNAS];
  logic             [NUM_ANTENNAS-1:0] tick_step;
  pos_t                                stream_pos_d      [NUM_ANTENNAS] [2];
  wide_pos_t                           stream_close_d    [NUM_ANTENNAS] [2];
  logic                                sync_done_q;
  logic             [    SYMBOL_W-1:0] data_closed_q;
  logic             [       POS_W-1:0] slot_len_q;
  logic                                slot_short_q;
  logic                                slot_long_q;
  logic signed      [     DRIFT_W-1:0] drift_q;
  logic             [      SEED_W-1:0] gen_q;
  logic                                cold_mode_q;
  logic                                cold_cmd_q;
  logic             [     EPOCH_W-1:0] epoch_q;
  logic             [MISS_COUNT_W-1:0] miss_count_q;
  logic                                last_hit_q;
  blx_hop_info_t                       cur_q;
  blx_hop_info_t                       prev_q;
  logic                                apply_q;
  logic                                start_q;

  // Event queue
  logic                                pend_sync_q;
  logic             [       HOP_W-1:0] pend_sync_hop_q;
  logic             [     EPOCH_W-1:0] pend_sync_epoch_q;
  logic             [    SYMBOL_W-1:0] pend_data_count_q;
  logic             [    SYMBOL_W-1:0] pend_data_first_q;
  logic             [       HOP_W-1:0] pend_data_hop_q;
  logic             [     EPOCH_W-1:0] pend_data_epoch_q;
  logic                                pend_data_older_q;

  // Retune request
  logic                                retune_pend_q;
  logic                                retune_wait_q;
  logic                                retune_late_q;
  logic             [RETUNE_AGE_W-1:0] retune_age_q;

  logic                                idle_q;
  blx_link_events_t                    events_q;

  // Commands. The start is kept as a net of its own, so that its many registers hang on one
  // buffer tree and no partial decode is spread among them.
  (* keep *)logic                      cmd_start;
  logic                                cmd_stop;
  logic                                cmd_cold;

  assign cmd_start = cmd_valid && (cmd.cmd == CMD_START);
  assign cmd_stop  = cmd_valid && (cmd.cmd == CMD_STOP);
  assign cmd_cold  = cmd_valid && (cmd.cmd == CMD_COLD);

  // Link position and skew
  pos_t      link_pos;
  logic      later_stream;
  logic      later_step;
  logic      skew_now;
  logic      apply_fire;
  logic      stop_tail_q;
  logic      looking;
  logic      result_match;
  wide_pos_t close_pos_q;
  logic      skew_far_q;

  // A stop reaches the samples accepted from the cycle before its write on. The last sample ahead
  // of those steps the position in the cycle of the stop's pulse, so we keep comparing for one
  // cycle after it, and for one more when that sample's count difference is still on its way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_tail_q <= 1'b0;
    end else if (cmd_start) begin
      stop_tail_q <= 1'b0;
    end else begin
      stop_tail_q <= (cmd_stop && running_q) || (stop_tail_q && (diff_pending_q != '0));
    end
  end

  assign looking = running_q || stop_tail_q;

  // Each stream has its next position and close position ready both for a step and for none, and
  // the later stream is found from the positions before this cycle's tick, so the tick only picks
  // among finished values. At most one stream ticks in a cycle.
  if (NUM_ANTENNAS == 2) begin : g_pair
    logic      first_behind;
    logic      first_level;
    pos_t      link_pos_q;
    pos_t      seen_base           [NUM_ANTENNAS];
    wide_pos_t base_gap;
    logic      gap_far;
    logic      gap_far_first_step;
    logic      gap_far_second_step;

    // A step keeps the stepping stream the later one only if it was strictly behind. When the two
    // were level, the other stream stays the later one at the old position.
    assign first_behind = pos_base[0] < pos_base[1];
    assign first_level  = pos_base[0] <= pos_base[1];
    assign later_stream = tick_step[1] ? !first_level : !first_behind;
    assign later_step   = (tick_step[0] && first_behind) || (tick_step[1] && !first_level);

    // The later stream's position is kept in its own register, so that the sync close and the
    // apply point start from a flop. Both streams move back by the same slot length at an apply
    // point, so the later stream is the same either way.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_pos_q <= NOT_SEEN;
      end else if (cmd_start) begin
        link_pos_q <= NOT_SEEN;
      end else begin
        link_pos_q <= stream_pos_d[later_stream][later_step];
      end
    end

    assign link_pos = link_pos_q;

    // Skew check. A stream with no tick since the start is taken as just short of its boundary.
    // The gap is judged on the positions as they are written, so the check reads one flop. An
    // apply point moves both streams by the same slot length and leaves the gap as it was, and a
    // start puts both streams back to the same place. A stepping stream has reached its slot, so
    // its step moves the gap by exactly one.
    for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_seen
      assign seen_base[a] = (pos_base[a] == NOT_SEEN) ? -pos_t'(1) : pos_base[a];
    end

    assign base_gap = wide_pos_t'(seen_base[0]) - wide_pos_t'(seen_base[1]);
    assign gap_far = (base_gap > wide_pos_t'(SKEW_MAX)) || (base_gap < -wide_pos_t'(SKEW_MAX));
    assign gap_far_first_step = (base_gap > wide_pos_t'(SKEW_MAX - 1)) ||
        (base_gap < -wide_pos_t'(SKEW_MAX + 1));
    assign gap_far_second_step = (base_gap > wide_pos_t'(SKEW_MAX + 1)) ||
        (base_gap < -wide_pos_t'(SKEW_MAX - 1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skew_far_q <= 1'b0;
      end else if (cmd_start) begin
        skew_far_q <= 1'b0;
      end else if (tick_step[0]) begin
        skew_far_q <= gap_far_first_step;
      end else if (tick_step[1]) begin
        skew_far_q <= gap_far_second_step;
      end else begin
        skew_far_q <= gap_far;
      end
    end
  end else begin : g_single
    assign later_stream = 1'b0;
    assign later_step   = tick_step[0];
    assign link_pos     = pos_q[0];
    assign skew_far_q   = 1'b0;
  end

  // The position less the hop's offset is written with the position and the record, so the
  // data closes and the apply point compare a flop with constants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_pos_q <= wide_pos_t'(NOT_SEEN);
    end else if (cmd_start) begin
      close_pos_q <= wide_pos_t'(NOT_SEEN);
    end else begin
      close_pos_q <= stream_close_d[later_stream][later_step];
    end
  end

  // The skew check waits while a stream's count difference is still on its way, because that
  // stream's position is one tick short until it lands
  logic active;

  assign skew_now = looking && (reached_q != '0) && (diff_pending_q == '0) && skew_far_q;
  assign active   = looking && !skew_now;

  // Sync window close
  logic sync_fire;

  assign sync_fire = active && !sync_done_q && (link_pos >= SYNC_CLOSE_POS);

  // Apply point, max(L - 1, 639 + o), or max(L - 1, 655) while the outcome is unknown. Both
  // bounds are compared on their own against constants, the slot length by its two flags.
  logic outcome_known;
  logic late_reached;
  logic short_reached;
  logic apply_forced;

  assign outcome_known = cur_q.outcome_known;
  assign late_reached = outcome_known ? (close_pos_q >= wide_pos_t'(LATEST_DATA_LAST_POS)) :
      (link_pos >= LATEST_APPLY_POS);
  assign short_reached = slot_short_q ? (link_pos >= pos_t'(NOMINAL_SLOT_LEN - 2)) :
      slot_long_q ? (link_pos >= pos_t'(NOMINAL_SLOT_LEN)) :
      (link_pos >= pos_t'(NOMINAL_SLOT_LEN - 1));
  assign apply_fire = active && cur_q.valid && late_reached && short_reached;
  assign apply_forced = apply_fire && !outcome_known;

  // Data symbol closes. A forced apply point closes every symbol whatever the position.
  logic                close_enable;
  pos_t                close_pos;
  logic [SYMBOL_W-1:0] closed_total;
  logic [SYMBOL_W-1:0] new_closed;

  assign close_enable = cur_q.valid && !skew_q && !skew_now && (outcome_known || apply_forced);
  assign close_pos    = pos_t'(close_pos_q);

  always_comb begin
    closed_total = '0;
    for (int d = 0; d < NUM_DATA_SYMBOLS; d++) begin
      if (close_pos >= pos_t'(DATA0_LAST_POS + DATA_CLOSE_STEP * d)) begin
        closed_total = SYMBOL_W'(d + 1);
      end
    end
    if (apply_forced) begin
      closed_total = ALL_DATA;
    end
  end

  assign new_closed = (close_enable && (closed_total > data_closed_q)) ?
      closed_total - data_closed_q : '0;

  // Search outcome. A start outranks a result in every register that both write, so those
  // registers take the result without the start, which comes late from the command decode. Only
  // the strobes wait for the start.
  logic result_ready;
  logic ready_hit;
  logic ready_miss;
  logic result_take;
  logic result_hit;
  logic result_miss;

  assign result_match = result_valid && cur_q.valid && !cur_q.outcome_known &&
      (result.epoch == cur_q.epoch) && (result.hop == cur_q.hop);
  assign result_ready = result_match && !apply_fire;
  assign ready_hit = result_ready && result.hit;
  assign ready_miss = result_ready && !result.hit;
  assign result_take = result_ready && !cmd_start;
  assign result_hit = result_take && result.hit;
  assign result_miss = result_take && !result.hit;

  // Consecutive misses
  logic [MISS_COUNT_W-1:0] miss_count_next;
  logic                    miss_limit_reached;
  logic                    goes_cold;

  assign miss_count_next = (miss_count_q == '1) ? miss_count_q : miss_count_q + 1'b1;
  assign miss_limit_reached = !cur_q.cold && (cur_q.cfg.miss_limit != '0) &&
      (miss_count_next >= cur_q.cfg.miss_limit);
  assign goes_cold = result_miss && miss_limit_reached;

  // Drift filter
  logic signed [  DRIFT_W:0] drift_target;
  logic signed [  DRIFT_W:0] drift_error;
  logic signed [DRIFT_W-1:0] drift_after_hit;
  logic signed [DRIFT_W-1:0] drift_after_apply;
  logic        [  POS_W-1:0] next_slot_len;
  logic                      next_slot_short;
  logic                      next_slot_long;

  assign drift_target = {
    {(DRIFT_W + 1 - OFFSET_W - DRIFT_FRAC) {result.offset[OFFSET_W-1]}},
    result.offset,
    {DRIFT_FRAC{1'b0}}
  };
  assign drift_error = drift_target - (DRIFT_W + 1)'(drift_q);
  assign drift_after_hit = drift_q + DRIFT_W'(drift_error >>> DRIFT_SHIFT);

  always_comb begin
    next_slot_short = 1'b0;
    next_slot_long  = 1'b0;
    if (drift_q >= DRIFT_W'(DRIFT_THRESHOLD)) begin
      next_slot_len     = POS_W'(NOMINAL_SLOT_LEN + 1);
      next_slot_long    = 1'b1;
      drift_after_apply = drift_q - DRIFT_W'(DRIFT_STEP);
    end else if (drift_q <= -DRIFT_W'(DRIFT_THRESHOLD)) begin
      next_slot_len     = POS_W'(NOMINAL_SLOT_LEN - 1);
      next_slot_short   = 1'b1;
      drift_after_apply = drift_q + DRIFT_W'(DRIFT_STEP);
    end else begin
      next_slot_len     = POS_W'(NOMINAL_SLOT_LEN);
      drift_after_apply = drift_q;
    end
  end

  // Next hop record
  logic                        cold_cmd_now;
  logic                        next_cold;
  logic          [  HYP_W-1:0] next_cold_round;
  logic          [EPOCH_W-1:0] run_epoch;
  logic          [ SEED_W-1:0] apply_gen;
  blx_hop_info_t               start_info;
  blx_hop_info_t               apply_info;
  blx_hop_info_t               ended_info;

  assign cold_cmd_now = cold_cmd_q || cmd_cold;
  assign next_cold = cold_mode_q || cold_cmd_now;

  always_comb begin
    next_cold_round = '0;
    if (next_cold && cur_q.cold && (cur_q.cold_round != HYP_W'(COLD_ROUNDS - 1))) begin
      next_cold_round = cur_q.cold_round + 1'b1;
    end
  end

  // The stop has already stepped the epoch when an apply point comes in the cycle after it, and
  // that hop still belongs to the run that ended
  assign run_epoch  = stop_tail_q ? epoch_q - 1'b1 : epoch_q;

  assign apply_gen  = blx_hop_gen_step(gen_q);

  always_comb begin
    start_info               = '0;
    start_info.valid         = 1'b1;
    start_info.hop           = cmd.hop;
    start_info.epoch         = epoch_q + 1'b1;
    start_info.freq          = start_freq;
    start_info.cold          = 1'b1;
    start_info.slot_base_a   = cmd.boundary_a;
    start_info.slot_base_b   = (NUM_ANTENNAS == 2) ? cmd.boundary_b : '0;
    start_info.cfg           = cur_q.cfg;

    apply_info               = cur_q;
    apply_info.hop           = cur_q.hop + 1'b1;
    apply_info.epoch         = cold_cmd_now ? run_epoch + 1'b1 : run_epoch;
    apply_info.freq          = set_next_freq;
    apply_info.cold          = next_cold;
    apply_info.cold_round    = next_cold_round;
    apply_info.outcome_known = 1'b0;
    apply_info.acq_miss      = 1'b0;
    apply_info.offset        = '0;
    apply_info.slot_base_a   = cur_q.slot_base_a + COUNT_W'(slot_len_q);
    apply_info.slot_base_b   = (NUM_ANTENNAS == 2) ? cur_q.slot_base_b + COUNT_W'(slot_len_q) : '0;

    // A hop that reaches its latest apply point without an outcome ends as a miss at offset 0
    ended_info               = cur_q;
    if (apply_forced) begin
      ended_info.outcome_known = 1'b1;
      ended_info.acq_miss      = 1'b1;
      ended_info.offset        = '0;
    end
  end

  // Hop records
  blx_hop_info_t cur_d;

  always_comb begin
    cur_d = cur_q;
    if (cmd_start) begin
      cur_d = start_info;
    end else if (apply_fire) begin
      cur_d = apply_info;
    end else if (result_ready) begin
      cur_d.outcome_known = 1'b1;
      cur_d.acq_miss      = !result.hit;
      cur_d.offset        = result.hit ? result.offset : '0;
    end

    // The configuration lands with the apply strobe, one cycle after the rest of the record
    if (apply_q) begin
      cur_d.cfg = cfg_shadow;
    end

    // A start on fewer than 40 frequencies learns its first frequency from the set select
    if (set_start_freq_valid) begin
      cur_d.freq = set_start_freq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '0;
    end else if (cmd_start || apply_fire || result_ready || apply_q || set_start_freq_valid) begin
      cur_q <= cur_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= '0;
    end else if (cmd_start) begin
      prev_q <= '0;
    end else if (apply_fire) begin
      prev_q <= ended_info;
    end
  end

  // The register file needs to know a start's strobe from an apply point's, and an apply point
  // in a stop's tail comes after the running bit has fallen, so the start is flagged here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      apply_q <= cmd_start || apply_fire;
      start_q <= cmd_start;
    end
  end

  // Run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      skew_q    <= 1'b0;
    end else if (cmd_start) begin
      running_q <= 1'b1;
      skew_q    <= 1'b0;
    end else if (cmd_stop) begin
      running_q <= 1'b0;
    end else if (skew_now) begin
      running_q <= 1'b0;
      skew_q    <= 1'b1;
    end
  end

  // Stream positions. A tick of a reached stream steps it in the cycle after the tick. Until the
  // stream reaches its slot, its position is the tick's count difference, which lands one cycle
  // later, and a step of the same stream in that cycle is added to it.
  //
  // The sums for a step and for none are kept as nets of their own, because the synthesis tool
  // otherwise moves the tick's choice back in front of their carry chains. An apply point enters
  // as the length to slide by, so it drives a few gates rather than every choice.
  //
  // An apply point and a start leave the offset at 0, and only a taken result sets it, so the
  // offset to subtract is the record's once the outcome is known and a result's before. The
  // result's match then only picks between that difference and the plain position.
  logic        [   POS_W-1:0] slide_len;
  logic signed [OFFSET_W-1:0] close_offset;
  logic                       offset_applies;
  logic                       close_less;

  assign slide_len      = apply_fire ? slot_len_q : '0;
  assign close_offset   = cur_q.outcome_known ? cur_q.offset : (result.hit ? result.offset : '0);
  assign offset_applies = cur_q.outcome_known || result_match;
  assign close_less     = offset_applies && !apply_fire;

  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_stream
    logic tick_here;
    logic diff_here;
    logic reached_d;

    assign tick_here = tick_valid[a] && running_q;
    assign tick_step[a] = tick_here && reached_q[a];
    assign diff_here = diff_pending_q[a] && diff_valid[a];

    assign pos_base[a] = diff_here ? tick_diff : pos_q[a];
    assign reached_d = diff_here ? (tick_diff >= 0) : reached_q[a];

    for (genvar step = 0; step < 2; step++) begin : g_step
      (* keep *)pos_t      pos_stepped;
      (* keep *)pos_t      pos_moved;
      (* keep *)wide_pos_t pos_less_offset;

      assign pos_stepped = pos_base[a] + pos_t'(step);
      assign pos_moved = pos_stepped - pos_t'(slide_len);
      assign pos_less_offset = wide_pos_t'(pos_stepped) - wide_pos_t'(close_offset);

      assign stream_pos_d[a][step] = pos_moved;
      assign stream_close_d[a][step] = close_less ? pos_less_offset : wide_pos_t'(pos_moved);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pos_q[a]          <= NOT_SEEN;
        reached_q[a]      <= 1'b0;
        diff_pending_q[a] <= 1'b0;
      end else if (cmd_start) begin
        pos_q[a]          <= NOT_SEEN;
        reached_q[a]      <= 1'b0;
        diff_pending_q[a] <= 1'b0;
      end else begin
        diff_pending_q[a] <= tick_here && !reached_q[a];
        if (diff_here || tick_step[a] || apply_fire) begin
          pos_q[a]     <= stream_pos_d[a][tick_step[a]];
          reached_q[a] <= reached_d;
        end
      end
    end
  end

  // Slot progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_done_q   <= 1'b0;
      data_closed_q <= '0;
    end else if (cmd_start || apply_fire) begin
      sync_done_q   <= 1'b0;
      data_closed_q <= '0;
    end else begin
      if (sync_fire) begin
        sync_done_q <= 1'b1;
      end
      if (new_closed != '0) begin
        data_closed_q <= data_closed_q + new_closed;
      end
    end
  end

  // Slot length, drift and generator. The two flags mark a slot of 639 and of 641 samples.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_len_q   <= POS_W'(NOMINAL_SLOT_LEN);
      slot_short_q <= 1'b0;
      slot_long_q  <= 1'b0;
      drift_q      <= '0;
      gen_q        <= SEED_W'(1);
    end else if (cmd_start) begin
      slot_len_q   <= POS_W'(NOMINAL_SLOT_LEN);
      slot_short_q <= 1'b0;
      slot_long_q  <= 1'b0;
      drift_q      <= '0;
      gen_q        <= start_gen;
    end else if (apply_fire) begin
      slot_len_q   <= next_slot_len;
      slot_short_q <= next_slot_short;
      slot_long_q  <= next_slot_long;
      drift_q      <= drift_after_apply;
      gen_q        <= apply_gen;
    end else if (ready_hit) begin
      drift_q <= drift_after_hit;
    end
  end

  // Acquisition mode and misses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cold_mode_q  <= 1'b1;
      miss_count_q <= '0;
      last_hit_q   <= 1'b0;
    end else if (cmd_start) begin
      cold_mode_q  <= 1'b1;
      miss_count_q <= '0;
      last_hit_q   <= 1'b0;
    end else if (apply_fire) begin
      cold_mode_q <= next_cold;
    end else if (ready_hit) begin
      cold_mode_q  <= 1'b0;
      miss_count_q <= '0;
      last_hit_q   <= 1'b1;
    end else if (ready_miss) begin
      last_hit_q <= 1'b0;
      if (miss_limit_reached) begin
        cold_mode_q  <= 1'b1;
        miss_count_q <= '0;
      end else if (!cur_q.cold) begin
        miss_count_q <= miss_count_next;
      end
    end
  end

  // Epoch and pending cold restart. A stop leaves a pending cold restart to the apply point of
  // its tail and cancels it only once the link has stopped comparing.
  logic [EPOCH_W-1:0] epoch_step;

  assign epoch_step = EPOCH_W'(cmd_start || cmd_stop) + EPOCH_W'(apply_fire && cold_cmd_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q    <= '0;
      cold_cmd_q <= 1'b0;
    end else begin
      if (epoch_step != '0) begin
        epoch_q <= epoch_q + epoch_step;
      end
      if (cmd_start || apply_fire || !looking) begin
        cold_cmd_q <= 1'b0;
      end else if (cmd_cold) begin
        cold_cmd_q <= 1'b1;
      end
    end
  end

  // Event queue
  logic                head_is_data;
  logic                sync_left;
  logic [SYMBOL_W-1:0] data_left;
  logic                data_new_entry;

  assign head_is_data = (pend_data_count_q != '0) && (!pend_sync_q || pend_data_older_q);
  assign sync_left = pend_sync_q && !(event_grant && !head_is_data);
  assign data_left = (event_grant && head_is_data) ? '0 : pend_data_count_q;
  assign data_new_entry = (new_closed != '0) && (data_left == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_sync_q       <= 1'b0;
      pend_data_count_q <= '0;
      pend_data_older_q <= 1'b0;
    end else begin
      pend_sync_q       <= sync_left || sync_fire;
      pend_data_count_q <= data_left + new_closed;
      if (data_new_entry) begin
        pend_data_older_q <= !(sync_left || sync_fire);
      end else if (sync_fire) begin
        pend_data_older_q <= (data_left != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sync_fire) begin
      pend_sync_hop_q   <= cur_q.hop;
      pend_sync_epoch_q <= cur_q.epoch;
    end
    if (data_new_entry) begin
      pend_data_first_q <= data_closed_q;
      pend_data_hop_q   <= cur_q.hop;
      pend_data_epoch_q <= cur_q.epoch;
    end
  end

  assign event_pending = pend_sync_q || (pend_data_count_q != '0);

  always_comb begin
    event_head.link = link_index;
    if (head_is_data) begin
      event_head.kind   = EV_DATA;
      event_head.hop    = pend_data_hop_q;
      event_head.symbol = pend_data_first_q;
      event_head.epoch  = pend_data_epoch_q;
      event_num         = pend_data_count_q;
    end else begin
      event_head.kind   = EV_SYNC;
      event_head.hop    = pend_sync_hop_q;
      event_head.symbol = '0;
      event_head.epoch  = pend_sync_epoch_q;
      event_num         = SYMBOL_W'(1);
    end
  end

  // Retune request
  logic retune_new;
  logic retune_latest_done;
  logic retune_age_tick;
  logic late_on_replace;
  logic late_by_age;

  assign retune_new = (cmd_start && set_start_full) || (set_start_freq_valid && running_q) ||
      apply_fire;
  assign retune_latest_done = retune_done && !retune_pend_q;
  assign retune_age_tick = tick_valid[0] && retune_wait_q &&
      (retune_age_q != RETUNE_AGE_W'(RETUNE_LATE_SAMPLES));
  assign late_on_replace = retune_new && retune_wait_q && !retune_late_q && !retune_latest_done;
  assign late_by_age = retune_age_tick && !retune_late_q && !retune_latest_done &&
      (retune_age_q == RETUNE_AGE_W'(RETUNE_LATE_SAMPLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retune_pend_q <= 1'b0;
      retune_wait_q <= 1'b0;
      retune_late_q <= 1'b0;
      retune_age_q  <= '0;
    end else if (retune_new) begin
      retune_pend_q <= 1'b1;
      retune_wait_q <= 1'b1;
      retune_late_q <= 1'b0;
      retune_age_q  <= '0;
    end else begin
      if (retune_load) begin
        retune_pend_q <= 1'b0;
      end
      if (retune_latest_done) begin
        retune_wait_q <= 1'b0;
      end
      if (late_by_age) begin
        retune_late_q <= 1'b1;
      end
      if (retune_age_tick) begin
        retune_age_q <= retune_age_q + 1'b1;
      end
    end
  end

  assign retune_pending = retune_pend_q;

  // Status
  logic search_outstanding;
  logic idle_now;

  assign search_outstanding = cur_q.valid && !skew_q && !outcome_known && sync_done_q;
  assign idle_now = !running_q && !stop_tail_q && !sched_busy && !event_pending &&
      !event_presented && !search_outstanding && (new_closed == '0) && !cmd_valid &&
      !set_start_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_now;
    end
  end

  assign status.idle       = idle_q;
  assign status.running    = running_q;
  assign status.locked     = last_hit_q && !cold_mode_q;
  assign status.cold       = cold_mode_q;
  assign status.skew_error = skew_q;
  assign status.epoch      = epoch_q;
  assign status.hop        = cur_q.hop;

  // Statistics strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q.search_hit  <= result_hit;
      events_q.search_miss <= result_miss;
      events_q.went_cold   <= goes_cold;
      events_q.dropped     <= 1'b0;
      events_q.retune_late <= late_on_replace || late_by_age;
      events_q.skew_error  <= skew_now;
    end
  end

  assign events      = events_q;
  assign info_cur    = cur_q;
  assign info_prev   = prev_q;
  assign regs_apply  = apply_q;
  assign regs_start  = start_q;
  assign apply_point = apply_fire;
  assign gen_state   = gen_q;

endmodule
