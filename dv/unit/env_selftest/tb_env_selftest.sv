// Checks the testbench models on their own, without the block
module tb_env_selftest;
  import blx_pkg::*;
  import blx_model_pkg::*;
  import blx_tb_pkg::*;

  logic clk = 1'b0;
  always #1302ps clk = ~clk;

  blx_ctrl_if ctrl (.clk(clk));
  blx_sample_if sample (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  blx_llr_if llr (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  blx_retune_if retune (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  blx_axil_if axil (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  int errors;
  int out_i_probe;
  int out_q_probe;

  // Stand-in ports: ready 36 cycles after release, nothing ever valid
  int release_count;
  always @(posedge clk or negedge ctrl.rst_n)
    if (!ctrl.rst_n) release_count <= 0;
    else if (release_count < 40) release_count <= release_count + 1;
  assign sample.tready = ctrl.rst_n && release_count >= 35;
  assign axil.awready = 1'b0;
  assign axil.wready = 1'b0;
  assign axil.arready = 1'b0;
  assign axil.bvalid = 1'b0;
  assign axil.rvalid = 1'b0;
  assign llr.tvalid = 1'b0;
  assign retune.tvalid = 1'b0;
  assign ctrl.irq = 1'b0;

  function automatic void fail(string text);
    errors++;
    $error("selftest: %s", text);
  endfunction

  // Hop generator against the case file
  task automatic check_hop_gen();
    int file;
    int seed;
    int freq;
    int rows;
    blx_hop_gen gen;
    gen  = new();
    file = $fopen("dv/tests/cases/hop_gen.txt", "r");
    if (file == 0) begin
      fail("cannot open dv/tests/cases/hop_gen.txt");
      return;
    end
    while ($fscanf(
        file, "%h", seed
    ) == 1) begin
      gen.load(seed);
      for (int hop = 0; hop < 20; hop++) begin
        void'($fscanf(file, "%d", freq));
        gen.step();
        if (gen.freq() != freq)
          fail($sformatf("seed %h hop %0d: frequency %0d, expected %0d", seed, hop, gen.freq(), freq
               ));
      end
      rows++;
    end
    $fclose(file);
    if (rows != 8) fail($sformatf("hop_gen.txt: %0d rows read", rows));
  endtask

  // Drift filter and apply points against the case file
  task automatic check_timebase();
    int file;
    int rows;
    int hit;
    int offset;
    int length;
    int apply_pos;
    blx_timebase timebase;
    timebase = new();
    file = $fopen("dv/tests/cases/timebase.txt", "r");
    if (file == 0) begin
      fail("cannot open dv/tests/cases/timebase.txt");
      return;
    end
    for (rows = 0; rows < 6; rows++) begin
      timebase.start(32'd1000, 16'd5, 32'd99);
      for (int hop = 0; hop < 40; hop++) begin
        blx_slot slot;
        if ($fscanf(file, "%d %d %d %d", hit, offset, length, apply_pos) != 4) begin
          fail("timebase.txt is short");
          $fclose(file);
          return;
        end
        slot = timebase.slots[$];
        timebase.set_outcome(slot, hit[0], offset);
        if (slot.length != length || slot.apply_pos() != apply_pos)
          fail($sformatf(
               "case %0d hop %0d: length %0d apply %0d, expected %0d and %0d",
               rows,
               hop,
               slot.length,
               slot.apply_pos(),
               length,
               apply_pos
               ));
        void'(timebase.advance());
      end
    end
    $fclose(file);
  endtask

  // Every transmitted symbol demodulates back to its bins, pilots and bits
  task automatic check_transmitter();
    blx_tb_cfg cfg;
    blx_link_tx link;
    blx_tx_hop hop;
    real scale;
    cfg  = new();
    link = new(3, 1, cfg);
    for (int mod16 = 0; mod16 < 2; mod16++) begin
      link.cfg_shadow.mod16 = mod16[0];
      link.start(32'd100, 32'd100, 16'd1, 32'd77, 2);
      hop   = link.hops[0];
      scale = cfg.rms / $sqrt(real'(NUM_USED));
      for (int symbol = -1; symbol < NUM_DATA_SYMBOLS; symbol++) begin
        real body_re[FFT_LEN];
        real body_im[FFT_LEN];
        real bin_re [FFT_LEN];
        real bin_im [FFT_LEN];
        int  first;
        first = (symbol + 1) * SYMBOL_LEN;
        for (int n = 0; n < CP_LEN; n++)
        if (hop.wave_re[first+n] != hop.wave_re[first+FFT_LEN+n])
          fail($sformatf("symbol %0d: cyclic prefix sample %0d differs", symbol, n));
        for (int n = 0; n < FFT_LEN; n++) begin
          body_re[n] = hop.wave_re[first+CP_LEN+n] / scale;
          body_im[n] = hop.wave_im[first+CP_LEN+n] / scale;
        end
        blx_dft::transform(body_re, body_im, -1, bin_re, bin_im);
        for (int k = -16; k < 16; k++) begin
          real want_re;
          real want_im;
          want_re = 0.0;
          want_im = 0.0;
          if (symbol < 0) begin
            for (int i = 0; i < NUM_USED; i++)
            if (used_bin(i) == k) begin
              want_re = SYNC_RE[i];
              want_im = SYNC_IM[i];
            end
          end else begin
            bit bits[];
            bits = new[bits_per_symbol(mod16[0])];
            foreach (bits[n]) bits[n] = hop.bit_of(symbol, n);
            for (int p = 0; p < NUM_PILOTS; p++) if (PILOT_BIN[p] == k) want_re = PILOT_VALUE[p];
            for (int j = 0; j < NUM_DATA_BINS; j++)
            if (DATA_BIN[j] == k) begin
              blx_cplx_t point;
              point   = map_bin(mod16[0], bits, j);
              want_re = point.re;
              want_im = point.im;
            end
          end
          if (abs_real(
                  bin_re[fft_index(k)] / FFT_LEN - want_re
              ) > 1e-9 || abs_real(
                  bin_im[fft_index(k)] / FFT_LEN - want_im
              ) > 1e-9)
            fail($sformatf(
                 "mod16 %0d symbol %0d bin %0d: (%f, %f), expected (%f, %f)",
                 mod16,
                 symbol,
                 k,
                 bin_re[fft_index(
                     k
                 )] / FFT_LEN,
                 bin_im[fft_index(
                     k
                 )] / FFT_LEN,
                 want_re,
                 want_im
                 ));
        end
      end
    end
  endtask

  // Constellation corners as the numerology section writes them
  task automatic check_mapper();
    bit bits[];
    blx_cplx_t point;
    bits  = new[4];
    bits  = '{0, 1, 1, 0};
    point = map_bin(1'b1, bits, 0);
    if (abs_real(
            point.re - 3.0 / $sqrt(10.0)
        ) > 1e-12 || abs_real(
            point.im + 1.0 / $sqrt(10.0)
        ) > 1e-12)
      fail($sformatf("16-QAM 0110 maps to (%f, %f)", point.re, point.im));
    bits  = '{1, 0, 0, 0};
    point = map_bin(1'b0, bits, 0);
    if (abs_real(
            point.re + 1.0 / $sqrt(2.0)
        ) > 1e-12 || abs_real(
            point.im - 1.0 / $sqrt(2.0)
        ) > 1e-12)
      fail($sformatf("QPSK 10 maps to (%f, %f)", point.re, point.im));
    if (blx_channel::quantize(
            5000.0
        ) != 12'h7ff || blx_channel::quantize(
            -5000.0
        ) != 12'h800 || blx_channel::quantize(
            -2.5
        ) != 12'hffd)
      fail("12-bit quantization does not round and saturate");
  endtask

  // FFT core against a double-precision DFT, gain and derotation against their formula
  task automatic check_fft_model();
    int worst;
    for (int trial = 0; trial < 200; trial++) begin
      int  in_re [FFT_LEN];
      int  in_im [FFT_LEN];
      int  bin_re[FFT_LEN];
      int  bin_im[FFT_LEN];
      real x_re  [FFT_LEN];
      real x_im  [FFT_LEN];
      real y_re  [FFT_LEN];
      real y_im  [FFT_LEN];
      int  level;
      level = (trial < 20) ? 2047 : $urandom_range(2047, 1);
      for (int n = 0; n < FFT_LEN; n++) begin
        if (trial < 10) begin
          in_re[n] = (n == trial) ? -2048 : 0;
          in_im[n] = (n == trial) ? 2047 : 0;
        end else if (trial < 20) begin
          in_re[n] = round_real(2047.0 * $cos(2.0 * PI * trial * n / 32.0));
          in_im[n] = round_real(2047.0 * $sin(2.0 * PI * trial * n / 32.0));
        end else begin
          in_re[n] = $urandom_range(2 * level, 0) - level;
          in_im[n] = $urandom_range(2 * level, 0) - level;
        end
        x_re[n] = in_re[n];
        x_im[n] = in_im[n];
      end
      blx_fft_model::core(in_re, in_im, bin_re, bin_im);
      blx_dft::transform(x_re, x_im, -1, y_re, y_im);
      for (int k = 0; k < FFT_LEN; k++) begin
        int error;
        error = round_real(abs_real(bin_re[k] - y_re[k]) + abs_real(bin_im[k] - y_im[k]));
        if (error > worst) worst = error;
        if (abs_real(bin_re[k] - y_re[k]) > 8.0 || abs_real(bin_im[k] - y_im[k]) > 8.0)
          fail($sformatf(
               "FFT trial %0d bin %0d: (%0d, %0d), DFT (%f, %f)",
               trial,
               k,
               bin_re[k],
               bin_im[k],
               y_re[k],
               y_im[k]
               ));
        if (bin_re[k] >= (1 << 17) || bin_re[k] < -(1 << 17))
          fail($sformatf("FFT trial %0d bin %0d leaves 18 bits", trial, k));
      end
    end
    $display("[selftest] FFT model within %0d LSB of the DFT", worst);

    for (int trial = 0; trial < 2000; trial++) begin
      int in_i;
      int in_q;
      int gain;
      int out_i;
      int out_q;
      bit [PHASE_W-1:0] phase;
      real turn;
      real want_i;
      real want_q;
      int gained_i;
      int gained_q;
      in_i  = $urandom_range(4095, 0) - 2048;
      in_q  = $urandom_range(4095, 0) - 2048;
      gain  = (trial < 1000) ? 256 : $urandom_range(511, 0);
      phase = PHASE_W'($urandom());
      blx_fft_model::gain_derotate(in_i, in_q, gain, phase, out_i, out_q);
      turn = 2.0 * PI * real'(phase) / real'(1 << PHASE_W);
      gained_i = saturate(round_real(in_i * gain / 256.0), SAMPLE_W);
      gained_q = saturate(round_real(in_q * gain / 256.0), SAMPLE_W);
      want_i = gained_i * $cos(turn) + gained_q * $sin(turn);
      want_q = gained_q * $cos(turn) - gained_i * $sin(turn);
      if ((abs_real(
              want_i
          ) < 2000.0 && abs_real(
              out_i - want_i
          ) > 9.0) || (abs_real(
              want_q
          ) < 2000.0 && abs_real(
              out_q - want_q
          ) > 9.0))
        fail($sformatf(
             "derotate (%0d, %0d) gain %0d phase %h: (%0d, %0d), want (%f, %f)",
             in_i,
             in_q,
             gain,
             phase,
             out_i,
             out_q,
             want_i,
             want_q
             ));
    end
    blx_fft_model::gain_derotate(1000, -1000, 256, '0, out_i_probe, out_q_probe);
    if (out_i_probe != 1000 || out_q_probe != -1000)
      fail($sformatf("unity gain at phase 0 gives (%0d, %0d)", out_i_probe, out_q_probe));
  endtask

  // The environment's reset window check must see the stand-in's ready in cycle 36
  task automatic check_reset_window();
    blx_tb_cfg cfg;
    blx_env env;
    cfg = new();
    cfg.idle_streams_noise = 1;
    cfg.period_min = 64;
    cfg.period_max = 64;
    env = new(cfg, ctrl, sample, llr, retune, axil);
    ctrl.rst_n = 1'b0;
    fork
      env.run();
    join_none
    env.wait_cycles(5);
    @(negedge clk);
    ctrl.rst_n = 1'b1;
    env.wait_cycles(400);
    if (env.first_sample_ready != blx_env::READY_CYCLE)
      fail($sformatf("sample TREADY first seen in cycle %0d after release", env.first_sample_ready
           ));
    if (env.samples.accepted_total == 0) fail("no sample accepted after reset");
    if (env.total_errors() != 0) fail("environment reported errors");
  endtask

  // A share drawn in draws, against its expected value within four standard deviations
  function automatic void check_share(string name, int hits, int draws, real expected);
    real share;
    real tolerance;
    share = real'(hits) / real'(draws);
    tolerance = 4.0 * $sqrt(expected * (1.0 - expected) / real'(draws));
    $display("[selftest] %s: %0d of %0d draws (%0.1f%%), expected %0.1f%% +- %0.1f%%", name, hits,
             draws, 100.0 * share, 100.0 * expected, 100.0 * tolerance);
    if (abs_real(share - expected) > tolerance)
      fail($sformatf(
           "%s drawn in %0.1f%% of draws, expected %0.1f%%", name, 100.0 * share, 100.0 * expected
           ));
  endfunction

  // Shares of the rolled choices under this simulator's solver, as the random lines set them
  task automatic check_draw_shares();
    localparam int NUM_DRAWS = 1000;
    blx_tb_cfg cfg;
    blx_ready_pattern pattern;
    blx_hop_draw hop_draw;
    blx_landing landing;
    int stalls;
    int guarded;
    int near;
    int positions;
    real near_share;
    cfg = new();
    pattern = new(75);
    pattern.stall_pct = 10;
    pattern.stall_min = 200;
    pattern.stall_max = 3000;
    hop_draw = new(cfg);
    landing = new();
    landing.near_pct = 30;
    for (int draw = 0; draw < NUM_DRAWS; draw++) begin
      if (!pattern.randomize()) fail("ready pattern: no draw");
      if (pattern.stall_cycles != 0) stalls++;
      if (pattern.stall_cycles != 0 && (pattern.stall_cycles < 200 || pattern.stall_cycles > 3000))
        fail($sformatf("ready pattern: stall of %0d cycles", pattern.stall_cycles));
      if (!hop_draw.randomize()) fail("hop draw: no draw");
      if (hop_draw.guard_noise) guarded++;
      if (!landing.randomize()) fail("landing: no draw");
      if (landing.from_apply >= -2 && landing.from_apply <= 2) near++;
    end

    // A free landing falls within two positions of the apply point by chance too
    positions  = NOMINAL_SLOT_LEN + 2 * MAX_OFFSET - SYNC_WIN_FIRST_POS + 1;
    near_share = 0.3 + 0.7 * 5.0 / real'(positions);
    check_share("ready pattern spans that stall", stalls, NUM_DRAWS, 0.1);
    check_share("hops with guard noise", guarded, NUM_DRAWS, real'(cfg.guard_noise_pct) / 100.0);
    check_share("landings within 2 of the apply point", near, NUM_DRAWS, near_share);
  endtask

  initial begin
    check_draw_shares();
    check_hop_gen();
    check_timebase();
    check_mapper();
    check_transmitter();
    check_fft_model();
    check_reset_window();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #10us;
    $fatal(1, "selftest: watchdog");
  end
endmodule
