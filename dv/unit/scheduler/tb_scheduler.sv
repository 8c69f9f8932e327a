// Scheduler unit test against a cycle model of the admission rules
module tb_scheduler;
  import blx_pkg::*;

  localparam int NUM_ANTENNAS = 1;
  localparam int NUM_LINKS = MAX_LINKS / NUM_ANTENNAS;
  localparam int JOB_CYCLES = FFT_LEN * NUM_ANTENNAS;
  localparam int SETTLE_NEW = 1;
  localparam int SETTLE_NEXT = 2;
  localparam int GRANT_LATENCY_MAX = 4;
  localparam int HISTORY = 4;
  // The long stall below needs about 200,000 cycles of its own
  localparam int WATCHDOG_CYCLES = 900000;
  // More windows than a 12-bit run could hold
  localparam int LONG_RUN = 4200;
  localparam int LONG_STREAM = 9;
  localparam int SAMPLE_PERIOD = 2;
  localparam int WARM_BASE = 40;

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  logic init_busy;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Design ports
  logic hop_sched_event_valid;
  blx_event_t hop_sched_event;
  logic [SYMBOL_W-1:0] hop_sched_event_num;
  blx_hop_info_t [MAX_LINKS-1:0] hop_info_cur;
  blx_hop_info_t [MAX_LINKS-1:0] hop_info_prev;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count;
  logic [MAX_LINKS-1:0][CFO_W-1:0] trk_cfo_norm;
  logic hop_run_start_valid;
  logic [LINK_W-1:0] hop_run_start_link;
  logic sched_pool_grant_valid;
  blx_search_t sched_pool_grant;
  logic pool_sched_ready;
  logic pool_result_valid;
  blx_search_result_t pool_result;
  logic sched_trk_job_valid;
  blx_job_t sched_trk_job;
  logic fft_sched_ready;
  logic demap_sched_credit;
  logic demap_sched_done_valid;
  logic [LINK_W-1:0] demap_sched_done_link;
  logic sched_demap_drop_valid;
  logic sched_demap_drop_ready;
  blx_drop_t sched_demap_drop;
  logic [MAX_LINKS-1:0] sched_link_busy;
  logic [MAX_LINKS-1:0] sched_stats_dropped;

  blx_scheduler #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_busy             (init_busy),
      .hop_sched_event_valid (hop_sched_event_valid),
      .hop_sched_event       (hop_sched_event),
      .hop_sched_event_num   (hop_sched_event_num),
      .hop_info_cur          (hop_info_cur),
      .hop_info_prev         (hop_info_prev),
      .ingest_count          (ingest_count),
      .trk_cfo_norm          (trk_cfo_norm),
      .hop_run_start_valid   (hop_run_start_valid),
      .hop_run_start_link    (hop_run_start_link),
      .sched_pool_grant_valid(sched_pool_grant_valid),
      .sched_pool_grant      (sched_pool_grant),
      .pool_sched_ready      (pool_sched_ready),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result),
      .sched_trk_job_valid   (sched_trk_job_valid),
      .sched_trk_job         (sched_trk_job),
      .fft_sched_ready       (fft_sched_ready),
      .demap_sched_credit    (demap_sched_credit),
      .demap_sched_done_valid(demap_sched_done_valid),
      .demap_sched_done_link (demap_sched_done_link),
      .sched_demap_drop_valid(sched_demap_drop_valid),
      .sched_demap_drop_ready(sched_demap_drop_ready),
      .sched_demap_drop      (sched_demap_drop),
      .sched_link_busy       (sched_link_busy),
      .sched_stats_dropped   (sched_stats_dropped)
  );

  // ---------------------------------------------------------------------------------------------
  // Environment: timebase, sample counts, engines, FFT path and output FIFO

  typedef struct {
    bit valid;
    int base;
    logic [HOP_W-1:0] hop;
    bit outcome_known;
    int offset;
    int next_data;
  } hop_context_t;

  typedef struct {
    blx_event_t event_value;
    int num;
  } queued_event_t;

  hop_context_t context_cur[NUM_LINKS];
  hop_context_t context_prev[NUM_LINKS];
  logic [EPOCH_W-1:0] link_epoch[NUM_LINKS];
  queued_event_t event_queue[$];
  int unsigned stream_count[NUM_STREAMS];

  // Knobs changed by the phases below
  bit samples_on;
  bit shared_samples_on;
  int fast_stream;
  int fast_period;
  int tready_percent;
  int drop_ready_percent;
  bit random_offsets;
  int sample_stream;
  int sample_phase;

  // Engines
  bit engine_busy[NUM_ENGINES];
  int engine_end[NUM_ENGINES];
  blx_search_t engine_grant[NUM_ENGINES];
  blx_search_t result_queue[$];
  int max_engines_busy;

  // FFT path and output FIFO
  typedef struct {
    int due;
    int link;
    int beats;
  } path_job_t;

  path_job_t path_jobs[$];
  int fifo_beats;

  // FFT feed: one running and one waiting job, offers held until a job lands
  int fft_reads_left;
  bit fft_waiting;
  int fft_arrival;

  // Restart of one link at the hop counter and epoch of its last job
  int restart_link;
  int restart_watch;
  int restart_jobs;

  // Scoreboard of windows per link
  int expected_hop[NUM_LINKS][$];
  int expected_symbol[NUM_LINKS][$];
  int windows_in;
  int jobs_out;
  int drops_out;
  int searches_out;
  int errors;

  function automatic blx_link_cfg_t random_cfg();
    blx_link_cfg_t cfg;
    cfg.mod16 = 1'($urandom_range(0, 1));
    cfg.smooth_en = 1'($urandom_range(0, 1));
    cfg.smooth_shift = 3'($urandom_range(0, 7));
    cfg.gain_a = GAIN_W'($urandom_range(128, 1024));
    cfg.gain_b = GAIN_W'($urandom_range(128, 1024));
    cfg.acq_threshold = 8'($urandom_range(0, 255));
    cfg.miss_limit = 4'($urandom_range(0, 15));
    cfg.erase_en = 1'($urandom_range(0, 1));
    cfg.erase_bin_shift = ERASE_SHIFT_W'($urandom_range(0, 7));
    cfg.erase_burst_shift = ERASE_SHIFT_W'($urandom_range(0, 7));
    cfg.track_en = 1'($urandom_range(0, 1));
    cfg.track_shift = TRACK_SHIFT_W'($urandom_range(0, 7));
    return cfg;
  endfunction

  function automatic int link_of_stream(int stream);
    return stream / NUM_ANTENNAS;
  endfunction

  task automatic push_event(int link, blx_event_kind_e kind, logic [HOP_W-1:0] hop, int symbol,
                            int num);
    queued_event_t item;
    item.event_value.link = LINK_W'(link);
    item.event_value.kind = kind;
    item.event_value.hop = hop;
    item.event_value.symbol = SYMBOL_W'(symbol);
    item.event_value.epoch = link_epoch[link];
    item.num = num;
    event_queue.push_back(item);
    if (kind == EV_DATA) begin
      for (int k = 0; k < num; k++) begin
        expected_hop[link].push_back(int'(hop));
        expected_symbol[link].push_back(symbol + k);
      end
      windows_in += num;
    end
  endtask

  // Close every data symbol of a hop whose last sample has arrived
  task automatic close_data(int link, bit previous);
    hop_context_t hop_context;
    int position;
    int first;
    int num;
    hop_context = previous ? context_prev[link] : context_cur[link];
    if (!hop_context.valid || !hop_context.outcome_known) begin
      return;
    end
    position = int'(stream_count[link*NUM_ANTENNAS]) - 1 - hop_context.base;
    first = hop_context.next_data;
    num = 0;
    while ((hop_context.next_data < NUM_DATA_SYMBOLS)
           && (position >= DATA0_LAST_POS + SYMBOL_LEN * hop_context.next_data
               + hop_context.offset)) begin
      hop_context.next_data++;
      num++;
    end
    if (num > 0) begin
      push_event(link, EV_DATA, hop_context.hop, first, num);
    end
    if (previous) begin
      context_prev[link] = hop_context;
    end else begin
      context_cur[link] = hop_context;
    end
  endtask

  task automatic start_hop(int link, int base, logic [HOP_W-1:0] hop);
    blx_hop_info_t record;
    context_prev[link]  = context_cur[link];
    hop_info_prev[link] = hop_info_cur[link];
    if ($urandom_range(0, 9) == 0) begin
      link_epoch[link] = link_epoch[link] + 1'b1;
    end
    context_cur[link].valid = 1'b1;
    context_cur[link].base = base;
    context_cur[link].hop = hop;
    context_cur[link].outcome_known = 1'b0;
    context_cur[link].offset = 0;
    context_cur[link].next_data = 0;
    record = '0;
    record.valid = 1'b1;
    record.hop = hop;
    record.epoch = link_epoch[link];
    record.freq = FREQ_W'($urandom_range(0, NUM_FREQS - 1));
    record.cold = 1'($urandom_range(0, 1));
    record.cold_round = HYP_W'($urandom_range(0, 2));
    record.slot_base_a = COUNT_W'(base);
    record.slot_base_b = COUNT_W'(base + $urandom_range(0, 3));
    record.cfg = random_cfg();
    hop_info_cur[link] = record;
  endtask

  // One accepted sample of a stream, as the timebase sees it
  task automatic on_sample(int stream);
    int link;
    int position;
    int apply_position;
    link = link_of_stream(stream);
    stream_count[stream]++;
    ingest_count[stream] = COUNT_W'(stream_count[stream]);
    position = int'(stream_count[stream]) - 1 - context_cur[link].base;

    if (position == SYNC_WIN_LAST_POS) begin
      push_event(link, EV_SYNC, context_cur[link].hop, 0, 1);
    end
    close_data(link, 1'b1);
    close_data(link, 1'b0);

    apply_position = SLOT_LEN - 1
        + ((context_cur[link].outcome_known && context_cur[link].offset > 0)
           ? context_cur[link].offset : 0);
    if (position == apply_position) begin
      start_hop(link, context_cur[link].base + SLOT_LEN, context_cur[link].hop + 1'b1);
    end
  endtask

  task automatic on_result(blx_search_t grant, bit hit, int offset);
    int link;
    link = int'(grant.link);
    if (context_cur[link].valid && context_cur[link].hop == grant.hop) begin
      context_cur[link].outcome_known = 1'b1;
      context_cur[link].offset = hit ? offset : 0;
      hop_info_cur[link].outcome_known = 1'b1;
      hop_info_cur[link].acq_miss = !hit;
      hop_info_cur[link].offset = OFFSET_W'(hit ? offset : 0);
      close_data(link, 1'b0);
    end else if (context_prev[link].valid && context_prev[link].hop == grant.hop) begin
      context_prev[link].outcome_known = 1'b1;
      context_prev[link].offset = hit ? offset : 0;
      hop_info_prev[link].outcome_known = 1'b1;
      hop_info_prev[link].acq_miss = !hit;
      hop_info_prev[link].offset = OFFSET_W'(hit ? offset : 0);
      close_data(link, 1'b1);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference model of the admission rules, one step per cycle

  typedef struct {
    bit event_valid;
    blx_event_t event_value;
    int num;
    blx_hop_info_t [MAX_LINKS-1:0] cur;
    blx_hop_info_t [MAX_LINKS-1:0] prev;
    logic [NUM_STREAMS-1:0][COUNT_W-1:0] counts;
    logic [MAX_LINKS-1:0][CFO_W-1:0] cfo;
    bit pool_ready;
    bit result_valid;
    int result_link;
    bit fft_ready;
    bit credit;
    bit done_valid;
    int done_link;
    bit drop_ready;
    bit init;
    bit run_start;
    int run_start_link;
  } inputs_t;

  inputs_t history[HISTORY];

  // Model state
  int model_run_hop[NUM_LINKS][$];
  int model_run_symbol[NUM_LINKS][$];
  int model_keep[NUM_LINKS];
  int model_head_since[NUM_LINKS];
  int model_settle[NUM_LINKS];
  bit model_offer_taken;
  int data_order[$];
  int search_order[$];
  int data_tie_pointer;
  bit model_job_in_path[NUM_LINKS];
  bit model_drop_valid;
  blx_drop_t model_drop;
  int model_credits;
  bit model_last_valid[NUM_LINKS];
  int model_last_hop[NUM_LINKS];
  int model_last_epoch[NUM_LINKS];
  bit model_search_pending[NUM_LINKS];
  bit model_search_inflight[NUM_LINKS];
  blx_search_t model_search[NUM_LINKS];
  bit model_capture_valid;
  int model_capture_link;
  blx_search_t model_capture;
  bit model_grant_valid;
  blx_search_t model_grant;

  // Coverage of the interesting cases
  int cover_credit_hold;
  int cover_hold_younger_fits;
  int cover_ties;
  int cover_batches;
  int cover_keep_place;
  int cover_first_of_hop;
  int max_data_wait;
  int data_wait_start[NUM_LINKS];

  function automatic int rotated(int index, int pointer);
    return (index - pointer + NUM_LINKS) % NUM_LINKS;
  endfunction

  function automatic bit match_record(blx_hop_info_t record, int hop);
    return record.valid && (int'(record.hop) == hop);
  endfunction

  task automatic model_reset();
    for (int link = 0; link < NUM_LINKS; link++) begin
      model_run_hop[link].delete();
      model_run_symbol[link].delete();
      model_keep[link] = 0;
      model_head_since[link] = 0;
      model_settle[link] = 0;
      model_job_in_path[link] = 1'b0;
      model_last_valid[link] = 1'b0;
      model_search_pending[link] = 1'b0;
      model_search_inflight[link] = 1'b0;
      data_wait_start[link] = -1;
    end
    data_order.delete();
    search_order.delete();
    data_tie_pointer = 0;
    model_drop_valid = 1'b0;
    model_credits = OUT_FIFO_DEPTH;
    model_offer_taken = 1'b0;
    model_capture_valid = 1'b0;
    model_grant_valid = 1'b0;
  endtask

  task automatic remove_from(ref int order[$], input int link);
    foreach (order[k]) begin
      if (order[k] == link) begin
        order.delete(k);
        return;
      end
    end
  endtask

  // Step the model over cycle 'now' and compare with the registered outputs of the next cycle
  task automatic model_step(int now);
    inputs_t in_now;
    inputs_t in_before;
    inputs_t in_older;
    bit candidate[NUM_LINKS];
    bit was_empty[NUM_LINKS];
    bit is_job[NUM_LINKS];
    blx_hop_info_t record[NUM_LINKS];
    int oldest;
    int beats;
    bit credit_ok;
    bit grant_job;
    bit grant_drop;
    int search_oldest;
    bit search_load;
    int inserts[$];
    blx_job_t job;
    blx_search_t intact_source;

    in_now = history[now%HISTORY];
    in_before = history[(now+HISTORY-1)%HISTORY];
    in_older = history[(now+HISTORY-2)%HISTORY];

    // Candidates
    for (int link = 0; link < NUM_LINKS; link++) begin
      candidate[link] = 1'b0;
      is_job[link] = 1'b0;
      record[link] = '0;
      if (model_run_hop[link].size() != 0) begin
        int hop;
        int symbol;
        int start;
        int limit;
        bit matched;
        hop = model_run_hop[link][0];
        symbol = model_run_symbol[link][0];
        matched = 1'b1;
        if (match_record(in_before.cur[link], hop)) begin
          record[link] = in_before.cur[link];
        end else if (match_record(in_before.prev[link], hop)) begin
          record[link] = in_before.prev[link];
        end else begin
          matched = 1'b0;
        end
        start = int'(record[link].slot_base_a) + 86 + SYMBOL_LEN * symbol
            + int'(record[link].offset);
        limit = start - 10 - INTACT_MARGIN + TILE_DEPTH;
        // The scheduler compares registered counts, one sample stricter
        is_job[link] = matched && (int'(in_older.counts[link]) + 1 <= limit);
        candidate[link] = !in_before.init && (now >= model_head_since[link] + model_settle[link])
            && !model_job_in_path[link]
            && !(model_drop_valid && int'(model_drop.link) == link)
            && !(is_job[link] && model_search_inflight[link]);
      end
    end

    oldest = -1;
    foreach (data_order[k]) begin
      if (oldest < 0 && candidate[data_order[k]]) begin
        oldest = data_order[k];
      end
    end

    grant_job  = 1'b0;
    grant_drop = 1'b0;
    if (oldest >= 0) begin
      beats = is_job[oldest] ? (record[oldest].cfg.mod16 ? BEATS_QAM16 : BEATS_QPSK)
                             : BEATS_DROPPED;
      credit_ok = model_credits >= beats;
      grant_job = is_job[oldest] && credit_ok && in_now.fft_ready && !model_offer_taken;
      grant_drop = !is_job[oldest] && credit_ok && !model_drop_valid;
      if (!credit_ok) begin
        cover_credit_hold++;
        foreach (data_order[k]) begin
          if (data_order[k] != oldest && candidate[data_order[k]]) begin
            int younger_beats;
            younger_beats = is_job[data_order[k]]
                ? (record[data_order[k]].cfg.mod16 ? BEATS_QAM16 : BEATS_QPSK) : BEATS_DROPPED;
            if (younger_beats <= model_credits) begin
              cover_hold_younger_fits++;
              break;
            end
          end
        end
      end
    end

    // Wait statistics
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (candidate[link] && data_wait_start[link] < 0) begin
        data_wait_start[link] = now;
      end
      if (!candidate[link]) begin
        data_wait_start[link] = -1;
      end
    end
    if (grant_job || grant_drop) begin
      if (now - data_wait_start[oldest] > max_data_wait) begin
        max_data_wait = now - data_wait_start[oldest];
      end
    end

    // Compare admissions
    if (sched_trk_job_valid !== grant_job) begin
      $error("cycle %0d: job grant %0b, model %0b (oldest %0d)", now, sched_trk_job_valid,
             grant_job, oldest);
      errors++;
    end
    if (grant_job) begin
      job = '0;
      job.link = LINK_W'(oldest);
      job.epoch = record[oldest].epoch;
      job.hop = HOP_W'(model_run_hop[oldest][0]);
      job.symbol = SYMBOL_W'(model_run_symbol[oldest][0]);
      job.freq = record[oldest].freq;
      job.acq_miss = record[oldest].acq_miss;
      job.cfg = record[oldest].cfg;
      job.win_start_a = record[oldest].slot_base_a
          + COUNT_W'(86 + SYMBOL_LEN * model_run_symbol[oldest][0])
          + COUNT_W'(int'(record[oldest].offset));
      job.win_start_b = '0;
      job.first_of_hop = !model_last_valid[oldest]
          || (model_last_hop[oldest] != model_run_hop[oldest][0])
          || (model_last_epoch[oldest] != int'(record[oldest].epoch));
      if (job.first_of_hop) begin
        cover_first_of_hop++;
      end
      if (sched_trk_job !== job) begin
        $error("cycle %0d: descriptor %p, model %p", now, sched_trk_job, job);
        errors++;
      end
      model_last_valid[oldest] = 1'b1;
      model_last_hop[oldest]   = model_run_hop[oldest][0];
      model_last_epoch[oldest] = int'(record[oldest].epoch);
    end
    if (in_now.run_start) begin
      model_last_valid[in_now.run_start_link] = 1'b0;
    end
    if (grant_drop) begin
      if (!sched_demap_drop_valid || sched_demap_drop.link != LINK_W'(oldest)
          || int'(sched_demap_drop.hop) != model_run_hop[oldest][0]
          || int'(sched_demap_drop.symbol) != model_run_symbol[oldest][0]) begin
        $error("cycle %0d: expected dropped symbol of link %0d", now, oldest);
        errors++;
      end
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (sched_stats_dropped[link] !== (grant_drop && link == oldest)) begin
        $error("cycle %0d: drop count pulse of link %0d", now, link);
        errors++;
      end
    end

    // Searches
    search_oldest = -1;
    foreach (search_order[k]) begin
      int link;
      link = search_order[k];
      if (search_oldest < 0 && !in_before.init && model_search_pending[link]
          && !model_job_in_path[link]) begin
        search_oldest = link;
      end
    end
    search_load = (search_oldest >= 0) && !(grant_job && search_oldest == oldest)
        && (!model_grant_valid || in_now.pool_ready);
    intact_source = search_load ? model_search[search_oldest] : model_grant;
    if (search_load) begin
      model_grant_valid = 1'b1;
      model_grant = model_search[search_oldest];
      model_grant.cfo_norm = in_now.cfo[search_oldest];
    end else if (in_now.pool_ready) begin
      model_grant_valid = 1'b0;
    end

    // Intact bit: the sync window is readable on the counts of two cycles before, one sample
    // stricter
    model_grant.intact = 1'b1;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      logic [COUNT_W-1:0] limit;
      limit = (antenna == 0 ? intact_source.win_start_a : intact_source.win_start_b)
          + COUNT_W'(TILE_DEPTH - INTACT_MARGIN - 1);
      if ($signed(
              limit - in_before.counts[int'(intact_source.link)*NUM_ANTENNAS+antenna]
          ) < 0) begin
        model_grant.intact = 1'b0;
      end
    end
    if (sched_pool_grant_valid !== model_grant_valid
        || (model_grant_valid && sched_pool_grant !== model_grant)) begin
      $error("cycle %0d: search grant %0b %p, model %0b %p", now, sched_pool_grant_valid,
             sched_pool_grant, model_grant_valid, model_grant);
      errors++;
    end

    // Run and order updates
    for (int link = 0; link < NUM_LINKS; link++) begin
      was_empty[link] = model_run_hop[link].size() == 0;
    end
    if (grant_job || grant_drop) begin
      int remaining;
      model_run_hop[oldest].pop_front();
      model_run_symbol[oldest].pop_front();
      model_head_since[oldest] = now + 1;
      model_settle[oldest] = SETTLE_NEXT;
      remaining = model_run_hop[oldest].size();
      if (in_before.event_valid && in_before.event_value.kind == EV_DATA
          && int'(in_before.event_value.link) == oldest) begin
        remaining += in_before.num;
      end
      if (model_keep[oldest] > 1) begin
        model_keep[oldest]--;
        cover_keep_place++;
      end else begin
        model_keep[oldest] = 1;
        remove_from(data_order, oldest);
        if (remaining > 0) begin
          inserts.push_back(oldest);
        end
      end
    end
    if (in_before.event_valid && in_before.event_value.kind == EV_DATA) begin
      int link;
      link = int'(in_before.event_value.link);
      if (in_before.num > 1) begin
        cover_batches++;
      end
      if (was_empty[link]) begin
        model_keep[link] = in_before.num;
        model_head_since[link] = now + 1;
        model_settle[link] = SETTLE_NEW;
        inserts.push_back(link);
      end
      for (int k = 0; k < in_before.num; k++) begin
        int symbol;
        int hop;
        symbol = int'(in_before.event_value.symbol) + k;
        hop = int'(in_before.event_value.hop);
        model_run_hop[link].push_back(hop + symbol / NUM_DATA_SYMBOLS);
        model_run_symbol[link].push_back(symbol % NUM_DATA_SYMBOLS);
      end
    end
    if (inserts.size() > 1) begin
      cover_ties++;
      if (rotated(inserts[1], data_tie_pointer) < rotated(inserts[0], data_tie_pointer)) begin
        inserts.reverse();
      end
      data_tie_pointer = (data_tie_pointer + 1) % NUM_LINKS;
    end
    foreach (inserts[k]) begin
      data_order.push_back(inserts[k]);
    end

    // Path, drop register and credits
    if (grant_job) begin
      model_job_in_path[oldest] = 1'b1;
      model_offer_taken = 1'b1;
    end else if (!in_now.fft_ready) begin
      model_offer_taken = 1'b0;
    end
    if (in_now.done_valid && !(grant_job && oldest == in_now.done_link)) begin
      model_job_in_path[in_now.done_link] = 1'b0;
    end
    if (grant_drop) begin
      model_drop_valid = 1'b1;
      model_drop.link  = LINK_W'(oldest);
    end else if (in_now.drop_ready) begin
      model_drop_valid = 1'b0;
    end
    model_credits += int'(in_now.credit);
    if (grant_job || grant_drop) begin
      model_credits -= beats;
    end

    // Search state
    if (in_now.result_valid && !(search_load && search_oldest == in_now.result_link)) begin
      model_search_inflight[in_now.result_link] = 1'b0;
    end
    if (search_load) begin
      model_search_pending[search_oldest]  = 1'b0;
      model_search_inflight[search_oldest] = 1'b1;
      remove_from(search_order, search_oldest);
    end
    if (model_capture_valid) begin
      model_search_pending[model_capture_link] = 1'b1;
      model_search[model_capture_link] = model_capture;
      search_order.push_back(model_capture_link);
    end
    model_capture_valid = 1'b0;
    if (in_before.event_valid && in_before.event_value.kind == EV_SYNC && !in_before.init) begin
      blx_hop_info_t captured;
      model_capture_valid = 1'b1;
      model_capture_link = int'(in_before.event_value.link);
      captured = in_now.cur[model_capture_link];
      model_capture = '0;
      model_capture.link = in_before.event_value.link;
      model_capture.epoch = captured.epoch;
      model_capture.hop = in_before.event_value.hop;
      model_capture.freq = captured.freq;
      model_capture.cold = captured.cold;
      model_capture.cold_round = captured.cold_round;
      model_capture.win_start_a = captured.slot_base_a + COUNT_W'(SYNC_WIN_FIRST_POS);
      model_capture.win_start_b = captured.slot_base_b + COUNT_W'(SYNC_WIN_FIRST_POS);
      model_capture.gain_a = captured.cfg.gain_a;
      model_capture.gain_b = captured.cfg.gain_b;
      model_capture.threshold = captured.cfg.acq_threshold;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Per-cycle driver: outputs of cycle 'cycle' are visible, inputs of this cycle are driven here

  task automatic drive_cycle();
    inputs_t in_now;
    bit pool_ready_now;
    int free_engine;
    int busy;

    // Check last cycle's admissions against the model
    if (cycle > 0) begin
      model_step(cycle - 1);
    end

    // Scoreboard of granted windows
    if (sched_trk_job_valid) begin
      int link;
      link = int'(sched_trk_job.link);
      if (expected_hop[link].size() == 0) begin
        $error("cycle %0d: job for link %0d with no window due", cycle, link);
        errors++;
      end else begin
        if (int'(sched_trk_job.hop) != expected_hop[link][0]
            || int'(sched_trk_job.symbol) != expected_symbol[link][0] % NUM_DATA_SYMBOLS) begin
          $error("cycle %0d: link %0d job hop %0d symbol %0d, expected hop %0d symbol %0d", cycle,
                 link, sched_trk_job.hop, sched_trk_job.symbol, expected_hop[link][0],
                 expected_symbol[link][0]);
          errors++;
        end
        void'(expected_hop[link].pop_front());
        void'(expected_symbol[link].pop_front());
      end
      if (link == restart_watch) begin
        if (!sched_trk_job.first_of_hop) begin
          $error("cycle %0d: link %0d first job after its restart, hop %0d epoch %0d, %s",
                 cycle, link, sched_trk_job.hop, sched_trk_job.epoch, "is not first-of-hop");
          errors++;
        end
        restart_jobs++;
        restart_watch = -1;
      end
      jobs_out++;
      path_jobs.push_back('{due: cycle + $urandom_range(60, 220), link: link,
                          beats: sched_trk_job.cfg.mod16 ? BEATS_QAM16 : BEATS_QPSK});
      fft_arrival = cycle - 1 + $urandom_range(1, 4);
    end

    in_now = '{default: '0};

    // Run start
    hop_run_start_valid = 1'b0;
    hop_run_start_link = '0;
    if (restart_link >= 0) begin
      hop_run_start_valid = 1'b1;
      hop_run_start_link = LINK_W'(restart_link);
      in_now.run_start = 1'b1;
      in_now.run_start_link = restart_link;
      restart_watch = restart_link;
      restart_link = -1;
    end

    // Window events, one per cycle
    hop_sched_event_valid = 1'b0;
    hop_sched_event = '0;
    hop_sched_event_num = '0;
    if (!init_busy && event_queue.size() != 0) begin
      queued_event_t item;
      item = event_queue.pop_front();
      hop_sched_event_valid = 1'b1;
      hop_sched_event = item.event_value;
      hop_sched_event_num = SYMBOL_W'(item.num);
      in_now.event_valid = 1'b1;
      in_now.event_value = item.event_value;
      in_now.num = item.num;
    end

    // Samples, at most one per stream and cycle as from the ingest
    if (samples_on) begin
      int sampled;
      sampled = -1;
      sample_phase++;
      if (sample_phase >= SAMPLE_PERIOD && shared_samples_on) begin
        sample_phase = 0;
        on_sample(sample_stream);
        sampled = sample_stream;
        sample_stream = (sample_stream + 1) % NUM_STREAMS;
      end
      if (fast_stream >= 0 && fast_stream != sampled && (cycle % fast_period) == 0) begin
        on_sample(fast_stream);
      end
    end

    // Dropped-symbol handshake
    sched_demap_drop_ready = ($urandom_range(1, 100) <= drop_ready_percent);
    if (sched_demap_drop_valid && sched_demap_drop_ready) begin
      int link;
      link = int'(sched_demap_drop.link);
      if (expected_hop[link].size() == 0) begin
        $error("cycle %0d: dropped symbol for link %0d with no window due", cycle, link);
        errors++;
      end else begin
        if (int'(sched_demap_drop.hop) != expected_hop[link][0]
            || int'(sched_demap_drop.symbol) != expected_symbol[link][0] % NUM_DATA_SYMBOLS) begin
          $error("cycle %0d: link %0d dropped hop %0d symbol %0d, expected %0d/%0d", cycle, link,
                 sched_demap_drop.hop, sched_demap_drop.symbol, expected_hop[link][0],
                 expected_symbol[link][0]);
          errors++;
        end
        void'(expected_hop[link].pop_front());
        void'(expected_symbol[link].pop_front());
      end
      drops_out++;
      fifo_beats++;
    end

    // FFT path completions, one per cycle
    demap_sched_done_valid = 1'b0;
    demap_sched_done_link  = '0;
    foreach (path_jobs[k]) begin
      if (path_jobs[k].due <= cycle) begin
        demap_sched_done_valid = 1'b1;
        demap_sched_done_link  = LINK_W'(path_jobs[k].link);
        fifo_beats += path_jobs[k].beats;
        path_jobs.delete(k);
        break;
      end
    end
    if (fifo_beats > OUT_FIFO_DEPTH) begin
      $error("cycle %0d: output FIFO model holds %0d beats", cycle, fifo_beats);
      errors++;
    end

    // Output FIFO pops return credits
    demap_sched_credit = 1'b0;
    if (fifo_beats > 0 && $urandom_range(1, 100) <= tready_percent) begin
      fifo_beats--;
      demap_sched_credit = 1'b1;
    end

    // FFT offers: when nothing waits and the running job has at most 5 reads left
    if (fft_arrival == cycle) begin
      if (fft_reads_left == 0) begin
        fft_reads_left = JOB_CYCLES + 1;
      end else begin
        fft_waiting = 1'b1;
      end
      fft_arrival = -1;
    end
    if (fft_reads_left > 0) begin
      fft_reads_left--;
      if (fft_reads_left == 0 && fft_waiting) begin
        fft_reads_left = JOB_CYCLES;
        fft_waiting = 1'b0;
      end
    end
    fft_sched_ready = !init_busy && !fft_waiting && fft_reads_left <= GRANT_LATENCY_MAX;

    // Engines
    busy = 0;
    free_engine = -1;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (engine_busy[engine] && engine_end[engine] <= cycle) begin
        engine_busy[engine] = 1'b0;
        result_queue.push_back(engine_grant[engine]);
      end
      if (engine_busy[engine]) begin
        busy++;
      end else if (free_engine < 0) begin
        free_engine = engine;
      end
    end
    if (busy > max_engines_busy) begin
      max_engines_busy = busy;
    end
    pool_ready_now   = !init_busy && free_engine >= 0;
    pool_sched_ready = pool_ready_now;
    if (sched_pool_grant_valid && pool_ready_now) begin
      engine_busy[free_engine] = 1'b1;
      engine_grant[free_engine] = sched_pool_grant;
      engine_end[free_engine] = cycle
          + (sched_pool_grant.cold ? COLD_SEARCH_CYCLES : WARM_SEARCH_CYCLES)
          - $urandom_range(0, 20);
      searches_out++;
    end
    pool_result_valid = 1'b0;
    pool_result = '0;
    if (result_queue.size() != 0) begin
      blx_search_t done_search;
      bit hit;
      int offset;
      done_search = result_queue.pop_front();
      hit = ($urandom_range(0, 9) != 0);
      offset = random_offsets ? $urandom_range(0, 2 * MAX_OFFSET) - MAX_OFFSET : 0;
      pool_result_valid = 1'b1;
      pool_result.link = done_search.link;
      pool_result.epoch = done_search.epoch;
      pool_result.hop = done_search.hop;
      pool_result.hit = hit;
      pool_result.offset = OFFSET_W'(offset);
      on_result(done_search, hit, offset);
      in_now.result_valid = 1'b1;
      in_now.result_link  = int'(done_search.link);
    end

    // Carried CFO changes now and then
    if ($urandom_range(0, 99) == 0) begin
      trk_cfo_norm[$urandom_range(0, NUM_LINKS-1)] = CFO_W'($urandom());
    end

    in_now.cur = hop_info_cur;
    in_now.prev = hop_info_prev;
    in_now.counts = ingest_count;
    in_now.cfo = trk_cfo_norm;
    in_now.pool_ready = pool_ready_now;
    in_now.fft_ready = fft_sched_ready;
    in_now.credit = demap_sched_credit;
    in_now.done_valid = demap_sched_done_valid;
    in_now.done_link = int'(demap_sched_done_link);
    in_now.drop_ready = sched_demap_drop_ready;
    in_now.init = init_busy;
    history[cycle%HISTORY] = in_now;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases

  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      drive_cycle();
      cycle++;
    end
  endtask

  function automatic int windows_pending();
    int total;
    total = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      total += expected_hop[link].size();
    end
    return total;
  endfunction

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin : main
    rst_n = 1'b0;
    init_busy = 1'b1;
    cycle = 0;
    errors = 0;
    hop_sched_event_valid = 1'b0;
    hop_sched_event = '0;
    hop_sched_event_num = '0;
    hop_info_cur = '0;
    hop_info_prev = '0;
    hop_run_start_valid = 1'b0;
    hop_run_start_link = '0;
    restart_link = -1;
    restart_watch = -1;
    restart_jobs = 0;
    ingest_count = '0;
    pool_sched_ready = 1'b0;
    pool_result_valid = 1'b0;
    pool_result = '0;
    fft_sched_ready = 1'b0;
    demap_sched_credit = 1'b0;
    demap_sched_done_valid = 1'b0;
    demap_sched_done_link = '0;
    sched_demap_drop_ready = 1'b0;
    samples_on = 1'b0;
    shared_samples_on = 1'b1;
    fast_stream = -1;
    fast_period = 1;
    tready_percent = 100;
    drop_ready_percent = 100;
    random_offsets = 1'b0;
    sample_stream = 0;
    sample_phase = 0;
    fifo_beats = 0;
    fft_reads_left = 0;
    fft_waiting = 1'b0;
    fft_arrival = -1;
    max_engines_busy = 0;
    max_data_wait = 0;
    for (int link = 0; link < MAX_LINKS; link++) begin
      trk_cfo_norm[link] = CFO_W'($urandom());
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      stream_count[stream] = 0;
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_busy[engine] = 1'b0;
    end
    model_reset();

    // Every link starts its first slot at the same count, so all windows close together
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_epoch[link] = EPOCH_W'($urandom_range(0, 15));
      context_cur[link].valid = 1'b0;
      start_hop(link, WARM_BASE, HOP_W'($urandom()));
      context_prev[link].valid = 1'b0;
      hop_info_prev[link] = '0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_cycles(32);
    init_busy  = 1'b0;

    // Full load: all 32 links close their windows together, engines and FFT always ready
    samples_on = 1'b1;
    run_cycles(2 * SLOT_LEN * SAMPLE_PERIOD * NUM_STREAMS);
    $display("full load: max FFT wait %0d cycles, %0d engines busy at most", max_data_wait,
             max_engines_busy);

    // Random offsets, drop-port stalls, light output backpressure
    random_offsets = 1'b1;
    drop_ready_percent = 70;
    tready_percent = 60;
    run_cycles(SLOT_LEN * SAMPLE_PERIOD * NUM_STREAMS);

    // Output stalled: credits run out, the oldest 16-QAM jobs hold younger QPSK ones
    tready_percent = 2;
    run_cycles(3 * SLOT_LEN * SAMPLE_PERIOD * NUM_STREAMS / 2);
    tready_percent = 100;
    run_cycles(SLOT_LEN * SAMPLE_PERIOD * NUM_STREAMS / 2);

    // One stream overflows while the others are at their deadline
    fast_stream = 5;
    fast_period = 3;
    run_cycles(SLOT_LEN * SAMPLE_PERIOD * NUM_STREAMS / 2);
    fast_stream = -1;

    // Output stalled until one link holds more windows than a 12-bit run count. Its stream runs at
    // a sample per cycle to get there soon, and every window must still leave, as a dropped symbol.
    // The other streams pause, so that no burst of their searches holds the link's search past
    // its hop.
    tready_percent = 0;
    shared_samples_on = 1'b0;
    fast_stream = LONG_STREAM;
    fast_period = 1;
    while (expected_hop[link_of_stream(LONG_STREAM)].size() <= LONG_RUN
           && cycle < WATCHDOG_CYCLES / 2) begin
      run_cycles(1);
    end
    $display("long stall: link %0d holds %0d windows", link_of_stream(LONG_STREAM),
             expected_hop[link_of_stream(LONG_STREAM)].size());
    if (expected_hop[link_of_stream(LONG_STREAM)].size() <= LONG_RUN) begin
      $error("long stall: the run never passed %0d windows", LONG_RUN);
      errors++;
    end
    fast_stream = -1;
    shared_samples_on = 1'b1;
    tready_percent = 100;

    // Drain
    samples_on = 1'b0;
    tready_percent = 100;
    drop_ready_percent = 100;
    while ((windows_pending() != 0 || event_queue.size() != 0 || path_jobs.size() != 0
            || fifo_beats != 0 || sched_link_busy != '0) && cycle < WATCHDOG_CYCLES - 10) begin
      run_cycles(1);
    end
    run_cycles(10);

    // Restart of an idle link at the hop counter and epoch of its last admitted job, as sixteen
    // epoch steps without a job bring about. Its first job must still be a first-of-hop job.
    begin
      int link;
      link = 7;
      if (!model_last_valid[link]) begin
        $error("link %0d admitted no job before its restart", link);
        errors++;
      end
      link_epoch[link] = EPOCH_W'(model_last_epoch[link]);
      context_cur[link].valid = 1'b0;
      start_hop(link, int'(stream_count[link*NUM_ANTENNAS]) + 24, HOP_W'(model_last_hop[link]));
      context_prev[link].valid = 1'b0;
      hop_info_prev[link] = '0;
      hop_info_cur[link].epoch = EPOCH_W'(model_last_epoch[link]);
      link_epoch[link] = EPOCH_W'(model_last_epoch[link]);
      restart_link = link;
    end
    samples_on = 1'b1;
    run_cycles(SLOT_LEN * SAMPLE_PERIOD * NUM_STREAMS);
    samples_on = 1'b0;
    while ((windows_pending() != 0 || event_queue.size() != 0 || path_jobs.size() != 0
            || fifo_beats != 0 || sched_link_busy != '0) && cycle < WATCHDOG_CYCLES - 10) begin
      run_cycles(1);
    end
    run_cycles(10);
    if (restart_jobs != 1) begin
      $error("restarted link admitted no job");
      errors++;
    end

    if (windows_pending() != 0) begin
      $error("%0d windows never left the scheduler", windows_pending());
      errors++;
    end
    if (model_credits != OUT_FIFO_DEPTH) begin
      $error("model ends with %0d credits", model_credits);
      errors++;
    end
    if (cover_hold_younger_fits == 0 || cover_batches == 0 || cover_keep_place == 0
        || drops_out == 0 || max_engines_busy != NUM_ENGINES) begin
      $error(
          "coverage: hold with a younger fit %0d, batches %0d, kept places %0d, drops %0d, engines %0d",
          cover_hold_younger_fits, cover_batches, cover_keep_place, drops_out, max_engines_busy);
      errors++;
    end
    $display("windows %0d, jobs %0d, dropped %0d, searches %0d", windows_in, jobs_out, drops_out,
             searches_out);
    $display("credit holds %0d (younger fit %0d), ties %0d, batches %0d, kept places %0d",
             cover_credit_hold, cover_hold_younger_fits, cover_ties, cover_batches,
             cover_keep_place);
    $display("max FFT wait %0d cycles", max_data_wait);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
