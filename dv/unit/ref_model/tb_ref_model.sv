// Self-test of the receiver reference model against a transmitter and the float model
module tb_ref_model;
  import blx_pkg::*;
  import blx_ref_pkg::*;
  import blx_ref_tx_pkg::*;

  localparam int NUM_HOPS = 14;
  localparam int WATCHDOG_CYCLES = 10_000;
  localparam real EVM_MARGIN_DB = 0.5;
  localparam real CFO_TOLERANCE_HZ = 10_000.0;

  // Tracking runs: the fixed-point gain must follow the float model's on the same samples and
  // stay clear of zero, which one link of 14 hops shows where the 1 dB target needs more draws
  localparam real TRACK_SNR_DB = 15.0;
  localparam real TRACK_GAIN_MARGIN_DB = 0.3;
  localparam real TRACK_GAIN_MIN_DB = 0.5;

  logic clk;
  int   cycles;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Watchdog
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycles);
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // Max-log LLR in half nats from the nearest levels of each bit value, on y = u / rho
  function automatic real max_log_llr(bit mod16, int bit_index, real u, real rho);
    real levels[4];
    real best  [2];
    int  count;
    if (mod16) begin
      levels = '{1.0, 3.0, -1.0, -3.0};
      count  = 4;
    end else begin
      levels = '{1.0, -1.0, 0.0, 0.0};
      count  = 2;
    end
    best = '{1.0e30, 1.0e30};
    for (int index = 0; index < count; index++) begin
      real level;
      real distance;
      bit  value;
      level = levels[index] / $sqrt(mod16 ? 10.0 : 2.0);
      distance = (u / rho - level) ** 2;
      value = mod16 ? ((bit_index == 0) ? index[1] : index[0]) : index[0];
      if (distance < best[value]) best[value] = distance;
    end
    return 2.0 * rho * (best[1] - best[0]);
  endfunction

  // Demapper against the example of the output section and a max-log search over the levels
  function automatic void check_demapper();
    blx_ref_cint_t z[NUM_DATA_BINS];
    longint csi[NUM_DATA_BINS];
    int llr[];
    longint error;
    int mismatches;

    foreach (z[j]) begin
      z[j]   = ref_cint(-1000, 3000);
      csi[j] = 640;
    end
    blx_ref_demap::symbol(1'b1, z, csi, llr, error);
    if (llr[0] != -7 || llr[1] != 9 || llr[2] != 25 || llr[3] != -4 || llr[79] != -4)
      fail($sformatf("16-QAM example gives %0d %0d %0d %0d", llr[0], llr[1], llr[2], llr[3]));
    if (error != 4257) fail($sformatf("decision error of the example is %0d", error));

    foreach (z[j]) begin
      z[j]   = ref_cint(100, -50);
      csi[j] = 6400;
    end
    z[19]   = ref_cint(2896, -2896);
    csi[19] = 0;
    blx_ref_demap::symbol(1'b0, z, csi, llr, error);
    if (llr.size() != 40 || llr[0] != 14 || llr[1] != -7 || llr[38] != 0 || llr[39] != 0)
      fail($sformatf("QPSK gives %0d %0d, zero CSI %0d %0d", llr[0], llr[1], llr[38], llr[39]));

    mismatches = 0;
    for (int trial = 0; trial < 4000; trial++) begin
      bit mod16;
      mod16 = trial[0];
      foreach (z[j]) begin
        z[j]   = ref_cint(int'($urandom_range(16000)) - 8000, int'($urandom_range(16000)) - 8000);
        csi[j] = (trial < 2000) ? $urandom_range(1200, 1) : $urandom_range(65535, 1);
      end
      blx_ref_demap::symbol(mod16, z, csi, llr, error);
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        for (int b = 0; b < (mod16 ? 4 : 2); b++) begin
          real u;
          real rho;
          real expected;
          int  seen;
          u = real'((b < (mod16 ? 2 : 1)) ? z[j].re : z[j].im) * (real'(csi[j]) + 64.0) /
              (4096.0 * 64.0);
          rho = real'(csi[j]) / 64.0;
          expected = max_log_llr(mod16, b % 2, u, rho);
          if (expected > 31.0) expected = 31.0;
          if (expected < -31.0) expected = -31.0;
          seen = llr[(mod16?4 : 2)*j+b];
          if (real'(seen) - expected > 1.01 || expected - real'(seen) > 1.01) begin
            mismatches++;
            if (mismatches <= 10)
              fail($sformatf(
                   "%s bin (%0d, %0d) csi %0d bit %0d: LLR %0d, max-log %.2f",
                   mod16 ? "16-QAM" : "QPSK",
                   z[j].re,
                   z[j].im,
                   csi[j],
                   b,
                   seen,
                   expected
                   ));
          end
        end
      end
    end
    if (mismatches > 10) fail($sformatf("%0d LLRs differ from the max-log search", mismatches));
  endfunction

  // Reference q[0] to q[15] as the acquisition section tabulates it
  localparam int SYNC_REFERENCE_RE[16] = '{4, -5, -5, 4, 2, 4, 2, -5, -4, -1, 5, 2, -2, 2, -2, -1};
  localparam int SYNC_REFERENCE_IM[16] = '{7, 6, 3, -1, 0, 6, -4, -4, 7, -2, -7, -3, -4, -1, -1, 0};

  // Blocks whose outputs the specification gives as examples or bounds
  function automatic void check_blocks();
    longint magnitude;
    longint angle;
    blx_ref_cint_t samples[FFT_LEN];
    blx_ref_cint_t spectrum[FFT_LEN];
    blx_ref_hop_gen generator_zero;
    blx_ref_hop_gen generator_one;

    blx_ref_cordic::vector(0, 0, magnitude, angle);
    if (magnitude != 0 || angle != 18182 || blx_ref_cordic::gain != 159188)
      fail($sformatf("CORDIC of (0, 0): %0d %0d, gain %0d", magnitude, angle, blx_ref_cordic::gain
           ));
    blx_ref_cordic::vector(-1, 0, magnitude, angle);
    if (angle != -32272) fail($sformatf("CORDIC angle of (-1, 0) is %0d", angle));
    blx_ref_cordic::vector(-131072, -131072, magnitude, angle);
    if (angle < -24576 - 3 || angle > -24576 + 3 || magnitude < 185363 - 2 || magnitude > 185363 + 2)
      fail($sformatf("CORDIC of the negative corner: %0d %0d", magnitude, angle));

    blx_ref_acq::build();
    if (blx_ref_acq::body_energy != 942)
      fail($sformatf("sync reference energy %0d, not 942", blx_ref_acq::body_energy));
    if (blx_ref_acq::cfo_scale != 16384 || blx_ref_acq::half_distance < 15.99999 ||
        blx_ref_acq::half_distance > 16.00001)
      fail($sformatf(
           "half distance %.5f, CFO scale %0d", blx_ref_acq::half_distance, blx_ref_acq::cfo_scale
           ));
    if (blx_ref_acq::angle_bias != 0)
      fail($sformatf("sync reference angle %0d, not 0", blx_ref_acq::angle_bias));
    foreach (SYNC_REFERENCE_RE[n])
    if (blx_ref_acq::body[n].re != SYNC_REFERENCE_RE[n] ||
        blx_ref_acq::body[n].im != SYNC_REFERENCE_IM[n])
      fail($sformatf("sync reference q[%0d] is (%0d, %0d), the acquisition section gives (%0d, %0d)",
                     n, blx_ref_acq::body[n].re, blx_ref_acq::body[n].im, SYNC_REFERENCE_RE[n],
                     SYNC_REFERENCE_IM[n]));
    for (int n = 0; n < FFT_LEN / 2; n++)
    if (blx_ref_acq::body[n].re != blx_ref_acq::body[n+FFT_LEN/2].re ||
        blx_ref_acq::body[n].im != blx_ref_acq::body[n+FFT_LEN/2].im)
      fail($sformatf("sync body does not repeat at sample %0d", n));

    // FFT core against a double-precision DFT
    for (int trial = 0; trial < 50; trial++) begin
      foreach (samples[n]) begin
        samples[n] = ref_cint($urandom_range(4095) - 2048, $urandom_range(4095) - 2048);
      end
      blx_ref_fft::core(samples, spectrum);
      for (int k = 0; k < FFT_LEN; k++) begin
        real re;
        real im;
        re = 0.0;
        im = 0.0;
        for (int n = 0; n < FFT_LEN; n++) begin
          re += samples[n].re * $cos(
              2.0 * REF_PI * k * n / FFT_LEN
          ) + samples[n].im * $sin(
              2.0 * REF_PI * k * n / FFT_LEN
          );
          im += samples[n].im * $cos(
              2.0 * REF_PI * k * n / FFT_LEN
          ) - samples[n].re * $sin(
              2.0 * REF_PI * k * n / FFT_LEN
          );
        end
        if (spectrum[k].re - re > 8.0 || re - spectrum[k].re > 8.0 ||
            spectrum[k].im - im > 8.0 || im - spectrum[k].im > 8.0)
          fail($sformatf(
               "FFT bin %0d: %0d %0d against %.1f %.1f", k, spectrum[k].re, spectrum[k].im, re, im
               ));
        if (spectrum[k].re >= (1 << 17) || spectrum[k].re < -(1 << 17))
          fail($sformatf("FFT bin %0d leaves 18 bits", k));
      end
    end

    // Reciprocal within 2^-13
    for (int trial = 0; trial < 2000; trial++) begin
      longint x;
      longint mantissa;
      int lead;
      real error;
      x = (trial < 40) ? (longint'(1) <<< trial) :
          longint'($urandom) * ($urandom_range(255) + 1) + 1;
      blx_ref_recip::recip(x, mantissa, lead);
      error = real'(mantissa) * (2.0 ** (-(15 + lead))) * real'(x) - 1.0;
      if (error > 2.0 ** -13 || error < -(2.0 ** -13) || mantissa > 32767)
        fail($sformatf("reciprocal of %0d: %0d at %0d", x, mantissa, lead));
    end

    // Common phase step: a unit phasor in 14 fraction bits, or no turn
    begin
      blx_ref_cint_t step;
      bit valid;
      real length;
      real error;
      blx_ref_eq::common_step(ref_cint(12000, -9000), 1'b1, step, valid);
      length = $sqrt(real'(step.re) ** 2 + real'(step.im) ** 2);
      error = $atan2(real'(step.im), real'(step.re)) - $atan2(-9000.0, 12000.0);
      if (!valid || length < 16380.0 || length > 16388.0 || error > 0.001 || error < -0.001)
        fail($sformatf("step of (12000, -9000) is (%0d, %0d), valid %0b", step.re, step.im, valid));
      blx_ref_eq::common_step(ref_cint(2000, 3000), 1'b1, step, valid);
      if (valid || step.re != 16384 || step.im != 0)
        fail($sformatf("step of a short correlation is (%0d, %0d)", step.re, step.im));
      blx_ref_eq::common_step(ref_cint(12000, -9000), 1'b0, step, valid);
      if (valid || step.re != 16384 || step.im != 0)
        fail("a job that does not follow its predecessor has a step");
    end

    // Steady gate: D is the dot product of the two steps, shifted down arithmetically by 14
    if (!blx_ref_eq::steady_step(ref_cint(16384, 0), 1'b1, ref_cint(16384, 0), 1'b1))
      fail("two equal steps are not steady");
    if (blx_ref_eq::steady_step(ref_cint(16384, 0), 1'b0, ref_cint(16384, 0), 1'b1))
      fail("an invalid step is steady");
    if (blx_ref_eq::steady_step(ref_cint(16384, 0), 1'b1, ref_cint(16384, 0), 1'b0))
      fail("a step after an invalid stored step is steady");
    if (!blx_ref_eq::steady_step(ref_cint(16384, 0), 1'b1, ref_cint(16362, 0), 1'b1))
      fail("a step with D = 16362 is not steady");
    if (blx_ref_eq::steady_step(ref_cint(16384, 0), 1'b1, ref_cint(16361, 0), 1'b1))
      fail("a step with D = 16361 is steady");
    if (blx_ref_eq::steady_step(ref_cint(16384, 1), 1'b1, ref_cint(16362, -1), 1'b1))
      fail("a dot product one under 16362 x 2^14 is rounded up to steady");
    if (blx_ref_eq::steady_step(ref_cint(-16384, 0), 1'b1, ref_cint(16384, 0), 1'b1))
      fail("a reversed step is steady");
    if (!blx_ref_eq::steady_step(ref_cint(-16384, 0), 1'b1, ref_cint(-16384, 0), 1'b1))
      fail("a steady half turn is not steady");
    if (!blx_ref_eq::steady_step(ref_cint(0, -16384), 1'b1, ref_cint(0, -16384), 1'b1))
      fail("a steady quarter turn is not steady");

    // Steady gate on steps from correlations, 2 and 4 degrees apart at random angles
    for (int trial = 0; trial < 200; trial++) begin
      blx_ref_cint_t first_corr;
      blx_ref_cint_t second_corr;
      blx_ref_cint_t first;
      blx_ref_cint_t second;
      bit first_valid;
      bit second_valid;
      bit steady;
      real heading;
      real apart;
      real length;
      heading = uniform(-REF_PI, REF_PI);
      apart   = ((trial % 2 == 0) ? 2.0 : 4.0) * REF_PI / 180.0;
      if (trial % 4 >= 2) apart = -apart;
      length = uniform(4200.0, 32000.0);
      first_corr = ref_cint(longint'(length * $cos(heading)), longint'(length * $sin(heading)));
      second_corr = ref_cint(longint'(length * $cos(heading + apart)),
                             longint'(length * $sin(heading + apart)));
      blx_ref_eq::common_step(first_corr, 1'b1, first, first_valid);
      blx_ref_eq::common_step(second_corr, 1'b1, second, second_valid);
      steady = blx_ref_eq::steady_step(second, second_valid, first, first_valid);
      if (steady != (trial % 2 == 0))
        fail($sformatf(
             "steps (%0d, %0d) and (%0d, %0d), %.1f degrees apart, steady %0b",
             first.re,
             first.im,
             second.re,
             second.im,
             apart * 180.0 / REF_PI,
             steady
             ));
    end

    generator_zero = new();
    generator_one  = new();
    generator_zero.load(0);
    generator_one.load(1);
    for (int step = 0; step < 100; step++) begin
      generator_zero.step();
      generator_one.step();
      if (generator_zero.freq() != generator_one.freq() || generator_one.freq() >= NUM_FREQS)
        fail("hop generator with seed 0 differs from seed 1");
    end
  endfunction

  // Runs of different seeds may share the build folder, so each run writes into its own
  string folder;

  function automatic string build_path(string name, string suffix);
    return {folder, "/", name, "_", suffix, ".txt"};
  endfunction

  // Only the dropped hop may differ, and its next symbol restarts the hop
  function automatic void check_drop(string name, blx_ref_rx model, blx_ref_packet lazy_packets[$],
                                     int link, int dropped_hop);
    if (lazy_packets.size() != model.packets[link].size()) begin
      fail($sformatf(
           "%s: %0d packets after a drop, %0d without",
           name,
           lazy_packets.size(),
           model.packets[link].size()
           ));
      return;
    end
    foreach (lazy_packets[index]) begin
      blx_ref_packet dropped;
      blx_ref_packet kept;
      dropped = lazy_packets[index];
      kept = model.packets[link][index];
      if (dropped.hop != kept.hop || dropped.symbol != kept.symbol) begin
        fail($sformatf("%s: packet %0d is %s after a drop", name, index, dropped.sprint()));
      end else if (dropped.hop == dropped_hop && dropped.symbol == 0) begin
        if (!dropped.dropped || dropped.num_beats() != 1 || dropped.beat(
                0
            ) != '0 || dropped.user() !=
                LLR_USER_W'({1'b1, 2'b00, HOP_W'(dropped_hop), 4'd0, LINK_W'(link)}))
          fail($sformatf(
               "%s: dropped packet is %s with user %h", name, dropped.sprint(), dropped.user()));
      end else if (dropped.hop == dropped_hop && dropped.symbol == 1) begin
        if (!dropped.first_of_hop)
          fail($sformatf("%s: symbol 1 after a drop is not first of hop", name));
      end else if (dropped.hop != dropped_hop && dropped.llr != kept.llr) begin
        fail($sformatf("%s: %s differs after a drop in an earlier hop", name, dropped.sprint()));
      end
    end
  endfunction

  // With tracking off every packet equals the release's, field by field
  function automatic int packet_differs(blx_ref_packet a, blx_ref_packet b);
    if (a.hop != b.hop || a.symbol != b.symbol || a.dropped != b.dropped || a.llr != b.llr ||
        a.burst != b.burst || a.cpe != b.cpe || a.snr != b.snr || a.error != b.error ||
        a.blended != b.blended || a.nco_phase != b.nco_phase || a.nco_inc != b.nco_inc ||
        a.exponent != b.exponent)
      return 1;
    for (int j = 0; j < NUM_DATA_BINS; j++)
      if (a.z[j] != b.z[j] || a.csi[j] != b.csi[j] || a.erased[j] != b.erased[j]) return 1;
    return 0;
  endfunction

  function automatic void check_release(string name, blx_ref_packet tracked[$],
                                        blx_ref_packet untracked[$]);
    int differ;
    differ = 0;
    if (tracked.size() != untracked.size() || tracked.size() == 0) begin
      fail($sformatf("%s: %0d packets with tracking off, %0d in the release's path", name,
                     tracked.size(), untracked.size()));
      return;
    end
    foreach (tracked[index]) differ += packet_differs(tracked[index], untracked[index]);
    $display("%s: tracking off against the release's path, %0d of %0d packets differ", name,
             differ, tracked.size());
    if (differ != 0) fail($sformatf("%s: %0d packets differ with tracking off", name, differ));
  endfunction

  // Every path of the hop lies at -1 to +2 samples from the timing, and the first one at -1
  // unless it is at +16. At 30 dB the echo of 0.35 is never a strong lag, so this is the timing
  // of the acquisition section.
  function automatic bit holds_paths(blx_ref_tx tx, blx_tx_hop hop, int timing);
    int last;
    last = tx.two_path ? hop.offset + hop.path_delay : hop.offset;
    return hop.offset >= timing - 1 && last <= timing + 2 && timing == hop.timing();
  endfunction

  // One link through the model and the float model
  task automatic run_link(string name, int num_antennas, bit two_path, bit smoothing);
    blx_ref_tx tx;
    blx_ref_rx model;
    blx_ref_rx lazy;
    blx_ref_rx untracked;
    blx_ref_packet lazy_packets[$];
    blx_link_cfg_t cfg;
    blx_cmd_t cmd;
    int total;
    int mod_switch_at;
    int smooth_at;
    int run_file;
    int sample_file;
    int point_file;
    real error_power;
    real signal_power;
    real evm_db;
    real float_evm_db;
    int float_symbols;
    int float_hits;
    int sign_errors;
    int bits_checked;
    int packet_count;
    int link;
    int chain;
    int last_symbol;
    int steady_jobs;

    link = (num_antennas == 2) ? 5 : 3;
    tx = new();
    tx.num_antennas = num_antennas;
    tx.boundary = 200 + $urandom_range(300);
    tx.first_hop = $urandom_range(65535);
    tx.seed = $urandom;
    tx.num_hops = NUM_HOPS;
    tx.rms = 600.0;
    tx.snr_db = 30.0;
    tx.ppm = uniform(-18.0, 18.0);
    tx.two_path = two_path;
    tx.second_gain = 0.35;
    tx.switch_hop = NUM_HOPS / 2;
    total = tx.boundary + NUM_HOPS * (SLOT_LEN + 1) + 40;
    tx.generate_samples(total);
    @(posedge clk);

    cfg = '0;
    cfg.smooth_shift = 3'd2;
    cfg.miss_limit = 4'd4;
    cfg.acq_threshold = 8'd102;
    cfg.gain_a = GAIN_W'(12'h100);
    cfg.gain_b = GAIN_W'(12'h100);
    model = new(num_antennas);
    model.set_config(link, cfg);

    // The release's code path, with the tracking hooks skipped
    untracked = new(num_antennas);
    foreach (untracked.eq_state[s]) untracked.eq_state[s].track.bypass = 1'b1;
    untracked.set_config(link, cfg);

    // A second model follows a design that dropped data symbol 0 of the third hop
    lazy = new(num_antennas);
    lazy.auto_process = 0;
    lazy.set_config(link, cfg);
    cmd = '0;
    cmd.link = LINK_W'(link);
    cmd.cmd = CMD_START;
    cmd.boundary_a = COUNT_W'(tx.boundary);
    cmd.boundary_b = COUNT_W'(tx.boundary);
    cmd.hop = HOP_W'(tx.first_hop);
    cmd.seed = tx.seed;
    model.command(cmd);
    lazy.command(cmd);
    untracked.command(cmd);

    chain = 0;
    last_symbol = 0;
    steady_jobs = 0;

    // Settings change in the middle of the hop before the one that must see them
    mod_switch_at = tx.hops[tx.switch_hop-1].slot_base + 300;
    smooth_at = smoothing ? tx.hops[3].slot_base + 300 : -1;

    run_file = $fopen(build_path(name, "run"), "w");
    $fdisplay(run_file, "link %0d", link);
    $fdisplay(run_file, "antennas %0d", num_antennas);
    $fdisplay(run_file, "start %0d %0d %0d", tx.boundary, tx.first_hop, tx.seed);
    $fdisplay(run_file, "config 0 0 0 2 102 4 256");
    sample_file = $fopen(build_path(name, "samples"), "w");
    for (int n = 0; n < total; n++) begin
      if (n == smooth_at) begin
        cfg.smooth_en = 1'b1;
        model.set_config(link, cfg);
        lazy.set_config(link, cfg);
        untracked.set_config(link, cfg);
        $fdisplay(run_file, "config %0d %0d 1 2 102 4 256", n, cfg.mod16);
      end
      if (n == mod_switch_at) begin
        cfg.mod16 = 1'b1;
        model.set_config(link, cfg);
        lazy.set_config(link, cfg);
        untracked.set_config(link, cfg);
        $fdisplay(run_file, "config %0d 1 %0d 2 102 4 256", n, cfg.smooth_en);
      end
      for (int antenna = 0; antenna < num_antennas; antenna++) begin
        model.push_sample(link * num_antennas + antenna, IQ_W'(tx.samples[antenna][n]));
        lazy.push_sample(link * num_antennas + antenna, IQ_W'(tx.samples[antenna][n]));
        untracked.push_sample(link * num_antennas + antenna, IQ_W'(tx.samples[antenna][n]));
        while (lazy.jobs[link].size() > 0) begin
          bit drop;
          blx_ref_packet packet;
          drop = lazy.jobs[link][0].job.hop == HOP_W'(tx.hops[2].hop) &&
              lazy.jobs[link][0].job.symbol == 0;
          packet = lazy.process_next(link, drop);
          lazy_packets.push_back(packet);

          // Only the third and later jobs of an unbroken chain can have a steady step
          if (!packet.dropped) begin
            if (!packet.first_of_hop && packet.symbol == (last_symbol + 1) % 16) chain++;
            else chain = 0;
            last_symbol = packet.symbol;
            if (lazy.step_steady[link]) steady_jobs++;
            if (lazy.step_steady[link] && chain < 2)
              fail($sformatf(
                   "%s: step of %s is steady in a chain of %0d jobs",
                   name,
                   packet.sprint(),
                   chain + 1
                   ));
          end
        end
        $fwrite(sample_file, "%0d %0d ", tx.component(antenna, n, 0), tx.component(antenna, n, 1));
      end
      $fwrite(sample_file, "\n");
    end
    $fclose(sample_file);
    $fdisplay(run_file, "samples %s", build_path(name, "samples"));
    $fdisplay(run_file, "points %s", build_path(name, "points"));
    $fclose(run_file);
    @(posedge clk);

    // Every hop acquired with its CFO and a timing that holds its paths
    if (model.searches[link].size() != NUM_HOPS)
      fail($sformatf("%s: %0d searches for %0d hops", name, model.searches[link].size(), NUM_HOPS));
    foreach (model.searches[link][h]) begin
      blx_ref_search search;
      real cfo_error;
      if (h >= NUM_HOPS) break;
      search = model.searches[link][h];
      cfo_error = search.cfo_hz - tx.hops[h].cfo_hz;
      $display("%s hop %0d freq %0d: %s lag %0d (sent %0d), CFO %.0f Hz (sent %.0f), metric %0d",
               name, h, search.grant.freq, search.result.hit ? "hit" : "miss",
               $signed(search.result.offset), tx.hops[h].offset, search.cfo_hz, tx.hops[h].cfo_hz,
               search.result.metric);
      if (!search.result.hit || !holds_paths(tx, tx.hops[h], int'($signed(search.result.offset))))
        fail($sformatf(
             "%s hop %0d: timing %0d is not the first path's lag plus one, or leaves a path outside -1 to +2 (lag %0d, second path %0s)",
             name,
             h,
             $signed(search.result.offset),
             tx.hops[h].offset,
             two_path ? $sformatf("at +%0d", tx.hops[h].path_delay) : "none"
             ));
      if (cfo_error > CFO_TOLERANCE_HZ || cfo_error < -CFO_TOLERANCE_HZ)
        fail($sformatf("%s hop %0d CFO off by %.0f Hz", name, h, cfo_error));
      if (int'(search.grant.freq) != tx.hops[h].freq || int'(search.grant.hop) != tx.hops[h].hop)
        fail($sformatf(
             "%s hop %0d searched on hop %0d freq %0d", name, h, search.grant.hop, search.grant.freq
             ));
    end

    // Retunes: the start and every apply point
    if (model.retunes[link].size() != NUM_HOPS + 1)
      fail($sformatf("%s: %0d retunes", name, model.retunes[link].size()));
    for (int h = 0; h < NUM_HOPS && h < model.retunes[link].size(); h++) begin
      if (model.retunes[link][h].hop != tx.hops[h].hop || model.retunes[link][h].freq != tx.hops[h].freq)
        fail($sformatf(
             "%s retune %0d: hop %0d freq %0d",
             name,
             h,
             model.retunes[link][h].hop,
             model.retunes[link][h].freq
             ));
    end

    // Packets in order, LLR signs and EVM
    point_file   = $fopen(build_path(name, "points"), "w");
    error_power  = 0.0;
    signal_power = 0.0;
    sign_errors  = 0;
    bits_checked = 0;
    packet_count = model.packets[link].size();
    if (packet_count != NUM_HOPS * NUM_DATA_SYMBOLS)
      fail($sformatf(
           "%s: %0d packets for %0d symbols", name, packet_count, NUM_HOPS * NUM_DATA_SYMBOLS));
    for (int index = 0; index < packet_count && index < NUM_HOPS * NUM_DATA_SYMBOLS; index++) begin
      blx_ref_packet packet;
      blx_tx_hop hop;
      int symbol;
      packet = model.packets[link][index];
      hop = tx.hops[index/NUM_DATA_SYMBOLS];
      symbol = index % NUM_DATA_SYMBOLS;
      if (packet.hop != hop.hop || packet.symbol != symbol || packet.dropped || packet.acq_miss ||
          packet.mod16 != hop.mod16 || packet.llr.size() != hop.bits[symbol].size()) begin
        fail($sformatf(
             "%s packet %0d is %s, expected hop %0d symbol %0d",
             name,
             index,
             packet.sprint(),
             hop.hop,
             symbol
             ));
        continue;
      end
      foreach (packet.llr[b]) begin
        bits_checked++;
        if ((packet.llr[b] > 0) != (hop.bits[symbol][b] == 0) || packet.llr[b] == 0) sign_errors++;
      end
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        real re;
        real im;
        re = real'(packet.z[j].re) / 4096.0 - hop.points[symbol][j].re;
        im = real'(packet.z[j].im) / 4096.0 - hop.points[symbol][j].im;
        error_power += re * re + im * im;
        signal_power += hop.points[symbol][j].re ** 2 + hop.points[symbol][j].im ** 2;
        $fdisplay(point_file, "%0d %0d %0d %.9f %.9f %0d %0d", hop.index, symbol, j,
                  hop.points[symbol][j].re, hop.points[symbol][j].im, packet.z[j].re,
                  packet.z[j].im);
      end
    end
    $fclose(point_file);
    check_drop(name, model, lazy_packets, link, tx.hops[2].hop);
    check_release(name, model.packets[link], untracked.packets[link]);
    if (sign_errors != 0)
      fail($sformatf("%s: %0d of %0d LLR signs wrong", name, sign_errors, bits_checked));
    if (bits_checked == 0) fail($sformatf("%s: no bits checked", name));
    evm_db = 10.0 * $log10(error_power / signal_power);

    // Float model on the same samples
    begin
      int status;
      int result_file;
      string key;
      real value;
      float_evm_db = 100.0;
      float_symbols = 0;
      float_hits = 0;
      status = $system(
          {
            "python3 dv/model/float/blx_float_rx.py ",
            build_path(name, "run"),
            " ",
            build_path(name, "float")
          }
      );
      if (status != 0) fail($sformatf("%s: float model exited with %0d", name, status));
      result_file = $fopen(build_path(name, "float"), "r");
      if (result_file == 0) begin
        fail($sformatf("%s: no float model result", name));
      end else begin
        while ($fscanf(
            result_file, "%s %f", key, value
        ) == 2) begin
          if (key == "evm_db") float_evm_db = value;
          if (key == "symbols") float_symbols = int'(value);
          if (key == "hits") float_hits = int'(value);
        end
        $fclose(result_file);
      end
    end

    $display("%s: %0d bits, %0d sign errors, EVM %.2f dB, float model %.2f dB over %0d symbols",
             name, bits_checked, sign_errors, evm_db, float_evm_db, float_symbols);
    $display("%s: %0d of %0d jobs with a steady step", name, steady_jobs, lazy_packets.size());
    if (steady_jobs < lazy_packets.size() / 2)
      fail($sformatf("%s: only %0d steady steps at %.0f dB", name, steady_jobs, tx.snr_db));
    if (float_symbols != NUM_HOPS * NUM_DATA_SYMBOLS || float_hits != NUM_HOPS)
      fail($sformatf("%s: float model saw %0d symbols and %0d hits", name, float_symbols, float_hits
           ));
    if (evm_db - float_evm_db > EVM_MARGIN_DB || float_evm_db - evm_db > EVM_MARGIN_DB)
      fail($sformatf(
           "%s: EVM %.2f dB is more than %.1f dB from the float model's %.2f dB",
           name,
           evm_db,
           EVM_MARGIN_DB,
           float_evm_db
           ));
  endtask

  // EVM of a link's equalized bins against the sent points
  function automatic real link_evm_db(blx_ref_tx tx, blx_ref_packet packets[$]);
    real error_power;
    real signal_power;
    error_power  = 0.0;
    signal_power = 0.0;
    foreach (packets[index]) begin
      blx_tx_hop hop;
      int symbol;
      if (index >= NUM_HOPS * NUM_DATA_SYMBOLS) break;
      hop = tx.hops[index/NUM_DATA_SYMBOLS];
      symbol = index % NUM_DATA_SYMBOLS;
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        real re;
        real im;
        re = real'(packets[index].z[j].re) / 4096.0 - hop.points[symbol][j].re;
        im = real'(packets[index].z[j].im) / 4096.0 - hop.points[symbol][j].im;
        error_power += re * re + im * im;
        signal_power += hop.points[symbol][j].re ** 2 + hop.points[symbol][j].im ** 2;
      end
    end
    return 10.0 * $log10(error_power / signal_power);
  endfunction

  // Decision-directed tracking off and on over the same 16-QAM link at 15 dB, against the float
  // model of the same algorithms on the same samples
  task automatic run_tracking(string name, int num_antennas);
    blx_ref_tx tx;
    blx_ref_rx off;
    blx_ref_rx on;
    blx_link_cfg_t cfg;
    blx_cmd_t cmd;
    int total;
    int link;
    int run_file;
    int sample_file;
    int point_file;
    int status;
    int result_file;
    string key;
    real value;
    real off_db;
    real on_db;
    real float_off_db;
    real float_on_db;
    int float_points;

    link = (num_antennas == 2) ? 6 : 9;
    tx = new();
    tx.num_antennas = num_antennas;
    tx.boundary = 200 + $urandom_range(300);
    tx.first_hop = $urandom_range(65535);
    tx.seed = $urandom;
    tx.num_hops = NUM_HOPS;
    tx.rms = 600.0;
    tx.snr_db = TRACK_SNR_DB;
    tx.ppm = uniform(-18.0, 18.0);
    tx.two_path = 1'b1;
    tx.second_gain = 0.5;
    tx.switch_hop = 0;
    total = tx.boundary + NUM_HOPS * (SLOT_LEN + 1) + 40;
    tx.generate_samples(total);
    @(posedge clk);

    cfg = '0;
    cfg.mod16 = 1'b1;
    cfg.smooth_shift = 3'd2;
    cfg.miss_limit = 4'd4;
    cfg.acq_threshold = 8'd124;
    cfg.gain_a = GAIN_W'(12'h100);
    cfg.gain_b = GAIN_W'(12'h100);
    off = new(num_antennas);
    on = new(num_antennas);
    off.set_config(link, cfg);
    on.set_config(link, cfg);
    for (int antenna = 0; antenna < num_antennas; antenna++) begin
      on.eq_state[link*num_antennas+antenna].track.shadow_enable = 1'b1;
      on.eq_state[link*num_antennas+antenna].track.shadow_shift = DDT_SHIFT_RESET;
    end
    cmd = '0;
    cmd.link = LINK_W'(link);
    cmd.cmd = CMD_START;
    cmd.boundary_a = COUNT_W'(tx.boundary);
    cmd.boundary_b = COUNT_W'(tx.boundary);
    cmd.hop = HOP_W'(tx.first_hop);
    cmd.seed = tx.seed;
    off.command(cmd);
    on.command(cmd);

    run_file = $fopen(build_path(name, "run"), "w");
    $fdisplay(run_file, "link %0d", link);
    $fdisplay(run_file, "antennas %0d", num_antennas);
    $fdisplay(run_file, "start %0d %0d %0d", tx.boundary, tx.first_hop, tx.seed);
    $fdisplay(run_file, "config 0 1 0 2 124 4 256");
    sample_file = $fopen(build_path(name, "samples"), "w");
    for (int n = 0; n < total; n++) begin
      for (int antenna = 0; antenna < num_antennas; antenna++) begin
        off.push_sample(link * num_antennas + antenna, IQ_W'(tx.samples[antenna][n]));
        on.push_sample(link * num_antennas + antenna, IQ_W'(tx.samples[antenna][n]));
        $fwrite(sample_file, "%0d %0d ", tx.component(antenna, n, 0), tx.component(antenna, n, 1));
      end
      $fwrite(sample_file, "\n");
    end
    $fclose(sample_file);
    point_file = $fopen(build_path(name, "points"), "w");
    foreach (tx.hops[h]) begin
      if (h >= NUM_HOPS) break;
      for (int symbol = 0; symbol < NUM_DATA_SYMBOLS; symbol++)
        for (int j = 0; j < NUM_DATA_BINS; j++)
          $fdisplay(point_file, "%0d %0d %0d %.9f %.9f", tx.hops[h].index, symbol, j,
                    tx.hops[h].points[symbol][j].re, tx.hops[h].points[symbol][j].im);
    end
    $fclose(point_file);
    $fdisplay(run_file, "samples %s", build_path(name, "samples"));
    $fdisplay(run_file, "points %s", build_path(name, "points"));
    $fclose(run_file);
    @(posedge clk);

    if (off.packets[link].size() != NUM_HOPS * NUM_DATA_SYMBOLS ||
        on.packets[link].size() != NUM_HOPS * NUM_DATA_SYMBOLS) begin
      fail($sformatf("%s: %0d and %0d packets for %0d symbols", name, off.packets[link].size(),
                     on.packets[link].size(), NUM_HOPS * NUM_DATA_SYMBOLS));
      return;
    end
    off_db = link_evm_db(tx, off.packets[link]);
    on_db  = link_evm_db(tx, on.packets[link]);

    float_off_db = 100.0;
    float_on_db = 100.0;
    float_points = 0;
    status = $system({"python3 dv/model/float/blx_float_ddt.py --run ", build_path(name, "run"),
                      " ", build_path(name, "float")});
    if (status != 0) fail($sformatf("%s: float model exited with %0d", name, status));
    result_file = $fopen(build_path(name, "float"), "r");
    if (result_file == 0) begin
      fail($sformatf("%s: no float model result", name));
    end else begin
      while ($fscanf(result_file, "%s %f", key, value) == 2) begin
        if (key == "evm_off_db") float_off_db = value;
        if (key == "evm_on_db") float_on_db = value;
        if (key == "points") float_points = int'(value);
      end
      $fclose(result_file);
    end

    $display("%s: EVM tracking off %.2f dB, on %.2f dB, gain %.2f dB; float model %.2f, %.2f and %.2f dB over %0d bins",
             name, off_db, on_db, off_db - on_db, float_off_db, float_on_db,
             float_off_db - float_on_db, float_points);
    if (float_points != NUM_HOPS * NUM_DATA_SYMBOLS * NUM_DATA_BINS)
      fail($sformatf("%s: the float model compared %0d bins", name, float_points));
    if (on_db - float_on_db > EVM_MARGIN_DB || float_on_db - on_db > EVM_MARGIN_DB)
      fail($sformatf("%s: EVM with tracking %.2f dB is more than %.1f dB from the float model's %.2f dB",
                     name, on_db, EVM_MARGIN_DB, float_on_db));
    if ((off_db - on_db) - (float_off_db - float_on_db) > TRACK_GAIN_MARGIN_DB ||
        (float_off_db - float_on_db) - (off_db - on_db) > TRACK_GAIN_MARGIN_DB)
      fail($sformatf("%s: tracking gains %.2f dB, the float model %.2f dB", name, off_db - on_db,
                     float_off_db - float_on_db));
    if (off_db - on_db < TRACK_GAIN_MIN_DB)
      fail($sformatf("%s: tracking gains only %.2f dB", name, off_db - on_db));
  endtask

  initial begin
    if (!$value$plusargs("RUN_DIR=%s", folder)) folder = "build/model";
    folder = $sformatf("%s/run_%08x", folder, $urandom);
    if ($system({"mkdir -p ", folder}) != 0) $fatal(1, "cannot make %s", folder);
    check_blocks();
    run_link("flat", 1, 1'b0, 1'b0);
    run_link("two_path", 1, 1'b1, 1'b0);
    run_link("diversity", 2, 1'b1, 1'b0);
    run_link("two_path_smooth", 1, 1'b1, 1'b1);
    run_tracking("tracking", 1);
    run_tracking("tracking_diversity", 2);
    check_demapper();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end
endmodule
