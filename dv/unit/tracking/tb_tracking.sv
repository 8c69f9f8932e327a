// Tracking testbench: grant path, search results, CP timing votes and the CPE loop against a model
module tb_tracking;
  import blx_pkg::*;
  import trk_model_pkg::*;

  localparam int ANTENNAS = 2;
  localparam int LATENCY = 3;
  // A result is stored five cycles after it arrives
  localparam int RESULT_LATENCY = 5;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE = 1.536e6;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   init_busy = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  logic sched_trk_job_valid;
  blx_job_t sched_trk_job;
  logic trk_fft_job_valid;
  blx_fft_job_t trk_fft_job;
  logic pool_result_valid;
  blx_search_result_t pool_result;
  logic hop_run_start_valid;
  logic [LINK_W-1:0] hop_run_start_link;
  logic fft_trk_cp_valid;
  blx_cp_beat_t fft_trk_cp;
  logic est_trk_cpe_valid;
  blx_cpe_t est_trk_cpe;
  logic [MAX_LINKS-1:0][CFO_W-1:0] trk_cfo_norm;
  logic [MAX_LINKS-1:0] trk_regs_locked;

  blx_tracking #(
      .NUM_ANTENNAS(ANTENNAS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_busy          (init_busy),
      .sched_trk_job_valid(sched_trk_job_valid),
      .sched_trk_job      (sched_trk_job),
      .trk_fft_job_valid  (trk_fft_job_valid),
      .trk_fft_job        (trk_fft_job),
      .pool_result_valid  (pool_result_valid),
      .pool_result        (pool_result),
      .hop_run_start_valid(hop_run_start_valid),
      .hop_run_start_link (hop_run_start_link),
      .fft_trk_cp_valid   (fft_trk_cp_valid),
      .fft_trk_cp         (fft_trk_cp),
      .est_trk_cpe_valid  (est_trk_cpe_valid),
      .est_trk_cpe        (est_trk_cpe),
      .trk_cfo_norm       (trk_cfo_norm),
      .trk_regs_locked    (trk_regs_locked)
  );

  trk_model model;
  int failures;
  int jobs_checked;

  // Per-link stimulus context
  int link_epoch[MAX_LINKS];
  int link_hop[MAX_LINKS];
  int link_symbol[MAX_LINKS];
  longint link_count[MAX_LINKS];
  int link_freq[MAX_LINKS];
  bit link_first[MAX_LINKS];
  real link_true_cfo[MAX_LINKS];
  longint last_resid[MAX_LINKS];
  blx_fft_job_t last_job;
  int last_angle;

  // Window magnitudes of each link's last job, whose vote waits for the job's CPE
  longint held_magnitude[MAX_LINKS][3];
  bit held_valid[MAX_LINKS];

  // Expected jobs in grant order
  trk_expected expected_queue[$];
  blx_job_t granted_queue[$];
  longint grant_cycle_queue[$];

  always @(posedge clk) begin
    if (rst_n && trk_fft_job_valid) begin
      trk_expected e;
      blx_job_t j;
      longint g;
      if (expected_queue.size() == 0) begin
        $error("job left tracking without a grant");
        failures++;
      end else begin
        e = expected_queue.pop_front();
        j = granted_queue.pop_front();
        g = grant_cycle_queue.pop_front();
        last_job = trk_fft_job;
        jobs_checked++;
        if (cycle - g != LATENCY) begin
          $error("job of link %0d left after %0d cycles", j.link, cycle - g);
          failures++;
        end
        if (trk_fft_job.job != j || int'(trk_fft_job.shift) != e.shift ||
            int'(trk_fft_job.shift_step) != e.shift_step ||
            longint'(trk_fft_job.nco_phase) != e.nco_phase ||
            longint'(trk_fft_job.nco_inc) != e.nco_inc) begin
          $error(
              "link %0d hop %0d symbol %0d: shift %0d step %0d phase %0d inc %0d, expected %0d %0d %0d %0d",
              j.link, j.hop, j.symbol, trk_fft_job.shift, trk_fft_job.shift_step,
              trk_fft_job.nco_phase, trk_fft_job.nco_inc, e.shift, e.shift_step, e.nco_phase,
              e.nco_inc);
          failures++;
        end
      end
    end
  end

  // CP window magnitudes as the CORDIC gives them
  longint cordic_in_re[$];
  longint cordic_in_im[$];
  longint magnitudes  [$];

  always @(posedge clk) begin
    if (rst_n && dut.u_cp_corr.cordic_valid) begin
      cordic_in_re.push_back(longint'(dut.u_cp_corr.cordic_x));
      cordic_in_im.push_back(longint'(dut.u_cp_corr.cordic_y));
    end
    if (rst_n && dut.u_cp_corr.magnitude_valid) begin
      magnitudes.push_back(longint'(dut.u_cp_corr.magnitude));
    end
  end

  // CPE angles as the CORDIC gives them, checked against atan2
  always @(posedge clk) begin
    if (rst_n && dut.u_cpe.angle_valid) begin
      last_angle = int'(dut.u_cpe.angle);
    end
  end

  task automatic send_result(int link, bit hit, bit cold, int int_cfo, longint residual);
    @(negedge clk);
    pool_result_valid = 1'b1;
    pool_result = '0;
    pool_result.link = LINK_W'(link);
    pool_result.epoch = EPOCH_W'(link_epoch[link]);
    pool_result.hop = HOP_W'(link_hop[link]);
    pool_result.freq = FREQ_W'(link_freq[link]);
    pool_result.hit = hit;
    pool_result.cold = cold;
    pool_result.int_cfo = HYP_W'(int_cfo);
    pool_result.residual_inc = PHASE_W'(residual);
    model.result(pool_result);
    @(negedge clk);
    pool_result_valid = 1'b0;
    repeat (RESULT_LATENCY + 1) @(negedge clk);
  endtask

  task automatic start_hop(int link, int freq);
    link_hop[link]++;
    link_freq[link]   = freq;
    link_symbol[link] = 0;
    link_first[link]  = 1'b1;
  endtask

  // Grant the link's next data job and check what leaves. The job after a lost first job of the
  // link leaves as its hop's first job.
  task automatic grant_job(int link);
    blx_job_t j;
    trk_expected e;
    j = '0;
    j.link = LINK_W'(link);
    j.epoch = EPOCH_W'(link_epoch[link]);
    j.hop = HOP_W'(link_hop[link]);
    j.symbol = SYMBOL_W'(link_symbol[link]);
    j.freq = FREQ_W'(link_freq[link]);
    j.first_of_hop = link_first[link];
    j.win_start_a = COUNT_W'(link_count[link]);
    j.win_start_b = COUNT_W'(link_count[link] + 3);
    j.cfg.mod16 = link_symbol[link][0];
    @(negedge clk);
    sched_trk_job_valid = 1'b1;
    sched_trk_job = j;
    e = model.grant(j);
    expected_queue.push_back(e);
    j.first_of_hop = e.first;
    granted_queue.push_back(j);
    grant_cycle_queue.push_back(cycle);
    @(negedge clk);
    sched_trk_job_valid = 1'b0;
    repeat (LATENCY + 1) @(negedge clk);
  endtask

  // CP beats for a symbol whose true body starts timing samples after bs. From beat lost_from on,
  // counted over both antennas, the beats are zeros marked lost, as the FFT feed sends them.
  bit clean_pairs;

  task automatic send_cp(int link, int timing, int lost_from = -1);
    logic [IQ_W-1:0] beats[2][20];
    for (int a = 0; a < ANTENNAS; a++) begin
      int body_re[32];
      int body_im[32];
      for (int n = 0; n < 32; n++) begin
        if (clean_pairs) begin
          real theta;
          theta = 2.0 * PI * real'($urandom) / 4294967296.0;
          body_re[n] = int'($floor(700.0 * $cos(theta) + 0.5));
          body_im[n] = int'($floor(700.0 * $sin(theta) + 0.5));
        end else begin
          body_re[n] = $urandom_range(1400) - 700;
          body_im[n] = $urandom_range(1400) - 700;
        end
      end
      for (int i = 0; i < 20; i++) begin
        int p;
        int k;
        int re;
        int im;
        p = (i < 10) ? i - 10 : i + 12;
        k = p - timing;
        if (k >= -8 && k < 32) begin
          re = body_re[(k+32)%32];
          im = body_im[(k+32)%32];
        end else if (clean_pairs) begin
          // A quarter turn from the pair partner, so the pair adds its energy and no correlation
          re = -body_im[(k+64)%32];
          im = body_re[(k+64)%32];
        end else begin
          re = $urandom_range(1400) - 700;
          im = $urandom_range(1400) - 700;
        end
        re += $urandom_range(40) - 20;
        im += $urandom_range(40) - 20;
        beats[a][i] = {12'(im), 12'(re)};
      end
    end
    for (int a = 0; a < ANTENNAS; a++) begin
      for (int i = 0; i < 20; i++) begin
        @(negedge clk);
        fft_trk_cp_valid = 1'b1;
        fft_trk_cp.link = LINK_W'(link);
        fft_trk_cp.epoch = EPOCH_W'(link_epoch[link]);
        fft_trk_cp.hop = HOP_W'(link_hop[link]);
        fft_trk_cp.antenna = a[0];
        fft_trk_cp.index = 5'(i);
        fft_trk_cp.sample = beats[a][i];
        fft_trk_cp.last = a == ANTENNAS - 1 && i == 19;
        fft_trk_cp.lost = lost_from >= 0 && 20 * a + i >= lost_from;
        if (fft_trk_cp.lost) begin
          fft_trk_cp.sample = '0;
          beats[a][i] = '0;
        end
      end
    end
    @(negedge clk);
    fft_trk_cp_valid = 1'b0;
    fft_trk_cp.lost = 1'b0;
    model.cp_sums(link, ANTENNAS, beats);
    repeat (40) @(negedge clk);
    if (magnitudes.size() != 3 || cordic_in_re.size() != 3) begin
      $error("link %0d: %0d CP magnitudes from %0d inputs, expected 3", link, magnitudes.size(),
             cordic_in_re.size());
      failures++;
    end else begin
      longint magnitude[3];
      for (int w = 0; w < 3; w++) begin
        real exact;
        magnitude[w] = magnitudes.pop_front();
        if (cordic_in_re[w] != model.cordic_re[w] || cordic_in_im[w] != model.cordic_im[w]) begin
          $error("link %0d window %0d: correlation %0d %0d, expected %0d %0d", link, w,
                 cordic_in_re[w], cordic_in_im[w], model.cordic_re[w], model.cordic_im[w]);
          failures++;
        end
        exact = $sqrt(real'(model.cordic_re[w]) ** 2 + real'(model.cordic_im[w]) ** 2);
        if (real'(magnitude[w]) > exact + 2.0 || real'(magnitude[w]) < exact - 2.0) begin
          $error("CP magnitude %0d, expected about %0.1f", magnitude[w], exact);
          failures++;
        end
      end
      held_magnitude[link] = magnitude;
      held_valid[link] = 1'b1;
    end
    magnitudes.delete();
    cordic_in_re.delete();
    cordic_in_im.delete();
  endtask

  // CPE with a given angle; the model takes the CORDIC's own angle after checking it. The CPE
  // releases the job's held vote, or drops it when the job was a burst.
  task automatic send_cpe(int link, real angle_rad, bit first, bit burst = 1'b0, bit zero = 1'b0);
    int expected;
    int error;
    bit used;
    @(negedge clk);
    est_trk_cpe_valid = 1'b1;
    est_trk_cpe = '0;
    est_trk_cpe.link = LINK_W'(link);
    est_trk_cpe.epoch = EPOCH_W'(link_epoch[link]);
    est_trk_cpe.hop = HOP_W'(link_hop[link]);
    est_trk_cpe.symbol = SYMBOL_W'(link_symbol[link]);
    est_trk_cpe.first_of_hop = first;
    est_trk_cpe.burst = burst;
    est_trk_cpe.corr_re = zero ? '0 : BIN_W'(int'($floor(16000.0 * $cos(angle_rad) + 0.5)));
    est_trk_cpe.corr_im = zero ? '0 : BIN_W'(int'($floor(16000.0 * $sin(angle_rad) + 0.5)));
    last_angle = 99999;
    @(negedge clk);
    est_trk_cpe_valid = 1'b0;
    repeat (30) @(negedge clk);
    if (held_valid[link] && !burst) model.cp_vote(link, held_magnitude[link]);
    held_valid[link] = 1'b0;
    used = model.cpe_used(link, first, burst, zero);
    if (burst) return;
    if (!first && !used) return;
    // The angle of a zero vector is whatever the CORDIC gives, so the model takes it unchecked
    if (zero) begin
      if (last_angle == 99999) begin
        $error("zero CPE of link %0d in a hop with a clean symbol did not reach the loop", link);
        failures++;
        return;
      end
      model.cpe(link, last_angle);
      return;
    end
    if (first) begin
      if (last_angle != 99999) begin
        $error("CPE of a first symbol reached the loop");
        failures++;
      end
      return;
    end
    expected = int'($floor(angle_rad / (2.0 * PI) * 65536.0 + 0.5));
    error = ((last_angle - expected) % 65536 + 65536 + 32768) % 65536 - 32768;
    if (error > 2 || error < -2) begin
      $error("CPE angle %0d, expected about %0d", last_angle, expected);
      failures++;
    end
    model.cpe(link, last_angle);
  endtask

  task automatic check_exports();
    for (int l = 0; l < MAX_LINKS; l++) begin
      if (longint'($signed(
              trk_cfo_norm[l]
          )) != model.link[l].carried || trk_regs_locked[l] != model.link[l].locked) begin
        $error("link %0d: cfo %0d locked %0d, expected %0d %0d", l, $signed(trk_cfo_norm[l]),
               trk_regs_locked[l], model.link[l].carried, model.link[l].locked);
        failures++;
      end
    end
  endtask

  // One data symbol: grant, CP beats, CPE, then wait for the feedback to land
  task automatic run_symbol(int link, int timing, real cpe_rad, bit burst = 1'b0,
                            bit zero = 1'b0);
    bit first;
    first = link_first[link];
    grant_job(link);
    repeat (4) @(negedge clk);
    send_cp(link, timing);
    send_cpe(link, cpe_rad, first, burst, zero);
    repeat (10) @(negedge clk);
    check_exports();
    link_first[link] = 1'b0;
    link_symbol[link]++;
    link_count[link] += 40;
  endtask

  // A data symbol that the FFT feed lost from beat lost_from on. Its vote and CPE must not reach
  // the loop, so the CORDIC must see no angle, and the model restores the link as before the grant.
  task automatic run_lost_symbol(int link, int timing, real cpe_rad, int lost_from);
    bit first;
    first = link_first[link];
    grant_job(link);
    repeat (4) @(negedge clk);
    send_cp(link, timing, lost_from);
    held_valid[link] = 1'b0;
    model.lost(link);
    @(negedge clk);
    est_trk_cpe_valid = 1'b1;
    est_trk_cpe = '0;
    est_trk_cpe.link = LINK_W'(link);
    est_trk_cpe.epoch = EPOCH_W'(link_epoch[link]);
    est_trk_cpe.hop = HOP_W'(link_hop[link]);
    est_trk_cpe.symbol = SYMBOL_W'(link_symbol[link]);
    est_trk_cpe.first_of_hop = first;
    est_trk_cpe.corr_re = BIN_W'(int'($floor(16000.0 * $cos(cpe_rad) + 0.5)));
    est_trk_cpe.corr_im = BIN_W'(int'($floor(16000.0 * $sin(cpe_rad) + 0.5)));
    last_angle = 99999;
    @(negedge clk);
    est_trk_cpe_valid = 1'b0;
    repeat (40) @(negedge clk);
    if (last_angle != 99999) begin
      $error("CPE of the lost job of link %0d reached the loop", link);
      failures++;
    end
    check_exports();
    link_first[link] = 1'b0;
    link_symbol[link]++;
    link_count[link] += 40;
  endtask

  function automatic int phase_units(real hz);
    return int'($floor(hz / SAMPLE_RATE * 16777216.0 + 0.5));
  endfunction

  initial begin
    model = new();
    failures = 0;
    jobs_checked = 0;
    sched_trk_job_valid = 1'b0;
    sched_trk_job = '0;
    pool_result_valid = 1'b0;
    pool_result = '0;
    hop_run_start_valid = 1'b0;
    hop_run_start_link = '0;
    fft_trk_cp_valid = 1'b0;
    fft_trk_cp = '0;
    est_trk_cpe_valid = 1'b0;
    est_trk_cpe = '0;
    for (int l = 0; l < MAX_LINKS; l++) begin
      link_epoch[l] = l % 16;
      link_hop[l]   = 100 * l;
      link_count[l] = $urandom;
      link_freq[l]  = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    init_busy = 1'b0;

    // Cold hit, then CFO carried to a new frequency
    begin
      int link;
      real cfo_hz;
      real carrier_first;
      real carrier_second;
      longint expected_inc;
      longint seen_inc;
      link   = 3;
      cfo_hz = 58.0e3;
      start_hop(link, 2);
      send_result(link, 1'b1, 1'b1, 1, phase_units(cfo_hz - 48.0e3));
      run_symbol(link, 0, 0.0);
      for (int s = 1; s < 4; s++) run_symbol(link, 0, 0.0);
      carrier_first  = 2402.0e6 + 2.0e6 * 2;
      carrier_second = 2402.0e6 + 2.0e6 * 37;
      start_hop(link, 37);
      send_result(link, 1'b1, 1'b0, 0, 0);
      run_symbol(link, 0, 0.0);
      expected_inc = phase_units(cfo_hz * carrier_second / carrier_first);
      seen_inc = longint'($signed(last_job.nco_inc));
      $display("CFO carry: increment %0d at 2476 MHz, %0d expected from %0.0f Hz at 2406 MHz",
               seen_inc, expected_inc, cfo_hz);
      if (seen_inc - expected_inc > 4 || expected_inc - seen_inc > 4) begin
        $error("CFO not scaled by the frequency ratio");
        failures++;
      end
    end

    // Warm hits and a miss on another link, interleaved with the first
    begin
      start_hop(5, 11);
      send_result(5, 1'b1, 1'b0, 0, phase_units(3.1e3));
      start_hop(3, 20);
      send_result(3, 1'b1, 1'b0, 0, phase_units(-1.7e3));
      for (int s = 0; s < 3; s++) begin
        run_symbol(5, 0, 0.05);
        run_symbol(3, 0, -0.03);
      end
      start_hop(5, 30);
      send_result(5, 1'b0, 1'b0, 0, 0);
      run_symbol(5, 0, 0.0);
      if (trk_regs_locked[5]) begin
        $error("link 5 locked after a miss");
        failures++;
      end
    end

    // A hop whose data symbols were all dropped still hands its CFO to the next search, and a
    // missed hop after it flywheels on that CFO
    begin
      int link;
      real carrier[3];
      real cfo_hz;
      longint expected_inc;
      longint seen_inc;
      link = 7;
      carrier = '{2402.0e6 + 2.0e6 * 12, 2402.0e6 + 2.0e6 * 30, 2402.0e6 + 2.0e6 * 6};
      start_hop(link, 12);
      send_result(link, 1'b1, 1'b1, -1, phase_units(-2.5e3));
      run_symbol(link, 0, 0.0);
      start_hop(link, 30);
      send_result(link, 1'b1, 1'b0, 0, phase_units(1.5e3));
      check_exports();
      start_hop(link, 6);
      send_result(link, 1'b0, 1'b0, 0, 0);
      run_symbol(link, 0, 0.0);
      cfo_hz = -50.5e3 * carrier[1] / carrier[0] + 1.5e3;
      expected_inc = phase_units(cfo_hz * carrier[2] / carrier[1]);
      seen_inc = to_signed(longint'(last_job.nco_inc), PHASE_W);
      $display("Dropped hop: increment %0d after a miss, %0d expected from %0.0f Hz", seen_inc,
               expected_inc, cfo_hz);
      if (seen_inc - expected_inc > 4 || expected_inc - seen_inc > 4) begin
        $error("the CFO of a hop without data jobs did not reach the next hops");
        failures++;
      end
    end

    // Late timing moves the window one sample after three votes, and no further than +1.
    // Pairs that straddle the symbol edge carry no correlation here, so every vote is clean.
    clean_pairs = 1'b1;
    begin
      int link;
      link = 9;
      start_hop(link, 15);
      send_result(link, 1'b1, 1'b0, 0, 0);
      for (int s = 0; s < 10; s++) begin
        run_symbol(link, 2, 0.0);
        if (s == 3 && last_job.shift != 3'sd1) begin
          $error("shift %0d on the fourth symbol with late timing, expected +1", last_job.shift);
          failures++;
        end
      end
      if (last_job.shift != 3'sd1) begin
        $error("late timing left the shift at %0d", last_job.shift);
        failures++;
      end
    end

    // Early timing walks the window to -2, one step per three votes
    begin
      int link;
      link = 10;
      start_hop(link, 22);
      send_result(link, 1'b1, 1'b0, 0, 0);
      for (int s = 0; s < 10; s++) begin
        run_symbol(link, -2, 0.0);
      end
      if (last_job.shift != -3'sd2) begin
        $error("early timing left the shift at %0d, expected -2", last_job.shift);
        failures++;
      end
      // A new hop starts again from zero
      start_hop(link, 23);
      send_result(link, 1'b1, 1'b0, 0, 0);
      run_symbol(link, 0, 0.0);
      if (last_job.shift != '0 || last_job.shift_step != '0) begin
        $error("shift not reset on the first symbol of a hop");
        failures++;
      end
    end

    // Votes that alternate never move the window
    begin
      int link;
      link = 12;
      start_hop(link, 5);
      send_result(link, 1'b1, 1'b0, 0, 0);
      for (int s = 0; s < 12; s++) begin
        run_symbol(link, (s % 2 == 0) ? 2 : 0, 0.0);
        if (last_job.shift != '0) begin
          $error("alternating votes moved the window");
          failures++;
        end
      end
    end

    clean_pairs = 1'b0;

    // CPE loop against a residual frequency: the measured step must shrink over the hop
    begin
      int link;
      real residual_hz;
      real first_step;
      real step;
      longint previous;
      link = 14;
      residual_hz = 1.8e3;
      start_hop(link, 8);
      send_result(link, 1'b1, 1'b0, 0, 0);
      first_step = 0.0;
      step = 0.0;
      previous = 0;
      for (int s = 0; s < NUM_DATA_SYMBOLS; s++) begin
        real true_phase;
        longint resid;
        bit first;
        first = link_first[link];
        grant_job(link);
        repeat (4) @(negedge clk);
        send_cp(link, 0);
        true_phase = residual_hz / SAMPLE_RATE * real'(link_count[link] % 1000000);
        resid = longint'($floor(true_phase * 16777216.0)) - longint'(last_job.nco_phase);
        step = real'(to_signed(resid - previous, 24)) / 16777216.0 * 2.0 * PI;
        if (s == 1) first_step = step;
        send_cpe(link, step, first);
        previous = resid;
        repeat (10) @(negedge clk);
        check_exports();
        link_first[link] = 1'b0;
        link_symbol[link]++;
        link_count[link] += 40;
      end
      $display("CPE loop: step %0.4f rad on the second symbol, %0.4f rad on the last", first_step,
               step);
      if (step > first_step / 4.0 || step < -first_step / 4.0) begin
        $error("CPE loop did not pull the residual in");
        failures++;
      end
    end

    // Random traffic over many links and hops
    for (int round = 0; round < 40; round++) begin
      int link;
      int hop_symbols;
      link = $urandom_range(MAX_LINKS - 1);
      start_hop(link, $urandom_range(NUM_FREQS - 1));
      send_result(link, $urandom_range(3) != 0, $urandom_range(3) == 0, $urandom_range(4) - 2,
                  $urandom_range(200000) - 100000);
      hop_symbols = 1 + $urandom_range(5);
      for (int s = 0; s < hop_symbols; s++) begin
        run_symbol(link, $urandom_range(4) - 2, (real'($urandom_range(2000)) - 1000.0) / 4000.0);
      end
    end

    // Reset in mid-job, then a result and a grant right after the clear
    grant_job(20);
    @(negedge clk);
    rst_n = 1'b0;
    init_busy = 1'b1;
    expected_queue.delete();
    granted_queue.delete();
    grant_cycle_queue.delete();
    model = new();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init_busy = 1'b0;
    check_exports();
    start_hop(21, 4);
    send_result(21, 1'b1, 1'b0, 0, phase_units(5.0e3));
    run_symbol(21, 0, 0.0);
    run_symbol(21, 0, 0.1);

    // A burst job's timing vote is dropped without breaking the run of votes around it, as in
    // the example of the tracking section: late votes on symbols 4 to 7 with symbol 5 a burst
    // move the shift on symbol 7's vote, so symbol 8 is the first to use it
    clean_pairs = 1'b1;
    for (int with_burst = 0; with_burst < 2; with_burst++) begin
      int link;
      int first_moved;
      link = 16 + with_burst;
      start_hop(link, 9 + with_burst);
      send_result(link, 1'b1, 1'b0, 0, 0);
      first_moved = -1;
      for (int s = 0; s < 10; s++) begin
        run_symbol(link, (s >= 4) ? 2 : 0, 0.0, with_burst == 1 && s == 5);
        if (first_moved < 0 && last_job.shift != '0) first_moved = s;
      end
      $display("late votes from symbol 4%s: first symbol with the new shift %0d",
               with_burst ? ", symbol 5 a burst" : "", first_moved);
      if (first_moved != (with_burst ? 8 : 7)) begin
        $error("late votes from symbol 4%s moved the shift from symbol %0d, expected %0d",
               with_burst ? " with symbol 5 a burst" : "", first_moved, with_burst ? 8 : 7);
        failures++;
      end
    end

    // The same on a hop's first symbol, whose CPE releases its vote although the loop ignores it
    for (int with_burst = 0; with_burst < 2; with_burst++) begin
      int link;
      int first_moved;
      link = 18 + with_burst;
      start_hop(link, 13 + with_burst);
      send_result(link, 1'b1, 1'b0, 0, 0);
      first_moved = -1;
      for (int s = 0; s < 6; s++) begin
        run_symbol(link, 2, 0.0, with_burst == 1 && s == 0);
        if (first_moved < 0 && last_job.shift != '0) first_moved = s;
      end
      if (first_moved != (with_burst ? 4 : 3)) begin
        $error("late votes from a hop's first symbol%s moved the shift from symbol %0d, expected %0d",
               with_burst ? ", a burst," : "", first_moved, with_burst ? 4 : 3);
        failures++;
      end
    end
    clean_pairs = 1'b0;

    // A burst CPE with a 2 rad angle in mid-hop: the loop keeps its frequency, so the job after
    // the burst gets the burst job's own increment, and no kick
    begin
      int link;
      longint burst_inc;
      link = 22;
      start_hop(link, 17);
      send_result(link, 1'b1, 1'b0, 0, phase_units(1.2e3));
      for (int s = 0; s < 10; s++) begin
        run_symbol(link, 0, (s == 5) ? 2.0 : 0.04, s == 5);
        if (s == 5) burst_inc = longint'(last_job.nco_inc);
        if (s == 6 && longint'(last_job.nco_inc) != burst_inc) begin
          $error("increment %0d after a burst CPE, %0d on the burst job", last_job.nco_inc,
                 burst_inc);
          failures++;
        end
      end
    end

    // Bursts on a hop's first two symbols, then the zero correlation the equalizer sends when it
    // has no clean symbol of the hop to measure against: the loop leaves it out, so the next job
    // keeps the increment. A zero correlation after a clean symbol is used as in the release.
    begin
      int link;
      longint zero_inc;
      link = 23;
      start_hop(link, 21);
      send_result(link, 1'b1, 1'b0, 0, phase_units(0.8e3));
      for (int s = 0; s < 8; s++) begin
        run_symbol(link, 0, (s < 2) ? 1.5 : 0.05, s < 2, s == 2 || s == 5);
        if (s == 2) zero_inc = longint'(last_job.nco_inc);
        if (s == 3 && longint'(last_job.nco_inc) != zero_inc) begin
          $error("increment %0d after the zero CPE of a hop without a clean symbol, %0d before",
                 last_job.nco_inc, zero_inc);
          failures++;
        end
      end
      // A first-of-hop burst clears the hop's clean bit again
      start_hop(link, 22);
      send_result(link, 1'b1, 1'b0, 0, 0);
      for (int s = 0; s < 4; s++) run_symbol(link, 0, 0.02, s == 0, s == 1);
    end

    // A burst on a hop's first symbol, then the blind job, whose zero CPE the equalizer marks as a
    // burst, then a clean job with a zero correlation, as when the blind symbol's pilots were
    // silent. The hop still has no clean CPE, so the loop leaves the zero out.
    begin
      int link;
      longint zero_inc;
      link = 24;
      start_hop(link, 23);
      send_result(link, 1'b1, 1'b0, 0, phase_units(0.6e3));
      for (int s = 0; s < 6; s++) begin
        run_symbol(link, 0, (s == 0) ? 1.5 : 0.05, s < 2, s == 1 || s == 2);
        if (s == 2) zero_inc = longint'(last_job.nco_inc);
        if (s == 3 && longint'(last_job.nco_inc) != zero_inc) begin
          $error("increment %0d after a zero CPE that followed a blind job, %0d before",
                 last_job.nco_inc, zero_inc);
          failures++;
        end
      end
    end

    // A lost job in mid-hop, right after a vote moved the shift and with the loop running, against
    // a link that sees the same symbols with that job dropped before admission. The job after it
    // must leave with the same anchor, kick, shift step, phase and increment on both links.
    clean_pairs = 1'b1;
    begin
      int lost_link;
      int dropped_link;
      blx_fft_job_t after_lost;
      blx_fft_job_t after_drop;
      lost_link = 25;
      dropped_link = 26;
      link_count[dropped_link] = link_count[lost_link];
      for (int pass = 0; pass < 2; pass++) begin
        int link;
        link = pass == 0 ? lost_link : dropped_link;
        start_hop(link, 18);
        send_result(link, 1'b1, 1'b1, 1, phase_units(1.0e3));
        for (int s = 0; s < 3; s++) run_symbol(link, 2, 0.15);
        if (pass == 0) begin
          run_lost_symbol(link, 2, 0.6, 25);
        end else begin
          link_symbol[link]++;
          link_count[link] += 40;
        end
        run_symbol(link, 2, 0.1);
        if (pass == 0) after_lost = last_job;
        else after_drop = last_job;
        for (int s = 5; s < 7; s++) run_symbol(link, 2, 0.05);
      end
      $display("after a lost job: shift %0d step %0d phase %0d inc %0d, after a drop: %0d %0d %0d %0d",
               after_lost.shift, after_lost.shift_step, after_lost.nco_phase, after_lost.nco_inc,
               after_drop.shift, after_drop.shift_step, after_drop.nco_phase, after_drop.nco_inc);
      if (after_lost.shift != after_drop.shift || after_lost.shift_step != after_drop.shift_step ||
          after_lost.nco_phase != after_drop.nco_phase || after_lost.nco_inc != after_drop.nco_inc)
      begin
        $error("the job after a lost job differs from the job after a dropped one");
        failures++;
      end
      if (after_lost.shift_step != 3'sd1) begin
        $error("shift step %0d after a lost job that followed the shift's move, expected +1",
               after_lost.shift_step);
        failures++;
      end
    end
    clean_pairs = 1'b0;

    // A lost first job of a hit hop after a missed hop: the link stays unlocked, its result waits,
    // and the next job starts the hop and takes it
    begin
      int link;
      link = 27;
      start_hop(link, 25);
      send_result(link, 1'b0, 1'b0, 0, 0);
      run_symbol(link, 0, 0.0);
      start_hop(link, 26);
      send_result(link, 1'b1, 1'b0, 0, phase_units(2.5e3));
      run_lost_symbol(link, 0, 0.0, 3);
      if (trk_regs_locked[link]) begin
        $error("link %0d locked by a lost first job", link);
        failures++;
      end
      run_symbol(link, 0, 0.0);
      if (!last_job.job.first_of_hop || last_job.nco_phase != '0 || !trk_regs_locked[link]) begin
        $error("job after a lost first job: first_of_hop %0d phase %0d locked %0d",
               last_job.job.first_of_hop, last_job.nco_phase, trk_regs_locked[link]);
        failures++;
      end
      for (int s = 2; s < 5; s++) run_symbol(link, 0, 0.05);
    end

    // A start empties the link's result slots and no other link's. A result that no job of the old
    // run took must not wait for a restart that repeats its hop counter and epoch.
    begin
      int link;
      int other;
      int first_hop;
      link = 9;
      other = 10;
      start_hop(link, 14);
      first_hop = link_hop[link];
      send_result(link, 1'b1, 1'b0, 0, phase_units(2.0e3));
      start_hop(link, 15);
      send_result(link, 1'b0, 1'b0, 0, 0);
      start_hop(other, 3);
      send_result(other, 1'b1, 1'b0, 0, phase_units(1.0e3));
      @(negedge clk);
      hop_run_start_valid = 1'b1;
      hop_run_start_link = LINK_W'(link);
      model.run_start(link);
      @(negedge clk);
      hop_run_start_valid = 1'b0;
      @(negedge clk);
      if (dut.pending[link][0].valid || dut.pending[link][1].valid) begin
        $error("link %0d: result slots still valid after a start", link);
        failures++;
      end
      if (!dut.pending[other][link_hop[other]%2].valid) begin
        $error("link %0d: result slot lost at another link's start", other);
        failures++;
      end

      // The new run at the old hop counter and epoch takes its own result
      link_hop[link] = first_hop - 1;
      start_hop(link, 20);
      send_result(link, 1'b1, 1'b0, 0, phase_units(-3.0e3));
      for (int s = 0; s < 3; s++) run_symbol(link, 0, 0.0);
      run_symbol(other, 0, 0.0);
    end

    $display("jobs checked: %0d", jobs_checked);
    if (failures == 0 && jobs_checked > 100) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d failures, %0d jobs checked", failures, jobs_checked);
    end
    $finish;
  end

endmodule
