// Corner cases of the requirements at the top level, each with a direct check
class blx_corner_test extends blx_load_test;
  localparam int SETTLE_CYCLES = 16;
  localparam int APPLY_AFTER_ACCEPT = 5;

  // Set while the outputs must stay quiet after a reset, until the test starts a link
  bit quiet_outputs;

  // Where a link CFG write lands against that link's apply strobe
  int write_offset;
  covergroup shadow_edge_cg;
    cp_offset: coverpoint write_offset {
      bins in_apply_cycle = {0};
      bins cycle_before = {-1};
    }
  endgroup

  function new(blx_env env);
    super.new(env);
    shadow_edge_cg = new();
  endfunction

  virtual task run();
    case (cfg.test_name)
      "hop_in_flight", "shadow_edge", "skew_one", "reset_access", "reset_glitch": begin
        cfg.show();
        case (cfg.test_name)
          "hop_in_flight": test_hop_in_flight();
          "shadow_edge": test_shadow_edge();
          "reset_access": test_reset_access();
          "reset_glitch": test_reset_glitch();
          default: test_skew_one();
        endcase
        finish();
      end
      default: super.run();
    endcase
  endtask

  // Bring-up with the probes checked and their records cleared
  task bring_up_probed();
    bring_up();
    if (blx_probe_pkg::sched_probes != 1 || blx_probe_pkg::hop_probes != 1 ||
        blx_probe_pkg::regfile_probes != 1)
      $fatal(1, "the scheduler, hop sequencer and register file probes are not bound");
    blx_probe_pkg::clear();
    env.scoreboard.record = 1;
  endtask

  // Packets of one hop of a link, from the scoreboard's record
  function void hop_packets(int link, bit [HOP_W-1:0] hop, output blx_llr_packet found[$]);
    found.delete();
    for (int p = 0; p < env.scoreboard.log[link].size(); p++)
    if (env.scoreboard.log[link][p].user.hop == hop) found.push_back(env.scoreboard.log[link][p]);
  endfunction

  function bit model_agreed(int link);
    blx_link_score state;
    state = env.scoreboard.score[link];
    return state.exact_mismatches == 0 && state.exact_packets == state.packets - state.dropped;
  endfunction

  // Hop-aligned links at the fastest rate, with offsets of -1 and -2 samples, so the apply point
  // follows the close of data symbol 13 by one or two samples while its job runs. The bound
  // probes give the job's grant on sched_trk_job, the link's apply strobe and the job's
  // completion on demap_sched_done. The boundary must fall between the two on some jobs, and
  // each such symbol must come out as the model has it.
  task test_hop_in_flight();
    int cases;
    int late_grants;
    bring_up_probed();
    foreach (cfg.run_links[i]) begin
      int link;
      link = cfg.run_links[i];
      for (int h = 0; h < cfg.hops; h++) env.links[link].offset_force[h] = (i % 2 == 0) ? -1 : -2;
      set_modulation(link, 1'(i % 2));
    end
    start_aligned(cfg.hops);
    env.drain(6000);

    cases = 0;
    late_grants = 0;
    foreach (blx_probe_pkg::jobs[j]) begin
      blx_probe_pkg::blx_probe_job_t job;
      longint done;
      job  = blx_probe_pkg::jobs[j];
      done = -1;
      foreach (blx_probe_pkg::completions[c])
      if (blx_probe_pkg::completions[c].link == job.link &&
          blx_probe_pkg::completions[c].cycle > job.cycle) begin
        done = blx_probe_pkg::completions[c].cycle;
        break;
      end
      if (done < 0) begin
        fail($sformatf("job of link %0d hop %0d symbol %0d never completed", job.link, job.hop,
                       job.symbol));
        continue;
      end
      foreach (blx_probe_pkg::applies[a]) begin
        blx_probe_pkg::blx_probe_event_t apply;
        blx_llr_packet found[$];
        bit seen;
        apply = blx_probe_pkg::applies[a];
        if (apply.link != job.link) continue;
        if (apply.cycle < job.cycle && job.symbol == NUM_DATA_SYMBOLS - 1 &&
            apply.cycle > job.cycle - SLOT_LEN * MIN_CYCLES_PER_SAMPLE / 2)
          late_grants++;
        if (apply.cycle < job.cycle || apply.cycle >= done) continue;
        cases++;
        hop_packets(job.link, job.hop, found);
        seen = 0;
        foreach (found[p])
        if (int'(found[p].user.symbol) == job.symbol && !found[p].user.dropped &&
            found[p].user.mod16 == job.mod16)
          seen = 1;
        $display("[test] link %0d hop %0d symbol %0d: granted in cycle %0d, boundary in %0d, done in %0d",
                 job.link, job.hop, job.symbol, job.cycle, apply.cycle, done);
        if (!seen)
          fail($sformatf("link %0d hop %0d symbol %0d, in flight at the boundary, never came out",
                         job.link, job.hop, job.symbol));
        if (!model_agreed(job.link))
          fail($sformatf("link %0d differs from the model around its in-flight boundary",
                         job.link));
      end
    end
    $display("[test] %0d jobs had their link's hop boundary between grant and completion, %0d last symbols were granted after it",
             cases, late_grants);
    if (cases == 0) fail("no hop boundary fell while its link's job was in flight");
  endtask

  // One link CFG write committed so that the register file's write cycle is the apply cycle
  // itself or the cycle before. The apply cycle follows the apply sample's acceptance by
  // APPLY_AFTER_ACCEPT cycles (ingest and timebase sections). A write handed to the bus driver
  // before cycle n is presented in n and committed in n + 1.
  task write_on_apply(int link, int hop_index, int lead, blx_link_cfg_t settings);
    blx_axil_txn txn;
    blx_axil_txn finished;
    bit [COUNT_W-1:0] apply_count;
    longint accepted;
    longint apply_cycle;
    blx_probe_pkg::blx_probe_write_t write;
    apply_count = tx(link).hops[hop_index].slot.count_at(tx(link).hops[hop_index].slot.apply_pos());
    accepted = -1;
    while (accepted < 0) begin
      env.wait_cycles(1);
      accepted = env.samples.cycle_of(tx(link).stream(0), apply_count);
    end
    apply_cycle = accepted + APPLY_AFTER_ACCEPT;
    while (env.cycle < apply_cycle - lead - 2) env.wait_cycles(1);
    @(negedge env.ctrl_vif.clk);
    if (env.cycle != apply_cycle - lead - 2)
      fail($sformatf("hop %0d: too late to place the write, cycle %0d", hop_index, env.cycle));
    txn = new(1'b1, regs.link_reg(link, regs.CFG), regs.cfg_word(settings));
    env.axil.write_queue.put(txn);
    txn.done.get(finished);
    check_resp(finished.resp, "CFG write");
    if (blx_probe_pkg::cfg_writes.size() == 0) begin
      fail("the register file probe saw no CFG write");
      return;
    end
    write = blx_probe_pkg::cfg_writes[$];
    write_offset = write.apply_offset;
    shadow_edge_cg.sample();
    $display("[test] hop %0d: apply sample accepted in cycle %0d, CFG write committed in %0d, %0d from the apply strobe",
             tx(link).hops[hop_index].slot.hop, accepted, write.cycle, write.apply_offset);
    if (write.cycle != apply_cycle - lead)
      fail($sformatf("CFG write committed in cycle %0d, planned for %0d", write.cycle,
                     apply_cycle - lead));
    if (write.apply_offset != -lead)
      fail($sformatf("CFG write %0d cycles from the apply strobe, planned %0d", write.apply_offset,
                     -lead));
  endtask

  task expect_active(int link, bit [AXIL_DATA_W-1:0] value, string when);
    bit [AXIL_DATA_W-1:0] word;
    read_word(regs.link_reg(link, regs.CFG_ACTIVE), word, "CFG_ACTIVE read");
    conclusive++;
    if (word != value) fail($sformatf("CFG_ACTIVE reads %h %s, expected %h", word, when, value));
  endtask

  // Modulation changes written exactly in a link's apply cycle, which the interface applies at
  // the following apply point, and in the cycle before, which takes effect at this one. The
  // transmitter and the model are told at the sample that matches each case. TUSER, the packet
  // length and CFG_ACTIVE show where each change landed.
  task test_shadow_edge();
    int link;
    int lead[int];
    bit mod_of_hop[int];
    bit mod16;
    link = cfg.run_links[0];
    bring_up_probed();
    mod16 = 1'b0;
    set_modulation(link, mod16);
    start_link(link, cfg.hops);
    mod_of_hop[0] = mod16;

    // Hops where a change is written, and how many cycles ahead of the apply strobe
    lead[0] = 1;
    lead[1] = 0;
    lead[3] = 1;
    lead[4] = 0;
    for (int h = 0; h < cfg.hops - 1; h++) begin
      blx_link_cfg_t settings;
      bit [AXIL_DATA_W-1:0] old_word;
      if (!mod_of_hop.exists(h + 1)) mod_of_hop[h+1] = mod16;
      if (!lead.exists(h)) continue;
      env.wait_position(link, h, 600);
      old_word = regs.cfg_word(tx(link).cfg_shadow);
      settings = tx(link).cfg_shadow;
      settings.mod16 = !mod16;
      mod16 = settings.mod16;
      env.wait_position(link, h, tx(link).hops[h].slot.apply_pos() - 3);
      if (lead[h] == 1) begin
        // Taken at this apply point: the next hop is sent and modelled with it
        env.links[link].cfg_shadow = settings;
        env.reference.set_config(link, settings);
        mod_of_hop[h+1] = mod16;
      end
      write_on_apply(link, h, lead[h], settings);
      if (lead[h] == 0) begin
        // Taken at the following apply point: the next hop was drawn with the old set
        env.links[link].cfg_shadow = settings;
        env.reference.set_config(link, settings);
        mod_of_hop[h+2] = mod16;
      end
      env.wait_cycles(APPLY_ALLOWANCE);
      expect_active(link, (lead[h] == 1) ? regs.cfg_word(settings) : old_word,
                    $sformatf("after the apply point of hop %0d", tx(link).hops[h].slot.hop));
      if (lead[h] == 0) begin
        env.wait_position(link, h + 1, 600);
        expect_active(link, old_word, "before the following apply point");
        env.wait_position(link, h + 1, tx(link).hops[h+1].slot.apply_pos() + 1);
        env.wait_cycles(APPLY_ALLOWANCE);
        expect_active(link, regs.cfg_word(settings), "after the following apply point");
      end
    end
    env.drain(4000);

    // Every hop's packets carry the modulation the interface gives it
    foreach (env.links[link].hops[h]) begin
      blx_llr_packet found[$];
      hop_packets(link, tx(link).hops[h].slot.hop, found);
      if (found.size() == 0) fail($sformatf("no packets for hop index %0d", h));
      foreach (found[p])
      if (found[p].user.mod16 != mod_of_hop[h] ||
          found[p].beats.size() != beats_per_symbol(mod_of_hop[h]))
        fail($sformatf("hop index %0d should be %s: %s", h, modulation_name(mod_of_hop[h]),
                       found[p].describe()));
    end
    $display("[test] CFG writes in the apply cycle %0d, in the cycle before %0d, %0d CFG_ACTIVE reads",
             blx_probe_pkg::writes_on_apply, blx_probe_pkg::writes_before_apply, conclusive);
    if (blx_probe_pkg::writes_on_apply == 0) fail("no CFG write landed in an apply cycle");
    if (blx_probe_pkg::writes_before_apply == 0)
      fail("no CFG write landed in the cycle before an apply cycle");
  endtask

  // An access on every port from the first cycle after each reset ends, at power-on and in
  // mid-traffic with an LLR beat waiting. LLR and retune TREADY are high from the release until
  // the link is started again.
  task test_reset_access();
    int link;
    longint waited;
    link = cfg.run_links[0];

    // Power-on reset
    env.llr.hold_ready = 1;
    env.rf.hold_ready  = 1;
    env.wait_cycles(8);
    prime_sample_beats();
    @(negedge env.ctrl_vif.clk);
    env.ctrl_vif.rst_n = 1'b1;
    first_cycle_accesses(link, "power-on reset");
    expect_read(regs.BUILD, (cfg.num_antennas == 2) ? 32'h0000_0210 : 32'h0000_0120, "BUILD");
    expect_read(regs.GLOBAL_STATUS, 32'h1, "GLOBAL_STATUS");
    quiet_outputs = 0;
    env.wait_cycles(2);
    env.llr.hold_ready = 0;
    env.rf.hold_ready  = 0;

    // Traffic, then LLR TREADY held low until a beat waits at the port
    start_link(link, cfg.hops);
    env.wait_position(link, 1, 140);
    env.llr.stall_left = 1 << 30;
    waited = 0;
    while (env.llr_vif.tvalid !== 1'b1 && waited < 20_000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.llr_vif.tvalid !== 1'b1) fail("no LLR beat came to wait at the port before the reset");
    else $display("[test] LLR beat waiting at the port after %0d cycles of TREADY low", waited);

    // Reset in mid-traffic, TREADY raised while it is low
    if (!env.reset_draw.randomize()) $fatal(1, "no reset timing");
    #(env.reset_draw.assert_ps * 1ps);
    env.ctrl_vif.rst_n = 1'b0;
    env.llr.stall_left = 0;
    env.llr.hold_ready = 1;
    env.rf.hold_ready  = 1;
    prime_sample_beats();
    repeat (env.reset_draw.low_cycles) @(posedge env.ctrl_vif.clk);
    @(negedge env.ctrl_vif.clk);
    env.ctrl_vif.rst_n = 1'b1;
    first_cycle_accesses(link, "reset in mid-traffic");
    expect_read(regs.link_reg(link, regs.CFG_ACTIVE), regs.cfg_word(link_cfg_reset()),
                "CFG_ACTIVE after reset");
    quiet_outputs = 0;
    env.wait_cycles(2);
    env.llr.hold_ready = 0;
    env.rf.hold_ready  = 0;

    start_link(link, cfg.hops);
    change_every_hop(link, 1'b0);
    env.drain(4000);
  endtask

  // Every idle stream gets a beat ready for the first cycle after the release
  function void prime_sample_beats();
    for (int s = 0; s < NUM_STREAMS; s++)
    if (env.samples.tokens[s] < 1.0) env.samples.tokens[s] = 1.0;
  endfunction

  // Called just after rst_n rises. The write and the read are queued at once with no drawn
  // timing, so they are shown from the first edge on, and the interface has every transfer
  // complete at the 36th edge.
  task first_cycle_accesses(int link, string which);
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    bit [AXIL_DATA_W-1:0] read_data;
    bit [AXIL_ADDR_W-1:0] probe_addr;
    bit [AXIL_DATA_W-1:0] probe_data;
    longint release_cycle;
    longint first_sample;
    release_cycle = env.cycle;
    regs.reset_probe(link, probe_addr, probe_data);
    quiet_outputs = 1;
    fork
      watch_quiet_outputs(which);
    join_none
    fork
      env.axil.write(probe_addr, probe_data, write_resp, null, 1'b0);
      env.axil.read(regs.id_addr(), read_data, read_resp, 1'b0);
    join
    check_resp(write_resp, $sformatf("write waiting at the %s release", which));
    check_resp(read_resp, $sformatf("read waiting at the %s release", which));
    if (read_data != regs.id_value())
      fail($sformatf("read waiting at the %s release returned %h", which, read_data));
    regs.check_probe(link, probe_addr, probe_data, errors);

    first_sample = -1;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      longint cycle;
      cycle = env.samples.cycle_of(s, '0);
      if (cycle >= 0 && (first_sample < 0 || cycle < first_sample)) first_sample = cycle;
    end
    $display("[test] %s: sample beat taken in cycle %0d after release, AWREADY %0d, WREADY %0d, ARREADY %0d",
             which, first_sample - release_cycle, env.first_awready, env.first_wready,
             env.first_arready);
    if (first_sample < 0 || first_sample - release_cycle != env.READY_CYCLE)
      fail($sformatf("%s: first sample beat taken in cycle %0d after release, not %0d", which,
                     first_sample - release_cycle, env.READY_CYCLE));
    if (env.first_awready != env.READY_CYCLE || env.first_wready != env.READY_CYCLE ||
        env.first_arready != env.READY_CYCLE)
      fail($sformatf("%s: a register access waiting at release was not taken at edge %0d", which,
                     env.READY_CYCLE));
    if (env.first_awready == env.READY_CYCLE) env.coverage.first_cycle_accesses++;
    if (env.first_arready == env.READY_CYCLE) env.coverage.first_cycle_accesses++;
  endtask

  // Every port has its access waiting from the first edge after release. The block, stopped and
  // with an empty output FIFO, must then show no LLR beat and no retune request until a start.
  task watch_quiet_outputs(string which);
    int watched;
    watched = 0;
    while (quiet_outputs) begin
      @(posedge env.ctrl_vif.clk);
      if (!quiet_outputs) break;
      watched++;
      if (env.llr_vif.tready !== 1'b1 || env.retune_vif.tready !== 1'b1)
        fail($sformatf("%s: LLR or retune TREADY not high in cycle %0d after release", which,
                       watched));
      if (env.llr_vif.tvalid !== 1'b0)
        fail($sformatf("%s: LLR TVALID %b in cycle %0d after release, before any start", which,
                       env.llr_vif.tvalid, watched));
      if (env.retune_vif.tvalid !== 1'b0)
        fail($sformatf("%s: retune TVALID %b in cycle %0d after release, before any start", which,
                       env.retune_vif.tvalid, watched));
      if (watched == 2 && (env.sample_vif.tvalid !== 1'b1 || env.axil_vif.awvalid !== 1'b1 ||
                           env.axil_vif.wvalid !== 1'b1 || env.axil_vif.arvalid !== 1'b1))
        fail($sformatf("%s: an access was not shown from the first cycle after release", which));
    end
    $display("[test] %s: LLR and retune TVALID low over %0d cycles with TREADY high", which,
             watched);
    if (watched <= env.READY_CYCLE) fail($sformatf("%s: outputs watched for only %0d cycles", which,
                                                   watched));
  endtask

  // Short pulses on rst_n into a running link, each between two clock edges with the reset
  // synchronizer's flops held set, as a pulse too short to clear them leaves them. One pulse falls
  // while an LLR beat waits under a stall, one while a held retune request waits and its late
  // interrupt is up. No output may move, the registers must read as before, and the link must run
  // on with every packet as the model has it.
  task test_reset_glitch();
    localparam int WAIT_LIMIT = 20_000;
    int link;
    int waited;
    int packets_before;
    blx_link_cfg_t settings;
    bit [1:0] resp;
    link = cfg.run_links[0];
    env.rf.hold_link = link;
    env.rf.hold_index = 2;
    env.rf.hold_samples = 120;
    bring_up();
    env.axil.write(regs.SCRATCH, 32'h5A3C_96E1, resp);
    check_resp(resp, "SCRATCH write");
    env.axil.write(regs.link_reg(link, regs.IRQ_ENABLE), 32'(1 << regs.IRQ_RETUNE_LATE), resp);
    check_resp(resp, "IRQ_ENABLE write");
    settings = env.links[link].cfg_shadow;
    settings.mod16 = 1'b1;
    write_shadow(link, settings);
    start_link(link, cfg.hops);

    // LLR beat waiting at the port
    env.wait_position(link, 1, 140);
    env.llr.stall_left = 1 << 30;
    waited = 0;
    while (env.llr_vif.tvalid !== 1'b1 && waited < WAIT_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.llr_vif.tvalid !== 1'b1) fail("no LLR beat came to wait at the port");
    short_reset_pulse(link, "LLR beat waiting");
    env.llr.stall_left = 0;

    // Late retune request waiting, with its interrupt up
    waited = 0;
    while ((env.retune_vif.tvalid !== 1'b1 || env.ctrl_vif.irq !== 1'b1) &&
           waited < 4 * SLOT_LEN * MIN_CYCLES_PER_SAMPLE) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.retune_vif.tvalid !== 1'b1 || env.ctrl_vif.irq !== 1'b1)
      fail("the held retune request and its interrupt were never up together");
    short_reset_pulse(link, "retune request waiting");

    packets_before = env.scoreboard.score[link].packets;
    env.drain(4000);
    $display("[test] link %0d: %0d packets, %0d after the pulses, %0d differ from the model, %0d late requests",
             link, env.scoreboard.score[link].packets,
             env.scoreboard.score[link].packets - packets_before,
             env.scoreboard.score[link].exact_mismatches, env.rf.late_count[link]);
    if (env.links[link].hops.size() != cfg.hops)
      fail($sformatf("link %0d sent %0d of %0d hops", link, env.links[link].hops.size(), cfg.hops));
    if (env.scoreboard.score[link].packets - packets_before < NUM_DATA_SYMBOLS)
      fail("the link stopped delivering after the pulses");
    if (!model_agreed(link)) fail($sformatf("link %0d differs from the model", link));
    if (env.rf.late_count[link] != 1)
      fail($sformatf("the RF model saw %0d late requests, the test made one",
                     env.rf.late_count[link]));
    if (blx_probe_pkg::reset_port_held_falls != 2)
      fail($sformatf("the reset port checker saw %0d held pulses, the test made two",
                     blx_probe_pkg::reset_port_held_falls));
  endtask

  function bit [8:0] control_outputs();
    return {env.sample_vif.tready, env.llr_vif.tvalid, env.retune_vif.tvalid, env.axil_vif.awready,
            env.axil_vif.wready, env.axil_vif.bvalid, env.axil_vif.arready, env.axil_vif.rvalid,
            env.ctrl_vif.irq};
  endfunction

  // Registers that a pulse must leave alone. The link's STATUS and sample count move on, so only
  // its idle bit and the count's order are compared.
  task read_state(int link, output bit [AXIL_DATA_W-1:0] words[$]);
    bit [AXIL_ADDR_W-1:0] addresses[$];
    bit [AXIL_DATA_W-1:0] word;
    bit [1:0] resp;
    words.delete();
    addresses = '{regs.SCRATCH, regs.GLOBAL_STATUS, regs.IRQ_SUMMARY, regs.link_reg(link, regs.CFG),
                  regs.link_reg(link, regs.CFG_ACTIVE), regs.link_reg(link, regs.IRQ_ENABLE),
                  regs.link_reg(link, regs.IRQ_STATUS)};
    foreach (addresses[i]) begin
      env.axil.read(addresses[i], word, resp);
      check_resp(resp, $sformatf("read of %h", addresses[i]));
      words.push_back(word);
    end
    regs.read_status(link, word, resp);
    check_resp(resp, "STATUS read");
    words.push_back(32'(word[regs.STATUS_IDLE]));
  endtask

  task read_sample_count(int link, output bit [AXIL_DATA_W-1:0] count);
    bit [1:0] resp;
    env.axil.read(regs.SAMPLE_COUNT + AXIL_ADDR_W'(4 * env.links[link].stream(0)), count, resp);
    check_resp(resp, "SAMPLE_COUNT read");
  endtask

  // One pulse from the testbench, in the low half of the next cycle. Every output is watched for
  // a change from that cycle's falling clock edge until the pulse is over, before the next rising
  // edge.
  task short_reset_pulse(int link, string which);
    bit [AXIL_DATA_W-1:0] state_before[$];
    bit [AXIL_DATA_W-1:0] state_after[$];
    bit [AXIL_DATA_W-1:0] count_before;
    bit [AXIL_DATA_W-1:0] count_after;
    bit [8:0] outputs;
    int moves;
    process watcher;
    read_state(link, state_before);
    read_sample_count(link, count_before);

    blx_probe_pkg::reset_pulse_request = 1'b1;
    @(negedge env.ctrl_vif.clk);
    outputs = control_outputs();
    moves = 0;
    fork
      begin
        watcher = process::self();
        forever begin
          @(env.sample_vif.tready or env.llr_vif.tvalid or env.retune_vif.tvalid or
            env.axil_vif.awready or env.axil_vif.wready or env.axil_vif.bvalid or
            env.axil_vif.arready or env.axil_vif.rvalid or env.ctrl_vif.irq);
          moves++;
        end
      end
    join_none
    wait (!blx_probe_pkg::reset_pulse_request);
    watcher.kill();
    $display("[test] %s: outputs %b (sample TREADY, LLR and retune TVALID, AWREADY, WREADY, BVALID, ARREADY, RVALID, irq) at the pulse, %0d changes, now %b",
             which, outputs, moves, control_outputs());
    if (moves != 0 || control_outputs() !== outputs)
      fail($sformatf("%s: an output moved during a pulse that left the synchronizer set", which));
    if (env.ctrl_vif.rst_n !== 1'b1) fail($sformatf("%s: rst_n not high after the pulse", which));

    env.wait_cycles(4);
    read_state(link, state_after);
    read_sample_count(link, count_after);
    foreach (state_before[i])
    if (state_after[i] !== state_before[i])
      fail($sformatf("%s: register %0d of the list reads %h after the pulse, %h before", which, i,
                     state_after[i], state_before[i]));
    if (state_before[state_before.size()-1] != 0)
      fail($sformatf("%s: link %0d idle before the pulse", which, link));
    if (count_after <= count_before)
      fail($sformatf("%s: SAMPLE_COUNT reads %0d after the pulse, %0d before", which, count_after,
                     count_before));
  endtask

  // Diversity links whose antenna B carries the signal one sample behind or one sample ahead
  // of antenna A, against the slot bases the start gives both. The hop offsets stay at 0, so
  // the search may take either lag without moving the slots away from the transmitter's.
  task test_skew_one();
    int behind;
    int ahead;
    if (cfg.num_antennas != 2) $fatal(1, "skew_one needs the diversity build");
    behind = cfg.run_links[0];
    ahead  = cfg.run_links[1];
    bring_up_probed();
    foreach (cfg.run_links[i]) begin
      for (int h = 0; h < cfg.hops; h++) env.links[cfg.run_links[i]].offset_force[h] = 0;
      set_modulation(cfg.run_links[i], 1'(i % 2));
    end
    start_aligned(cfg.hops);
    env.links[behind].delta[1] = env.links[behind].delta[1] + 1;
    env.links[ahead].delta[1]  = env.links[ahead].delta[1] - 1;
    $display("[test] link %0d: antenna B one sample behind A, link %0d: one sample ahead", behind,
             ahead);
    env.drain(6000);

    foreach (cfg.run_links[i]) begin
      int link;
      int acquired;
      link = cfg.run_links[i];
      acquired = 0;
      foreach (env.links[link].hops[h]) begin
        if (!tx(link).hops[h].outcome_seen) continue;
        if (tx(link).hops[h].acq_miss)
          fail($sformatf("link %0d hop %0d missed its search", link, tx(link).hops[h].slot.hop));
        else acquired++;
      end
      $display("[test] link %0d: %0d of %0d hops acquired, %0d packets, %0d differ from the model",
               link, acquired, tx(link).hops.size(), env.scoreboard.score[link].packets,
               env.scoreboard.score[link].exact_mismatches);
      if (acquired != tx(link).hops.size())
        fail($sformatf("link %0d acquired %0d of %0d hops", link, acquired, tx(link).hops.size()));
      if (!model_agreed(link) || env.scoreboard.score[link].exact_packets == 0)
        fail($sformatf("link %0d was not bit-exact against the model", link));
    end
  endtask
endclass
