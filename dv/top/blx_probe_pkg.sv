// What the probes bound into the design saw, for the top-level tests to read
package blx_probe_pkg;
  import blx_pkg::*;

  // Every probe counts its own cycles from time zero, as the environment does
  typedef struct {
    longint cycle;
    int link;
    bit [HOP_W-1:0] hop;
    int symbol;
    bit mod16;
  } blx_probe_job_t;

  typedef struct {
    longint cycle;
    int link;
  } blx_probe_event_t;

  typedef struct {
    longint cycle;
    int link;
    bit [AXIL_DATA_W-1:0] data;
    int apply_offset;
  } blx_probe_write_t;

  typedef struct {
    longint cycle;
    int length;
  } blx_probe_pass_t;

  // A hop end as blx_hop_quality takes it, with the badness inputs of its descriptor
  typedef struct {
    longint cycle;
    int link;
    int freq;
    bit quality_en;
    int err_sum;
    int clean_count;
    int burst_count;
    bit acq_miss;
    bit quiet;
    bit warm;
  } blx_probe_hop_end_t;

  // Binds that took effect, so a test can tell a missing probe from a quiet unit
  int sched_probes;
  int hop_probes;
  int regfile_probes;
  int core_probes;
  int demap_probes;
  int credit_monitors;
  int reset_port_checkers;
  int quality_probes;

  // Clock edges in reset and falls of rst_n that the reset port checker has checked
  int reset_port_edges;
  int reset_port_falls;

  // A test asks for a pulse on rst_n too short to clear the reset synchronizer's flops, and the
  // testbench clears the request once the pulse is over. The flops are held set while
  // reset_sync_held is, and such a fall must change no output.
  bit reset_pulse_request;
  bit reset_sync_held;
  int reset_port_held_falls;

  // Scheduler ports: jobs as shown on sched_trk_job, completions and the latest FFT offers
  localparam int RECENT_OFFERS = 32;
  blx_probe_job_t jobs[$];
  blx_probe_event_t completions[$];
  longint recent_offers[$];

  // Hop sequencer: every apply strobe
  blx_probe_event_t applies[$];

  // Hop-set quality table: every hop end taken, which clear() keeps
  blx_probe_hop_end_t hop_ends[$];

  // Register file: link CFG writes, with the apply strobe of that link one cycle either side
  blx_probe_write_t cfg_writes[$];
  int writes_on_apply;
  int writes_before_apply;

  // FFT core: the last output bin of every run of consecutive bins
  blx_probe_pass_t core_runs[$];

  // LLR stream as the demapper drives it: the cycle of every accepted TLAST beat
  longint llr_last_beats[$];

  // Admission order against the scheduler section, from the scheduler's ports
  int credit_holds;
  int credit_hold_violations;
  int order_violations;
  int admissions_checked;
  string violation_text[$];

  // Longest scheduler waits of the whole run against the scheduler section's bounds, which
  // clear() keeps
  int fft_waits_measured;
  int fft_wait_plain_bound;
  int fft_wait_longest;
  int fft_wait_longest_bound;
  int fft_wait_margin = 1 << 30;
  int fft_wait_margin_wait;
  int search_waits_measured;
  int search_wait_longest;
  int search_wait_bound;
  int wait_violations;
  string wait_text[$];

  function automatic void note_wait(string text);
    if (wait_text.size() < 10) wait_text.push_back(text);
  endfunction

  function automatic void clear();
    jobs.delete();
    completions.delete();
    recent_offers.delete();
    applies.delete();
    cfg_writes.delete();
    writes_on_apply = 0;
    writes_before_apply = 0;
    core_runs.delete();
    llr_last_beats.delete();
    credit_holds = 0;
    credit_hold_violations = 0;
    order_violations = 0;
    admissions_checked = 0;
    violation_text.delete();
  endfunction

  function automatic void note_offer(longint cycle);
    recent_offers.push_back(cycle);
    if (recent_offers.size() > RECENT_OFFERS) void'(recent_offers.pop_front());
  endfunction

  // Cycles since the latest offer at or before a cycle, -1 if none is kept
  function automatic int offer_phase(longint cycle);
    for (int i = recent_offers.size() - 1; i >= 0; i--)
    if (recent_offers[i] <= cycle) return int'(cycle - recent_offers[i]);
    return -1;
  endfunction
endpackage
