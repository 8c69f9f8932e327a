// Proof harness of the scheduler at two links with one engine
module blx_sched_formal
  import blx_pkg::*;
#(
    parameter int LINKS   = 2,
    parameter int ENGINES = 1,
    parameter int INDEX_W = (LINKS > 1) ? $clog2(LINKS) : 1
) (
    input logic clk,

    // Free inputs
    input logic                                event_valid,
    input logic            [ INDEX_W-1:0]      event_link,
    input blx_event_kind_e                     event_kind,
    input logic                                event_hop,
    input logic            [SYMBOL_W-1:0]      event_symbol,
    input logic            [   LINKS-1:0][1:0] record_valid,
    input logic            [   LINKS-1:0][1:0] record_hop,
    input logic            [   LINKS-1:0][1:0] record_mod16,
    input logic            [   LINKS-1:0]      count_late,
    input logic                                credit,
    input logic                                done_valid,
    input logic            [ INDEX_W-1:0]      done_index,
    input logic                                drop_ready,
    input logic                                run_start_valid,
    input logic            [ INDEX_W-1:0]      run_start_index,
    input logic            [ ENGINES-1:0]      engine_early
);

  localparam int JOB_CYCLES = 3;
  localparam int SEARCH_CYCLES = 2;
  localparam int HEAD_DUE_AGE = 2;
  localparam int AGE_W = 2;
  localparam int RUN_W = 3;
  localparam int PENDING_W = RUN_W + 1;
  localparam int PENDING_LIMIT = (1 << RUN_W) - 2;
  localparam int HOP_LIMIT = 2;
  localparam int LINEAR_W = 6;
  localparam int WAIT_W = 5;
  // The longest waits reachable at this size, which the cover task reaches. The general bounds
  // would allow 9 and 8 cycles here, and a fault that lengthens a wait by up to 3 cycles would
  // pass them. A cover run of depth 26 reached no FFT wait of 7 and no search wait of 6.
  localparam int FFT_WAIT_BOUND = 6;
  localparam int SEARCH_WAIT_BOUND = 5;

  // Only what decides between a job and a dropped symbol, and the job's size, is left free: the
  // record's hop counter (0 or 1, as the events' hops are) and modulation, and whether each
  // stream's count has passed every window (half the count range on) or none (zero)
  blx_hop_info_t [MAX_LINKS-1:0] info_cur;
  blx_hop_info_t [MAX_LINKS-1:0] info_prev;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] counts;

  always_comb begin
    info_cur = '0;
    info_prev = '0;
    counts = '0;
    for (int link = 0; link < LINKS; link++) begin
      info_cur[link].valid = record_valid[link][0];
      info_cur[link].hop = HOP_W'(record_hop[link][0]);
      info_cur[link].cfg.mod16 = record_mod16[link][0];
      info_prev[link].valid = record_valid[link][1];
      info_prev[link].hop = HOP_W'(record_hop[link][1]);
      info_prev[link].cfg.mod16 = record_mod16[link][1];
      counts[link] = {count_late[link], {(COUNT_W - 1) {1'b0}}};
    end
  end

  // Events carry one of the proof's links, a hop counter of 0 or 1 and epoch 0
  blx_event_t event_value;
  logic [LINK_W-1:0] done_link;

  always_comb begin
    event_value = '0;
    event_value.link = LINK_W'(event_link);
    event_value.kind = event_kind;
    event_value.hop = HOP_W'(event_hop);
    event_value.symbol = event_symbol;
    done_link = LINK_W'(done_index);
  end

  // Reset for the first cycle only
  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Design under proof
  logic fft_offer;
  logic [3:0] fft_block;
  logic sched_pool_grant_valid;
  blx_search_t sched_pool_grant;
  logic pool_sched_ready;
  logic pool_result_valid;
  blx_search_result_t pool_result;
  logic sched_trk_job_valid;
  blx_job_t sched_trk_job;
  logic sched_demap_drop_valid;
  blx_drop_t sched_demap_drop;
  logic [MAX_LINKS-1:0] sched_link_busy;
  logic [MAX_LINKS-1:0] sched_stats_dropped;

  blx_scheduler #(
      .NUM_ANTENNAS(1),
      .NUM_LINKS   (LINKS),
      .RUN_W       (RUN_W)
  ) u_scheduler (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_busy             (1'b0),
      .hop_sched_event_valid (event_valid),
      .hop_sched_event       (event_value),
      .hop_sched_event_num   (SYMBOL_W'(1)),
      .hop_info_cur          (info_cur),
      .hop_info_prev         (info_prev),
      .ingest_count          (counts),
      .trk_cfo_norm          ('0),
      .hop_run_start_valid   (run_start_valid),
      .hop_run_start_link    (LINK_W'(run_start_index)),
      .sched_pool_grant_valid(sched_pool_grant_valid),
      .sched_pool_grant      (sched_pool_grant),
      .pool_sched_ready      (pool_sched_ready),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result),
      .sched_trk_job_valid   (sched_trk_job_valid),
      .sched_trk_job         (sched_trk_job),
      .fft_sched_ready       (fft_offer),
      .demap_sched_credit    (credit),
      .demap_sched_done_valid(done_valid),
      .demap_sched_done_link (done_link),
      .sched_demap_drop_valid(sched_demap_drop_valid),
      .sched_demap_drop_ready(drop_ready),
      .sched_demap_drop      (sched_demap_drop),
      .sched_link_busy       (sched_link_busy),
      .sched_stats_dropped   (sched_stats_dropped)
  );

  // FFT that holds its offer until a job lands and then drops it, so that it takes a job at
  // most every JOB_CYCLES cycles
  assign fft_offer = rst_n && (fft_block == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_block <= '0;
    end else if (sched_trk_job_valid) begin
      fft_block <= 4'(JOB_CYCLES - 2);
    end else if (fft_block != '0) begin
      fft_block <= fft_block - 1'b1;
    end
  end

  function automatic logic [LINEAR_W-1:0] linear(input logic [HOP_W-1:0] hop,
                                                 input logic [SYMBOL_W-1:0] symbol);
    return LINEAR_W'(hop) * LINEAR_W'(NUM_DATA_SYMBOLS) + LINEAR_W'(symbol);
  endfunction

  // Shadow of every link's windows, jobs and searches
  logic [LINKS-1:0][LINEAR_W-1:0] tail;
  logic [LINKS-1:0][LINEAR_W-1:0] head;
  logic [LINKS-1:0][PENDING_W-1:0] pending;
  logic [LINKS-1:0][AGE_W-1:0] head_age;
  logic [LINKS-1:0] in_path;
  logic [LINKS-1:0] search_open;
  logic [LINKS-1:0] search_inflight;
  logic [LINKS-1:0][WAIT_W-1:0] data_wait;
  logic [LINKS-1:0][WAIT_W-1:0] search_wait;
  logic [LINKS-1:0][1:0] search_age;
  logic [CREDIT_W-1:0] outstanding;
  logic drop_seen;
  logic drop_ready_last;

  // Engines
  logic [ENGINES-1:0] engine_busy;
  logic [ENGINES-1:0] engine_finished;
  logic [ENGINES-1:0][3:0] engine_left;
  logic [ENGINES-1:0][LINK_W-1:0] engine_link;
  logic [ENGINES-1:0] engine_take;
  logic [ENGINES-1:0] engine_report;

  always_comb begin
    pool_sched_ready = !(&engine_busy);
    engine_take = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (!engine_busy[engine] && (engine_take == '0)) begin
        engine_take[engine] = sched_pool_grant_valid;
      end
    end
    engine_report = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (engine_finished[engine] && (engine_report == '0)) begin
        engine_report[engine] = 1'b1;
      end
    end
    pool_result_valid = engine_report != '0;
    pool_result = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (engine_report[engine]) begin
        pool_result.link = engine_link[engine];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_busy <= '0;
      engine_finished <= '0;
      engine_left <= '0;
      engine_link <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine_take[engine]) begin
          engine_busy[engine] <= 1'b1;
          engine_finished[engine] <= 1'b0;
          engine_left[engine] <= 4'(SEARCH_CYCLES - 1);
          engine_link[engine] <= sched_pool_grant.link;
        end else if (engine_report[engine]) begin
          engine_busy[engine] <= 1'b0;
          engine_finished[engine] <= 1'b0;
        end else if (engine_busy[engine] && !engine_finished[engine]) begin
          if ((engine_left[engine] == '0) || engine_early[engine]) begin
            engine_finished[engine] <= 1'b1;
          end else begin
            engine_left[engine] <= engine_left[engine] - 1'b1;
          end
        end
      end
    end
  end

  // Environment rules
  always_comb begin
    if (event_valid) begin
      assume (int'(event_value.link) < LINKS);
      if (event_value.kind == EV_DATA) begin
        assume (event_value.symbol < SYMBOL_W'(NUM_DATA_SYMBOLS));
        if (pending[event_value.link[INDEX_W-1:0]] != '0) begin
          assume (linear(event_value.hop, event_value.symbol) ==
                  tail[event_value.link[INDEX_W-1:0]]);
        end
        assume (pending[event_value.link[INDEX_W-1:0]] < PENDING_W'(PENDING_LIMIT));
        assume (event_value.hop < HOP_W'(HOP_LIMIT));
      end else begin
        assume (!search_open[event_value.link[INDEX_W-1:0]]);
      end
    end
    if (done_valid) begin
      assume (int'(done_link) < LINKS);
      assume (in_path[done_link[INDEX_W-1:0]]);
    end
    if (credit) begin
      assume (outstanding != '0);
    end
    if (!drop_ready_last) begin
      assume (drop_ready);
    end
  end

  // Shadow bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
      head <= '0;
      pending <= '0;
      head_age <= '0;
      in_path <= '0;
      search_open <= '0;
      search_inflight <= '0;
      search_age <= '0;
      outstanding <= '0;
      drop_seen <= 1'b0;
      drop_ready_last <= 1'b1;
    end else begin
      drop_seen <= sched_demap_drop_valid;
      drop_ready_last <= drop_ready;

      for (int link = 0; link < LINKS; link++) begin
        logic arrive;
        logic leave;
        arrive = event_valid && (event_value.kind == EV_DATA) && (int'(event_value.link) == link);
        leave = (sched_trk_job_valid && (int'(sched_trk_job.link) == link))
            || (sched_demap_drop_valid && !drop_seen && (int'(sched_demap_drop.link) == link));
        pending[link] <= pending[link] + PENDING_W'(arrive) - PENDING_W'(leave);
        if (arrive) begin
          tail[link] <= linear(event_value.hop, event_value.symbol) + 1'b1;
        end
        // A new run's head is due three cycles after its event, the next head three cycles after
        // the admission, which the ports show a cycle late
        if (arrive && (pending[link] == '0)) begin
          head[link] <= linear(event_value.hop, event_value.symbol);
          head_age[link] <= '0;
        end else if (leave) begin
          head[link] <= head[link] + 1'b1;
          head_age[link] <= AGE_W'(1);
        end else if (head_age[link] != AGE_W'(HEAD_DUE_AGE)) begin
          head_age[link] <= head_age[link] + 1'b1;
        end

        if (sched_trk_job_valid && (int'(sched_trk_job.link) == link)) begin
          in_path[link] <= 1'b1;
        end else if (done_valid && (int'(done_link) == link)) begin
          in_path[link] <= 1'b0;
        end

        if (event_valid && (event_value.kind == EV_SYNC) && (int'(event_value.link) == link)) begin
          search_open[link] <= 1'b1;
          search_age[link]  <= 2'd3;
        end else if (pool_result_valid && (int'(pool_result.link) == link)) begin
          search_open[link] <= 1'b0;
        end else if (search_age[link] != '0) begin
          search_age[link] <= search_age[link] - 1'b1;
        end
        if (sched_pool_grant_valid && pool_sched_ready && (int'(sched_pool_grant.link) == link)) begin
          search_inflight[link] <= 1'b1;
        end else if (pool_result_valid && (int'(pool_result.link) == link)) begin
          search_inflight[link] <= 1'b0;
        end
      end

      outstanding <= outstanding - CREDIT_W'(credit) + (sched_trk_job_valid ? CREDIT_W'(blx_beats(
          sched_trk_job.cfg.mod16
      )) : '0) + ((sched_demap_drop_valid && !drop_seen) ? CREDIT_W'(BEATS_DROPPED) : '0);
    end
  end

  // Wait counters, over cycles with credits for any request
  logic credits_free;
  logic [CREDIT_W-1:0] reserved_now;
  logic [LINKS-1:0] tiles_busy;

  assign reserved_now = outstanding + (sched_trk_job_valid ? CREDIT_W'(blx_beats(
      sched_trk_job.cfg.mod16
  )) : '0) + ((sched_demap_drop_valid && !drop_seen) ? CREDIT_W'(BEATS_DROPPED) : '0);
  assign credits_free = (CREDIT_W'(OUT_FIFO_DEPTH) - reserved_now) >= CREDIT_W'(BEATS_QAM16);

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      tiles_busy[link] = search_inflight[link]
          || (sched_pool_grant_valid && (int'(sched_pool_grant.link) == link));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_wait   <= '0;
      search_wait <= '0;
    end else begin
      for (int link = 0; link < LINKS; link++) begin
        logic waiting;
        logic searching;
        waiting = (pending[link] != '0) && (head_age[link] == AGE_W'(HEAD_DUE_AGE))
            && !in_path[link] && !tiles_busy[link]
            && !(sched_demap_drop_valid && (int'(sched_demap_drop.link) == link))
            && !((sched_trk_job_valid || (sched_demap_drop_valid && !drop_seen))
                 && ((sched_trk_job_valid ? int'(sched_trk_job.link)
                                          : int'(sched_demap_drop.link)) == link));
        if (!waiting) begin
          data_wait[link] <= '0;
        end else if (credits_free) begin
          data_wait[link] <= data_wait[link] + 1'b1;
        end

        searching = search_open[link] && !search_inflight[link] && (search_age[link] == '0)
            && !in_path[link];
        search_wait[link] <= searching ? search_wait[link] + 1'b1 : '0;
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int link = 0; link < LINKS; link++) begin
        // Per-link order and no duplication: every job or dropped symbol is the link's oldest
        if (sched_trk_job_valid && (int'(sched_trk_job.link) == link)) begin
          assert (pending[link] != '0);
          assert (linear(sched_trk_job.hop, sched_trk_job.symbol) == head[link]);
        end
        if (sched_demap_drop_valid && !drop_seen && (int'(sched_demap_drop.link) == link)) begin
          assert (pending[link] != '0);
          assert (linear(sched_demap_drop.hop, sched_demap_drop.symbol) == head[link]);
        end

        // Bounded waits
        assert (data_wait[link] <= WAIT_W'(FFT_WAIT_BOUND));
        assert (search_wait[link] <= WAIT_W'(SEARCH_WAIT_BOUND));

        // One owner of a link's tiles
        assert (!(in_path[link] && search_inflight[link]));
      end

      // Never more beats reserved than the output FIFO holds
      assert (outstanding <= CREDIT_W'(OUT_FIFO_DEPTH));
      assert (!(sched_trk_job_valid && sched_demap_drop_valid && !drop_seen));

      // The bounds are reached, so they are the longest waits
      cover (data_wait[0] == WAIT_W'(FFT_WAIT_BOUND));
      cover (search_wait[0] == WAIT_W'(SEARCH_WAIT_BOUND));
    end
  end

endmodule
