// Assertions for the datapath scheduler
`ifndef SYNTHESIS
module blx_scheduler_checker
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1,
    parameter int NUM_LINKS = MAX_LINKS / NUM_ANTENNAS,
    parameter int JOB_CYCLES = FFT_LEN * NUM_ANTENNAS,
    parameter int SEARCH_CYCLES = COLD_SEARCH_CYCLES,
    parameter int RUN_W = 27,
    parameter int SETTLE_W = 2,
    parameter int CLEAR_COPIES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    input logic                      hop_sched_event_valid,
    // Only parts of the event and the descriptor are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_event_t                hop_sched_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [SYMBOL_W-1:0] hop_sched_event_num,
    input logic                      hop_run_start_valid,
    input logic       [  LINK_W-1:0] hop_run_start_link,

    input logic               sched_pool_grant_valid,
    input blx_search_t        sched_pool_grant,
    input logic               pool_sched_ready,
    input logic               pool_result_valid,
    // Only the link of a result is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_search_result_t pool_result,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic     sched_trk_job_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_job_t sched_trk_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     fft_sched_ready,

    input logic                   demap_sched_credit,
    input logic                   demap_sched_done_valid,
    input logic      [LINK_W-1:0] demap_sched_done_link,
    input logic                   sched_demap_drop_valid,
    input logic                   sched_demap_drop_ready,
    input blx_drop_t              sched_demap_drop,

    input logic [MAX_LINKS-1:0] sched_stats_dropped,

    // Internal state
    input logic        [CLEAR_COPIES-1:0]                                init_busy_copies,
    input logic        [   NUM_LINKS-1:0]                                event_data,
    input logic        [   NUM_LINKS-1:0][    SYMBOL_W-1:0]              event_windows,
    input logic        [   NUM_LINKS-1:0][       HOP_W-1:0]              run_hop,
    input logic        [   NUM_LINKS-1:0][    SYMBOL_W-1:0]              run_symbol,
    input logic        [   NUM_LINKS-1:0][       HOP_W-1:0]              run_next_hop,
    input logic        [   NUM_LINKS-1:0][    SYMBOL_W-1:0]              run_next_symbol,
    input logic        [   NUM_LINKS-1:0][       RUN_W-1:0]              run_count,
    input logic        [   NUM_LINKS-1:0][    SYMBOL_W-1:0]              run_keep,
    input logic        [   NUM_LINKS-1:0][    SETTLE_W-1:0]              head_settle,
    input logic        [   NUM_LINKS-1:0]                                data_ready,
    input logic        [   NUM_LINKS-1:0]                                drop_owned,
    input logic        [   NUM_LINKS-1:0]                                grant_link,
    input logic        [NUM_ANTENNAS-1:0][     COUNT_W-1:0]              grant_limit,
    input logic        [   NUM_LINKS-1:0]                                data_candidate,
    input logic        [   NUM_LINKS-1:0]                                data_oldest,
    input logic        [   NUM_LINKS-1:0]                                data_pop,
    input logic        [   NUM_LINKS-1:0]                                search_oldest,
    input logic        [   NUM_LINKS-1:0]                                search_candidate,
    input logic        [   NUM_LINKS-1:0]                                search_pending,
    input logic        [   NUM_LINKS-1:0]                                search_inflight,
    input blx_search_t [   NUM_LINKS-1:0]                                search_request,
    input logic        [   NUM_LINKS-1:0][NUM_ANTENNAS-1:0][COUNT_W-1:0] search_limit,
    input logic        [   NUM_LINKS-1:0]                                job_in_path,
    input logic                                                          grant_job,
    input logic                                                          grant_drop,
    input logic                                                          credit_hold,
    input logic        [    CREDIT_W-1:0]                                credits
);

  localparam int LINEAR_W = 24;
  localparam int WAIT_W = 16;
  localparam int ENGINE_ROUNDS = (NUM_LINKS - 1 + NUM_ENGINES - 1) / NUM_ENGINES;
  localparam int SEARCH_WAIT_BOUND = ENGINE_ROUNDS * SEARCH_CYCLES + 4;
  localparam int FFT_WAIT_SLACK = 8;
  localparam int HEAD_DUE_AGE = 2;
  localparam int AGE_W = 2;
  localparam int PENDING_W = RUN_W + 1;

  function automatic logic [LINEAR_W-1:0] linear(input logic [HOP_W-1:0] hop,
                                                 input logic [SYMBOL_W-1:0] symbol);
    return LINEAR_W'(hop) * LINEAR_W'(NUM_DATA_SYMBOLS) + LINEAR_W'(symbol);
  endfunction

  logic [NUM_LINKS-1:0][LINEAR_W-1:0] shadow_head;
  logic [NUM_LINKS-1:0][RUN_W-1:0] shadow_count;
  logic [NUM_LINKS-1:0][WAIT_W-1:0] data_wait;
  logic [NUM_LINKS-1:0][WAIT_W-1:0] data_wait_bound;
  logic [NUM_LINKS-1:0][WAIT_W-1:0] search_wait;
  logic [WAIT_W-1:0] batch_extra;
  logic [LINK_W-1:0] popped_link;
  logic [LINEAR_W-1:0] popped_position;

  // Port view of admissions
  logic drop_valid_q;
  logic drop_new;
  logic [LINEAR_W-1:0] job_position;
  logic [LINEAR_W-1:0] drop_position;
  logic [CREDIT_W:0] job_beats;
  logic [CREDIT_W:0] drop_beats;
  logic [CREDIT_W:0] outstanding;
  logic [CREDIT_W:0] reserved_now;
  logic credits_free;

  assign drop_new = sched_demap_drop_valid && !drop_valid_q;
  assign job_position = linear(sched_trk_job.hop, sched_trk_job.symbol);
  assign drop_position = linear(sched_demap_drop.hop, sched_demap_drop.symbol);
  assign job_beats = sched_trk_job_valid ? (CREDIT_W + 1)'(blx_beats(sched_trk_job.cfg.mod16)) : '0;
  assign drop_beats = drop_new ? (CREDIT_W + 1)'(BEATS_DROPPED) : '0;
  assign reserved_now = outstanding + job_beats + drop_beats;
  assign credits_free = reserved_now + (CREDIT_W + 1)'(BEATS_QAM16)
      <= (CREDIT_W + 1)'(OUT_FIFO_DEPTH);

  // Events as the scheduler takes them, a cycle after the port
  logic event_late_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  blx_event_t event_late;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SYMBOL_W-1:0] event_late_num;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_late_valid <= 1'b0;
      event_late <= '0;
      event_late_num <= '0;
    end else begin
      event_late_valid <= hop_sched_event_valid && !init_busy;
      event_late <= hop_sched_event;
      event_late_num <= hop_sched_event_num;
    end
  end

  // Starts. The hop sequencer takes a start only on an idle link, and the first job after it is a
  // first-of-hop job, even when it repeats the hop counter and epoch of the link's last job.
  logic [NUM_LINKS-1:0] fresh_run;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_start
    logic start_here;

    assign start_here = hop_run_start_valid && (hop_run_start_link == LINK_W'(link));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_run[link] <= 1'b0;
      end else if (start_here) begin
        fresh_run[link] <= 1'b1;
      end else if (sched_trk_job_valid && (sched_trk_job.link == LINK_W'(link))) begin
        fresh_run[link] <= 1'b0;
      end
    end

    a_start_on_idle_link :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_here |-> (run_count[link] == '0) && !search_pending[link] && !search_inflight[link]
          && !job_in_path[link] && !(sched_trk_job_valid && (sched_trk_job.link == LINK_W'(link))))
    else $error("link %0d: start while the old run still holds windows, a search or a job", link);

    a_first_job_of_run :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_trk_job_valid && (sched_trk_job.link == LINK_W'(link)) && fresh_run[link]
      |-> sched_trk_job.first_of_hop)
    else $error("link %0d: first job after a start is not a first-of-hop job", link);
  end

  // Same-event windows of other links may legally go first
  always_comb begin
    batch_extra = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if ((run_count[link] != '0) && (run_keep[link] > SYMBOL_W'(1))) begin
        batch_extra += WAIT_W'(run_keep[link]) - 1'b1;
      end
    end
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic event_here;
    logic event_late_here;

    assign event_here = hop_sched_event_valid && (hop_sched_event.kind == EV_DATA)
        && (hop_sched_event.link == LINK_W'(link));
    assign event_late_here = event_late_valid && (event_late.kind == EV_DATA)
        && (event_late.link == LINK_W'(link));

    // Shadow run
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_head[link]  <= '0;
        shadow_count[link] <= '0;
      end else begin
        if (event_late_here && (shadow_count[link] == '0) && !data_pop[link]) begin
          shadow_head[link] <= linear(event_late.hop, event_late.symbol);
        end else if (data_pop[link]) begin
          shadow_head[link] <= shadow_head[link] + 1'b1;
        end
        shadow_count[link] <= shadow_count[link] - RUN_W'(data_pop[link])
            + (event_late_here ? RUN_W'(event_late_num) : '0);
      end
    end

    a_event_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
      event_late_here && (shadow_count[link] != '0)
      |-> linear(
        event_late.hop, event_late.symbol
    ) == shadow_head[link] + LINEAR_W'(shadow_count[link]))
    else $error("link %0d: data event does not continue the run", link);

    a_run_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n) run_count[link] == shadow_count[link])
    else
      $error(
          "link %0d: run holds %0d windows, %0d expected", link, run_count[link], shadow_count[link]
      );

    a_pop_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) data_pop[link] |-> linear(
        run_hop[link], run_symbol[link]
    ) == shadow_head[link])
    else $error("link %0d: window granted out of order", link);

    a_run_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      event_late_here |-> (RUN_W + 1)'(run_count[link]) + (RUN_W + 1)'(event_late_num)
          < (RUN_W + 1)'(1 << RUN_W))
    else $error("link %0d: run count overflows", link);

    a_tiles_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(job_in_path[link] && search_inflight[link]))
    else $error("link %0d: FFT job and search own the tiles together", link);

    a_one_search_per_hop :
    assert property (@(posedge clk) disable iff (!rst_n)
      hop_sched_event_valid && (hop_sched_event.kind == EV_SYNC)
      && (hop_sched_event.link == LINK_W'(link))
      |-> !search_pending[link] && !search_inflight[link])
    else $error("link %0d: sync event while its previous search is open", link);

    a_done_in_path :
    assert property (@(posedge clk) disable iff (!rst_n)
      demap_sched_done_valid && (demap_sched_done_link == LINK_W'(link)) |-> job_in_path[link])
    else $error("link %0d: completion without a job in the FFT path", link);

    a_result_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      pool_result_valid && (pool_result.link == LINK_W'(link)) |-> search_inflight[link])
    else $error("link %0d: search result without a search in flight", link);

    // FFT wait bound
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_wait[link] <= '0;
        data_wait_bound[link] <= '0;
      end else if (!data_candidate[link] || data_pop[link]) begin
        data_wait[link] <= '0;
        data_wait_bound[link] <= WAIT_W'((NUM_LINKS + 1) * JOB_CYCLES + FFT_WAIT_SLACK)
            + batch_extra * WAIT_W'(JOB_CYCLES);
      end else if (!credit_hold) begin
        data_wait[link] <= data_wait[link] + 1'b1;
      end
    end

    a_fft_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) data_wait[link] <= data_wait_bound[link])
    else
      $error(
          "link %0d: waited %0d cycles for the FFT path, bound %0d",
          link,
          data_wait[link],
          data_wait_bound[link]
      );

    // Search wait bound
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        search_wait[link] <= '0;
      end else if (search_candidate[link]
                   || (sched_pool_grant_valid && !pool_sched_ready
                       && (sched_pool_grant.link == LINK_W'(link)))) begin
        search_wait[link] <= search_wait[link] + 1'b1;
      end else begin
        search_wait[link] <= '0;
      end
    end

    a_search_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      search_wait[link] <= WAIT_W'(SEARCH_WAIT_BOUND))
    else
      $error(
          "link %0d: search waited %0d cycles, bound %0d",
          link,
          search_wait[link],
          SEARCH_WAIT_BOUND
      );

    // Port view of the link
    // Built from events, grants, completions and results alone, so that a fault in the internal
    // candidate or run state cannot hide a lost window or a wait.
    logic job_here;
    logic drop_here;
    logic leave_here;
    logic sync_here;
    logic result_here;
    logic [PENDING_W-1:0] port_pending;
    logic [LINEAR_W-1:0] port_head;
    logic [AGE_W-1:0] port_head_age;
    logic port_in_path;
    logic port_search_open;
    logic port_search_inflight;
    logic [AGE_W-1:0] port_search_age;
    logic port_tiles_busy;
    logic port_waiting;
    logic port_searching;
    logic [WAIT_W-1:0] port_data_wait;
    logic [WAIT_W-1:0] port_data_wait_bound;
    logic [WAIT_W-1:0] port_search_wait;

    assign job_here = sched_trk_job_valid && (sched_trk_job.link == LINK_W'(link));
    assign drop_here = drop_new && (sched_demap_drop.link == LINK_W'(link));
    assign leave_here = job_here || drop_here;
    assign sync_here = hop_sched_event_valid && (hop_sched_event.kind == EV_SYNC)
        && (hop_sched_event.link == LINK_W'(link));
    assign result_here = pool_result_valid && (pool_result.link == LINK_W'(link));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_pending <= '0;
        port_head <= '0;
        port_head_age <= '0;
      end else begin
        port_pending <= port_pending - PENDING_W'(leave_here)
            + (event_here ? PENDING_W'(hop_sched_event_num) : '0);
        // A new run's head is due three cycles after its event, the next head three cycles after
        // the admission, which the ports show a cycle late
        if (event_here && (port_pending == '0)) begin
          port_head <= linear(hop_sched_event.hop, hop_sched_event.symbol);
          port_head_age <= '0;
        end else if (leave_here) begin
          port_head <= port_head + 1'b1;
          port_head_age <= AGE_W'(1);
        end else if (port_head_age != AGE_W'(HEAD_DUE_AGE)) begin
          port_head_age <= port_head_age + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_in_path <= 1'b0;
        port_search_open <= 1'b0;
        port_search_inflight <= 1'b0;
        port_search_age <= '0;
      end else begin
        if (job_here) begin
          port_in_path <= 1'b1;
        end else if (demap_sched_done_valid && (demap_sched_done_link == LINK_W'(link))) begin
          port_in_path <= 1'b0;
        end

        if (sync_here) begin
          port_search_open <= 1'b1;
          port_search_age  <= AGE_W'(3);
        end else if (result_here) begin
          port_search_open <= 1'b0;
        end else if (port_search_age != '0) begin
          port_search_age <= port_search_age - 1'b1;
        end

        if (sched_pool_grant_valid && pool_sched_ready
            && (sched_pool_grant.link == LINK_W'(link))) begin
          port_search_inflight <= 1'b1;
        end else if (result_here) begin
          port_search_inflight <= 1'b0;
        end
      end
    end

    a_port_job_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_here |-> (port_pending != '0) && (job_position == port_head))
    else
      $error(
          "link %0d: job %0d/%0d is not the oldest of %0d open windows",
          link,
          sched_trk_job.hop,
          sched_trk_job.symbol,
          port_pending
      );

    a_port_drop_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
      drop_here |-> (port_pending != '0) && (drop_position == port_head))
    else
      $error(
          "link %0d: dropped symbol %0d/%0d is not the oldest of %0d open windows",
          link,
          sched_demap_drop.hop,
          sched_demap_drop.symbol,
          port_pending
      );

    a_port_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) !(port_in_path && port_search_inflight))
    else $error("link %0d: FFT job and search hold the tiles together", link);

    // Waits seen at the ports
    // A data wait counts only cycles in which the output FIFO has room for the largest job.
    assign port_tiles_busy = port_search_inflight
        || (sched_pool_grant_valid && (sched_pool_grant.link == LINK_W'(link)));
    assign port_waiting = !init_busy && (port_pending != '0)
        && (port_head_age == AGE_W'(HEAD_DUE_AGE)) && !port_in_path && !port_tiles_busy
        && !(sched_demap_drop_valid && (sched_demap_drop.link == LINK_W'(link))) && !leave_here;
    assign port_searching = !init_busy && port_search_open && !port_search_inflight
        && (port_search_age == '0) && !port_in_path;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_data_wait <= '0;
        port_data_wait_bound <= '0;
        port_search_wait <= '0;
      end else begin
        if (!port_waiting) begin
          port_data_wait <= '0;
          port_data_wait_bound <= WAIT_W'((NUM_LINKS + 1) * JOB_CYCLES + FFT_WAIT_SLACK)
              + batch_extra * WAIT_W'(JOB_CYCLES);
        end else if (credits_free) begin
          port_data_wait <= port_data_wait + 1'b1;
        end
        port_search_wait <= port_searching ? port_search_wait + 1'b1 : '0;
      end
    end

    a_port_fft_wait :
    assert property (@(posedge clk) disable iff (!rst_n) port_data_wait <= port_data_wait_bound)
    else
      $error(
          "link %0d: oldest window waited %0d cycles at the ports, bound %0d",
          link,
          port_data_wait,
          port_data_wait_bound
      );

    a_port_search_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_search_wait <= WAIT_W'(SEARCH_WAIT_BOUND))
    else
      $error(
          "link %0d: search waited %0d cycles at the ports, bound %0d",
          link,
          port_search_wait,
          SEARCH_WAIT_BOUND
      );
  end

  // Reserved output beats, from the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
      outstanding  <= '0;
    end else begin
      drop_valid_q <= sched_demap_drop_valid;
      outstanding  <= reserved_now - (CREDIT_W + 1)'(demap_sched_credit);
    end
  end

  a_port_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding <= (CREDIT_W + 1)'(OUT_FIFO_DEPTH))
  else $error("%0d output beats reserved, the FIFO holds %0d", outstanding, OUT_FIFO_DEPTH);

  a_port_job_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(sched_trk_job_valid && drop_new))
  else $error("job and dropped symbol issued in the same cycle");

  // Granted window, for the descriptor checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_link <= '0;
      popped_position <= '0;
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (data_pop[link]) begin
          popped_link <= LINK_W'(link);
          popped_position <= linear(run_hop[link], run_symbol[link]);
        end
      end
    end
  end

  a_job_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_trk_job_valid |-> (sched_trk_job.link == popped_link)
        && (linear(
      sched_trk_job.hop, sched_trk_job.symbol
  ) == popped_position))
  else $error("job descriptor does not match the granted window");

  a_drop_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sched_demap_drop_valid
  ) |-> (sched_demap_drop.link == popped_link) && (linear(
      sched_demap_drop.hop, sched_demap_drop.symbol
  ) == popped_position))
  else $error("dropped symbol does not match the granted window");

  // Admission rules
  a_oldest_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(data_oldest))
  else $error("more than one oldest data request");

  a_search_oldest_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(search_oldest))
  else $error("more than one oldest search");

  a_grant_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      data_pop
  ) && ((data_pop & ~data_oldest) == '0))
  else $error("a request other than the oldest was admitted");

  a_credit_hold :
  assert property (@(posedge clk) disable iff (!rst_n) credit_hold |-> !grant_job && !grant_drop)
  else $error("admission while the oldest request waits for credits");

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(OUT_FIFO_DEPTH))
  else $error("more credits than output FIFO entries");

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    demap_sched_credit |-> credits < CREDIT_W'(OUT_FIFO_DEPTH) || grant_job || grant_drop)
  else $error("credit returned with none outstanding");

  a_job_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) grant_job |-> fft_sched_ready)
  else $error("job granted while the FFT was not ready");

  // One job per offer: after a grant the next one waits for the offer to drop
  logic offer_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_used <= 1'b0;
    end else if (grant_job) begin
      offer_used <= 1'b1;
    end else if (!fft_sched_ready) begin
      offer_used <= 1'b0;
    end
  end

  a_one_job_per_offer :
  assert property (@(posedge clk) disable iff (!rst_n) grant_job |-> !offer_used)
  else $error("second job granted in one FFT offer");

  // Registers formed a cycle ahead, against the state they stand for
  localparam int SYNC_LIMIT = TILE_DEPTH - INTACT_MARGIN - 1;

  a_clear_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_busy_copies == '0) || (init_busy_copies == '1))
  else $error("copies of the context clear differ");

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_ahead
    logic drop_here;
    logic data_event_here;

    assign drop_here = sched_demap_drop_valid && (sched_demap_drop.link == LINK_W'(link));
    assign data_event_here = event_late_valid && (event_late.kind == EV_DATA)
        && (event_late.link == LINK_W'(link));

    a_event_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (event_data[link] == data_event_here)
          && (event_windows[link] == (data_event_here ? event_late_num : '0)))
    else $error("link %0d: decoded data event does not match the event", link);

    for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_search_limit
      logic [COUNT_W-1:0] win_start;

      assign win_start = (antenna == 0) ? search_request[link].win_start_a
          : search_request[link].win_start_b;

      a_search_limit_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
        search_limit[link][antenna] == win_start + COUNT_W'(SYNC_LIMIT))
      else
        $error(
            "link %0d: sync limit of antenna %0d does not match its window start", link, antenna
        );
    end

    a_drop_owned :
    assert property (@(posedge clk) disable iff (!rst_n) drop_owned[link] == drop_here)
    else $error("link %0d: drop owner flag does not match the drop register", link);

    a_data_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      data_ready[link] == ((run_count[link] != '0) && (head_settle[link] == '0)
          && !job_in_path[link] && !drop_here))
    else $error("link %0d: ready flag does not match the run and the FFT path", link);

    a_next_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      data_pop[link] |-> (run_symbol[link] == SYMBOL_W'(NUM_DATA_SYMBOLS - 1))
          ? (run_next_hop[link] == HOP_W'(run_hop[link] + 1'b1)) && (run_next_symbol[link] == '0)
          : (run_next_hop[link] == run_hop[link])
              && (run_next_symbol[link] == SYMBOL_W'(run_symbol[link] + 1'b1)))
    else $error("link %0d: window after the head is not the head's successor", link);
  end

  a_grant_link_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_link == (NUM_LINKS'(1) << sched_pool_grant.link))
  else $error("one-hot grant link does not match link %0d", sched_pool_grant.link);

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : g_grant_limit
    logic [COUNT_W-1:0] win_start;

    assign win_start = (antenna == 0) ? sched_pool_grant.win_start_a : sched_pool_grant.win_start_b;

    a_grant_limit_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_limit[antenna] == win_start + COUNT_W'(SYNC_LIMIT))
    else $error("grant sync limit of antenna %0d does not match its window start", antenna);
  end

  a_no_grant_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_busy |-> !grant_job && !grant_drop && !sched_pool_grant_valid)
  else $error("grant during the context clear");

  // Stream indices of every link stay inside the count array
  a_streams_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) NUM_LINKS * NUM_ANTENNAS <= NUM_STREAMS)
  else $error("%0d links of %0d streams exceed the count array", NUM_LINKS, NUM_ANTENNAS);

  a_grant_link_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sched_pool_grant.link) < NUM_LINKS)
  else $error("search grant names link %0d of %0d", sched_pool_grant.link, NUM_LINKS);

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    hop_sched_event_valid && (hop_sched_event.kind == EV_DATA) |-> hop_sched_event_num != '0)
  else $error("data event without windows");

  a_drop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_demap_drop_valid && !sched_demap_drop_ready
    |=> sched_demap_drop_valid && $stable(
      sched_demap_drop
  ))
  else $error("dropped symbol changed before it was taken");

  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_pool_grant_valid && !pool_sched_ready
    |=> sched_pool_grant_valid && $stable(
      sched_pool_grant
  ))
  else $error("search grant changed before it was taken");

  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sched_demap_drop_valid
  ) |-> sched_stats_dropped[sched_demap_drop.link])
  else $error("dropped symbol not counted");

endmodule
`endif
