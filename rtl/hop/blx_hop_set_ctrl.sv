// Hop set of one link: the active set, one armed change and the next hop's frequency.
// An arm is judged against the hop counter as it stands after the apply point of its arm cycle,
// and an armed set becomes active at the apply point whose new hop is its instant. After every
// start and apply point the link asks the shared set select for the next hop's frequency on the
// active set, and on the armed set too when that change falls on the next hop.
module blx_hop_set_ctrl
  import blx_pkg::*;
  import blx_hop_pkg::*;
  import blx_hopset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           start_valid,
    input logic          [     HOP_W-1:0] start_hop,
    input blx_freq_set_t                  start_set,
    input logic          [SET_SIZE_W-1:0] start_count,
    input logic                           arm_valid,
    input blx_freq_set_t                  arm_set,
    input logic          [SET_SIZE_W-1:0] arm_size,
    input logic          [     HOP_W-1:0] arm_instant,
    input logic                           apply_fire,
    input logic          [     HOP_W-1:0] cur_hop,
    input logic          [    SEED_W-1:0] gen_state,

    output logic                              select_request,
    output blx_select_kind_e                  select_kind,
    output logic                              select_generation,
    output logic             [    DRAW_W-1:0] select_draw,
    output blx_freq_set_t                     select_set,
    output logic             [SET_SIZE_W-1:0] select_size,
    input  logic                              select_grant,

    input logic                          answer_valid,
    input logic                          answer_generation,
    input blx_select_kind_e              answer_kind,
    input logic             [FREQ_W-1:0] answer_freq,

    output logic                         start_full,
    output logic                         start_freq_valid,
    output logic            [FREQ_W-1:0] start_freq,
    output logic                         start_waiting,
    output logic            [FREQ_W-1:0] next_freq,
    output logic                         next_freq_ready,
    output blx_set_status_t              status
);

  // Set state
  blx_freq_set_t                     active_q;
  logic             [SET_SIZE_W-1:0] active_size_q;
  logic                              armed_q;
  blx_freq_set_t                     armed_set_q;
  logic             [SET_SIZE_W-1:0] armed_size_q;
  logic             [     HOP_W-1:0] instant_q;
  blx_set_refusal_e                  refusal_q;
  logic                              refused_q;

  // Requests and answers
  logic                              generation_q;
  logic                              refresh_q;
  logic                              want_start_q;
  logic                              want_active_q;
  logic                              want_armed_q;
  logic                              start_wait_q;
  logic             [    FREQ_W-1:0] freq_active_q;
  logic             [    FREQ_W-1:0] freq_armed_q;
  logic                              active_ready_q;
  logic                              armed_ready_q;

  // Start set, all 40 when it is too small to draw from. The parent counts it.
  logic                              start_small;
  blx_freq_set_t                     start_loaded;
  logic             [SET_SIZE_W-1:0] start_loaded_size;
  logic             [     HOP_W-1:0] start_ahead;
  logic                              start_keeps_arm;

  assign start_small = (start_count < SET_SIZE_W'(MIN_SET_SIZE));
  assign start_loaded = start_small ? FULL_SET : start_set;
  assign start_loaded_size = start_small ? SET_SIZE_W'(SET_W) : start_count;
  // A start set below the floor also loads all 40, but it takes the select's answer, which keeps
  // the count off the retune path
  assign start_full = &start_set;
  assign start_ahead = instant_q - start_hop;
  assign start_keeps_arm = armed_q && (start_ahead != '0) &&
      (start_ahead <= HOP_W'(INSTANT_MAX_AHEAD));

  // Switch at the apply point whose new hop is the instant
  logic [HOP_W-1:0] next_hop;
  logic             switch_due;
  logic             switch_now;

  assign next_hop   = cur_hop + 1'b1;
  assign switch_due = armed_q && (instant_q == next_hop);
  assign switch_now = apply_fire && switch_due;

  // Arm check. The arm reaches this module a cycle after the arm cycle, so the registered hop
  // counter already holds that cycle's apply point, and an apply point of this cycle comes after
  // the arm. That keeps apply_fire out of the check.
  logic [SET_SIZE_W-1:0] arm_count;
  logic [     HOP_W-1:0] arm_ahead;
  logic                  arm_small;
  logic                  arm_out_of_range;
  logic                  arm_take;
  logic                  arm_accept;
  logic                  arm_refuse;

  assign arm_count = arm_size;
  assign arm_ahead = arm_instant - cur_hop;
  assign arm_small = (arm_count < SET_SIZE_W'(MIN_SET_SIZE));
  assign arm_out_of_range = (arm_ahead < HOP_W'(2)) || (arm_ahead > HOP_W'(INSTANT_MAX_AHEAD));
  assign arm_take = arm_valid && !start_valid;
  assign arm_accept = arm_take && !arm_small && !arm_out_of_range;
  assign arm_refuse = arm_take && (arm_small || arm_out_of_range);

  // Active set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= FULL_SET;
      active_size_q <= SET_SIZE_W'(SET_W);
    end else if (start_valid) begin
      active_q      <= start_loaded;
      active_size_q <= start_loaded_size;
    end else if (switch_now) begin
      active_q      <= armed_set_q;
      active_size_q <= armed_size_q;
    end
  end

  // Armed change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (start_valid) begin
      armed_q <= start_keeps_arm;
    end else if (arm_accept) begin
      armed_q <= 1'b1;
    end else if (switch_now) begin
      armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_set_q  <= FULL_SET;
      armed_size_q <= SET_SIZE_W'(SET_W);
      instant_q    <= '0;
    end else if (arm_accept) begin
      armed_set_q  <= arm_set;
      armed_size_q <= arm_count;
      instant_q    <= arm_instant;
    end
  end

  // Refusal code and cause
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refusal_q <= REFUSAL_NONE;
      refused_q <= 1'b0;
    end else begin
      refused_q <= arm_refuse || (start_valid && start_small);
      if (start_valid && start_small) begin
        refusal_q <= REFUSAL_START;
      end else if (arm_accept) begin
        refusal_q <= REFUSAL_NONE;
      end else if (arm_refuse) begin
        refusal_q <= arm_small ? REFUSAL_SIZE : REFUSAL_INSTANT;
      end
    end
  end

  // Requests are flagged in the cycle after a start or apply point, once the hop counter, the
  // generator and the sets have their new values. An arm in that cycle cannot put a change on the
  // next hop, so the armed request needs no second look.
  logic refresh;
  logic want_armed_now;

  assign refresh = start_valid || apply_fire;
  assign want_armed_now = armed_q && (instant_q == next_hop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_q <= 1'b0;
      generation_q <= 1'b0;
    end else begin
      refresh_q <= refresh;
      if (refresh) begin
        generation_q <= !generation_q;
      end
    end
  end

  // One request is shown at a time, the start's first
  blx_select_kind_e kind_shown;

  always_comb begin
    if (want_start_q) begin
      kind_shown = SELECT_START;
    end else if (want_active_q) begin
      kind_shown = SELECT_ACTIVE;
    end else if (want_armed_q) begin
      kind_shown = SELECT_ARMED;
    end else begin
      kind_shown = SELECT_NONE;
    end
  end

  logic grant_start;
  logic grant_active;
  logic grant_armed;

  assign grant_start  = select_grant && (kind_shown == SELECT_START);
  assign grant_active = select_grant && (kind_shown == SELECT_ACTIVE);
  assign grant_armed  = select_grant && (kind_shown == SELECT_ARMED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_start_q <= 1'b0;
    end else if (start_valid) begin
      want_start_q <= !start_full;
    end else if (grant_start) begin
      want_start_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_active_q <= 1'b0;
      want_armed_q  <= 1'b0;
    end else if (start_valid) begin
      want_active_q <= 1'b0;
      want_armed_q  <= 1'b0;
    end else if (refresh_q) begin
      want_active_q <= 1'b1;
      want_armed_q  <= want_armed_now;
    end else begin
      if (grant_active) begin
        want_active_q <= 1'b0;
      end
      if (grant_armed) begin
        want_armed_q <= 1'b0;
      end
    end
  end

  // The start's draw is the first hop's and the others are the next hop's
  // Only the upper half of the stepped state is drawn from
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEED_W-1:0] gen_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gen_next = blx_hop_gen_step(gen_state);
  assign select_request = (kind_shown != SELECT_NONE);
  assign select_kind = kind_shown;
  assign select_generation = generation_q;
  assign select_draw = want_start_q ? gen_state[SEED_W-1-:DRAW_W] : gen_next[SEED_W-1-:DRAW_W];
  assign select_set = (want_start_q || want_active_q) ? active_q : armed_set_q;
  assign select_size = (want_start_q || want_active_q) ? active_size_q : armed_size_q;

  // Answers of an earlier start or hop carry the other generation bit and are dropped
  logic answer_here;

  assign answer_here = answer_valid && (answer_generation == generation_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_active_q  <= '0;
      freq_armed_q   <= '0;
      active_ready_q <= 1'b0;
      armed_ready_q  <= 1'b0;
    end else if (refresh) begin
      active_ready_q <= 1'b0;
      armed_ready_q  <= 1'b0;
    end else if (answer_here && (answer_kind == SELECT_ACTIVE)) begin
      freq_active_q  <= answer_freq;
      active_ready_q <= 1'b1;
    end else if (answer_here && (answer_kind == SELECT_ARMED)) begin
      freq_armed_q  <= answer_freq;
      armed_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_wait_q <= 1'b0;
    end else if (start_valid) begin
      start_wait_q <= !start_full;
    end else if (start_freq_valid) begin
      start_wait_q <= 1'b0;
    end
  end

  assign start_freq_valid = answer_here && (answer_kind == SELECT_START) && start_wait_q;
  assign start_freq       = answer_freq;
  assign start_waiting    = start_wait_q;

  // Frequency of the next hop on the set that will then be in force
  assign next_freq        = switch_due ? freq_armed_q : freq_active_q;
  assign next_freq_ready  = switch_due ? armed_ready_q : active_ready_q;

  assign status.active    = active_q;
  assign status.size      = active_size_q;
  assign status.armed     = armed_q;
  assign status.refusal   = refusal_q;
  assign status.refused   = refused_q;

endmodule
