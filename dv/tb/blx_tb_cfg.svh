class blx_link_pick;
  rand int link;
  int num_links;
  constraint c_link {link inside {[0 : num_links - 1]};}
endclass

// Test knobs, read from plusargs
class blx_tb_cfg;
  string test_name = "e2e";
  int num_antennas = 1;
  int num_links = MAX_LINKS;
  int run_links[$];
  int num_run_links = 1;
  int hops = 4;
  int end_pos = 380;

  // Input pacing, in cycles per sample of one stream
  int period_min = MIN_CYCLES_PER_SAMPLE;
  int period_max = 250;
  int burst = BURST_SAMPLES;
  int gap_pct = 20;
  bit idle_streams_noise = 1;

  // Channel. The CFO of a hop is the link's oscillator offset scaled to the hop's frequency,
  // plus a step of up to cfo_step_hz drawn for the hop.
  real snr_db = 30.0;
  real snr_db_min = -1.0;
  real cfo_hz_max = 20.0e3;
  int cfo_step_hz = 0;
  int offset_max = MAX_OFFSET;
  int delay_min = 1;
  int delay_max = 2;
  real path_gain_max = 0.5;
  real rms = 300.0;
  int guard_noise_pct = 50;

  // Shadow test: toggle smoothing along with the modulation
  bit toggle_smoothing = 1;

  // Search threshold, the value the acquisition section gives for tests and as the reset value.
  // It was 124 until the sync body became two equal halves. The lag metric is now twice the
  // weaker half's power over 13 samples, against a reference energy of 942, and with the lags
  // +17 and +18 in the last windows 102 keeps the release's rate of false hits on noise.
  int acq_threshold = 102;

  // Erasure switched on in every settings write of the test
  bit erase_on = 0;

  // Far ends
  int rf_ready_pct = 60;
  int llr_ready_pct = 75;

  // Checks
  bit bit_exact = 1;
  // A netlist has no equalizer boundary to bind the tap to
  bit eq_tap = 1;
  int latency_max = 0;
  real sign_error_max = 0.005;
  int drops_allowed = 0;
  int cold_hops = 3;
  int retune_issue_max = 16;

  // Load tests: streams in step, offsets shared by links on the same hop counter, drops followed
  // through the model, and every closed window of the model accounted for at the end
  bit align_streams = 0;
  bit common_offsets = 0;
  bit follow_drops = 0;
  bit check_leftover = 0;
  int lag_b = 0;
  bit latency_cold_exempt = 0;
  int acq_hops_min = 0;

  function void read_plusargs();
    int value;
    string text;
    if ($value$plusargs("TEST=%s", text)) test_name = text;
    if ($value$plusargs("ANTENNAS=%d", value)) num_antennas = value;
    num_links = NUM_STREAMS / num_antennas;
    if ($value$plusargs("HOPS=%d", value)) hops = value;
    if ($value$plusargs("PERIOD_MIN=%d", value)) period_min = value;
    if ($value$plusargs("PERIOD_MAX=%d", value)) period_max = value;
    if ($value$plusargs("BURST=%d", value)) burst = value;
    if ($value$plusargs("GAP_PCT=%d", value)) gap_pct = value;
    if ($value$plusargs("IDLE_NOISE=%d", value)) idle_streams_noise = value != 0;
    if ($value$plusargs("SNR_DB=%d", value)) snr_db = value;
    if ($value$plusargs("SNR_MIN_DB=%d", value)) snr_db_min = value;
    if ($value$plusargs("CFO_HZ=%d", value)) cfo_hz_max = value;
    if ($value$plusargs("CFO_STEP_HZ=%d", value)) cfo_step_hz = value;
    if ($value$plusargs("OFFSET_MAX=%d", value)) offset_max = value;
    if ($value$plusargs("DELAY_MIN=%d", value)) delay_min = value;
    if ($value$plusargs("DELAY_MAX=%d", value)) delay_max = value;
    if ($value$plusargs("RMS=%d", value)) rms = value;
    if ($value$plusargs("ACQ_THRESHOLD=%d", value)) acq_threshold = value;
    if ($value$plusargs("TOGGLE_SMOOTHING=%d", value)) toggle_smoothing = value != 0;
    if ($value$plusargs("RF_READY_PCT=%d", value)) rf_ready_pct = value;
    if ($value$plusargs("LLR_READY_PCT=%d", value)) llr_ready_pct = value;
    if ($value$plusargs("LATENCY_MAX=%d", value)) latency_max = value;
    if ($value$plusargs("BITEXACT=%d", value)) bit_exact = value != 0;
    if ($value$plusargs("EQ_TAP=%d", value)) eq_tap = value != 0;
    if ($value$plusargs("DROPS_ALLOWED=%d", value)) drops_allowed = value;
    if ($value$plusargs("SIGN_ERROR_PERMILLE=%d", value)) sign_error_max = real'(value) / 1000.0;
    if ($value$plusargs("COLD_HOPS=%d", value)) cold_hops = value;
    if ($value$plusargs("ALIGN=%d", value)) align_streams = value != 0;
    if ($value$plusargs("COMMON_OFFSETS=%d", value)) common_offsets = value != 0;
    if ($value$plusargs("FOLLOW_DROPS=%d", value)) follow_drops = value != 0;
    if ($value$plusargs("LAG_B=%d", value)) lag_b = value;
    if ($value$plusargs("ACQ_HOPS_MIN=%d", value)) acq_hops_min = value;
    if ($value$plusargs("END_POS=%d", value)) end_pos = value;
    if ($value$plusargs("LINKS=%d", value)) num_run_links = value;
    if ($value$plusargs("ERASE=%d", value)) erase_on = value != 0;
    if (snr_db_min < 0.0 || snr_db_min > snr_db) snr_db_min = snr_db;
    if ($value$plusargs("LINK=%d", value)) begin
      run_links.delete();
      run_links.push_back(value);
    end
  endfunction

  // Links for the test, distinct and at random unless given
  function void pick_links();
    blx_link_pick pick;
    pick = new();
    pick.num_links = num_links;
    while (run_links.size() < num_run_links) begin
      bit taken;
      if (!pick.randomize()) $fatal(1, "cfg: no link to pick");
      taken = 0;
      foreach (run_links[i]) if (run_links[i] == pick.link) taken = 1;
      if (!taken) run_links.push_back(pick.link);
    end
  endfunction

  function void show();
    $display("[cfg] test %s, %0d antenna(s), %0d hops, %0d to %0d cycles a sample, SNR %0.1f dB",
             test_name, num_antennas, hops, period_min, period_max, snr_db);
  endfunction
endclass

// Cycle pattern of a port's ready (or of a stream's offers) over a span of cycles, with a stall
// at its start in some spans. The cycles are filled here so that no randomize() runs per cycle.
// Whether a span stalls is rolled in post_randomize with $urandom_range, not by the solver.
// The solver of Verilator does not keep the share of a roll in a constraint of the form
// x == (roll < pct ? a : b), and it does not draw a constrained roll evenly either.
class blx_ready_pattern;
  rand int ready_pct;
  rand int span;
  rand int stall_length;
  int stall_roll;
  int stall_cycles;
  bit pattern[];
  int index;

  // Bounds the owner or a test sets. stall_pct is the share of spans that stall.
  int pct_min;
  int pct_max;
  int stall_pct;
  int stall_min;
  int stall_max;

  constraint c_pct {ready_pct inside {[pct_min : pct_max]};}
  constraint c_span {span inside {[1024 : 4096]};}
  constraint c_stall {stall_length inside {[stall_min : stall_max]};}

  function new(int pct);
    pct_min = pct;
    pct_max = pct;
  endfunction

  function void post_randomize();
    stall_roll = $urandom_range(99, 0);
    stall_cycles = (stall_roll < stall_pct) ? stall_length : 0;
    pattern = new[stall_cycles + span];
    foreach (pattern[i]) pattern[i] = (i >= stall_cycles) && ($urandom_range(99, 0) < ready_pct);
    index = 0;
  endfunction

  function bit next();
    if (index >= pattern.size() && !randomize()) $fatal(1, "ready pattern: no draw");
    return pattern[index++];
  endfunction

  // Start a new span with a stall of min_cycles to max_cycles at once
  function void stall_now(int min_cycles, int max_cycles);
    int pct;
    pct = stall_pct;
    stall_pct = 100;
    stall_min = min_cycles;
    stall_max = max_cycles;
    if (!randomize()) $fatal(1, "ready pattern: no stall of %0d to %0d", min_cycles, max_cycles);
    stall_pct = pct;
  endfunction

  // Start a new span at once, for example at a fixed level that a test sets
  function void restart(int pct);
    pct_min = pct;
    pct_max = pct;
    stall_pct = 0;
    if (!randomize()) $fatal(1, "ready pattern: no draw at %0d%%", pct);
  endfunction
endclass

// Counter-based noise, so a stream's samples never depend on when they are sent
class blx_noise;
  static function bit [31:0] mix(bit [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  static function real uniform(bit [31:0] key, bit [31:0] count);
    bit [31:0] word;
    word = mix(key ^ mix(count + 32'h9e37_79b9));
    return (real'(word) + 0.5) / 4294967296.0;
  endfunction

  static function void gaussian(bit [31:0] key, bit [31:0] count, output real re, output real im);
    real radius;
    real angle;
    radius = $sqrt(-2.0 * $ln(uniform(key, count)));
    angle = 2.0 * PI * uniform(key ^ 32'h5bd1_e995, count);
    re = radius * $cos(angle);
    im = radius * $sin(angle);
  endfunction
endclass
