// Oldest-first admission and the credit hold, judged from the scheduler's ports alone. We
// rebuild every link's run, age, path and search state and the output credits, and at each
// admission ask whether a link that was surely a candidate and surely older waited. A link whose
// state the ports leave uncertain is left out, so the check never guesses.
module blx_admission_monitor
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         init_busy,
    input logic                                         hop_sched_event_valid,
    input blx_event_t                                   hop_sched_event,
    input logic          [   SYMBOL_W-1:0]              hop_sched_event_num,
    input blx_hop_info_t [  MAX_LINKS-1:0]              hop_info_cur,
    input blx_hop_info_t [  MAX_LINKS-1:0]              hop_info_prev,
    input logic          [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    input logic                                         pool_result_valid,
    input blx_search_result_t                           pool_result,
    input logic                                         sched_pool_grant_valid,
    input blx_search_t                                  sched_pool_grant,
    input logic                                         pool_sched_ready,
    input logic                                         sched_trk_job_valid,
    input blx_job_t                                     sched_trk_job,
    input logic                                         fft_sched_ready,
    input logic                                         demap_sched_credit,
    input logic                                         demap_sched_done_valid,
    input logic          [     LINK_W-1:0]              demap_sched_done_link,
    input logic                                         sched_demap_drop_valid,
    input logic                                         sched_demap_drop_ready,
    input blx_drop_t                                    sched_demap_drop,
    input logic          [  MAX_LINKS-1:0]              sched_stats_dropped
);
  localparam int NUM_LINKS = MAX_LINKS / NUM_ANTENNAS;
  localparam int CREDITS = OUT_FIFO_DEPTH;

  // Margins that keep uncertain states out of the check, in cycles or samples
  localparam int HEAD_SETTLE = 5;
  localparam int FREE_SETTLE = 2;
  localparam int AGE_MARGIN = 2;
  localparam int INTACT_SLACK = 2;
  localparam int NEVER = -1;

  // Wait bounds of the scheduler section: J cycles per job, four engines of at most 300 cycles
  localparam int JOB_CYCLES = 32 * NUM_ANTENNAS;
  localparam int SEARCH_ENGINES = 4;
  localparam int SEARCH_CYCLES_MAX = 300;
  localparam int SEARCH_WAIT_BOUND = (NUM_LINKS - 1 + SEARCH_ENGINES - 1) / SEARCH_ENGINES *
      SEARCH_CYCLES_MAX + 4;
  localparam int SEARCH_DUE_CYCLES = 3;

  longint cycle = 0;

  // Run of closed windows per link, as groups of windows closed in one event
  int group[NUM_LINKS][$];
  bit [HOP_W-1:0] head_hop[NUM_LINKS];
  int head_symbol[NUM_LINKS];
  longint head_since[NUM_LINKS];
  longint age[NUM_LINKS];

  // Path, drop register and search of each link, with the cycle each became free
  bit in_path[NUM_LINKS];
  bit drop_waiting[NUM_LINKS];
  bit search_open[NUM_LINKS];
  longint free_since[NUM_LINKS];

  int credits;
  bit credit_pulse_seen;

  // Waits of each link's head and search. A head's wait starts at the first cycle the ports
  // allow it to be a candidate, which is up to three cycles before the scheduler's own lookup
  // lets it, so the measured waits are never shorter than the ones the section bounds.
  bit fft_waiting[NUM_LINKS];
  int fft_wait[NUM_LINKS];
  int fft_wait_bound[NUM_LINKS];
  bit search_pending[NUM_LINKS];
  longint search_due[NUM_LINKS];
  int search_wait[NUM_LINKS];
  bit tiles_to_search[NUM_LINKS];

  // One job per offer: after a grant the offer must have been low for a cycle
  bit offer_used;
  logic [NUM_STREAMS-1:0][COUNT_W-1:0] count_before;

  // What each link looked like in the cycle just sampled, kept to judge the admission that
  // the next cycle reveals
  typedef struct {
    bit candidate;
    bit lacks_credit;
    bit could_go;
    int needs;
    longint age;
  } blx_view_t;
  blx_view_t view[NUM_LINKS];
  int view_credits;

  initial begin
    blx_probe_pkg::credit_monitors++;
    blx_probe_pkg::fft_wait_plain_bound = (NUM_LINKS + 1) * JOB_CYCLES + 8;
    blx_probe_pkg::search_wait_bound = SEARCH_WAIT_BOUND;
  end

  function automatic int beats_of(bit mod16);
    return mod16 ? BEATS_QAM16 : BEATS_QPSK;
  endfunction

  // Needs of a head: 1 for a dropped symbol, the beats of its modulation for a job, 0 when
  // intactness is too close to call
  function automatic int head_needs(int link);
    blx_hop_info_t record;
    bit found;
    bit readable;
    bit marginal;
    found = 0;
    if (hop_info_cur[link].valid && hop_info_cur[link].hop == head_hop[link]) begin
      record = hop_info_cur[link];
      found  = 1;
    end else if (hop_info_prev[link].valid && hop_info_prev[link].hop == head_hop[link]) begin
      record = hop_info_prev[link];
      found  = 1;
    end
    if (!found) return BEATS_DROPPED;
    readable = 1;
    marginal = 0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      bit [COUNT_W-1:0] base;
      bit [COUNT_W-1:0] window_start;
      int age_samples;
      base = (antenna == 0) ? record.slot_base_a : record.slot_base_b;
      window_start = base + COUNT_W'(86 + SYMBOL_LEN * head_symbol[link]) +
          COUNT_W'(int'(record.offset));
      age_samples = int'($signed(
          count_before[link*NUM_ANTENNAS+antenna] - (window_start - COUNT_W'(10))
      )) + INTACT_MARGIN;
      if (age_samples > TILE_DEPTH) readable = 0;
      if (age_samples > TILE_DEPTH - INTACT_SLACK && age_samples <= TILE_DEPTH + INTACT_SLACK)
        marginal = 1;
    end
    if (marginal) return 0;
    return readable ? beats_of(record.cfg.mod16) : BEATS_DROPPED;
  endfunction

  function automatic void note(string text);
    if (blx_probe_pkg::violation_text.size() < 10)
      blx_probe_pkg::violation_text.push_back($sformatf("cycle %0d: %s", cycle, text));
  endfunction

  // Windows of other links that keep their place ahead of a new wait, E of the section
  function automatic int same_event_windows(int link);
    int windows;
    windows = 0;
    /* verilator unroll_disable */
    for (int other = 0; other < NUM_LINKS; other++)
    if (other != link && group[other].size() > 0 && group[other][0] > 1)
      windows += group[other][0] - 1;
    return windows;
  endfunction

  function automatic void end_fft_wait(int link);
    if (!fft_waiting[link]) return;
    blx_probe_pkg::fft_waits_measured++;
    if (fft_wait[link] > blx_probe_pkg::fft_wait_longest) begin
      blx_probe_pkg::fft_wait_longest = fft_wait[link];
      blx_probe_pkg::fft_wait_longest_bound = fft_wait_bound[link];
    end
    if (fft_wait_bound[link] - fft_wait[link] < blx_probe_pkg::fft_wait_margin) begin
      blx_probe_pkg::fft_wait_margin = fft_wait_bound[link] - fft_wait[link];
      blx_probe_pkg::fft_wait_margin_wait = fft_wait[link];
    end
    if (fft_wait[link] > fft_wait_bound[link]) begin
      blx_probe_pkg::wait_violations++;
      blx_probe_pkg::note_wait($sformatf(
                               "cycle %0d: link %0d waited %0d cycles for the FFT, bound %0d",
                               cycle,
                               link,
                               fft_wait[link],
                               fft_wait_bound[link]
                               ));
    end
    fft_waiting[link] = 0;
  endfunction

  function automatic void end_search_wait(int link);
    blx_probe_pkg::search_waits_measured++;
    if (search_wait[link] > blx_probe_pkg::search_wait_longest)
      blx_probe_pkg::search_wait_longest = search_wait[link];
    if (search_wait[link] > SEARCH_WAIT_BOUND) begin
      blx_probe_pkg::wait_violations++;
      blx_probe_pkg::note_wait($sformatf(
                               "cycle %0d: link %0d search waited %0d cycles, bound %0d",
                               cycle,
                               link,
                               search_wait[link],
                               SEARCH_WAIT_BOUND
                               ));
    end
    search_pending[link] = 0;
    search_wait[link] = 0;
  endfunction

  function automatic void reset_state();
    for (int link = 0; link < NUM_LINKS; link++) begin
      fft_waiting[link] = 0;
      fft_wait[link] = 0;
      search_pending[link] = 0;
      search_wait[link] = 0;
      tiles_to_search[link] = 0;
      group[link].delete();
      in_path[link] = 0;
      drop_waiting[link] = 0;
      search_open[link] = 0;
      free_since[link] = NEVER;
      view[link] = '{candidate: 0, lacks_credit: 0, could_go: 0, needs: 0, age: 0};
    end
    credits = CREDITS;
    credit_pulse_seen = 0;
    offer_used = 0;
  endfunction

  // A window of the link leaves the run. The link keeps its age while the next window closed
  // in the same event, and otherwise goes to the back.
  function automatic void serve(int link, longint admitted);
    if (group[link].size() == 0) begin
      blx_probe_pkg::order_violations++;
      note($sformatf("link %0d admitted with no closed window", link));
      return;
    end
    group[link][0] = group[link][0] - 1;
    if (head_symbol[link] == NUM_DATA_SYMBOLS - 1) begin
      head_symbol[link] = 0;
      head_hop[link]++;
    end else begin
      head_symbol[link]++;
    end
    head_since[link] = cycle;
    if (group[link][0] == 0) begin
      void'(group[link].pop_front());
      age[link] = admitted;
    end
  endfunction

  // Admission in the cycle before, judged against the view of that cycle
  function automatic void check_admission(int link, int beats);
    blx_probe_pkg::admissions_checked++;
    if (beats > view_credits) begin
      blx_probe_pkg::order_violations++;
      note($sformatf("link %0d admitted with %0d beats against %0d credits", link, beats,
                     view_credits));
    end
    /* verilator unroll_disable */
    for (int other = 0; other < NUM_LINKS; other++) begin
      if (other == link || !view[other].candidate) continue;
      if (view[other].age + AGE_MARGIN >= view[link].age) continue;
      if (view[other].lacks_credit) begin
        blx_probe_pkg::credit_hold_violations++;
        note($sformatf(
             "link %0d admitted (%0d beats) while older link %0d waited for %0d credits, %0d free",
             link, beats, other, view[other].needs, view_credits));
      end else begin
        blx_probe_pkg::order_violations++;
        note($sformatf("link %0d admitted while older candidate link %0d waited", link, other));
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n || init_busy) begin
      reset_state();
    end else begin
      // Credits of this cycle: the last cycle's return, less what its admission reserved
      if (credit_pulse_seen) credits++;
      credit_pulse_seen = demap_sched_credit;

      if (sched_trk_job_valid) begin
        int link;
        link = int'(sched_trk_job.link);
        if (link < NUM_LINKS) begin
          if (group[link].size() > 0 &&
              (sched_trk_job.hop != head_hop[link] || int'(sched_trk_job.symbol) != head_symbol[link])) begin
            blx_probe_pkg::order_violations++;
            note($sformatf("link %0d job for hop %0d symbol %0d, its oldest window is %0d/%0d",
                           link, sched_trk_job.hop, sched_trk_job.symbol, head_hop[link],
                           head_symbol[link]));
          end
          check_admission(link, beats_of(sched_trk_job.cfg.mod16));
          end_fft_wait(link);
          credits -= beats_of(sched_trk_job.cfg.mod16);
          serve(link, cycle - 1);
          in_path[link] = 1;
          offer_used = 1;
        end
      end
      if (!fft_sched_ready) offer_used = 0;
      /* verilator unroll_disable */
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (!sched_stats_dropped[link]) continue;
        if (group[link].size() > 0 && (!sched_demap_drop_valid ||
            int'(sched_demap_drop.link) != link || sched_demap_drop.hop != head_hop[link] ||
            int'(sched_demap_drop.symbol) != head_symbol[link])) begin
          blx_probe_pkg::order_violations++;
          note($sformatf("link %0d dropped window is not its oldest %0d/%0d", link,
                         head_hop[link], head_symbol[link]));
        end
        check_admission(link, BEATS_DROPPED);
        end_fft_wait(link);
        credits -= BEATS_DROPPED;
        serve(link, cycle - 1);
        drop_waiting[link] = 1;
      end
      if (credits < 0 || credits > CREDITS) begin
        blx_probe_pkg::order_violations++;
        note($sformatf("output credits at %0d", credits));
      end

      // Completions free the link's path from the next cycle
      if (demap_sched_done_valid && int'(demap_sched_done_link) < NUM_LINKS) begin
        in_path[demap_sched_done_link] = 0;
        free_since[demap_sched_done_link] = cycle + 1;
      end
      if (sched_demap_drop_valid && sched_demap_drop_ready &&
          int'(sched_demap_drop.link) < NUM_LINKS) begin
        drop_waiting[sched_demap_drop.link] = 0;
        free_since[sched_demap_drop.link] = cycle + 1;
      end

      // Searches hold the link's tiles from their event until their result
      if (pool_result_valid && int'(pool_result.link) < NUM_LINKS) begin
        search_open[pool_result.link] = 0;
        tiles_to_search[pool_result.link] = 0;
        if (free_since[pool_result.link] < cycle + 1) free_since[pool_result.link] = cycle + 1;
      end
      if (hop_sched_event_valid && int'(hop_sched_event.link) < NUM_LINKS) begin
        int link;
        link = int'(hop_sched_event.link);
        if (hop_sched_event.kind == EV_SYNC) begin
          search_open[link] = 1;
          search_pending[link] = 1;
          search_due[link] = cycle + SEARCH_DUE_CYCLES;
          search_wait[link] = 0;
        end else begin
          if (group[link].size() == 0) begin
            head_hop[link] = hop_sched_event.hop;
            head_symbol[link] = int'(hop_sched_event.symbol);
            head_since[link] = cycle + 1;
            age[link] = cycle + 1;
          end
          group[link].push_back(int'(hop_sched_event_num));
        end
      end

      // A search waits while it is a candidate, which needs the link's FFT path free, and while
      // its grant waits for an engine. It is admitted when the pool takes the grant.
      if (sched_pool_grant_valid && int'(sched_pool_grant.link) < NUM_LINKS)
        tiles_to_search[sched_pool_grant.link] = 1;
      /* verilator unroll_disable */
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (!search_pending[link] || cycle < search_due[link]) continue;
        if (in_path[link] && !tiles_to_search[link]) search_wait[link] = 0;
        else search_wait[link]++;
      end
      if (sched_pool_grant_valid && pool_sched_ready && int'(sched_pool_grant.link) < NUM_LINKS &&
          search_pending[sched_pool_grant.link])
        end_search_wait(int'(sched_pool_grant.link));

      // A head waits from its first possible candidate cycle. Cycles in which the oldest waiting
      // head lacks credits are not counted, as the section says.
      begin
        int oldest;
        int needs;
        oldest = -1;
        /* verilator unroll_disable */
        for (int link = 0; link < NUM_LINKS; link++) begin
          bit waiting;
          waiting = group[link].size() > 0 && !in_path[link] && !drop_waiting[link] &&
              !tiles_to_search[link] && cycle >= head_since[link] &&
              (free_since[link] == NEVER || cycle >= free_since[link]);
          if (waiting && !fft_waiting[link]) begin
            fft_waiting[link] = 1;
            fft_wait[link] = 0;
            fft_wait_bound[link] = (NUM_LINKS - 1 + same_event_windows(link)) * JOB_CYCLES +
                2 * JOB_CYCLES + 8;
          end
          if (!waiting) fft_waiting[link] = 0;
          if (waiting && (oldest < 0 || age[link] < age[oldest])) oldest = link;
        end
        needs = (oldest >= 0) ? head_needs(oldest) : 0;
        if (oldest >= 0 && !(needs > credits))
          /* verilator unroll_disable */
          for (int link = 0; link < NUM_LINKS; link++) if (fft_waiting[link]) fft_wait[link]++;
      end

      // View of this cycle
      view_credits = credits;
      /* verilator unroll_disable */
      for (int link = 0; link < NUM_LINKS; link++) begin
        int needs;
        view[link].candidate = 0;
        view[link].lacks_credit = 0;
        view[link].age = age[link];
        if (group[link].size() == 0 || in_path[link] || drop_waiting[link] || search_open[link])
          continue;
        if (cycle < head_since[link] + HEAD_SETTLE) continue;
        if (free_since[link] != NEVER && cycle < free_since[link] + FREE_SETTLE) continue;
        needs = head_needs(link);
        if (needs == 0) continue;
        view[link].candidate = 1;
        view[link].needs = needs;
        view[link].lacks_credit = needs > credits;
        // Besides credits, a job needs an offer and a dropped symbol a free drop register
        view[link].could_go = (needs == BEATS_DROPPED) ? !sched_demap_drop_valid :
            fft_sched_ready && !offer_used;
      end

      // The case of the rule: the oldest candidate lacks only credits while a younger one
      // could be served with what is free
      begin
        int oldest;
        bit younger_fits;
        oldest = -1;
        for (int link = 0; link < NUM_LINKS; link++)
        if (view[link].candidate && (oldest < 0 || view[link].age < view[oldest].age))
          oldest = link;
        younger_fits = 0;
        if (oldest >= 0 && view[oldest].lacks_credit && view[oldest].could_go)
          for (int link = 0; link < NUM_LINKS; link++)
          if (link != oldest && view[link].candidate && !view[link].lacks_credit &&
              view[link].could_go && view[link].age > view[oldest].age + AGE_MARGIN)
            younger_fits = 1;
        if (younger_fits) blx_probe_pkg::credit_holds++;
      end
      count_before = ingest_count;
    end
  end
endmodule
