// Datapath scheduler: admits FFT jobs and sync searches oldest-first.
// Every link keeps its closed data windows as an ordered run and at most one due search. The head
// of each run is looked up in the link's hop records and checked for intactness in a short
// per-link pipeline, then the oldest candidate in an age matrix is granted as an FFT job or, when
// it can no longer be read, handed to the demapper as a dropped symbol. Searches go to the pool
// through a one-entry grant register, also oldest-first.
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

  // Port registers
  // The counts, the event and the context clear are registered before they reach any wide logic.
  // The counts are then a cycle older when they are compared, and a stream gains at most one
  // sample per cycle, so the limits below keep COUNT_STEP samples in hand.
  logic init_busy_q;
  logic event_data_q;
  logic event_sync_q;
  // The kind is decoded before the register
  /* verilator lint_off UNUSEDSIGNAL */
  blx_event_t event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SYMBOL_W-1:0] event_num_q;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      event_data_q <= 1'b0;
      event_sync_q <= 1'b0;
      ingest_count_q <= '0;
    end else begin
      init_busy_q <= init_busy;
      event_data_q <= hop_sched_event_valid && (hop_sched_event.kind == EV_DATA) && !init_busy;
      event_sync_q <= hop_sched_event_valid && (hop_sched_event.kind == EV_SYNC) && !init_busy;
      ingest_count_q <= ingest_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
      event_num_q <= '0;
    end else if (hop_sched_event_valid) begin
      event_q <= hop_sched_event;
      event_num_q <= hop_sched_event_num;
    end
  end

  // Per-link run and head state
  logic [NUM_LINKS-1:0][HOP_W-1:0] run_hop_q;
  logic [NUM_LINKS-1:0][SYMBOL_W-1:0] run_symbol_q;
  logic [NUM_LINKS-1:0][RUN_W-1:0] run_count_q;
  logic [NUM_LINKS-1:0][SYMBOL_W-1:0] run_keep_q;
  logic [NUM_LINKS-1:0][EPOCH_W-1:0] run_epoch_q;
  logic [NUM_LINKS-1:0][SETTLE_W-1:0] head_settle_q;

  logic [NUM_LINKS-1:0] head_matched_s1;
  blx_hop_info_t [NUM_LINKS-1:0] head_record_s1;
  logic [NUM_LINKS-1:0][SPAN_W-1:0] head_start_span_s1;
  logic [NUM_LINKS-1:0][SPAN_W-1:0] head_limit_span_s1;
  logic [NUM_LINKS-1:0][MAX_ANTENNAS-1:0][COUNT_W-1:0] head_win_start_s2;
  logic [NUM_LINKS-1:0] head_readable_now;
  logic [NUM_LINKS-1:0] head_readable_s2;

  // Per-link admission state
  logic [NUM_LINKS-1:0] job_in_path_q;
  logic [NUM_LINKS-1:0] link_busy_q;
  logic [NUM_LINKS-1:0] link_dropped_q;
  logic [NUM_LINKS-1:0] last_valid_q;
  logic [NUM_LINKS-1:0][HOP_W-1:0] last_hop_q;
  logic [NUM_LINKS-1:0][EPOCH_W-1:0] last_epoch_q;

  // Per-link search state
  logic [NUM_LINKS-1:0] search_pending_q;
  logic [NUM_LINKS-1:0] search_inflight_q;
  blx_search_t [NUM_LINKS-1:0] search_request_q;

  // Selection
  logic [NUM_LINKS-1:0] path_busy;
  logic [NUM_LINKS-1:0] head_ready;
  logic [NUM_LINKS-1:0] head_is_job;
  logic [NUM_LINKS-1:0] data_candidate;
  logic [NUM_LINKS-1:0] data_insert;
  logic [NUM_LINKS-1:0] data_insert_q;
  logic [NUM_LINKS-1:0] data_oldest;
  logic [NUM_LINKS-1:0] data_pop;
  logic [NUM_LINKS-1:0] search_candidate;
  logic [NUM_LINKS-1:0] search_insert;
  logic [NUM_LINKS-1:0] search_oldest;
  logic [NUM_LINKS-1:0] search_load_onehot;
  logic [NUM_LINKS-1:0] search_intact;

  logic [CREDIT_W-1:0] credits_q;
  logic [BEATS_W-1:0] select_beats;
  logic select_any;
  logic select_is_job;
  logic credit_ok;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic credit_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fft_offer_taken_q;
  logic grant_job;
  logic grant_drop;
  logic grant_any;
  logic search_load;

  blx_job_t select_job;
  blx_drop_t select_drop;
  logic select_first_of_hop;
  logic select_last_valid;
  logic [HOP_W-1:0] select_last_hop;
  logic [EPOCH_W-1:0] select_last_epoch;
  blx_search_t search_select;

  logic capture_valid_q;
  logic [LINK_W-1:0] capture_link_q;
  logic [HOP_W-1:0] capture_hop_q;
  // A search needs only part of the hop record
  /* verilator lint_off UNUSEDSIGNAL */
  blx_hop_info_t capture_record_q;
  /* verilator lint_on UNUSEDSIGNAL */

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
    logic [RUN_W-1:0] run_count_added;
    logic [RUN_W-1:0] run_count_popped;
    logic [RUN_W-1:0] run_count_next;
    logic event_start;
    logic match_cur;
    logic match_prev;
    logic event_cur;
    logic event_prev;
    logic [SPAN_W-1:0] run_offset;
    logic [SPAN_W-1:0] event_offset;
    logic [SPAN_W-1:0] run_span;

    assign event_here = event_data_q && (event_q.link == LINK_W'(link));
    assign event_arrive = hop_sched_event_valid && !init_busy
        && (hop_sched_event.link == LINK_W'(link));
    assign run_empty = run_count_q[link] == '0;

    // Both counts are formed ahead of the grant, which comes late through the age order, so the
    // pop only selects between them
    assign run_count_added = run_count_q[link] + (event_here ? RUN_W'(event_num_q) : '0);
    assign run_count_popped = run_count_added - 1'b1;
    assign run_count_next = data_pop[link] ? run_count_popped : run_count_added;
    assign event_start = event_here && run_empty;
    assign data_insert[link] = event_start
        || (data_pop[link] && (run_keep_q[link] <= SYMBOL_W'(1)) && (run_count_popped != '0));

    // Run bookkeeping
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_hop_q[link] <= '0;
        run_symbol_q[link] <= '0;
        run_count_q[link] <= '0;
        run_keep_q[link] <= '0;
        run_epoch_q[link] <= '0;
        head_settle_q[link] <= '0;
      end else begin
        if (event_here || data_pop[link]) begin
          run_count_q[link] <= run_count_next;
        end

        if (event_here) begin
          run_epoch_q[link] <= event_q.epoch;
        end

        if (event_here && run_empty) begin
          run_hop_q[link] <= event_q.hop;
          run_symbol_q[link] <= event_q.symbol;
          run_keep_q[link] <= event_num_q;
        end else if (data_pop[link]) begin
          if (run_symbol_q[link] == SYMBOL_W'(NUM_DATA_SYMBOLS - 1)) begin
            run_symbol_q[link] <= '0;
            run_hop_q[link] <= run_hop_q[link] + 1'b1;
          end else begin
            run_symbol_q[link] <= run_symbol_q[link] + 1'b1;
          end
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
    assign head_ready[link] = !run_empty && (head_settle_q[link] == '0);
    assign head_is_job[link] = head_matched_s1[link] && head_readable_s2[link];
    assign path_busy[link] = job_in_path_q[link]
        || (sched_demap_drop_valid && (sched_demap_drop.link == LINK_W'(link)));
    assign data_candidate[link] = !init_busy_q && head_ready[link] && !path_busy[link]
        && !(head_is_job[link] && search_inflight_q[link]);
    assign data_pop[link] = grant_any && data_oldest[link];

    // FFT path occupancy and the last admitted job
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_in_path_q[link] <= 1'b0;
      end else if (grant_job && data_oldest[link]) begin
        job_in_path_q[link] <= 1'b1;
      end else if (demap_sched_done_valid && (demap_sched_done_link == LINK_W'(link))) begin
        job_in_path_q[link] <= 1'b0;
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
      end else if (grant_job && data_oldest[link]) begin
        last_valid_q[link] <= 1'b1;
        last_hop_q[link]   <= select_job.hop;
        last_epoch_q[link] <= select_job.epoch;
      end
    end

    // Search request capture and ownership of the link's tiles
    assign search_insert[link] = capture_valid_q && (capture_link_q == LINK_W'(link));
    assign search_candidate[link] = !init_busy_q && search_pending_q[link] && !job_in_path_q[link];
    assign search_load_onehot[link] = search_load && search_oldest[link];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        search_pending_q[link] <= 1'b0;
        search_request_q[link] <= '0;
      end else if (search_insert[link]) begin
        search_pending_q[link] <= 1'b1;
        search_request_q[link].link <= LINK_W'(link);
        search_request_q[link].epoch <= capture_record_q.epoch;
        search_request_q[link].hop <= capture_hop_q;
        search_request_q[link].freq <= capture_record_q.freq;
        search_request_q[link].cold <= capture_record_q.cold;
        search_request_q[link].cold_round <= capture_record_q.cold_round;
        search_request_q[link].win_start_a <= capture_record_q.slot_base_a + COUNT_W'(SYNC_WIN_FIRST_POS);
        search_request_q[link].win_start_b <= capture_record_q.slot_base_b + COUNT_W'(SYNC_WIN_FIRST_POS);
        search_request_q[link].gain_a <= capture_record_q.cfg.gain_a;
        search_request_q[link].gain_b <= capture_record_q.cfg.gain_b;
        search_request_q[link].threshold <= capture_record_q.cfg.acq_threshold;
        search_request_q[link].cfo_norm <= '0;
      end else if (search_load_onehot[link]) begin
        search_pending_q[link] <= 1'b0;
      end
    end

    always_comb begin
      logic [COUNT_W-1:0] limit;
      search_intact[link] = 1'b1;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        limit = (antenna == 0) ? search_request_q[link].win_start_a : search_request_q[link].win_start_b;
        search_intact[link] &= not_after(
            ingest_count_q[stream_of(link, antenna)], limit + COUNT_W'(SYNC_LIMIT)
        );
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
        link_dropped_q[link] <= grant_drop && data_oldest[link];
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
    select_any = 1'b0;
    select_is_job = 1'b0;
    select_job = '0;
    select_drop = '0;
    select_last_valid = 1'b0;
    select_last_hop = '0;
    select_last_epoch = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (data_oldest[link]) begin
        select_any |= 1'b1;
        select_is_job |= head_is_job[link];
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
  assign select_beats = select_is_job ? blx_beats(select_job.cfg.mod16) : BEATS_W'(BEATS_DROPPED);
  assign credit_ok = credits_q >= CREDIT_W'(select_beats);
  assign credit_hold = select_any && !credit_ok;
  assign grant_job = select_any && select_is_job && credit_ok && fft_sched_ready
      && !fft_offer_taken_q;
  assign grant_drop = select_any && !select_is_job && credit_ok && !sched_demap_drop_valid;
  assign grant_any = grant_job || grant_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(OUT_FIFO_DEPTH);
    end else if (grant_any || demap_sched_credit) begin
      credits_q <= credits_q + CREDIT_W'(demap_sched_credit)
          - (grant_any ? CREDIT_W'(select_beats) : '0);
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

  // A search loses its turn for one cycle when its link is granted a job in the same cycle, so
  // that a link's tiles never have two readers.
  assign search_load = |(search_oldest & ~(data_oldest & {NUM_LINKS{grant_job}}))
      && (!sched_pool_grant_valid || pool_sched_ready);

  always_comb begin
    search_select = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (search_oldest[link]) begin
        search_select |= search_request_q[link];
        search_select.cfo_norm |= trk_cfo_norm[link];
      end
    end
  end

  blx_search_t grant_q;
  logic [MAX_ANTENNAS-1:0][COUNT_W-1:0] grant_count;
  logic grant_intact_q;
  logic grant_intact_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_pool_grant_valid <= 1'b0;
      grant_q <= '0;
    end else if (search_load) begin
      sched_pool_grant_valid <= 1'b1;
      grant_q <= search_select;
    end else if (pool_sched_ready) begin
      sched_pool_grant_valid <= 1'b0;
    end
  end

  // Counts of the granted link
  // The link field selects from this build's links alone, so the stream index stays in range.
  always_comb begin
    grant_count = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (grant_q.link == LINK_W'(link)) begin
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          grant_count[antenna] = ingest_count_q[stream_of(link, antenna)];
        end
      end
    end
  end

  // Sync window readability, judged on the registered count of two cycles before the handshake,
  // with COUNT_STEP for the count register. The engine watches the window on its own while it
  // reads. Every waiting search has its bit ready, so the load only picks one.
  always_comb begin
    logic [COUNT_W-1:0] limit;
    grant_intact_now = 1'b1;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      limit = (antenna == 0) ? grant_q.win_start_a : grant_q.win_start_b;
      grant_intact_now &= not_after(grant_count[antenna], limit + COUNT_W'(SYNC_LIMIT));
    end
  end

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
    sched_pool_grant = grant_q;
    sched_pool_grant.intact = grant_intact_q;
  end

endmodule
