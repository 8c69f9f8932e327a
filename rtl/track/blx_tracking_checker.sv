// Assertions for blx_tracking
`ifndef SYNTHESIS
/* verilator lint_off UNUSEDSIGNAL */
module blx_tracking_checker
  import blx_pkg::*;
#(
    parameter int COMMIT_DEPTH = 3,
    parameter int COMMIT_COUNT_W = 2,
    parameter int ANGLE_W = 16,
    parameter int TAKE_COPIES = 4
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            init_busy,
    input logic                                            sched_trk_job_valid,
    input blx_job_t                                        sched_trk_job,
    input logic                                            trk_fft_job_valid,
    input blx_fft_job_t                                    trk_fft_job,
    input logic                                            pool_result_valid,
    input blx_search_result_t                              pool_result,
    input logic                                            hop_run_start_valid,
    input logic               [   LINK_W-1:0]              hop_run_start_link,
    input logic                                            fft_trk_cp_valid,
    input blx_cp_beat_t                                    fft_trk_cp,
    input logic                                            est_trk_cpe_valid,
    input blx_cpe_t                                        est_trk_cpe,
    input logic                                            take_result,
    input logic                                            take_s1,
    input logic               [TAKE_COPIES-1:0]            take_cfo_s1,
    input logic                                            cp_current,
    input logic                                            cpe_busy,
    input logic                                            cp_vote_valid,
    input logic               [   LINK_W-1:0]              cp_vote_link,
    input logic                                            angle_valid,
    input logic               [   LINK_W-1:0]              angle_link,
    input logic               [  EPOCH_W-1:0]              angle_epoch,
    input logic               [    HOP_W-1:0]              angle_hop,
    input logic                                            error_valid,
    input logic               [   LINK_W-1:0]              error_link,
    input logic signed        [  ANGLE_W-1:0]              error,
    input logic signed        [  ANGLE_W-1:0]              loop_error,
    input logic                                            loop_valid,
    input logic               [   LINK_W-1:0]              loop_link,
    input logic               [  EPOCH_W-1:0]              job_epoch          [MAX_LINKS],
    input logic               [    HOP_W-1:0]              job_hop            [MAX_LINKS],
    input logic signed        [MAX_LINKS-1:0][SHIFT_W-1:0] shift,
    input logic                                            result_s1,
    input logic               [   LINK_W-1:0]              result_link_s1,
    input logic                                            result_s2,
    input logic               [   LINK_W-1:0]              result_link_s2,
    input logic                                            result_s3,
    input logic               [   LINK_W-1:0]              result_link_s3,
    input logic                                            result_s4,
    input logic               [   LINK_W-1:0]              result_link_s4,
    input logic               [MAX_LINKS-1:0]              held_valid,
    input logic               [MAX_LINKS-1:0]              job_lost,
    input logic                                            apply_valid,
    input logic               [   LINK_W-1:0]              apply_link,
    input logic               [MAX_LINKS-1:0]              apply_link_onehot,
    input logic                                            cpe_accept,
    input logic               [COMMIT_COUNT_W-1:0]         commit_count,
    input logic               [   LINK_W-1:0]              commit_link,
    input logic                                            outcome_valid,
    input logic                                            commit_valid
);

  localparam int LATENCY = 3;

  // The descriptor leaves unchanged, except that the job after a lost first job of the link is
  // made its hop's first job
  function automatic blx_job_t without_first(blx_job_t job);
    job.first_of_hop = 1'b0;
    return job;
  endfunction

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sched_trk_job_valid |-> ##LATENCY
      trk_fft_job_valid && without_first(trk_fft_job.job) == without_first($past(
      sched_trk_job, LATENCY
  )) && (trk_fft_job.job.first_of_hop || !$past(sched_trk_job.first_of_hop, LATENCY)))
  else $error("job did not leave exactly %0d cycles after its grant", LATENCY);

  a_no_spurious_job :
  assert property (@(posedge clk) disable iff (!rst_n) trk_fft_job_valid |-> $past(
      sched_trk_job_valid, LATENCY
  ))
  else $error("job left without a grant");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {trk_fft_job_valid, cp_vote_valid, error_valid, loop_valid}
  ))
  else $error("unknown tracking control");

  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) trk_fft_job_valid |-> !$isunknown(
      trk_fft_job
  ))
  else $error("unknown job fields");

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |->
      !sched_trk_job_valid && !pool_result_valid && !fft_trk_cp_valid && !est_trk_cpe_valid)
  else $error("input during the context clear");

  // A start empties the link's result slots, so no result of the old run may still be on its way
  // to them
  a_start_after_results :
  assert property (@(posedge clk) disable iff (!rst_n) hop_run_start_valid |->
      !(pool_result_valid && pool_result.link == hop_run_start_link) &&
      !(result_s1 && result_link_s1 == hop_run_start_link) &&
      !(result_s2 && result_link_s2 == hop_run_start_link) &&
      !(result_s3 && result_link_s3 == hop_run_start_link) &&
      !(result_s4 && result_link_s4 == hop_run_start_link))
  else
    $error("start of link %0d while a search result of its old run is on its way",
           hop_run_start_link);

  a_result_before_first_job :
  assert property (@(posedge clk) disable iff (!rst_n) sched_trk_job_valid &&
      sched_trk_job.first_of_hop |-> take_result)
  else
    $error(
        "first job of link %0d hop %0d found no search result",
        sched_trk_job.link,
        sched_trk_job.hop
    );

  a_result_settled :
  assert property (@(posedge clk) disable iff (!rst_n) sched_trk_job_valid &&
      sched_trk_job.first_of_hop |->
      !(pool_result_valid && pool_result.link == sched_trk_job.link) &&
      !(result_s1 && result_link_s1 == sched_trk_job.link) &&
      !(result_s2 && result_link_s2 == sched_trk_job.link) &&
      !(result_s3 && result_link_s3 == sched_trk_job.link) &&
      !(result_s4 && result_link_s4 == sched_trk_job.link))
  else $error("first job of link %0d within five cycles of its search result", sched_trk_job.link);

  a_cp_current :
  assert property (@(posedge clk) disable iff (!rst_n) fft_trk_cp_valid |-> cp_current)
  else $error("CP beat of link %0d from an old epoch or hop", fft_trk_cp.link);

  a_cpe_current :
  assert property (@(posedge clk) disable iff (!rst_n) angle_valid |->
      angle_epoch == job_epoch[angle_link] && angle_hop == job_hop[angle_link])
  else $error("CPE of link %0d from an old epoch or hop", angle_link);

  a_cpe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) est_trk_cpe_valid &&
      !est_trk_cpe.first_of_hop |-> !cpe_busy)
  else $error("CPE while the previous angle is still in the CORDIC");

  // Every job's vote is held by the time its CPE arrives, unless the job was lost
  a_vote_before_cpe :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_trk_cpe_valid && !job_lost[est_trk_cpe.link] |->
      held_valid[est_trk_cpe.link] && !(cp_vote_valid && cp_vote_link == est_trk_cpe.link))
  else $error("CPE of link %0d arrived before the vote of its job", est_trk_cpe.link);

  a_burst_no_loop :
  assert property (@(posedge clk) disable iff (!rst_n) est_trk_cpe_valid && est_trk_cpe.burst
      |-> !cpe_accept ##1 !apply_valid)
  else $error("burst CPE of link %0d moved the loop or the timing", est_trk_cpe.link);

  a_lost_no_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_trk_cpe_valid && job_lost[est_trk_cpe.link] |-> !cpe_accept ##1 !apply_valid)
  else $error("CPE of lost job of link %0d moved the loop or the timing", est_trk_cpe.link);

  // Commit queue: a job waits from the cycle it leaves until its last CP beat, and the beats come
  // in grant order
  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) trk_fft_job_valid |->
      int'(commit_count) - int'(outcome_valid) < COMMIT_DEPTH)
  else $error("more than %0d jobs between their grant and their last CP beat", COMMIT_DEPTH);

  a_outcome_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_valid |->
      commit_count != '0 && commit_link == $past(fft_trk_cp.link))
  else $error("last CP beat of link %0d is not that of the oldest job waiting for it (link %0d)",
              $past(fft_trk_cp.link), commit_link);

  a_commit_after_feedback :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |->
      !(apply_valid && apply_link == commit_link) && !(error_valid && error_link == commit_link) &&
      !(loop_valid && loop_link == commit_link))
  else $error("feedback of link %0d landed with the commit of its job", commit_link);

  // The loop sum reads a register copy of the phase error
  a_loop_error_copy :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> loop_error == error)
  else $error("loop copy of the phase error of link %0d differs", error_link);

  // The CFO pick of grant stage 1 reads copies of the take flag, loaded beside it at every grant
  logic take_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_loaded <= 1'b0;
    end else if (sched_trk_job_valid) begin
      take_loaded <= 1'b1;
    end
  end

  a_take_copies :
  assert property (@(posedge clk) disable iff (!rst_n) take_loaded |->
      take_cfo_s1 == {TAKE_COPIES{take_s1}})
  else $error("a copy of the take flag differs from take_s1");

  // The vote's write enables come from a one-hot copy of apply_link, loaded beside it. Neither has
  // a reset, so the two are compared once a CPE has loaded them.
  logic apply_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_loaded <= 1'b0;
    end else if (est_trk_cpe_valid) begin
      apply_loaded <= 1'b1;
    end
  end

  a_apply_link_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) apply_loaded |->
      apply_link_onehot == MAX_LINKS'(1) << apply_link)
  else $error("one-hot copy of the vote's link differs from link %0d", apply_link);

  for (genvar l = 0; l < MAX_LINKS; l++) begin : g_link
    logic cp_open;
    logic cpe_open;
    logic vote_open;
    logic loop_open;
    logic [EPOCH_W-1:0] vote_epoch;
    logic [HOP_W-1:0] vote_hop;

    // Epoch and hop of the job whose vote is held
    always_ff @(posedge clk) begin
      if (cp_vote_valid && cp_vote_link == LINK_W'(l)) begin
        vote_epoch <= job_epoch[l];
        vote_hop   <= job_hop[l];
      end
    end

    a_held_vote_same_job :
    assert property (@(posedge clk) disable iff (!rst_n) est_trk_cpe_valid &&
        est_trk_cpe.link == LINK_W'(l) && held_valid[l] |->
        est_trk_cpe.epoch == vote_epoch && est_trk_cpe.hop == vote_hop)
    else $error("held vote of link %0d and its CPE belong to different jobs", l);

    // Feedback of the link's last job, from its arrival until it has been applied
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cp_open   <= 1'b0;
        cpe_open  <= 1'b0;
        vote_open <= 1'b0;
        loop_open <= 1'b0;
      end else begin
        if (trk_fft_job_valid && trk_fft_job.job.link == LINK_W'(l)) begin
          cp_open  <= 1'b1;
          cpe_open <= !trk_fft_job.job.first_of_hop;
        end else begin
          if (fft_trk_cp_valid && fft_trk_cp.last && fft_trk_cp.link == LINK_W'(l)) begin
            cp_open <= 1'b0;
          end
          if (est_trk_cpe_valid && est_trk_cpe.link == LINK_W'(l)) begin
            cpe_open <= 1'b0;
          end
        end
        if (fft_trk_cp_valid && fft_trk_cp.last && fft_trk_cp.link == LINK_W'(l)) begin
          vote_open <= 1'b1;
        end else if (cp_vote_valid && cp_vote_link == LINK_W'(l)) begin
          vote_open <= 1'b0;
        end
        // A first-of-hop or burst CPE leaves the loop alone
        if (cpe_accept && est_trk_cpe.link == LINK_W'(l)) begin
          loop_open <= 1'b1;
        end else if (loop_valid && loop_link == LINK_W'(l)) begin
          loop_open <= 1'b0;
        end
      end
    end

    // First CPE of the link after reset
    // The clean-symbol bit of the link keeps its reset as control state, but its reset value is
    // never read, because a first-of-hop CPE writes the bit without reading it. A lost job's CPE
    // leaves the bit alone, so every CPE up to the first of a job that was not lost must be first
    // of hop.
    logic cpe_seen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cpe_seen <= 1'b0;
      end else if (est_trk_cpe_valid && est_trk_cpe.link == LINK_W'(l) && !job_lost[l]) begin
        cpe_seen <= 1'b1;
      end
    end

    a_first_cpe_of_hop :
    assert property (@(posedge clk) disable iff (!rst_n) est_trk_cpe_valid &&
        est_trk_cpe.link == LINK_W'(l) && !cpe_seen |-> est_trk_cpe.first_of_hop)
    else $error("CPE of link %0d before its first written reference bit is not the first of a hop", l);

    a_feedback_before_grant :
    assert property (@(posedge clk) disable iff (!rst_n) sched_trk_job_valid &&
        sched_trk_job.link == LINK_W'(l) |-> !cp_open && !cpe_open && !vote_open && !loop_open &&
        !held_valid[l] && !(apply_valid && apply_link == LINK_W'(l)) &&
        !(outcome_valid && commit_link == LINK_W'(l)))
    else $error("link %0d granted before the feedback of its previous job landed", l);

    a_shift_range :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        shift[l]
    ) >= -SHIFT_W'(MAX_SHIFT) && $signed(
        shift[l]
    ) <= SHIFT_W'(1))
    else $error("shift of link %0d out of range", l);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
`endif
