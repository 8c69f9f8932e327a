// Top-level tests
package blx_top_tests_pkg;
  import blx_pkg::*;
  import blx_model_pkg::*;
  import blx_tb_pkg::*;
  import blx_ref_pkg::*;

  typedef class blx_quality_test;
  typedef class blx_blend_test;
  typedef class blx_erasure_test;
  typedef class blx_acq_test;
  typedef class blx_acq_cfo_test;
  typedef class blx_tracking_test;
  typedef class blx_hopset_test;
  typedef class blx_restart_test;
  typedef class blx_stall_test;

  // Knobs each test starts from, before plusargs override them
  function automatic void apply_test_defaults(blx_tb_cfg cfg);
    case (cfg.test_name)
      "latency": begin
        cfg.hops = 3;
        cfg.period_min = 250;
        cfg.period_max = 250;
        cfg.burst = 1;
        cfg.gap_pct = 0;
        cfg.llr_ready_pct = 100;
        cfg.idle_streams_noise = 0;
        cfg.latency_max = 200;
      end
      "retune_late": cfg.hops = 5;
      "reset": begin
        cfg.hops = 3;
        cfg.idle_streams_noise = 1;
      end
      "reset_access": begin
        cfg.hops = 3;
        cfg.idle_streams_noise = 1;
        cfg.gap_pct = 0;
      end
      "shadow": cfg.hops = 5;
      "multi": cfg.num_run_links = 4;
      "smooth": cfg.hops = 4;
      "load", "full_load", "overflow", "stall", "stop", "cold", "acq", "acq_multipath", "acq_cfo",
          "random", "erase_load", "hopset_spread", "hopset_interferer", "hopset_return",
          "hopset_load": begin
        cfg.num_run_links = cfg.num_links;
        cfg.hops = 3;
        cfg.period_min = MIN_CYCLES_PER_SAMPLE;
        cfg.period_max = MIN_CYCLES_PER_SAMPLE;
        cfg.gap_pct = 0;
        cfg.align_streams = 1;
        cfg.common_offsets = 1;
        cfg.check_leftover = 1;
        case (cfg.test_name)
          "full_load": begin
            cfg.llr_ready_pct = 100;
            cfg.latency_max = 1500;
            cfg.latency_cold_exempt = 1;
            cfg.cold_hops = 0;
          end
          "overflow": cfg.follow_drops = 1;
          "stall": begin
            cfg.follow_drops = 1;
            cfg.hops = 5;
          end
          "stop": cfg.follow_drops = 1;
          "cold": cfg.hops = 4;
          "load", "erase_load": cfg.hops = 4;
          "random": begin
            cfg.hops = 8;
            cfg.align_streams = 0;
            cfg.common_offsets = 0;
            cfg.follow_drops = 1;
            cfg.gap_pct = 10;
          end
          "acq_multipath": cfg.common_offsets = 0;
          "acq_cfo": begin
            cfg.common_offsets = 0;
            cfg.hops = 32;
            cfg.cfo_step_hz = 10_000;
          end
          "acq": begin
            cfg.common_offsets = 0;
            cfg.snr_db = 8.0;
            cfg.sign_error_max = 1.0;
            cfg.bit_exact = 0;
          end
          default: ;
        endcase
      end
      "track_evm", "track_breaks": begin
        cfg.num_run_links = cfg.num_links;
        cfg.hops = 3;
        cfg.period_min = MIN_CYCLES_PER_SAMPLE;
        cfg.period_max = MIN_CYCLES_PER_SAMPLE;
        cfg.gap_pct = 0;
        cfg.align_streams = 1;
        cfg.check_leftover = 1;
        cfg.snr_db = 15.0;
        if (cfg.test_name == "track_breaks") begin
          cfg.hops = 4;
          cfg.common_offsets = 1;
          cfg.follow_drops = 1;
        end
      end
      "skew": begin
        cfg.num_run_links = 4;
        cfg.hops = 4;
        cfg.follow_drops = 1;
        cfg.check_leftover = 1;
      end
      "late_symbol": begin
        cfg.hops = 4;
        cfg.rf_ready_pct = 100;
      end
      "hopset_stall", "fast_input", "fast_input_wait", "run_count", "lost_symbols": begin
        cfg.period_min = MIN_CYCLES_PER_SAMPLE;
        cfg.period_max = MIN_CYCLES_PER_SAMPLE;
        cfg.gap_pct = 0;
        cfg.follow_drops = 1;
        cfg.llr_ready_pct = 100;
        cfg.rf_ready_pct = 100;
        // The 16-cycle retune bound holds only within the input limits
        if (cfg.test_name != "hopset_stall") cfg.retune_issue_max = 0;
        case (cfg.test_name)
          "fast_input": begin
            cfg.hops = 6;
            cfg.idle_streams_noise = 0;
          end
          "lost_symbols": begin
            // Twenty hops stay within the sample driver's record of acceptance cycles
            cfg.hops = 20;
            cfg.idle_streams_noise = 0;
            cfg.snr_db = 24.0;
          end
          "fast_input_wait": begin
            cfg.num_run_links = cfg.num_links;
            cfg.hops = 3;
            cfg.align_streams = 1;
            cfg.common_offsets = 1;
          end
          "run_count": begin
            cfg.num_run_links = 2;
            cfg.idle_streams_noise = 0;
          end
          default: ;
        endcase
      end
      "hopset_edges", "hopset_restart": begin
        cfg.period_min = MIN_CYCLES_PER_SAMPLE;
        cfg.period_max = MIN_CYCLES_PER_SAMPLE;
        cfg.gap_pct = 0;
        cfg.follow_drops = 1;
      end
      default: begin
      end
    endcase
  endfunction

  class blx_top_test;
    blx_env env;
    blx_tb_cfg cfg;
    blx_regs regs;
    int errors;
    int conclusive;

    // Draws that the tests narrow with inline constraints
    blx_link_settings settings_draw;
    blx_start_args start_draw;
    blx_landing landing;

    localparam int APPLY_ALLOWANCE = 16;

    function new(blx_env env);
      this.env = env;
      cfg = env.cfg;
      regs = new(env.axil, cfg);
      settings_draw = new();
      start_draw = new();
      landing = new();
    endfunction

    // The link's present settings with the modulation drawn anew
    function blx_link_cfg_t draw_modulation(int link);
      settings_draw.follow(env.links[link].cfg_shadow);
      settings_draw.keep_mod = 0;
      if (!settings_draw.randomize()) $fatal(1, "no modulation for link %0d", link);
      return settings_draw.value();
    endfunction

    function void draw_start();
      if (!start_draw.randomize()) $fatal(1, "no start arguments");
    endfunction

    function void fail(string text);
      errors++;
      $error("test %s: %s", cfg.test_name, text);
    endfunction

    task check_resp(bit [1:0] resp, string what);
      if (resp !== 2'b00) fail($sformatf("%s answered %b", what, resp));
    endtask

    task expect_read(bit [AXIL_ADDR_W-1:0] addr, bit [AXIL_DATA_W-1:0] value, string what);
      bit [AXIL_DATA_W-1:0] word;
      bit [1:0] resp;
      env.axil.read(addr, word, resp);
      check_resp(resp, what);
      if (word !== value) fail($sformatf("%s reads %h, expected %h", what, word, value));
    endtask

    // Reset, wait for the context clear, and check the block identifies itself
    task bring_up();
      env.ctrl_vif.rst_n = 1'b0;
      env.wait_cycles(8);
      @(negedge env.ctrl_vif.clk);
      env.ctrl_vif.rst_n = 1'b1;
      env.wait_ready();
      env.wait_cycles(4);
      $display("[test] after release: sample TREADY high from cycle %0d, AWREADY %0d, ARREADY %0d",
               env.first_sample_ready, env.first_awready, env.first_arready);
      expect_read(regs.ID, regs.ID_VALUE, "ID");
      expect_read(regs.BUILD, (cfg.num_antennas == 2) ? 32'h0000_0210 : 32'h0000_0120, "BUILD");
      expect_read(regs.GLOBAL_STATUS, 32'h1, "GLOBAL_STATUS");
      if ($test$plusargs("HOPSET=1")) blx_hopset_test::switch_on(env, regs, errors);
    endtask

    // Hop quality on every started link with low levels, so that even clean frequencies leave
    // and return in a short run: bad_level 4, good_level 2, margin 0, return_score 1,
    // hold_time 1 and k = 3. The model takes the same words.
    localparam bit [AXIL_DATA_W-1:0] QUALITY_CFG_WORD = 32'h0001_0031;
    localparam bit [AXIL_DATA_W-1:0] QUALITY_LEVEL_WORD = 32'h0002_0004;
    localparam bit [AXIL_DATA_W-1:0] QUALITY_RETURN_WORD = 32'h0001_0000;
    localparam bit [AXIL_ADDR_W-1:0] HOPSET_CFG = 12'hA00;
    localparam bit [AXIL_ADDR_W-1:0] HOPSET_LEVEL = 12'hA80;
    localparam bit [AXIL_ADDR_W-1:0] HOPSET_RETURN = 12'hB00;
    localparam bit [AXIL_ADDR_W-1:0] PROPOSAL_LO = 12'hE80;
    localparam bit [AXIL_ADDR_W-1:0] PROPOSAL_HI = 12'hF00;
    localparam bit [AXIL_ADDR_W-1:0] SCORE_SELECT = 12'h020;
    localparam bit [AXIL_ADDR_W-1:0] SCORE_DATA = 12'h024;

    // Written before every start, because a reset in the middle of a test clears them
    // With +START_SET_SIZE=N every start loads a random set of N frequencies, written to
    // START_SET before the start, so each hop is drawn from and booked with that set
    task automatic write_random_start_set(int link, output bit [NUM_FREQS-1:0] set);
      int size;
      int order[NUM_FREQS];
      bit [1:0] resp;
      set = '1;
      if (!$value$plusargs("START_SET_SIZE=%d", size)) return;
      foreach (order[i]) order[i] = i;
      order.shuffle();
      set = '0;
      for (int i = 0; i < size && i < NUM_FREQS; i++) set[order[i]] = 1'b1;
      regs.write_start_set(link, set, resp);
      check_resp(resp, "START_SET write");
    endtask

    task enable_quality(int link);
      bit [1:0] resp;
      if (env.reference == null) fail("hop quality check without a reference model");
      env.axil.write(HOPSET_CFG + AXIL_ADDR_W'(4 * link), QUALITY_CFG_WORD, resp);
      check_resp(resp, "HOPSET_CFG write");
      env.axil.write(HOPSET_LEVEL + AXIL_ADDR_W'(4 * link), QUALITY_LEVEL_WORD, resp);
      check_resp(resp, "HOPSET_LEVEL write");
      env.axil.write(HOPSET_RETURN + AXIL_ADDR_W'(4 * link), QUALITY_RETURN_WORD, resp);
      check_resp(resp, "HOPSET_RETURN write");
      if (env.reference != null)
        env.reference.set_quality_config(link, QUALITY_CFG_WORD, QUALITY_LEVEL_WORD,
                                         QUALITY_RETURN_WORD);
    endtask

    // Every link's proposal snapshot and every entry of its table rows against the model, once
    // the last hop ends have reached the table
    task check_quality();
      bit [AXIL_DATA_W-1:0] word;
      bit [1:0] resp;
      int hop_ends;
      int booked;
      int changes;
      int mismatches;
      if (env.reference == null) return;
      env.wait_cycles(200);
      hop_ends = 0;
      booked = 0;
      changes = 0;
      mismatches = 0;
      for (int link = 0; link < cfg.num_links; link++) begin
        foreach (env.reference.quality_updates[link][i]) begin
          hop_ends++;
          if (env.reference.quality_updates[link][i].booked) booked++;
          if (env.reference.quality_updates[link][i].changed) changes++;
        end
        for (int high = 0; high < 2; high++) begin
          bit [AXIL_ADDR_W-1:0] addr;
          bit [AXIL_DATA_W-1:0] expected;
          addr = (high ? PROPOSAL_HI : PROPOSAL_LO) + AXIL_ADDR_W'(4 * link);
          env.axil.read(addr, word, resp);
          check_resp(resp, "PROPOSAL read");
          expected = env.reference.proposal_read(link, high[0]);
          if (word !== expected) begin
            mismatches++;
            fail($sformatf("link %0d: PROPOSAL_%s reads %h, the model gives %h", link,
                           high ? "HI" : "LO", word, expected));
          end
        end
        for (int freq = 0; freq < NUM_FREQS; freq++) begin
          env.axil.write(SCORE_SELECT, {18'h0, 6'(freq), 3'h0, 5'(link)}, resp);
          check_resp(resp, "SCORE_SELECT write");
          env.axil.read(SCORE_DATA, word, resp);
          check_resp(resp, "SCORE_DATA read");
          if (word !== env.reference.score_word(link, freq)) begin
            mismatches++;
            if (mismatches <= 10)
              fail($sformatf("link %0d frequency %0d: SCORE_DATA reads %h, the model gives %h",
                             link, freq, word, env.reference.score_word(link, freq)));
          end
        end
      end
      $display("[test] hop quality: %0d hop ends in the model, %0d booked, %0d changed a proposal, %0d mismatches in %0d words",
               hop_ends, booked, changes, mismatches, cfg.num_links * (NUM_FREQS + 2));
      if (booked == 0) fail("hop quality: no hop was booked, so the comparison shows nothing");
      if (mismatches > 10) fail($sformatf("hop quality: %0d mismatches in all", mismatches));
    endtask

    static function string end_text(int freq, bit quality_en, int err_sum, int clean_count,
                                    int burst_count, bit acq_miss, bit quiet, bit warm);
      return $sformatf("frequency %0d, en %0b, err_sum %0d, clean %0d, burst %0d, miss %0b, quiet %0b, warm %0b",
                       freq, quality_en, err_sum, clean_count, burst_count, acq_miss, quiet, warm);
    endfunction

    // Every hop whose last packet came out ends once, with its own frequency and badness inputs.
    // The order of the hop ends is not compared, only the set.
    task check_bookings(int link);
      string expected[$];
      string seen[$];
      int whole_hops;
      int missing;
      int extra;
      if (blx_probe_pkg::quality_probes != 1) begin
        fail("the quality table probe is not bound");
        return;
      end
      foreach (env.reference.quality_ends[link][i]) begin
        blx_ref_hop_end_t hop;
        hop = env.reference.quality_ends[link][i];
        expected.push_back(end_text(hop.freq, hop.cfg.quality_en, hop.err_sum, hop.clean_count,
                                    hop.burst_count, hop.acq_miss, hop.quiet, hop.warm));
      end
      foreach (blx_probe_pkg::hop_ends[i]) begin
        blx_probe_pkg::blx_probe_hop_end_t hop;
        hop = blx_probe_pkg::hop_ends[i];
        if (hop.link != link) continue;
        seen.push_back(end_text(hop.freq, hop.quality_en, hop.err_sum, hop.clean_count,
                                hop.burst_count, hop.acq_miss, hop.quiet, hop.warm));
      end
      whole_hops = 0;
      foreach (env.scoreboard.log[link][p])
      if (int'(env.scoreboard.log[link][p].user.symbol) == NUM_DATA_SYMBOLS - 1) whole_hops++;
      $display("[test] link %0d: %0d hops ended at the table, %0d in the model, %0d last packets out",
               link, seen.size(), expected.size(), whole_hops);
      if (expected.size() != whole_hops)
        fail($sformatf("the model ended %0d hops for %0d last packets", expected.size(),
                       whole_hops));
      if (seen.size() != whole_hops)
        fail($sformatf("link %0d: %0d hop ends at the quality table for %0d hops", link,
                       seen.size(), whole_hops));

      missing = 0;
      foreach (expected[i]) begin
        int found[$];
        found = seen.find_first_index(x) with (x == expected[i]);
        if (found.size() == 0) begin
          missing++;
          fail($sformatf("link %0d: no hop end with %s", link, expected[i]));
        end else seen.delete(found[0]);
      end
      extra = seen.size();
      foreach (seen[i]) fail($sformatf("link %0d: hop end of no hop: %s", link, seen[i]));
      if (missing == 0 && extra == 0)
        $display("[test] link %0d: every hop ended once with its own frequency and inputs", link);
    endtask

    // Start with the boundary a few samples ahead. Start copies the shadow settings into the
    // first hop, so the search threshold is written first.
    task start_link(int link, int planned);
      start_link_with(link, planned, 1'b0, '0, '0, '0, '0);
    endtask

    // Start with given boundaries, hop counter and seed, or with fresh ones
    task start_link_with(int link, int planned, bit given, bit [COUNT_W-1:0] boundary_a,
                         bit [COUNT_W-1:0] boundary_b, bit [HOP_W-1:0] start_hop,
                         bit [SEED_W-1:0] start_seed);
      blx_link_tx tx;
      bit [1:0] resp;
      bit [AXIL_DATA_W-1:0] status;
      bit [COUNT_W-1:0] boundary[MAX_ANTENNAS];
      bit [HOP_W-1:0] hop;
      bit [SEED_W-1:0] seed;
      bit [NUM_FREQS-1:0] start_set;
      blx_link_cfg_t settings;
      tx = env.links[link];
      settings = tx.cfg_shadow;
      settings.acq_threshold = 8'(cfg.acq_threshold);
      write_shadow(link, settings);
      if ($test$plusargs("QUALITY_CHECK")) enable_quality(link);
      regs.read_status(link, status, resp);
      check_resp(resp, "STATUS read");
      if (!status[regs.STATUS_IDLE]) fail($sformatf("link %0d is not idle before its start", link));
      if (given) begin
        hop = start_hop;
        seed = start_seed;
        boundary[0] = boundary_a;
        boundary[cfg.num_antennas-1] = boundary_b;
      end else begin
        draw_start();
        hop  = start_draw.hop;
        seed = start_draw.seed;
        for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
        boundary[antenna] = env.samples.count[tx.stream(antenna)] + regs.start_margin();
      end
      write_random_start_set(link, start_set);
      tx.start(boundary[0], boundary[cfg.num_antennas-1], hop, seed, planned, start_set);
      env.rf.session_started(link, seed, hop, start_set);
      env.scoreboard.session_started(link);
      regs.start(link, boundary[0], boundary[cfg.num_antennas-1], hop, seed, resp);
      check_resp(resp, "start command");
      if (env.reference != null) begin
        blx_cmd_t command;
        command = '0;
        command.link = LINK_W'(link);
        command.cmd = CMD_START;
        command.boundary_a = boundary[0];
        command.boundary_b = boundary[cfg.num_antennas-1];
        command.hop = hop;
        command.seed = seed;
        env.reference.command(command, start_set);
      end
      regs.read_status(link, status, resp);
      if (status[regs.STATUS_IDLE]) fail($sformatf("link %0d still idle after its start", link));
      $display("[test] link %0d started, boundary %0d, hop %0d, seed %h", link, boundary[0], hop,
               seed);
    endtask

    // The reference model takes tracking from its own per-stream settings at a link's first job
    // of a hop, so they are given to it with the register write. Tests switch tracking only
    // before a link's start, where both take it from the link's first hop on.
    function void follow_tracking(int link, blx_link_cfg_t settings);
      if (env.reference == null) return;
      for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
        blx_ref_ddt_stream stream;
        stream = env.reference.eq_state[link*cfg.num_antennas+antenna].track;
        stream.shadow_enable = settings.track_en;
        stream.shadow_shift = int'(settings.track_shift);
      end
    endfunction

    // The hooks hand each word to the transmitter and the model in the write's own cycle.
    // ERASE_CFG is written only when its fields change, so a test that leaves erasure alone
    // makes the same accesses as before the feature.
    task write_shadow(int link, blx_link_cfg_t settings);
      bit [1:0] resp;
      blx_settings_hook cfg_hook;
      blx_settings_hook gain_hook;
      blx_settings_hook erase_hook;
      if (cfg.erase_on) settings.erase_en = 1'b1;
      if (cfg.track_links[link]) begin
        settings.track_en = 1'b1;
        settings.track_shift = TRACK_SHIFT_W'(cfg.track_shift);
        follow_tracking(link, settings);
      end
      if (regs.erase_word(settings) != regs.erase_word(env.links[link].cfg_shadow)) begin
        erase_hook = new(env, link, blx_settings_hook::ERASE_PART, settings);
        regs.write_erase_cfg(link, settings, resp, erase_hook);
        check_resp(resp, "erasure settings write");
      end
      cfg_hook  = new(env, link, blx_settings_hook::CFG_PART, settings);
      gain_hook = new(env, link, blx_settings_hook::GAIN_PART, settings);
      regs.write_link_cfg(link, settings, resp, cfg_hook, gain_hook);
      check_resp(resp, "shadow write");
    endtask

    // CFG_ACTIVE around a hop's apply point: the old set up to the apply sample, the new one
    // from a few cycles after it. Reads that land in between decide nothing.
    task check_active(int link, int hop_index, bit [AXIL_DATA_W-1:0] old_word,
                      bit [AXIL_DATA_W-1:0] new_word);
      check_active_at(regs.link_reg(link, regs.CFG_ACTIVE), "CFG_ACTIVE", link, hop_index, old_word,
                      new_word);
    endtask

    task check_active_at(bit [AXIL_ADDR_W-1:0] addr, string name, int link, int hop_index,
                         bit [AXIL_DATA_W-1:0] old_word, bit [AXIL_DATA_W-1:0] new_word);
      bit [AXIL_DATA_W-1:0] word;
      bit [1:0] resp;
      longint read_cycle;
      longint apply_cycle;
      blx_tx_hop hop;
      hop = env.links[link].hops[hop_index];
      env.axil.read_at(addr, word, resp, read_cycle);
      check_resp(resp, {name, " read"});
      apply_cycle =
          env.samples.cycle_of(env.links[link].stream(0), hop.slot.count_at(hop.slot.apply_pos()));
      if (apply_cycle < 0 || read_cycle <= apply_cycle) begin
        conclusive++;
        if (word != old_word)
          fail($sformatf(
               "hop %0d: %s reads %h before the apply point, expected %h",
               hop.slot.hop,
               name,
               word,
               old_word
               ));
      end else if (read_cycle > apply_cycle + APPLY_ALLOWANCE) begin
        conclusive++;
        if (word != new_word)
          fail($sformatf(
               "hop %0d: %s reads %h after the apply point, expected %h",
               hop.slot.hop,
               name,
               word,
               new_word
               ));
      end
    endtask

    task finish();
      int total;
      if ($test$plusargs("QUALITY_CHECK")) check_quality();
      env.report();
      check_reset_ports();
      check_sched_waits();
      total = env.total_errors() + errors;
      if (total == 0) $display("TEST PASSED");
      else $error("TEST FAILED with %0d errors", total);
    endtask

    // The reset port checker must be bound and must have seen the power-on reset
    function void check_reset_ports();
      $display("[test] reset port checker: %0d clock edges and %0d falls of rst_n in reset",
               blx_probe_pkg::reset_port_edges, blx_probe_pkg::reset_port_falls);
      if (blx_probe_pkg::reset_port_checkers != 1)
        fail($sformatf("%0d reset port checkers bound", blx_probe_pkg::reset_port_checkers));
      if (blx_probe_pkg::reset_port_edges < 1 || blx_probe_pkg::reset_port_falls < 1 + env.resets)
        fail("the reset port checker missed a reset");
    endfunction

    // Longest waits the admission monitor measured at the scheduler's ports over the whole run.
    // The synthesized netlist has no scheduler to bind it to.
    function void check_sched_waits();
`ifdef BLX_NETLIST_ANTENNAS
      $display("[test] scheduler waits not measured on the netlist");
`else
      if (blx_probe_pkg::credit_monitors != 1) begin
        fail("the admission monitor is not bound, so the scheduler waits are not measured");
        return;
      end
      $display("[test] longest FFT wait %0d cycles (bound %0d at that wait, %0d with E = 0), least margin %0d cycles (a wait of %0d), over %0d waits",
               blx_probe_pkg::fft_wait_longest, blx_probe_pkg::fft_wait_longest_bound,
               blx_probe_pkg::fft_wait_plain_bound,
               blx_probe_pkg::fft_wait_margin, blx_probe_pkg::fft_wait_margin_wait,
               blx_probe_pkg::fft_waits_measured);
      $display("[test] longest search wait %0d cycles (bound %0d) over %0d searches",
               blx_probe_pkg::search_wait_longest, blx_probe_pkg::search_wait_bound,
               blx_probe_pkg::search_waits_measured);
      foreach (blx_probe_pkg::wait_text[i])
        $display("[test] wait: %s", blx_probe_pkg::wait_text[i]);
      if (blx_probe_pkg::wait_violations > 0)
        fail($sformatf("%0d scheduler waits over the scheduler section's bounds",
                       blx_probe_pkg::wait_violations));
`endif
    endfunction

    virtual task run();
      cfg.show();
      case (cfg.test_name)
        "e2e": test_e2e();
        "latency": test_latency();
        "retune_late": test_retune_late();
        "reset": test_reset();
        "shadow": test_shadow();
        "multi": test_multi();
        "smooth": test_smooth();
        "evm", "pilot_null", "smooth_cold": blx_quality_test::run_in(env, errors);
        "blend": blx_blend_test::run_in(env, errors);
        "erase_clean", "erase_tone", "erase_burst", "erase_enable", "erase_load":
        blx_erasure_test::run_in(env, errors);
        "acq_multipath", "acq_cfo": blx_acq_test::run_in(env, errors);
        "track_evm", "track_breaks": blx_tracking_test::run_in(env, errors);
        "hopset_edges", "hopset_restart", "hopset_spread", "hopset_interferer", "hopset_return",
            "hopset_load":
        blx_hopset_test::run_in(env, errors);
        "restart_epoch", "stop_edges", "stop_apply_gather", "stop_cold_edge":
        blx_restart_test::run_in(env, errors);
        "hopset_stall", "fast_input", "fast_input_wait", "run_count", "lost_symbols":
        blx_stall_test::run_in(env, errors);
        default: $fatal(1, "unknown test %s", cfg.test_name);
      endcase
      finish();
    endtask

    // Several hops of one link, the modulation written mid-hop at random
    task test_e2e();
      int link;
      blx_link_cfg_t settings;
      link = cfg.run_links[0];
      bring_up();
      write_shadow(link, draw_modulation(link));
      start_link(link, cfg.hops);
      change_every_hop(link, 1'b1);
      env.drain(4000);
    endtask

    // Named through a string variable, because a conditional of two literals is padded to the
    // longer one when Verilator formats it
    static function string modulation_name(bit mod16);
      string name;
      if (mod16) name = "16-QAM";
      else name = "QPSK";
      return name;
    endfunction

    // Every link of the range alone in turn, for HOPS hops each. The full hops of the range draw
    // every timing offset from -16 to +16 in both modulations, and each sample of the link is
    // delayed by 0 to 4 cycles at random, so the closing samples fall at every distance from the
    // FFT's idle offers. Each data symbol's latency is reported by modulation, symbol, offset
    // and offer phase, together with the time from the FFT core's last bin to the last LLR beat.
    task test_latency();
      localparam int JITTER_MAX = 4;
      localparam int QUIET_CYCLES = 100;
      int first_link;
      int last_link;
      int links[$];
      int plan_offset[$];
      bit plan_mod[$];
      int full_hops;
      int spacing;
      blx_llr_packet outputs[$];
      int latency_lo[string];
      int latency_hi[string];
      int latency_count[string];
      int seen_pair[int];
      int worst;
      int worst_link;
      string worst_text;
      int core_lo;
      int core_hi;
      int core_jobs;

      first_link = 0;
      last_link  = cfg.num_links - 1;
      worst_link = -1;
      void'($value$plusargs("LINK_FIRST=%d", first_link));
      void'($value$plusargs("LINK_LAST=%d", last_link));
      for (int link = first_link; link <= last_link && link < cfg.num_links; link++)
        links.push_back(link);
      full_hops = links.size() * (cfg.hops - 1);
      if (full_hops < 2 * (2 * MAX_OFFSET + 1))
        $fatal(1, "%0d full hops cannot hold the %0d offset and modulation pairs", full_hops,
               2 * (2 * MAX_OFFSET + 1));

      // Every offset in both modulations once on a full hop, the rest drawn at random
      begin
        int pair_offset[$];
        bit pair_mod[$];
        for (int offset = -MAX_OFFSET; offset <= MAX_OFFSET; offset++)
          for (int mod16 = 0; mod16 < 2; mod16++) begin
            pair_offset.push_back(offset);
            pair_mod.push_back(1'(mod16));
          end
        while (pair_offset.size() < full_hops) begin
          pair_offset.push_back($urandom_range(2 * MAX_OFFSET, 0) - MAX_OFFSET);
          pair_mod.push_back(1'($urandom()));
        end
        for (int n = 0; n < links.size() * cfg.hops; n++) begin
          if (n % cfg.hops == cfg.hops - 1) begin
            plan_offset.push_back($urandom_range(2 * MAX_OFFSET, 0) - MAX_OFFSET);
            plan_mod.push_back(1'($urandom()));
          end else begin
            int pick;
            pick = $urandom_range(pair_offset.size() - 1, 0);
            plan_offset.push_back(pair_offset[pick]);
            plan_mod.push_back(pair_mod[pick]);
            pair_offset.delete(pick);
            pair_mod.delete(pick);
          end
        end
      end

      bring_up();
      if (blx_probe_pkg::sched_probes != 1 || blx_probe_pkg::core_probes != 1 ||
          blx_probe_pkg::demap_probes != 1)
        $fatal(1, "the scheduler, FFT core and demapper probes are not bound");
      blx_probe_pkg::clear();
      env.scoreboard.record = 1;

      // Spacing of the idle FFT's offers
      env.wait_cycles(QUIET_CYCLES);
      spacing = 0;
      for (int i = 1; i < blx_probe_pkg::recent_offers.size(); i++) begin
        int gap;
        gap = int'(blx_probe_pkg::recent_offers[i] - blx_probe_pkg::recent_offers[i-1]);
        if (spacing != 0 && gap != spacing) fail($sformatf("idle offers %0d and %0d cycles apart",
                                                           spacing, gap));
        spacing = gap;
      end
      $display("[test] the idle FFT offers a job every %0d cycles", spacing);
      if (spacing == 0) fail("the idle FFT made no offers");

      foreach (links[i]) begin
        int link;
        blx_link_tx tx;
        int phase_of[MAX_ANTENNAS][bit [COUNT_W-1:0]];
        bit [COUNT_W-1:0] next[MAX_ANTENNAS];
        bit [COUNT_W-1:0] seen[MAX_ANTENNAS];
        int written;
        int settled;
        link = links[i];
        tx = env.links[link];
        tx.offset_force.delete();
        for (int h = 0; h < cfg.hops; h++) tx.offset_force[h] = plan_offset[i*cfg.hops+h];
        tx.cfg_shadow.mod16 = plan_mod[i*cfg.hops];
        start_link(link, cfg.hops);

        // Each cycle, the offer phase of every new sample and the jitter, and the next hop's
        // modulation written at position 300. A sample's phase is taken one cycle after it was
        // seen, once the offer probe has had that cycle.
        for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
          phase_of[antenna].delete();
          next[antenna] = env.samples.count[tx.stream(antenna)];
          seen[antenna] = next[antenna];
        end
        written = 0;
        settled = 0;
        while (settled < 2) begin
          env.wait_cycles(1);
          for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
            for (; next[antenna] != seen[antenna]; next[antenna]++)
              phase_of[antenna][next[antenna]] = blx_probe_pkg::offer_phase(
                  env.samples.cycle_of(tx.stream(antenna), next[antenna]));
            for (; seen[antenna] != env.samples.count[tx.stream(antenna)]; seen[antenna]++)
              if (antenna == 0) begin
                real delay;
                delay = real'($urandom_range(JITTER_MAX, 0)) / real'(cfg.period_min);
                for (int other = 0; other < cfg.num_antennas; other++) begin
                  int stream;
                  stream = tx.stream(other);
                  env.samples.tokens[stream] = env.samples.tokens[stream] - delay;
                end
              end
          end
          if (written < cfg.hops - 1 && tx.hops.size() > written &&
              env.position(link, written) >= 300) begin
            blx_link_cfg_t settings;
            settings = tx.cfg_shadow;
            settings.mod16 = plan_mod[i*cfg.hops+written+1];
            write_shadow(link, settings);
            written++;
          end
          if (tx.ended && !tx.sending(0, env.samples.count[tx.stream(0)]) &&
              (cfg.num_antennas == 1 || !tx.sending(1, env.samples.count[tx.stream(1)])))
            settled++;
        end
        env.drain(2000);
        env.scoreboard.end_session(link, 1'b1);
        tx.stop();

        // Latency of every symbol, from the scoreboard's record and the sample accept cycles
        for (int p = 0; p < env.scoreboard.log[link].size(); p++) begin
          blx_llr_packet packet;
          blx_tx_hop hop;
          int symbol;
          int close_pos;
          int latency;
          int phase;
          longint close_cycle;
          string keys[$];
          packet = env.scoreboard.log[link][p];
          outputs.push_back(packet);
          symbol = int'(packet.user.symbol);
          hop = tx.find_hop(packet.user.hop);
          if (hop == null || packet.user.dropped) begin
            fail($sformatf("lone link: %s", packet.describe()));
            continue;
          end
          close_pos = DATA0_LAST_POS + SYMBOL_LEN * symbol +
              (packet.user.acq_miss ? 0 : tx.receiver_offset(hop));
          close_cycle = env.scoreboard.reach_cycle(tx, hop, close_pos);
          latency = int'(packet.last_cycle - close_cycle);
          phase = -1;
          for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
            bit [COUNT_W-1:0] count;
            count = hop.slot.count_at(close_pos) + tx.delta[antenna];
            if (env.samples.cycle_of(tx.stream(antenna), count) == close_cycle &&
                phase_of[antenna].exists(count))
              phase = phase_of[antenna][count];
          end
          // The FFT must have been idle, offering every few cycles, when the symbol closed
          if (phase < 0 || phase > spacing) begin
            fail($sformatf("%s: closed %0d cycles after the last offer", packet.describe(), phase));
            continue;
          end
          phase = phase % spacing;
          keys.push_back("all");
          keys.push_back(modulation_name(packet.user.mod16));
          keys.push_back($sformatf("%s phase %0d", modulation_name(packet.user.mod16), phase));
          if (symbol == 0) keys.push_back($sformatf("symbol 0 phase %0d", phase));
          if (symbol == NUM_DATA_SYMBOLS - 1)
            keys.push_back($sformatf("symbol 13 phase %0d", phase));
          if (!packet.user.acq_miss) begin
            keys.push_back($sformatf("offset %0d", hop.offset));
            if (symbol == NUM_DATA_SYMBOLS - 1)
              seen_pair[2*(hop.offset+MAX_OFFSET)+int'(packet.user.mod16)]++;
          end
          foreach (keys[k]) begin
            if (!latency_count.exists(keys[k]) || latency < latency_lo[keys[k]])
              latency_lo[keys[k]] = latency;
            if (!latency_count.exists(keys[k]) || latency > latency_hi[keys[k]])
              latency_hi[keys[k]] = latency;
            latency_count[keys[k]]++;
          end
          if (worst_link < 0 || latency > worst) begin
            worst = latency;
            worst_link = link;
            worst_text = $sformatf("%s, offset %0d, phase %0d", packet.describe(), hop.offset, phase);
          end
        end
        env.scoreboard.log[link].delete();
      end

      // The FFT core's last bin of each job against the job's last LLR beat
      core_lo = 1 << 30;
      core_hi = 0;
      core_jobs = 0;
      if (blx_probe_pkg::llr_last_beats.size() != outputs.size())
        fail($sformatf("the demapper probe saw %0d last beats, the LLR port %0d packets",
                       blx_probe_pkg::llr_last_beats.size(), outputs.size()));
      if (blx_probe_pkg::core_runs.size() != outputs.size())
        fail($sformatf("the FFT core gave %0d runs of bins for %0d packets",
                       blx_probe_pkg::core_runs.size(), outputs.size()));
      for (int p = 0; p < outputs.size() && p < blx_probe_pkg::llr_last_beats.size() &&
           p < blx_probe_pkg::core_runs.size(); p++) begin
        int figure;
        if (blx_probe_pkg::llr_last_beats[p] != outputs[p].last_cycle)
          fail($sformatf("%s: last beat in cycle %0d at the port, %0d at the demapper",
                         outputs[p].describe(), outputs[p].last_cycle,
                         blx_probe_pkg::llr_last_beats[p]));
        if (blx_probe_pkg::core_runs[p].length != FFT_LEN * cfg.num_antennas)
          fail($sformatf("FFT core run of %0d bins for %s", blx_probe_pkg::core_runs[p].length,
                         outputs[p].describe()));
        figure = int'(outputs[p].last_cycle - blx_probe_pkg::core_runs[p].cycle);
        if (figure <= 0 || (p > 0 && blx_probe_pkg::core_runs[p].cycle <= outputs[p-1].last_cycle))
          fail($sformatf("FFT core run ending in cycle %0d does not belong to %s",
                         blx_probe_pkg::core_runs[p].cycle, outputs[p].describe()));
        if (figure < core_lo) core_lo = figure;
        if (figure > core_hi) core_hi = figure;
        core_jobs++;
      end

      // Report, and the sweep must have reached every case
      foreach (latency_count[key])
        $display("[test] latency, %s: min %0d, max %0d over %0d symbols", key, latency_lo[key],
                 latency_hi[key], latency_count[key]);
      $display("[test] lone-link latency over links %0d to %0d: min %0d, max %0d cycles, worst %s",
               first_link, links[$], latency_lo["all"], worst, worst_text);
      $display("[test] FFT core last bin to last LLR beat: min %0d, max %0d cycles over %0d jobs",
               core_lo, core_hi, core_jobs);
      for (int offset = -MAX_OFFSET; offset <= MAX_OFFSET; offset++)
        for (int mod16 = 0; mod16 < 2; mod16++)
          if (!seen_pair.exists(2 * (offset + MAX_OFFSET) + mod16))
            fail($sformatf("no hop acquired with offset %0d in %s", offset,
                           modulation_name(1'(mod16))));
      for (int phase = 0; phase < spacing; phase++) begin
        string names[4];
        names = '{$sformatf("QPSK phase %0d", phase), $sformatf("16-QAM phase %0d", phase),
                  $sformatf("symbol 0 phase %0d", phase), $sformatf("symbol 13 phase %0d", phase)};
        foreach (names[n])
          if (!latency_count.exists(names[n])) fail($sformatf("no data symbol with %s", names[n]));
      end
      if (latency_count.exists("all") && latency_hi["all"] > cfg.latency_max)
        fail($sformatf("latency up to %0d cycles, over %0d", latency_hi["all"], cfg.latency_max));
    endtask

    // The RF model holds the third hop's request until the link has sent 120 more samples
    task test_retune_late();
      int link;
      int late;
      bit [1:0] resp;
      bit [AXIL_DATA_W-1:0] word;
      blx_tx_hop held;
      longint early_cycle;
      link = cfg.run_links[0];
      env.rf.hold_link = link;
      env.rf.hold_index = 2;
      env.rf.hold_samples = 120;
      bring_up();
      env.axil.write(regs.link_reg(link, regs.IRQ_ENABLE), 32'(1 << regs.IRQ_RETUNE_LATE), resp);
      check_resp(resp, "IRQ_ENABLE write");
      start_link(link, cfg.hops);
      env.drain(4000);

      held = env.links[link].hops[2];
      if (env.rf.late_count[link] != 1)
        fail($sformatf(
             "the RF model saw %0d late requests, the test made one", env.rf.late_count[link]));
      if (!held.request_seen || !held.accepted) fail("the held request never went through");
      regs.read_late_count(link, late, resp);
      check_resp(resp, "EVENT_COUNT read");
      if (late != env.rf.late_count[link])
        fail($sformatf(
             "late counter reads %0d, the RF model counted %0d", late, env.rf.late_count[link]));

      // The interrupt rises once the request is 40 samples old, and never before
      early_cycle = env.samples.cycle_of(env.links[link].stream(0),
                                         COUNT_W'(held.pending_count + RETUNE_LATE_SAMPLES - 2));
      if (env.irq_first_high < 0) fail("irq never rose for the late retune");
      else if (early_cycle < 0 || env.irq_first_high <= early_cycle)
        fail($sformatf(
             "irq rose in cycle %0d, before the request was 40 samples old (cycle %0d)",
             env.irq_first_high,
             early_cycle
             ));
      else if (env.irq_first_high > held.accept_cycle)
        fail("irq rose only after the held request was accepted");
      env.axil.read(regs.link_reg(link, regs.IRQ_STATUS), word, resp);
      if (!word[regs.IRQ_RETUNE_LATE]) fail($sformatf("IRQ_STATUS reads %h", word));
      expect_read(regs.IRQ_SUMMARY, 32'(1) << link, "IRQ_SUMMARY");
      env.axil.write(regs.link_reg(link, regs.IRQ_STATUS), 32'(1 << regs.IRQ_RETUNE_LATE), resp);
      check_resp(resp, "IRQ_STATUS clear");
      env.wait_cycles(3);
      if (env.ctrl_vif.irq !== 1'b0) fail("irq still high after the cause was cleared");
      expect_read(regs.IRQ_SUMMARY, 32'h0, "IRQ_SUMMARY after clear");
    endtask

    // Reset in mid-traffic with accesses waiting at every port as it ends, then a restart
    task test_reset();
      int link;
      bit [1:0] write_resp;
      bit [1:0] read_resp;
      bit [AXIL_DATA_W-1:0] read_data;
      bit [AXIL_ADDR_W-1:0] probe_addr;
      bit [AXIL_DATA_W-1:0] probe_data;
      bit [AXIL_DATA_W-1:0] count_word;
      bit [COUNT_W-1:0] count_before;
      blx_link_cfg_t settings;
      longint release_cycle;
      longint first_sample;
      link = cfg.run_links[0];
      bring_up();
      start_link(link, cfg.hops);
      env.wait_position(link, 0, 200);
      settings = env.links[link].cfg_shadow;
      settings.mod16 = 1'b1;
      write_shadow(link, settings);
      if (!landing.randomize() with {position inside {[140 : 420]};}) $fatal(1, "no reset position");
      env.wait_position(link, 1, landing.position);

      regs.reset_probe(link, probe_addr, probe_data);
      if (!env.reset_draw.randomize()) $fatal(1, "no reset timing");
      env.apply_reset(env.reset_draw.low_cycles);
      release_cycle = env.cycle;
      fork
        env.axil.write(probe_addr, probe_data, write_resp);
        env.axil.read(regs.id_addr(), read_data, read_resp);
      join
      check_resp(write_resp, "write waiting at reset release");
      check_resp(read_resp, "read waiting at reset release");
      if (read_data != regs.id_value())
        fail($sformatf("read waiting at reset release returned %h", read_data));
      regs.check_probe(link, probe_addr, probe_data, errors);

      first_sample = -1;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        longint cycle;
        cycle = env.samples.cycle_of(s, '0);
        if (cycle >= 0 && (first_sample < 0 || cycle < first_sample)) first_sample = cycle;
      end
      $display(
          "[test] after release: sample TREADY in cycle %0d, AWREADY %0d, WREADY %0d, ARREADY %0d",
          env.first_sample_ready, env.first_awready, env.first_wready, env.first_arready);
      if (env.first_sample_ready != env.READY_CYCLE)
        fail($sformatf(
             "sample TREADY first high in cycle %0d after release, not %0d",
             env.first_sample_ready,
             env.READY_CYCLE
             ));
      if (first_sample < 0 || first_sample - release_cycle != env.READY_CYCLE)
        fail($sformatf(
             "first sample after release accepted in cycle %0d", first_sample - release_cycle));
      if (env.first_awready == env.first_sample_ready) env.coverage.first_cycle_accesses++;
      if (env.first_arready == env.first_sample_ready) env.coverage.first_cycle_accesses++;
      if (env.first_awready != env.READY_CYCLE || env.first_wready != env.READY_CYCLE ||
          env.first_arready != env.READY_CYCLE)
        fail("a register access waiting at release was not taken in the first accepting cycle");

      // Counts start again from zero
      count_before = env.samples.count[env.links[link].stream(0)];
      env.axil.read(regs.SAMPLE_COUNT + AXIL_ADDR_W'(4 * env.links[link].stream(0)), count_word,
                    read_resp);
      check_resp(read_resp, "SAMPLE_COUNT read");
      if (count_word < count_before || count_word > env.samples.count[env.links[link].stream(0)])
        fail($sformatf(
             "SAMPLE_COUNT reads %0d, the stream had %0d to %0d samples",
             count_word,
             count_before,
             env.samples.count[env.links[link].stream(
                 0
             )]
             ));
      expect_read(regs.link_reg(link, regs.CFG_ACTIVE), regs.cfg_word(link_cfg_reset()),
                  "CFG_ACTIVE after reset");

      start_link(link, cfg.hops);
      change_every_hop(link, 1'b0);
      env.drain(4000);
    endtask

    // Modulation and smoothing written early, in the middle and late in a hop, with CFG_ACTIVE
    // read on both sides of every apply point
    task test_shadow();
      int link;
      blx_link_cfg_t settings;
      link = cfg.run_links[0];
      bring_up();
      start_link(link, cfg.hops);
      for (int h = 0; h < cfg.hops - 1; h++) begin
        bit [AXIL_DATA_W-1:0] old_word;
        int apply_pos;
        settings_draw.follow(env.links[link].cfg_shadow);
        settings_draw.keep_mod = 0;
        settings_draw.keep_smoothing = !cfg.toggle_smoothing;
        if (!settings_draw.randomize() with {
              mod16 != now_mod16;
              !keep_smoothing -> smooth_en != now_smooth_en;
            })
          $fatal(1, "no shadow settings");
        settings = settings_draw.value();
        if (!landing.randomize() with {
              local::h % 3 == 0 -> position inside {[42 : 60]};
              local::h % 3 == 1 -> position inside {[200 : 400]};
              local::h % 3 == 2 -> position inside {[600 : 625]};
            })
          $fatal(1, "no shadow write position");
        env.wait_position(link, h, landing.position);
        old_word = regs.cfg_word(env.links[link].hops[h].cfg);
        write_shadow(link, settings);
        env.coverage.sample_shadow(env.links[link].hops[h].slot.apply_pos() - env.position(link, h
                                   ));
        check_active(link, h, old_word, regs.cfg_word(settings));
        env.wait_position(link, h, 630);
        apply_pos = env.links[link].hops[h].slot.apply_pos();
        env.wait_position(link, h, apply_pos - 2);
        check_active(link, h, old_word, regs.cfg_word(settings));
        env.wait_position(link, h, apply_pos);
        env.wait_cycles(APPLY_ALLOWANCE + 1);
        check_active(link, h, old_word, regs.cfg_word(settings));
      end
      env.drain(4000);
      $display("[test] %0d conclusive CFG_ACTIVE reads", conclusive);
      if (conclusive < 2 * (cfg.hops - 1))
        fail("too few CFG_ACTIVE reads fell clear of an apply point");
    endtask

    // 16-QAM with the heaviest smoothing the tests use, from the first hop on
    task test_smooth();
      int link;
      int shift;
      blx_link_cfg_t settings;
      link  = cfg.run_links[0];
      shift = 4;
      void'($value$plusargs("SMOOTH_SHIFT=%d", shift));
      bring_up();
      settings = env.links[link].cfg_shadow;
      settings.mod16 = 1'b1;
      settings.smooth_en = shift > 0;
      settings.smooth_shift = 3'(shift);
      write_shadow(link, settings);
      start_link(link, cfg.hops);
      env.drain(4000);
    endtask

    // Several links started at random points, each changing modulation once per hop
    task test_multi();
      int finished;
      bring_up();
      foreach (cfg.run_links[i]) begin
        start_link(cfg.run_links[i], cfg.hops);
        if (!start_draw.randomize() with {delay_cycles >= 100;}) $fatal(1, "no start delay");
        env.wait_cycles(start_draw.delay_cycles);
      end
      finished = 0;
      foreach (cfg.run_links[i]) begin
        automatic int link = cfg.run_links[i];
        fork
          begin
            change_every_hop(link, 1'b0);
            finished++;
          end
        join_none
      end
      while (finished < cfg.run_links.size()) env.wait_cycles(1);
      env.drain(4000);
    endtask

    // A modulation write in the middle of every hop but the last, skipping hops already past
    task change_every_hop(int link, bit first_is_qam);
      blx_link_cfg_t settings;
      for (int h = 0; h < cfg.hops - 1; h++) begin
        int pos;
        if (!landing.randomize() with {position inside {[150 : 450]};}) $fatal(1, "no position");
        pos = landing.position;
        if (env.links[link].hops.size() > h + 1) continue;
        if (env.links[link].hops.size() == h + 1 && env.position(link, h) >= pos) continue;
        env.wait_position(link, h, pos);
        settings_draw.follow(env.links[link].cfg_shadow);
        settings_draw.keep_mod = 0;
        if (!settings_draw.randomize() with {local::h == 0 && local::first_is_qam -> mod16 == 1;})
          $fatal(1, "no modulation");
        write_shadow(link, settings_draw.value());
      end
    endtask
  endclass

  `include "blx_top_load_tests.svh"
  `include "blx_top_quality_tests.svh"
  `include "blx_top_blend_tests.svh"
  `include "blx_top_erasure_tests.svh"
  `include "blx_top_tracking_tests.svh"
  `include "blx_top_acq_tests.svh"
  `include "blx_top_corner_tests.svh"
  `include "blx_top_random_tests.svh"
  `include "blx_top_hopset_tests.svh"
  `include "blx_top_hopset_quality_tests.svh"
  `include "blx_top_restart_tests.svh"
  `include "blx_top_stall_tests.svh"
endpackage
