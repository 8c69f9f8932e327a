// Datapath scheduler: admits FFT jobs and sync searches oldest-first.
// Every link keeps its closed data windows as an ordered run and at most one due search. The head
// of each run is looked up in the link's hop records and checked for intactness in a short
// per-link pipeline, then the oldest candidate in an age matrix is granted as an FFT job or, when
// it can no longer be read, handed to the demapper as a dropped symbol. Searches go to the pool
// through a one-entry grant register, also oldest-first. The grant is known late in the cycle, so
// it only loads registers with values formed ahead and never enters a sum.
module blx_scheduler
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1,
    parameter int NUM_LINKS = MAX_LINKS / NUM_ANTENNAS,
    // A stream closes a link's windows at least SYMBOL_LEN samples apart, so in the 2^32 samples
    // before its count wraps it closes at most 107,374,183 windows, which 27 bits hold. A run
    // then keeps every window of however long an output stall.
    parameter int RUN_W = 27
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    // Window events and hop records
    input logic                                         hop_sched_event_valid,
    input blx_event_t                                   hop_sched_event,
    input logic          [   SYMBOL_W-1:0]              hop_sched_event_num,
    input blx_hop_info_t [  MAX_LINKS-1:0]              hop_info_cur,
    // Records of links that the diversity build does not have are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_hop_info_t [  MAX_LINKS-1:0]              hop_info_prev,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    input logic          [  MAX_LINKS-1:0][  CFO_W-1:0] trk_cfo_norm,
    input logic                                         hop_run_start_valid,
    input logic          [     LINK_W-1:0]              hop_run_start_link,

    // Acquisition pool
    output logic               sched_pool_grant_valid,
    output blx_search_t        sched_pool_grant,
    input  logic               pool_sched_ready,
    input  logic               pool_result_valid,
    // Only the link of a result is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  blx_search_result_t pool_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // FFT path
    output logic     sched_trk_job_valid,
    output blx_job_t sched_trk_job,
    input  logic     fft_sched_ready,

    // Output credits, completions and dropped symbols
    input  logic                   demap_sched_credit,
    input  logic                   demap_sched_done_valid,
    input  logic      [LINK_W-1:0] demap_sched_done_link,
    output logic                   sched_demap_drop_valid,
    input  logic                   sched_demap_drop_ready,
    output blx_drop_t              sched_demap_drop,

    output logic [MAX_LINKS-1:0] sched_link_busy,
    output logic [MAX_LINKS-1:0] sched_stats_dropped
);

  localparam int SETTLE_NEW = 1;
  localparam int SETTLE_NEXT = 2;
  localparam int SETTLE_W = 2;
  localparam int WIN_LOOKBACK = 10;
  localparam int WIN_FIRST_POS = DATA0_LAST_POS - FFT_LEN + 1 - FFT_BACKOFF;
  localparam int COUNT_STEP = 1;
  localparam int SYNC_LIMIT = TILE_DEPTH - INTACT_MARGIN - COUNT_STEP;
  localparam int DATA_LIMIT = SYNC_LIMIT - WIN_LOOKBACK;
  localparam int SPAN_W = POS_W + 1;
  localparam int CLEAR_GROUP = 8;
  localparam int CLEAR_COPIES = (NUM_LINKS + CLEAR_GROUP - 1) / CLEAR_GROUP;

  // Port registers
  // The counts, the event and the context clear are registered before they reach any wide logic.
  // The counts are then a cycle older when they are compared, and a stream gains at most one
  // sample per cycle, so the limits below keep COUNT_STEP samples in hand. The context clear is
  // held in one copy per group of links, each read by that group's candidates alone.
  (* keep *) logic [CLEAR_COPIES-1:0] init_busy_q;
  logic [NUM_LINKS-1:0] event_data;
  logic [NUM_LINKS-1:0] event_data_q;
  logic [NUM_LINKS-1:0][SYMBOL_W-1:0] event_windows_q;
  logic event_sync_q;
  // The kind is decoded before the registers, and a data event also by link, so that each link's
  // run reads a flag and a window count of its own
  /* verilator lint_off UNUSEDSIGNAL */
  blx_event_t event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count_q;

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      event_data[link] = hop_sched_event_valid && (hop_sched_event.kind == EV_DATA)
          && (hop_sched_event.link == LINK_W'(link)) && !init_busy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= '1;
      event_data_q <= '0;
      event_windows_q <= '0;
      event_sync_q <= 1'b0;
      ingest_count_q <= '0;
    end else begin
      init_busy_q  <= {CLEAR_COPIES{init_busy}};
      event_data_q <= event_data;
      for (int link = 0; link < NUM_LINKS; link++) begin
        event_windows_q[link] <= event_data[link] ? hop_sched_event_num : '0;
      end
      event_sync_q   <= hop_sched_event_valid && (hop_sched_event.kind == EV_SYNC) && !init_busy;
      ingest_count_q <= ingest_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else if (hop_sched_event_valid) begin
      event_q <= hop_sched_event;
    end
  end

  // Per-link run and head state
  logic [NUM_LINKS-1:0][HOP_W-1:0] run_hop_q;
  logic [NUM_LINKS-1:0][SYMBOL_W-1:0] run_symbol_q;
  logic [NUM_LINKS-1:0][HOP_W-1:0] run_next_hop_q;
  logic [NUM_LINKS-1:0][SYMBOL_W-1:0] run_next_symbol_q;
  logic [NUM_LINKS-1:0][RUN_W-1:0] run_count_q;
  logic [NUM_LINKS-1:0] run_pop_q;
  logic [NUM_LINKS-1:0][RUN_W-1:0] run_count;
  logic [NUM_LINKS-1:0][SYMBOL_W-1:0] run_keep_q;
  logic [NUM_LINKS-1:0][EPOCH_W-1:0] run_epoch_q;
  logic [NUM_LINKS-1:0][SETTLE_W-1:0] head_settle_q;
  logic [NUM_LINKS-1:0] data_ready_q;

  logic [NUM_LINKS-1:0] head_matched_s1;
  blx_hop_info_t [NUM_LINKS-1:0] head_record_s1;
  logic [NUM_LINKS-1:0][SPAN_W-1:0] head_start_span_s1;
  logic [NUM_LINKS-1:0][SPAN_W-1:0] head_limit_span_s1;
  logic [NUM_LINKS-1:0][MAX_ANTENNAS-1:0][COUNT_W-1:0] head_win_start_s2;
  logic [NUM_LINKS-1:0] head_readable_now;
  logic [NUM_LINKS-1:0] head_readable_s2;

  // Per-link admission state
  logic [NUM_LINKS-1:0] job_in_path_q;
  logic [NUM_LINKS-1:0] drop_owned_q;
  logic [NUM_LINKS-1:0] link_busy_q;
  logic [NUM_LINKS-1:0] link_dropped_q;
  logic [NUM_LINKS-1:0] last_valid_q;
  logic [NUM_LINKS-1:0][HOP_W-1:0] last_hop_q;
  logic [NUM_LINKS-1:0][EPOCH_W-1:0] last_epoch_q;

  // Per-link search state
  logic [NUM_LINKS-1:0] search_pending_q;
  logic [NUM_LINKS-1:0] search_inflight_q;
  blx_search_t [NUM_LINKS-1:0] search_request_q;
  logic [NUM_LINKS-1:0][NUM_ANTENNAS-1:0][COUNT_W-1:0] search_limit_q;

  // Selection
  logic [NUM_LINKS-1:0] path_busy;
  logic [NUM_LINKS-1:0] head_is_job;
  logic [NUM_LINKS-1:0] head_mod16;
  logic [NUM_LINKS-1:0] head_credit_ok;
  logic [NUM_LINKS-1:0] head_job_ok;
  logic [NUM_LINKS-1:0] head_drop_ok;
  logic [NUM_LINKS-1:0] data_candidate;
  logic [NUM_LINKS-1:0] data_insert;
  logic [NUM_LINKS-1:0] data_insert_q;
  logic [NUM_LINKS-1:0] data_oldest;
  logic [NUM_LINKS-1:0] data_pop;
  logic [NUM_LINKS-1:0] data_pick_job;
  logic [NUM_LINKS-1:0] data_pop_job;
  logic [NUM_LINKS-1:0] data_pop_drop;
  logic [NUM_LINKS-1:0] search_candidate;
  logic [NUM_LINKS-1:0] search_insert;
  logic [NUM_LINKS-1:0] search_oldest;
  logic [NUM_LINKS-1:0] search_load_onehot;
  logic [NUM_LINKS-1:0] search_intact;

  logic [CREDIT_W-1:0] credits_q;
  logic [BEATS_W-1:0] credits_taken_q;
  logic [BEATS_W-1:0] credits_taken;
  logic [CREDIT_W-1:0] credits;
  logic credits_qam16;
  logic credits_qpsk;
  logic credits_dropped;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic credit_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fft_offer_taken_q;
  logic fft_offer_open;
  logic grant_job;
  logic grant_job_qam16;
  logic grant_job_qpsk;
  logic grant_drop;
  logic search_free;
  logic search_load;

  blx_job_t select_job;
  blx_drop_t select_drop;
  logic select_first_of_hop;
  logic select_last_valid;
  logic [HOP_W-1:0] select_last_hop;
  logic [EPOCH_W-1:0] select_last_epoch;

  logic capture_valid_q;
  logic [LINK_W-1:0] capture_link_q;
  logic [HOP_W-1:0] capture_hop_q;
  // A search needs only part of the hop record
  /* verilator lint_off UNUSEDSIGNAL */
  blx_hop_info_t capture_record_q;
  /* verilator lint_on UNUSEDSIGNAL */
  // Kept apart so that the two sums of one slot base do not build on each other
  (* keep *) logic [MAX_ANTENNAS-1:0][COUNT_W-1:0] capture_win_start;
  (* keep *) logic [NUM_ANTENNAS-1:0][COUNT_W-1:0] capture_limit;

  function automatic int stream_of(input int link, input int antenna);
    return link * NUM_ANTENNAS + antenna;
  endfunction

  // Signed difference test on wrapping counts
  function automatic logic not_after(input logic [COUNT_W-1:0] count,
                                     input logic [COUNT_W-1:0] limit);
    logic [COUNT_W-1:0] difference;
    difference = limit - count;
    return !difference[COUNT_W-1];
  endfunction

  // Window offset in the slot of the event's first symbol, the same for every link
  logic [SPAN_W-1:0] event_span;

  assign event_span = SPAN_W'(WIN_FIRST_POS) + SPAN_W'(SYMBOL_LEN) * SPAN_W'(event_q.symbol);

  // Slot base of an antenna, the rest of the record is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [COUNT_W-1:0] slot_base_of(input blx_hop_info_t record,
                                                      input int antenna);
    return (antenna == 0) ? record.slot_base_a : record.slot_base_b;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic event_here;
    logic event_arrive;
    logic run_empty;
    logic run_single;
    logic run_last;
    logic [RUN_W-1:0] run_count_sum;
    logic event_start;
    logic job_done_here;
    logic match_cur;
    logic match_prev;
    logic event_cur;
    logic event_prev;
    logic [SPAN_W-1:0] run_offset;
    logic [SPAN_W-1:0] event_offset;
    logic [SPAN_W-1:0] run_span;

    assign event_here = event_data_q[link];
    assign event_arrive = hop_sched_event_valid && !init_busy
        && (hop_sched_event.link == LINK_W'(link));
    assign job_done_here = demap_sched_done_valid && (demap_sched_done_link == LINK_W'(link));

    // Window count
    // A pop is taken off the count in the cycle after the grant, from run_pop_q, so the grant never
    // enters the count's carry chain. The run's true count is the register less that pending pop.
    assign run_count[link] = run_count_q[link] - RUN_W'(run_pop_q[link]);
    assign run_empty = run_count_q[link] == RUN_W'(run_pop_q[link]);
    assign run_count_sum = run_count[link] + RUN_W'(event_windows_q[link]);
    assign event_start = event_here && run_empty;

    // A pop that takes the run's last window, told by compares instead of the sum. A popped run
    // is never empty, so it is the last window when one is left and the event adds none.
    assign run_single = run_count_q[link] == RUN_W'(run_pop_q[link]) + RUN_W'(1);
    assign run_last = run_single && (event_windows_q[link] == '0);
    assign data_insert[link] = event_start
        || (data_pop[link] && (run_keep_q[link] <= SYMBOL_W'(1)) && !run_last);

    // Run bookkeeping
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_hop_q[link] <= '0;
        run_symbol_q[link] <= '0;
        run_count_q[link] <= '0;
        run_pop_q[link] <= 1'b0;
        run_keep_q[link] <= '0;
        run_epoch_q[link] <= '0;
        head_settle_q[link] <= '0;
      end else begin
        run_pop_q[link] <= data_pop[link];

        if (event_here || run_pop_q[link]) begin
          run_count_q[link] <= run_count_sum;
        end

        if (event_here) begin
          run_epoch_q[link] <= event_q.epoch;
        end

        if (event_start) begin
          run_hop_q[link] <= event_q.hop;
          run_symbol_q[link] <= event_q.symbol;
          run_keep_q[link] <= event_windows_q[link];
        end else if (data_pop[link]) begin
          run_hop_q[link] <= run_next_hop_q[link];
          run_symbol_q[link] <= run_next_symbol_q[link];
          run_keep_q[link] <= (run_keep_q[link] > SYMBOL_W'(1)) ? run_keep_q[link] - 1'b1 : SYMBOL_W'(1);
        end

        if (event_start) begin
          head_settle_q[link] <= SETTLE_W'(SETTLE_NEW);
        end else if (data_pop[link]) begin
          head_settle_q[link] <= SETTLE_W'(SETTLE_NEXT);
        end else if (head_settle_q[link] != '0) begin
          head_settle_q[link] <= head_settle_q[link] - 1'b1;
        end
      end
    end

    // Window after the head
    // The head moves only on a start or a pop, and the next pop comes at least two cycles later, so
    // the step to the next window is formed here a cycle ahead and the pop only loads it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_next_hop_q[link] <= '0;
        run_next_symbol_q[link] <= '0;
      end else if (run_symbol_q[link] == SYMBOL_W'(NUM_DATA_SYMBOLS - 1)) begin
        run_next_hop_q[link] <= run_hop_q[link] + 1'b1;
        run_next_symbol_q[link] <= '0;
      end else begin
        run_next_hop_q[link] <= run_hop_q[link];
        run_next_symbol_q[link] <= run_symbol_q[link] + 1'b1;
      end
    end

    // Head stage 1: hop record and slot offsets
    // A run that starts is looked up from the event itself, a cycle before its registers hold it.
    // Both lookups run side by side, so the event only picks at the end.
    assign match_cur = hop_info_cur[link].valid && (hop_info_cur[link].hop == run_hop_q[link]);
    assign match_prev = hop_info_prev[link].valid && (hop_info_prev[link].hop == run_hop_q[link]);
    assign event_cur = hop_info_cur[link].valid && (hop_info_cur[link].hop == event_q.hop);
    assign event_prev = hop_info_prev[link].valid && (hop_info_prev[link].hop == event_q.hop);
    assign run_offset = SPAN_W'(match_cur ? hop_info_cur[link].offset : hop_info_prev[link].offset);
    assign event_offset = SPAN_W'(event_cur ? hop_info_cur[link].offset
                                            : hop_info_prev[link].offset);
    assign run_span = SPAN_W'(SYMBOL_LEN) * SPAN_W'(run_symbol_q[link]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_matched_s1[link] <= 1'b0;
        head_record_s1[link] <= '0;
        head_start_span_s1[link] <= '0;
        head_limit_span_s1[link] <= '0;
      end else if (event_start) begin
        head_matched_s1[link] <= event_cur || event_prev;
        head_record_s1[link] <= event_cur ? hop_info_cur[link] : hop_info_prev[link];
        head_start_span_s1[link] <= event_span + event_offset;
        head_limit_span_s1[link] <= event_span + SPAN_W'(DATA_LIMIT) + event_offset;
      end else begin
        head_matched_s1[link] <= match_cur || match_prev;
        head_record_s1[link] <= match_cur ? hop_info_cur[link] : hop_info_prev[link];
        head_start_span_s1[link] <= SPAN_W'(WIN_FIRST_POS) + run_span + run_offset;
        head_limit_span_s1[link] <= SPAN_W'(WIN_FIRST_POS + DATA_LIMIT) + run_span + run_offset;
      end
    end

    // Head stage 2: window start, and intactness on the registered counts
    always_comb begin
      logic [COUNT_W-1:0] limit;
      head_readable_now[link] = 1'b1;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        limit = slot_base_of(head_record_s1[link], antenna) + COUNT_W'(head_limit_span_s1[link]);
        head_readable_now[link] &= not_after(ingest_count_q[stream_of(link, antenna)], limit);
      end
    end

    for (genvar antenna = 0; antenna < MAX_ANTENNAS; antenna++) begin : g_antenna
      logic [COUNT_W-1:0] slot_base;

      assign slot_base = slot_base_of(head_record_s1[link], antenna);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_win_start_s2[link][antenna] <= '0;
        end else begin
          head_win_start_s2[link][antenna] <= slot_base + COUNT_W'(head_start_span_s1[link]);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_readable_s2[link] <= 1'b0;
      end else begin
        head_readable_s2[link] <= head_readable_now[link];
      end
    end

    // Candidate conditions
    // data_ready_q says that the head has settled and the link's FFT path is free, formed from the
    // next state of each. A popped head is never ready in the next cycle, so the pop only clears
    // the flag.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_ready_q[link] <= 1'b0;
      end else begin
        data_ready_q[link] <= !data_pop[link] && !event_start && !run_empty
            && (head_settle_q[link] <= SETTLE_W'(1)) && !(job_in_path_q[link] && !job_done_here)
            && !(drop_owned_q[link] && !sched_demap_drop_ready);
      end
    end

    assign head_is_job[link] = head_matched_s1[link] && head_readable_s2[link];
    assign head_mod16[link] = head_record_s1[link].cfg.mod16;
    assign path_busy[link] = job_in_path_q[link] || drop_owned_q[link];
    assign data_candidate[link] = !init_busy_q[link/CLEAR_GROUP] && data_ready_q[link]
        && !(head_is_job[link] && search_inflight_q[link]);

    // Admission of this link's head if it is the oldest candidate
    assign head_credit_ok[link] = head_is_job[link] ? (head_mod16[link] ? credits_qam16 : credits_qpsk)
        : credits_dropped;
    assign head_job_ok[link] = head_is_job[link] && head_credit_ok[link];
    assign head_drop_ok[link] = !head_is_job[link] && head_credit_ok[link] && !sched_demap_drop_valid;
    assign data_pick_job[link] = data_oldest[link] && head_job_ok[link];
    assign data_pop_job[link] = data_pick_job[link] && fft_offer_open;
    assign data_pop_drop[link] = data_oldest[link] && head_drop_ok[link];
    assign data_pop[link] = data_pop_job[link] || data_pop_drop[link];

    // FFT path occupancy and the last admitted job
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_in_path_q[link] <= 1'b0;
      end else if (data_pop_job[link]) begin
        job_in_path_q[link] <= 1'b1;
      end else if (job_done_here) begin
        job_in_path_q[link] <= 1'b0;
      end
    end

    // Drop register held by this link
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_owned_q[link] <= 1'b0;
      end else if (data_pop_drop[link]) begin
        drop_owned_q[link] <= 1'b1;
      end else if (sched_demap_drop_ready) begin
        drop_owned_q[link] <= 1'b0;
      end
    end

    // A start forgets the last job, because a restart can repeat its hop counter and epoch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid_q[link] <= 1'b0;
        last_hop_q[link]   <= '0;
        last_epoch_q[link] <= '0;
      end else if (hop_run_start_valid && (hop_run_start_link == LINK_W'(link))) begin
        last_valid_q[link] <= 1'b0;
      end else if (data_pop_job[link]) begin
        last_valid_q[link] <= 1'b1;
        last_hop_q[link]   <= run_hop_q[link];
        last_epoch_q[link] <= head_record_s1[link].epoch;
      end
    end

    // Search request capture and ownership of the link's tiles
    assign search_insert[link] = capture_valid_q && (capture_link_q == LINK_W'(link));
    assign search_candidate[link] = !init_busy_q[link/CLEAR_GROUP] && search_pending_q[link]
        && !job_in_path_q[link];
    assign search_load_onehot[link] = search_oldest[link] && search_free
        && !(data_pick_job[link] && fft_offer_open);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        search_pending_q[link] <= 1'b0;
        search_request_q[link] <= '0;
        search_limit_q[link]   <= {NUM_ANTENNAS{COUNT_W'(SYNC_LIMIT)}};
      end else if (search_insert[link]) begin
        search_pending_q[link] <= 1'b1;
        search_request_q[link].link <= LINK_W'(link);
        search_request_q[link].epoch <= capture_record_q.epoch;
        search_request_q[link].hop <= capture_hop_q;
        search_request_q[link].freq <= capture_record_q.freq;
        search_request_q[link].cold <= capture_record_q.cold;
        search_request_q[link].cold_round <= capture_record_q.cold_round;
        search_request_q[link].win_start_a <= capture_win_start[0];
        search_request_q[link].win_start_b <= capture_win_start[MAX_ANTENNAS-1];
        search_request_q[link].gain_a <= capture_record_q.cfg.gain_a;
        search_request_q[link].gain_b <= capture_record_q.cfg.gain_b;
        search_request_q[link].threshold <= capture_record_q.cfg.acq_threshold;
        search_request_q[link].cfo_norm <= '0;
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          search_limit_q[link][antenna] <= capture_limit[antenna];
        end
      end else if (search_load_onehot[link]) begin
        search_pending_q[link] <= 1'b0;
      end
    end

    always_comb begin
      search_intact[link] = 1'b1;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        search_intact[link] &=
            not_after(ingest_count_q[stream_of(link, antenna)], search_limit_q[link][antenna]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        search_inflight_q[link] <= 1'b0;
      end else if (search_load_onehot[link]) begin
        search_inflight_q[link] <= 1'b1;
      end else if (pool_result_valid && (pool_result.link == LINK_W'(link))) begin
        search_inflight_q[link] <= 1'b0;
      end
    end

    // Busy and drop statistics
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_busy_q[link] <= 1'b0;
        link_dropped_q[link] <= 1'b0;
      end else begin
        link_busy_q[link] <= !run_empty || event_arrive || event_here || search_pending_q[link]
            || search_inflight_q[link] || search_insert[link] || path_busy[link]
            || (event_sync_q && (event_q.link == LINK_W'(link)));
        link_dropped_q[link] <= data_pop_drop[link];
      end
    end
  end

  assign sched_link_busy = MAX_LINKS'(link_busy_q);
  assign sched_stats_dropped = MAX_LINKS'(link_dropped_q);

  // Age order of data heads
  // A head that enters the order is no candidate before its settle ends, at least two cycles
  // later, so its place is written a cycle late. That keeps the admission out of the order's
  // update path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_insert_q <= '0;
    end else begin
      data_insert_q <= data_insert;
    end
  end

  blx_sched_age_matrix #(
      .N(NUM_LINKS)
  ) u_data_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .insert   (data_insert_q),
      .candidate(data_candidate),
      .oldest   (data_oldest)
  );

  // Oldest candidate's descriptor
  always_comb begin
    select_job = '0;
    select_drop = '0;
    select_last_valid = 1'b0;
    select_last_hop = '0;
    select_last_epoch = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (data_oldest[link]) begin
        select_job.link |= LINK_W'(link);
        select_job.epoch |= head_record_s1[link].epoch;
        select_job.hop |= run_hop_q[link];
        select_job.symbol |= run_symbol_q[link];
        select_job.freq |= head_record_s1[link].freq;
        select_job.acq_miss |= head_record_s1[link].acq_miss;
        select_job.cfg |= head_record_s1[link].cfg;
        select_job.win_start_a |= head_win_start_s2[link][0];
        select_job.win_start_b |= head_win_start_s2[link][MAX_ANTENNAS-1];
        select_drop.link |= LINK_W'(link);
        select_drop.epoch |= head_matched_s1[link] ? head_record_s1[link].epoch : run_epoch_q[link];
        select_drop.hop |= run_hop_q[link];
        select_drop.symbol |= run_symbol_q[link];
        select_last_valid |= last_valid_q[link];
        select_last_hop |= last_hop_q[link];
        select_last_epoch |= last_epoch_q[link];
      end
    end
    select_first_of_hop = !select_last_valid || (select_last_hop != select_job.hop)
        || (select_last_epoch != select_job.epoch);
    select_job.first_of_hop = select_first_of_hop;
    if (NUM_ANTENNAS == 1) begin
      select_job.win_start_b = '0;
    end
  end

  // Admission
  // Every link tests its own head against the credits, so the oldest candidate is admitted by one
  // gate per link and the grants below are OR trees of those. The FFT offer comes from the FFT
  // late in the cycle and joins after the trees.
  assign credits_qam16 = credits >= CREDIT_W'(blx_beats(1'b1));
  assign credits_qpsk = credits >= CREDIT_W'(blx_beats(1'b0));
  assign credits_dropped = credits >= CREDIT_W'(BEATS_DROPPED);
  assign fft_offer_open = fft_sched_ready && !fft_offer_taken_q;
  assign credit_hold = |(data_oldest & ~head_credit_ok);
  assign grant_job = fft_offer_open && |data_pick_job;
  assign grant_job_qam16 = fft_offer_open && |(data_pick_job & head_mod16);
  assign grant_job_qpsk = fft_offer_open && |(data_pick_job & ~head_mod16);
  assign grant_drop = |data_pop_drop;

  // Credits
  // The beats of an admission are taken off in the next cycle, from credits_taken_q, so the grant
  // never enters the credit sum. The credits of the cycle are the register less those beats.
  assign credits = credits_q - CREDIT_W'(credits_taken_q);

  always_comb begin
    if (grant_job_qam16) begin
      credits_taken = blx_beats(1'b1);
    end else if (grant_job_qpsk) begin
      credits_taken = blx_beats(1'b0);
    end else if (grant_drop) begin
      credits_taken = BEATS_W'(BEATS_DROPPED);
    end else begin
      credits_taken = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(OUT_FIFO_DEPTH);
      credits_taken_q <= '0;
    end else begin
      credits_taken_q <= credits_taken;
      if ((credits_taken_q != '0) || demap_sched_credit) begin
        credits_q <= credits + CREDIT_W'(demap_sched_credit);
      end
    end
  end

  // One job per FFT offer: the offer drops once the job has landed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_offer_taken_q <= 1'b0;
    end else if (grant_job || !fft_sched_ready) begin
      fft_offer_taken_q <= grant_job;
    end
  end

  // Job descriptor to tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_trk_job_valid <= 1'b0;
    end else begin
      sched_trk_job_valid <= grant_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_trk_job <= '0;
    end else if (grant_job) begin
      sched_trk_job <= select_job;
    end
  end

  // Dropped symbol register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_demap_drop_valid <= 1'b0;
      sched_demap_drop <= '0;
    end else if (grant_drop) begin
      sched_demap_drop_valid <= 1'b1;
      sched_demap_drop <= select_drop;
    end else if (sched_demap_drop_ready) begin
      sched_demap_drop_valid <= 1'b0;
    end
  end

  // Search capture from the current hop record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= event_sync_q && (int'(event_q.link) < NUM_LINKS);
    end
  end

  always_comb begin
    for (int antenna = 0; antenna < MAX_ANTENNAS; antenna++) begin
      capture_win_start[antenna] = slot_base_of(capture_record_q, antenna) +
          COUNT_W'(SYNC_WIN_FIRST_POS);
    end
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      capture_limit[antenna] = slot_base_of(capture_record_q, antenna) +
          COUNT_W'(SYNC_WIN_FIRST_POS + SYNC_LIMIT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_link_q <= '0;
      capture_hop_q <= '0;
      capture_record_q <= '0;
    end else if (event_sync_q) begin
      capture_link_q <= event_q.link;
      capture_hop_q <= event_q.hop;
      capture_record_q <= hop_info_cur[event_q.link];
    end
  end

  // Age order of searches
  blx_sched_age_matrix #(
      .N(NUM_LINKS)
  ) u_search_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .insert   (search_insert),
      .candidate(search_candidate),
      .oldest   (search_oldest)
  );

  // Search grant
  // A search loses its turn for one cycle when its link is granted a job in the same cycle, so
  // that a link's tiles never have two readers. That is known late, after the data age order, so
  // the grant is kept as two registers that load in every cycle, the oldest search of the cycle
  // (grant_offer_q) and the grant of the cycle (grant_kept_q), and grant_loaded_q picks one. The
  // late decision then reaches a single flop.
  typedef struct packed {
    blx_search_t search;
    logic [NUM_LINKS-1:0] link;
    logic [NUM_ANTENNAS-1:0][COUNT_W-1:0] limit;
  } blx_sched_grant_t;

  localparam blx_sched_grant_t GRANT_RESET = '{
      search: '0,
      link: NUM_LINKS'(1),
      limit: {NUM_ANTENNAS{COUNT_W'(SYNC_LIMIT)}}
  };

  blx_sched_grant_t grant_offer_q;
  blx_sched_grant_t grant_kept_q;
  blx_sched_grant_t grant;
  blx_sched_grant_t grant_select;
  logic grant_loaded_q;
  logic grant_offer_intact;
  logic grant_kept_intact;
  logic grant_intact_q;
  logic grant_intact_now;

  assign search_free = !sched_pool_grant_valid || pool_sched_ready;
  assign search_load = search_free && |search_oldest
      && !(fft_offer_open && |(search_oldest & data_pick_job));
  assign grant = grant_loaded_q ? grant_offer_q : grant_kept_q;

  // The grant keeps its link one-hot and its sync limit beside the descriptor, so that the wait
  // below neither decodes nor adds
  always_comb begin
    grant_select = '0;
    grant_select.link = search_oldest;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (search_oldest[link]) begin
        grant_select.search |= search_request_q[link];
        grant_select.search.cfo_norm |= trk_cfo_norm[link];
        grant_select.limit |= search_limit_q[link];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_pool_grant_valid <= 1'b0;
    end else if (search_load) begin
      sched_pool_grant_valid <= 1'b1;
    end else if (pool_sched_ready) begin
      sched_pool_grant_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_offer_q  <= GRANT_RESET;
      grant_kept_q   <= GRANT_RESET;
      grant_loaded_q <= 1'b0;
    end else begin
      grant_offer_q  <= grant_select;
      grant_kept_q   <= grant;
      grant_loaded_q <= search_load;
    end
  end

  // Sync window readability, judged on the registered count of two cycles before the handshake,
  // with COUNT_STEP for the count register. The engine watches the window on its own while it
  // reads. Every waiting search has its bit ready, so the load only picks one. Both registers of
  // the grant are judged, and grant_loaded_q picks the answer last.
  function automatic logic grant_intact_of(input logic [NUM_LINKS-1:0] link_onehot,
                                           input logic [NUM_ANTENNAS-1:0][COUNT_W-1:0] limit,
                                           input logic [NUM_STREAMS-1:0][COUNT_W-1:0] counts);
    logic [COUNT_W-1:0] count;
    logic intact;
    intact = 1'b1;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      count = '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (link_onehot[link]) begin
          count |= counts[stream_of(link, antenna)];
        end
      end
      intact &= not_after(count, limit[antenna]);
    end
    return intact;
  endfunction

  assign grant_offer_intact = grant_intact_of(
      grant_offer_q.link, grant_offer_q.limit, ingest_count_q
  );
  assign grant_kept_intact = grant_intact_of(grant_kept_q.link, grant_kept_q.limit, ingest_count_q);
  assign grant_intact_now = grant_loaded_q ? grant_offer_intact : grant_kept_intact;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_intact_q <= 1'b0;
    end else if (search_load) begin
      grant_intact_q <= |(search_oldest & search_intact);
    end else begin
      grant_intact_q <= grant_intact_now;
    end
  end

  always_comb begin
    sched_pool_grant = grant.search;
    sched_pool_grant.intact = grant_intact_q;
  end

endmodule
