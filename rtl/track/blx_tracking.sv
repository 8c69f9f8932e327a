// Per-link CFO, NCO phase, fine timing and common-phase loop.
// A granted job leaves for the FFT exactly three cycles later with its NCO phase, increment and
// window shift. A hop's first data job takes the search result that waits for it and restarts
// the loop, and every later job continues the NCO phase from the previous job of the link.
// Feedback from the CP correlator and the CPE loop lands before the link's next grant. A job's
// timing vote waits until the job's CPE says whether the symbol was a burst, and a burst moves
// neither the timing nor the loop. What a job leaves for the link's next job is written only once
// its last CP beat shows that the FFT feed did not lose it.

// CP beats name their antenna, so NUM_ANTENNAS is unused, and init_busy only feeds the checker.
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
module blx_tracking
  import blx_pkg::*;
  import blx_track_table_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          init_busy,
    input  logic                                          sched_trk_job_valid,
    input  blx_job_t                                      sched_trk_job,
    output logic                                          trk_fft_job_valid,
    output blx_fft_job_t                                  trk_fft_job,
    input  logic                                          pool_result_valid,
    input  blx_search_result_t                            pool_result,
    input  logic                                          hop_run_start_valid,
    input  logic               [   LINK_W-1:0]            hop_run_start_link,
    input  logic                                          fft_trk_cp_valid,
    input  blx_cp_beat_t                                  fft_trk_cp,
    input  logic                                          est_trk_cpe_valid,
    input  blx_cpe_t                                      est_trk_cpe,
    output logic               [MAX_LINKS-1:0][CFO_W-1:0] trk_cfo_norm,
    output logic               [MAX_LINKS-1:0]            trk_regs_locked
);

  localparam int ANCHOR_W = 12;
  localparam int LOOP_W = 32;
  localparam int LOOP_SHIFT = 8;
  localparam int KICK_SHIFT = 7;
  localparam int ANGLE_W = 16;
  localparam int HYST_W = 2;
  localparam int HYST_SYMBOLS = 3;
  localparam int SCALE_PRODUCT_W = CFO_W + FREQ_SCALE_W + 1;
  localparam int SCALE_SHIFT = 20;
  localparam int SCALE_SUM_W = SCALE_PRODUCT_W + 1;
  localparam int RECIP_PRODUCT_W = PHASE_W + FREQ_RECIP_W + 1;
  localparam int RECIP_SHIFT = 14;
  localparam int HYP_STEP_SHIFT = PHASE_W - 5;
  localparam int FOLD_W = RECIP_PRODUCT_W + 2;
  localparam logic signed [SHIFT_W-1:0] SHIFT_MIN = -SHIFT_W'(MAX_SHIFT);
  // The late hypothesis of a shift above +1 needs a sample after the symbol closed
  localparam logic signed [SHIFT_W-1:0] SHIFT_LATEST = SHIFT_W'(1);
  localparam logic signed [CFO_W-1:0] CFO_MAX = {1'b0, {(CFO_W - 1) {1'b1}}};
  localparam logic signed [CFO_W-1:0] CFO_MIN = {1'b1, {(CFO_W - 1) {1'b0}}};
  localparam logic signed [LOOP_W-1:0] LOOP_MAX = {1'b0, {(LOOP_W - 1) {1'b1}}};
  localparam logic signed [LOOP_W-1:0] LOOP_MIN = {1'b1, {(LOOP_W - 1) {1'b0}}};
  localparam logic signed [LOOP_W:0] LOOP_ROUND = 1 <<< (LOOP_SHIFT - 1);
  // The FFT feed takes a new job only when its lane is about to end, so at most two jobs are
  // between their grant and their last CP beat. One entry more is kept as a margin.
  localparam int COMMIT_DEPTH = 3;
  localparam int COMMIT_COUNT_W = $clog2(COMMIT_DEPTH + 1);

  typedef enum logic [1:0] {
    VOTE_NONE  = 2'd0,
    VOTE_EARLY = 2'd1,
    VOTE_LATE  = 2'd2
  } vote_e;

  typedef struct packed {
    logic                    valid;
    logic [HOP_W-1:0]        hop;
    logic [EPOCH_W-1:0]      epoch;
    logic                    hit;
    logic signed [CFO_W-1:0] cfo;
  } pending_t;

  // What a job leaves for the link's next job
  typedef struct packed {
    logic [LINK_W-1:0]         link;
    logic                      first;
    logic                      take;
    logic                      slot;
    logic                      hit;
    logic signed [CFO_W-1:0]   cfo;
    logic [PHASE_W-1:0]        phase;
    logic [ANCHOR_W-1:0]       base;
    logic [PHASE_W-1:0]        inc;
    logic signed [SHIFT_W-1:0] shift;
  } commit_t;

  // Per-link state
  logic signed [CFO_W-1:0] cfo[MAX_LINKS];
  logic signed [CFO_W-1:0] carried_cfo[MAX_LINKS];
  logic signed [LOOP_W-1:0] loop_freq[MAX_LINKS];
  logic signed [ANGLE_W-1:0] phase_error[MAX_LINKS];
  logic signed [PHASE_W-1:0] kick[MAX_LINKS];
  logic [PHASE_W-1:0] anchor_phase[MAX_LINKS];
  // The anchor count is held less the link's shift, so that a job's distance to it takes one
  // subtraction in the grant path. A shift step moves it the other way.
  logic [ANCHOR_W-1:0] anchor_base[MAX_LINKS];
  logic [PHASE_W-1:0] anchor_inc[MAX_LINKS];
  logic signed [MAX_LINKS-1:0][SHIFT_W-1:0] shift;
  logic signed [SHIFT_W-1:0] last_shift[MAX_LINKS];
  vote_e hyst_vote[MAX_LINKS];
  logic [HYST_W-1:0] hyst_count[MAX_LINKS];
  logic [MAX_LINKS-1:0] locked;
  logic [EPOCH_W-1:0] job_epoch[MAX_LINKS];
  logic [HOP_W-1:0] job_hop[MAX_LINKS];
  pending_t pending[MAX_LINKS][2];
  logic [MAX_LINKS-1:0] held_valid;
  logic [MAX_LINKS-1:0] held_early;
  logic [MAX_LINKS-1:0] held_late;
  logic [MAX_LINKS-1:0] cpe_reference;
  logic [MAX_LINKS-1:0] job_lost;
  logic [MAX_LINKS-1:0] redo_first;

  // Grant stage 0: link state lookup
  blx_job_t job;
  logic [LINK_W-1:0] job_link;
  logic job_first;
  pending_t job_pending;
  logic take_result;
  logic signed [SHIFT_W-1:0] job_shift;

  assign job = sched_trk_job;
  assign job_link = job.link;
  assign job_first = job.first_of_hop || redo_first[job_link];
  assign job_pending = pending[job_link][job.hop[0]];
  assign take_result = job_first && job_pending.valid && job_pending.hop == job.hop &&
      job_pending.epoch == job.epoch;
  assign job_shift = job_first ? '0 : shift[job_link];

  // Copies of the take flag for the CFO pick of stage 1, each selecting a quarter of the bits
  localparam int TAKE_COPIES = 4;
  localparam int TAKE_GROUP = CFO_W / TAKE_COPIES;

  logic grant_s1;
  blx_job_t job_s1;
  logic take_s1;
  (* keep *) logic [TAKE_COPIES-1:0] take_cfo_s1;
  logic hit_s1;
  logic signed [SHIFT_W-1:0] shift_s1;
  logic signed [1:0] step_s1;
  logic signed [CFO_W-1:0] result_cfo_s1;
  logic signed [CFO_W-1:0] link_cfo_s1;
  logic [FREQ_SCALE_W-1:0] scale_s1;
  logic [ANCHOR_W-1:0] base_s1;
  logic [PHASE_W-1:0] inc_s1;
  logic [PHASE_W-1:0] phase_s1;
  logic signed [PHASE_W-1:0] kick_s1;
  logic signed [LOOP_W-1:0] loop_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s1 <= 1'b0;
    end else begin
      grant_s1 <= sched_trk_job_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_trk_job_valid) begin
      job_s1   <= job;
      job_s1.first_of_hop <= job_first;
      take_s1  <= take_result;
      take_cfo_s1 <= {TAKE_COPIES{take_result}};
      hit_s1   <= take_result && job_pending.hit;
      shift_s1 <= job_shift;
      step_s1  <= job_first ? '0 : 2'(job_shift - last_shift[job_link]);
      result_cfo_s1 <= job_pending.cfo;
      link_cfo_s1 <= cfo[job_link];
      scale_s1 <= FREQ_SCALE_W'(FREQ_SCALE[job.freq]);
      base_s1  <= anchor_base[job_link];
      inc_s1   <= job_first ? '0 : anchor_inc[job_link];
      phase_s1 <= job_first ? '0 : anchor_phase[job_link];
      kick_s1  <= job_first ? '0 : kick[job_link];
      loop_s1  <= job_first ? '0 : loop_freq[job_link];
    end
  end

  // Grant stage 1: frequency scaling and phase advance. Both products leave this stage as a
  // sum word and a carry word, and their last add is made in the next stage with the other terms.
  // Of the scaling only the bits from SCALE_SHIFT up go on, with the carry of the bits below and
  // the rounding half step. We pick the CFO and take the distance to the anchor here, from the
  // link's values registered at grant, so that neither waits behind the link selects and the
  // result compare of stage 0.
  logic signed [CFO_W-1:0] cfo_s1;
  logic [ANCHOR_W-1:0] delta_s1;
  logic [FREQ_SCALE_W-1:0][SCALE_SUM_W-1:0] scale_rows;
  logic [SCALE_SUM_W-1:0] scale_row_sum;
  logic [SCALE_SUM_W-1:0] scale_row_carry;
  logic [SCALE_SHIFT+1:0] scale_low;
  logic [ANCHOR_W-1:0][PHASE_W-1:0] advance_rows;
  logic [PHASE_W-1:0] advance_row_sum;
  logic [PHASE_W-1:0] advance_row_carry;

  for (genvar bit_index = 0; bit_index < CFO_W; bit_index++) begin : g_cfo_pick
    assign cfo_s1[bit_index] = take_cfo_s1[bit_index/TAKE_GROUP] ? result_cfo_s1[bit_index] :
        link_cfo_s1[bit_index];
  end

  // A first job's delta is multiplied by a zero increment, so it may ignore first_of_hop
  assign delta_s1 = job_s1.win_start_a[ANCHOR_W-1:0] - base_s1;

  for (genvar row = 0; row < FREQ_SCALE_W; row++) begin : g_scale_row
    assign scale_rows[row] = scale_s1[row] ? SCALE_SUM_W'(cfo_s1) << row : '0;
  end

  for (genvar row = 0; row < ANCHOR_W; row++) begin : g_advance_row
    assign advance_rows[row] = delta_s1[row] ? inc_s1 << row : '0;
  end

  blx_trk_carry_save #(
      .ROWS (FREQ_SCALE_W),
      .WIDTH(SCALE_SUM_W)
  ) u_scale_rows (
      .rows (scale_rows),
      .sum  (scale_row_sum),
      .carry(scale_row_carry)
  );

  assign scale_low = (SCALE_SHIFT + 2)'(scale_row_sum[SCALE_SHIFT-1:0]) +
      (SCALE_SHIFT + 2)'(scale_row_carry[SCALE_SHIFT-1:0]) +
      (SCALE_SHIFT + 2)'(1 << (SCALE_SHIFT - 1));

  blx_trk_carry_save #(
      .ROWS (ANCHOR_W),
      .WIDTH(PHASE_W)
  ) u_advance_rows (
      .rows (advance_rows),
      .sum  (advance_row_sum),
      .carry(advance_row_carry)
  );

  logic grant_s2;
  blx_job_t job_s2;
  logic take_s2;
  logic hit_s2;
  logic signed [SHIFT_W-1:0] shift_s2;
  logic signed [1:0] step_s2;
  logic signed [CFO_W-1:0] cfo_s2;
  logic [PHASE_W-1:0] scale_sum_s2;
  logic [PHASE_W-1:0] scale_carry_s2;
  logic [1:0] scale_low_carry_s2;
  logic [PHASE_W-1:0] advance_sum_s2;
  logic [PHASE_W-1:0] advance_carry_s2;
  logic [PHASE_W-1:0] phase_kick_s2;
  logic [PHASE_W-1:0] loop_inc_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s2 <= 1'b0;
    end else begin
      grant_s2 <= grant_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_s1) begin
      job_s2 <= job_s1;
      take_s2 <= take_s1;
      hit_s2 <= hit_s1;
      shift_s2 <= shift_s1;
      step_s2 <= step_s1;
      cfo_s2 <= cfo_s1;
      scale_sum_s2 <= scale_row_sum[SCALE_SHIFT+:PHASE_W];
      scale_carry_s2 <= scale_row_carry[SCALE_SHIFT+:PHASE_W];
      scale_low_carry_s2 <= scale_low[SCALE_SHIFT+:2];
      advance_sum_s2 <= advance_row_sum;
      advance_carry_s2 <= advance_row_carry;
      phase_kick_s2 <= phase_s1 + kick_s1;
      loop_inc_s2 <= PHASE_W'(((LOOP_W + 1)'(loop_s1) + LOOP_ROUND) >>> LOOP_SHIFT);
    end
  end

  // Grant stage 2: increment and phase of the window's first sample. The increment is inc(c)
  // plus the loop term.
  logic [PHASE_W-1:0] nco_inc;
  logic [PHASE_W-1:0] nco_phase;
  logic take_s3;
  logic hit_s3;
  logic signed [CFO_W-1:0] cfo_s3;

  assign nco_inc   = scale_sum_s2 + scale_carry_s2 + loop_inc_s2 + PHASE_W'(scale_low_carry_s2);
  assign nco_phase = phase_kick_s2 + advance_sum_s2 + advance_carry_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_fft_job_valid <= 1'b0;
    end else begin
      trk_fft_job_valid <= grant_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_s2) begin
      trk_fft_job.job <= job_s2;
      trk_fft_job.shift <= shift_s2;
      trk_fft_job.shift_step <= step_s2;
      trk_fft_job.nco_phase <= nco_phase;
      trk_fft_job.nco_inc <= nco_inc;
      trk_fft_job.lost <= 1'b0;
      take_s3 <= take_s2;
      hit_s3 <= hit_s2;
      cfo_s3 <= cfo_s2;
    end
  end

  // Search result intake: fold the residual back to the carrier and add the base. The lookup,
  // the residual product as a sum word and a carry word, their sum and the fold each take a
  // stage.
  logic result_s1;
  logic [LINK_W-1:0] result_link_s1;
  logic [HOP_W-1:0] result_hop_s1;
  logic [EPOCH_W-1:0] result_epoch_s1;
  logic result_hit_s1;
  logic result_cold_s1;
  logic signed [PHASE_W-1:0] result_residual_s1;
  logic signed [HYP_W-1:0] result_hypothesis_s1;
  logic [FREQ_RECIP_W-1:0] result_recip_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_s1 <= 1'b0;
    end else begin
      result_s1 <= pool_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pool_result_valid) begin
      result_link_s1 <= pool_result.link;
      result_hop_s1 <= pool_result.hop;
      result_epoch_s1 <= pool_result.epoch;
      result_hit_s1 <= pool_result.hit;
      result_cold_s1 <= pool_result.cold;
      result_residual_s1 <= pool_result.residual_inc;
      result_hypothesis_s1 <= pool_result.cold ? pool_result.int_cfo : '0;
      result_recip_s1 <= FREQ_RECIP_W'(FREQ_RECIP[pool_result.freq]);
    end
  end

  logic [FREQ_RECIP_W-1:0][RECIP_PRODUCT_W-1:0] residual_rows;
  logic [RECIP_PRODUCT_W-1:0] residual_row_sum;
  logic [RECIP_PRODUCT_W-1:0] residual_row_carry;

  for (genvar row = 0; row < FREQ_RECIP_W; row++) begin : g_residual_row
    assign residual_rows[row] = result_recip_s1[row] ?
        RECIP_PRODUCT_W'(result_residual_s1) << row : '0;
  end

  blx_trk_carry_save #(
      .ROWS (FREQ_RECIP_W),
      .WIDTH(RECIP_PRODUCT_W)
  ) u_residual_rows (
      .rows (residual_rows),
      .sum  (residual_row_sum),
      .carry(residual_row_carry)
  );

  logic result_s2;
  logic [LINK_W-1:0] result_link_s2;
  logic [HOP_W-1:0] result_hop_s2;
  logic [EPOCH_W-1:0] result_epoch_s2;
  logic result_hit_s2;
  logic signed [CFO_W-1:0] result_carried_s2;
  logic signed [CFO_W-1:0] result_base_s2;
  logic [RECIP_PRODUCT_W-1:0] residual_sum_s2;
  logic [RECIP_PRODUCT_W-1:0] residual_carry_s2;
  logic signed [HYP_W+FREQ_RECIP_W:0] hypothesis_product_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_s2 <= 1'b0;
    end else begin
      result_s2 <= result_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_s1) begin
      result_link_s2 <= result_link_s1;
      result_hop_s2 <= result_hop_s1;
      result_epoch_s2 <= result_epoch_s1;
      result_hit_s2 <= result_hit_s1;
      result_carried_s2 <= carried_cfo[result_link_s1];
      result_base_s2 <= result_cold_s1 ? '0 : carried_cfo[result_link_s1];
      residual_sum_s2 <= residual_row_sum;
      residual_carry_s2 <= residual_row_carry;
      hypothesis_product_s2 <= result_hypothesis_s1 * $signed({1'b0, result_recip_s1});
    end
  end

  logic result_s3;
  logic [LINK_W-1:0] result_link_s3;
  logic [HOP_W-1:0] result_hop_s3;
  logic [EPOCH_W-1:0] result_epoch_s3;
  logic result_hit_s3;
  logic signed [CFO_W-1:0] result_carried_s3;
  logic signed [CFO_W-1:0] result_base_s3;
  logic signed [RECIP_PRODUCT_W-1:0] residual_product_s3;
  logic signed [HYP_W+FREQ_RECIP_W:0] hypothesis_product_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_s3 <= 1'b0;
    end else begin
      result_s3 <= result_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (result_s2) begin
      result_link_s3 <= result_link_s2;
      result_hop_s3 <= result_hop_s2;
      result_epoch_s3 <= result_epoch_s2;
      result_hit_s3 <= result_hit_s2;
      result_carried_s3 <= result_carried_s2;
      result_base_s3 <= result_base_s2;
      residual_product_s3 <= residual_sum_s2 + residual_carry_s2;
      hypothesis_product_s3 <= hypothesis_product_s2;
    end
  end

  logic signed [FOLD_W-1:0] fold_sum;
  logic signed [FOLD_W-RECIP_SHIFT-1:0] fold_cfo;

  assign fold_sum = (FOLD_W'(result_base_s3) <<< RECIP_SHIFT) + FOLD_W'(residual_product_s3) +
      (FOLD_W'(hypothesis_product_s3) <<< HYP_STEP_SHIFT) + FOLD_W'(1 <<< (RECIP_SHIFT - 1));
  assign fold_cfo = fold_sum[FOLD_W-1:RECIP_SHIFT];

  logic result_s4;
  logic [LINK_W-1:0] result_link_s4;
  logic [HOP_W-1:0] result_hop_s4;
  logic [EPOCH_W-1:0] result_epoch_s4;
  logic result_hit_s4;
  logic signed [CFO_W-1:0] result_carried_s4;
  logic signed [CFO_W-1:0] result_cfo_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_s4 <= 1'b0;
    end else begin
      result_s4 <= result_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (result_s3) begin
      result_link_s4 <= result_link_s3;
      result_hop_s4 <= result_hop_s3;
      result_epoch_s4 <= result_epoch_s3;
      result_hit_s4 <= result_hit_s3;
      result_carried_s4 <= result_carried_s3;
      result_cfo_s4 <= (fold_cfo > (FOLD_W - RECIP_SHIFT)'(CFO_MAX)) ? CFO_MAX :
          (fold_cfo < (FOLD_W - RECIP_SHIFT)'(CFO_MIN)) ? CFO_MIN : CFO_W'(fold_cfo);
    end
  end

  // CP vote and CPE angle
  logic cp_current;
  logic cp_vote_valid;
  logic [LINK_W-1:0] cp_vote_link;
  logic cp_vote_early;
  logic cp_vote_late;

  assign cp_current = fft_trk_cp.epoch == job_epoch[fft_trk_cp.link] &&
      fft_trk_cp.hop == job_hop[fft_trk_cp.link];

  logic lost_beat;

  assign lost_beat = fft_trk_cp_valid && fft_trk_cp.lost && cp_current;

  blx_trk_cp_corr u_cp_corr (
      .clk             (clk),
      .rst_n           (rst_n),
      .fft_trk_cp_valid(fft_trk_cp_valid),
      .fft_trk_cp      (fft_trk_cp),
      .cp_beat_current (cp_current),
      .link_shift      (shift),
      .cp_vote_valid   (cp_vote_valid),
      .cp_vote_link    (cp_vote_link),
      .cp_vote_early   (cp_vote_early),
      .cp_vote_late    (cp_vote_late)
  );

  logic cpe_accept;
  logic cpe_busy;
  logic angle_valid;
  logic [LINK_W-1:0] angle_link;
  logic [EPOCH_W-1:0] angle_epoch;
  logic [HOP_W-1:0] angle_hop;
  logic signed [ANGLE_W-1:0] angle;

  // A hop's first symbol has no reference, so its CPE is not used, and neither is a burst's.
  // After a hop that so far had only bursts, the equalizer has nothing to measure against and
  // sends a zero correlation, whose angle would be arbitrary, so we skip that one too. Any other
  // zero correlation is used as before.
  logic cpe_zero;

  assign cpe_zero = (est_trk_cpe.corr_re == '0) && (est_trk_cpe.corr_im == '0);
  assign cpe_accept = est_trk_cpe_valid && !est_trk_cpe.first_of_hop && !est_trk_cpe.burst &&
      !(cpe_zero && !cpe_reference[est_trk_cpe.link]) && !job_lost[est_trk_cpe.link];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpe_reference <= '0;
    end else if (est_trk_cpe_valid && !job_lost[est_trk_cpe.link]) begin
      cpe_reference[est_trk_cpe.link] <= !est_trk_cpe.burst ||
          (cpe_reference[est_trk_cpe.link] && !est_trk_cpe.first_of_hop);
    end
  end

  blx_trk_cpe #(
      .ANGLE_W(ANGLE_W)
  ) u_cpe (
      .clk        (clk),
      .rst_n      (rst_n),
      .cpe_valid  (cpe_accept),
      .cpe        (est_trk_cpe),
      .cpe_busy   (cpe_busy),
      .angle_valid(angle_valid),
      .angle_link (angle_link),
      .angle_epoch(angle_epoch),
      .angle_hop  (angle_hop),
      .angle      (angle)
  );

  // Loop stage 1: accumulated phase error. The error is written to every link's phase error and
  // kick, so the loop sum reads a copy of its own that has no other load.
  logic error_valid;
  logic [LINK_W-1:0] error_link;
  logic signed [ANGLE_W-1:0] error;
  (* keep *) logic signed [ANGLE_W-1:0] loop_error;
  logic signed [LOOP_W-1:0] error_loop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
    end else begin
      error_valid <= angle_valid && angle_epoch == job_epoch[angle_link] &&
          angle_hop == job_hop[angle_link];
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid) begin
      error_link <= angle_link;
      error <= phase_error[angle_link] + angle;
      loop_error <= phase_error[angle_link] + angle;
      error_loop <= loop_freq[angle_link];
    end
  end

  logic signed [LOOP_W:0] loop_sum;

  assign loop_sum = (LOOP_W + 1)'(error_loop) + ((LOOP_W + 1)'(loop_error) <<< LOOP_SHIFT);

  // Loop stage 2: the frequency sum, saturated as it is written. It lands one cycle after the
  // phase error, still long before the link's next grant.
  logic loop_valid;
  logic [LINK_W-1:0] loop_link;
  logic signed [LOOP_W:0] loop_sum_s2;
  logic signed [LOOP_W-1:0] loop_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid <= 1'b0;
    end else begin
      loop_valid <= error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (error_valid) begin
      loop_link   <= error_link;
      loop_sum_s2 <= loop_sum;
    end
  end

  // The sum is out of range exactly when its top two bits differ
  always_comb begin
    if (loop_sum_s2[LOOP_W] != loop_sum_s2[LOOP_W-1]) begin
      loop_next = loop_sum_s2[LOOP_W] ? LOOP_MIN : LOOP_MAX;
    end else begin
      loop_next = LOOP_W'(loop_sum_s2);
    end
  end

  // The CPE of the same job arrives after its vote, and its burst mark decides whether the held
  // vote counts. The vote is judged against the shift only when it is applied, which is the
  // shift it would have met on arrival, since nothing else moves the link's shift in between.
  logic cpe_link_held;
  logic apply_valid;
  logic [LINK_W-1:0] apply_link;
  logic [MAX_LINKS-1:0] apply_link_onehot;
  logic apply_early;
  logic apply_late;

  assign cpe_link_held = held_valid[est_trk_cpe.link];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
    end else begin
      apply_valid <= est_trk_cpe_valid && !est_trk_cpe.burst && cpe_link_held &&
          !job_lost[est_trk_cpe.link];
    end
  end

  always_ff @(posedge clk) begin
    if (est_trk_cpe_valid) begin
      apply_link        <= est_trk_cpe.link;
      apply_link_onehot <= MAX_LINKS'(1) << est_trk_cpe.link;
      apply_early       <= held_early[est_trk_cpe.link];
      apply_late        <= held_late[est_trk_cpe.link];
    end
  end

  // CP vote with hysteresis
  // Every link forms its own vote and next state from its own registers, and the one-hot copy of
  // apply_link only enables the writes. This keeps the 32-to-1 selects and the write decode out
  // of the anchor's add.
  vote_e vote[MAX_LINKS];
  logic [MAX_LINKS-1:0] vote_repeat;
  logic [MAX_LINKS-1:0] vote_move;
  logic [MAX_LINKS-1:0] vote_write;

  for (genvar l = 0; l < MAX_LINKS; l++) begin : g_vote
    logic signed [SHIFT_W-1:0] vote_shift;

    assign vote_shift = shift[l];
    assign vote[l] = (apply_early && vote_shift > SHIFT_MIN) ? VOTE_EARLY :
        (apply_late && vote_shift < SHIFT_LATEST) ? VOTE_LATE : VOTE_NONE;
    assign vote_repeat[l] = vote[l] != VOTE_NONE && vote[l] == hyst_vote[l];
    assign vote_move[l] = vote_repeat[l] && hyst_count[l] == HYST_W'(HYST_SYMBOLS - 1);
  end

  assign vote_write = {MAX_LINKS{apply_valid}} & apply_link_onehot;

  // Commit queue
  // A job's anchor, previous shift, first-of-hop results and kick clear wait here from the cycle
  // it leaves until its last CP beat, and the beats come in the same order. A lost job's entry is
  // dropped, so the link's next job finds the state as if the lost job had never been granted.
  logic [LINK_W-1:0] grant_link_s2;
  commit_t commit_entry;
  commit_t commit_queue[COMMIT_DEPTH];
  commit_t commit_head;
  logic [LINK_W-1:0] commit_link;
  logic [COMMIT_COUNT_W-1:0] commit_count;
  logic [COMMIT_COUNT_W-1:0] commit_slot;
  logic outcome_valid;
  logic outcome_lost;
  logic commit_valid;

  assign grant_link_s2 = job_s2.link;

  always_comb begin
    commit_entry.link = trk_fft_job.job.link;
    commit_entry.first = trk_fft_job.job.first_of_hop;
    commit_entry.take = take_s3;
    commit_entry.slot = trk_fft_job.job.hop[0];
    commit_entry.hit = hit_s3;
    commit_entry.cfo = cfo_s3;
    commit_entry.phase = trk_fft_job.nco_phase;
    commit_entry.base = trk_fft_job.job.win_start_a[ANCHOR_W-1:0];
    commit_entry.inc = trk_fft_job.nco_inc;
    commit_entry.shift = trk_fft_job.shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_valid <= 1'b0;
    end else begin
      outcome_valid <= fft_trk_cp_valid && fft_trk_cp.last;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_trk_cp_valid && fft_trk_cp.last) begin
      outcome_lost <= fft_trk_cp.lost;
    end
  end

  assign commit_head  = commit_queue[0];
  assign commit_link  = commit_head.link;
  assign commit_valid = outcome_valid && !outcome_lost;
  assign commit_slot  = commit_count - COMMIT_COUNT_W'(outcome_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_count <= '0;
    end else begin
      commit_count <= commit_slot + COMMIT_COUNT_W'(trk_fft_job_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (outcome_valid) begin
      for (int entry = 0; entry < COMMIT_DEPTH - 1; entry++) begin
        commit_queue[entry] <= commit_queue[entry+1];
      end
    end
    if (trk_fft_job_valid) begin
      commit_queue[commit_slot] <= commit_entry;
    end
  end

  // Per-link state updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < MAX_LINKS; l++) begin
        cfo[l] <= '0;
        loop_freq[l] <= '0;
        phase_error[l] <= '0;
        kick[l] <= '0;
        anchor_phase[l] <= '0;
        anchor_base[l] <= '0;
        anchor_inc[l] <= '0;
        shift[l] <= '0;
        last_shift[l] <= '0;
        hyst_vote[l] <= VOTE_NONE;
        hyst_count[l] <= '0;
        job_epoch[l] <= '0;
        job_hop[l] <= '0;
        pending[l][0] <= '0;
        pending[l][1] <= '0;
      end
      locked <= '0;
    end else begin
      // Search results wait for their hop's first data job
      if (result_s4) begin
        pending[result_link_s4][result_hop_s4[0]] <= '{
            valid: 1'b1,
            hop: result_hop_s4,
            epoch: result_epoch_s4,
            hit: result_hit_s4,
            cfo: result_hit_s4 ? result_cfo_s4 : result_carried_s4
        };
      end

      // A start empties the link's slots, because a restart can repeat the hop counter and epoch
      // of a result that no job of the old run took
      if (hop_run_start_valid) begin
        pending[hop_run_start_link][0].valid <= 1'b0;
        pending[hop_run_start_link][1].valid <= 1'b0;
      end

      // Fine-timing votes, once the job's CPE has shown no burst
      for (int l = 0; l < MAX_LINKS; l++) begin
        if (vote_write[l]) begin
          if (vote[l] == VOTE_NONE) begin
            hyst_vote[l]  <= VOTE_NONE;
            hyst_count[l] <= '0;
          end else if (vote_move[l]) begin
            shift[l] <= (vote[l] == VOTE_EARLY) ? shift[l] - 1'b1 : shift[l] + 1'b1;
            anchor_base[l] <= (vote[l] == VOTE_EARLY) ? anchor_base[l] + 1'b1 :
                anchor_base[l] - 1'b1;
            hyst_vote[l] <= VOTE_NONE;
            hyst_count[l] <= '0;
          end else if (vote_repeat[l]) begin
            hyst_count[l] <= hyst_count[l] + 1'b1;
          end else begin
            hyst_vote[l]  <= vote[l];
            hyst_count[l] <= HYST_W'(1);
          end
        end
      end

      // Common-phase loop
      if (error_valid) begin
        phase_error[error_link] <= error;
        kick[error_link] <= PHASE_W'(error) <<< KICK_SHIFT;
      end
      if (loop_valid) begin
        loop_freq[loop_link] <= loop_next;
      end

      // Grant. The job's beats and CPE are matched against its epoch and hop, and a first job's
      // beats are judged with a shift of 0, so these are written at once. A lost first job hands
      // the hop start to the link's next job, which clears the same state again.
      if (grant_s2) begin
        job_epoch[grant_link_s2] <= job_s2.epoch;
        job_hop[grant_link_s2] <= job_s2.hop;
        if (job_s2.first_of_hop) begin
          loop_freq[grant_link_s2] <= '0;
          phase_error[grant_link_s2] <= '0;
          shift[grant_link_s2] <= '0;
          hyst_vote[grant_link_s2] <= VOTE_NONE;
          hyst_count[grant_link_s2] <= '0;
        end
      end

      // Commit of a job that was not lost, last so that it wins over feedback that arrives too
      // late
      if (commit_valid) begin
        anchor_phase[commit_link] <= commit_head.phase;
        anchor_base[commit_link] <= commit_head.base;
        anchor_inc[commit_link] <= commit_head.inc;
        kick[commit_link] <= '0;
        last_shift[commit_link] <= commit_head.shift;
        if (commit_head.first) begin
          cfo[commit_link] <= commit_head.cfo;
          locked[commit_link] <= commit_head.hit;
          if (commit_head.take) begin
            pending[commit_link][commit_head.slot].valid <= 1'b0;
          end
        end
      end
    end
  end

  // The next warm search derotates with the carried CFO, which follows the search results alone.
  // Taking it from the first data job instead would let a hop whose every data symbol was dropped
  // under output backpressure change the searches of every later hop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < MAX_LINKS; l++) begin
        carried_cfo[l] <= '0;
      end
    end else if (result_s4 && result_hit_s4) begin
      carried_cfo[result_link_s4] <= result_cfo_s4;
    end
  end

  // Lost jobs
  // The feed marks the CP beats of a job from its first failed read check on, and the last beat
  // always carries the job's outcome, some 30 cycles ahead of its vote. A lost job votes
  // nothing, its CPE is not used, its commit is dropped, and a lost first job hands the hop start
  // to the link's next job, so the link goes on as if the job had never been granted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_lost <= '0;
      redo_first <= '0;
    end else begin
      if (lost_beat) begin
        job_lost[fft_trk_cp.link] <= 1'b1;
      end
      if (outcome_valid && outcome_lost && commit_head.first) begin
        redo_first[commit_link] <= 1'b1;
      end
      if (grant_s2) begin
        job_lost[grant_link_s2] <= 1'b0;
        redo_first[grant_link_s2] <= 1'b0;
      end
    end
  end

  // Held votes. A vote waits for its job's CPE, which clears it whether or not it counts. A grant
  // also clears it, so that a vote can never reach a later job of the link.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      if (cp_vote_valid && !job_lost[cp_vote_link]) begin
        held_valid[cp_vote_link] <= 1'b1;
      end
      if (est_trk_cpe_valid) begin
        held_valid[est_trk_cpe.link] <= 1'b0;
      end
      if (grant_s2) begin
        held_valid[grant_link_s2] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cp_vote_valid) begin
      held_early[cp_vote_link] <= cp_vote_early;
      held_late[cp_vote_link]  <= cp_vote_late;
    end
  end

  for (genvar l = 0; l < MAX_LINKS; l++) begin : g_export
    assign trk_cfo_norm[l] = carried_cfo[l];
  end

  assign trk_regs_locked = locked;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNUSEDPARAM */
