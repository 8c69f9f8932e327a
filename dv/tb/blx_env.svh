// A settings write or cold restart waiting for the apply strobe after it to be known
class blx_pending_landing;
  int kind;
  int link;
  int session;
  longint cycle;
  longint previous;
  int next_hop;
endclass

// Top-level environment: every agent runs from one clocked loop, so their order is fixed
class blx_env;
  blx_tb_cfg cfg;
  virtual blx_ctrl_if ctrl_vif;
  virtual blx_sample_if sample_vif;
  virtual blx_llr_if llr_vif;
  virtual blx_retune_if retune_vif;
  virtual blx_axil_if axil_vif;

  blx_link_tx links[MAX_LINKS];
  blx_sample_driver samples;
  blx_rf_model rf;
  blx_llr_monitor llr;
  blx_axil_driver axil;
  blx_scoreboard scoreboard;
  blx_coverage coverage;
  blx_ref_rx reference;
  blx_reset_draw reset_draw;

  longint cycle;
  bit in_reset;
  int since_release;
  int resets;

  // First cycle after release in which each port accepted, 0 while not yet seen
  int first_sample_ready;
  int first_awready;
  int first_wready;
  int first_arready;
  longint irq_first_high;
  int errors;
  blx_pending_landing landings_due[$];

  // Edge of the first transfer, counting from the first edge with rst_n high (interface, Reset)
  localparam int READY_CYCLE = 36;

  function new(blx_tb_cfg cfg, virtual blx_ctrl_if ctrl_vif, virtual blx_sample_if sample_vif,
               virtual blx_llr_if llr_vif, virtual blx_retune_if retune_vif,
               virtual blx_axil_if axil_vif);
    this.cfg = cfg;
    this.ctrl_vif = ctrl_vif;
    this.sample_vif = sample_vif;
    this.llr_vif = llr_vif;
    this.retune_vif = retune_vif;
    this.axil_vif = axil_vif;
    samples = new(sample_vif, cfg);
    rf = new(retune_vif, cfg, samples);
    llr = new(llr_vif, cfg);
    axil = new(axil_vif);
    scoreboard = new(cfg, samples, llr.packets);
    coverage = new();
    reset_draw = new();
    scoreboard.coverage = coverage;
    rf.coverage = coverage;
    llr.coverage = coverage;
    for (int l = 0; l < cfg.num_links; l++) begin
      links[l] = new(l, cfg.num_antennas, cfg);
      rf.links[l] = links[l];
      scoreboard.links[l] = links[l];
      for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
        int stream;
        stream = l * cfg.num_antennas + antenna;
        samples.channels[stream] = new(stream, antenna, links[l], cfg);
        samples.channels[stream].draw();
      end
    end
    rf.single_link = cfg.run_links.size() <= 1;
    in_reset = 1;
  endfunction

  function void fail(string text);
    errors++;
    $error("env: cycle %0d: %s", cycle, text);
  endfunction

  task run();
    forever begin
      @(posedge ctrl_vif.clk);
      tick();
    end
  endtask

  function void enter_reset();
    if (cfg.bit_exact && (!in_reset || reference == null)) begin
      bit keep;
      keep = reference != null && reference.keep_samples;
      reference = new(cfg.num_antennas);
      reference.keep_samples = keep;
      reference.auto_process = !cfg.follow_drops;
      samples.reference = reference;
      scoreboard.reference = reference;
      for (int l = 0; l < cfg.num_links; l++) links[l].reference = reference;
    end
    if (!in_reset) begin
      resets++;
      for (int l = 0; l < cfg.num_links; l++) begin
        if (links[l].running) scoreboard.end_session(l, 1'b0);
        links[l].stop();
        links[l].cfg_shadow = link_cfg_reset();
      end
    end
    in_reset = 1;
    since_release = 0;
    irq_first_high = -1;
    first_sample_ready = 0;
    first_awready = 0;
    first_wready = 0;
    first_arready = 0;
    samples.reset();
    rf.reset();
    llr.reset();
    axil.reset();
  endfunction

  // No port may accept, and no output may be valid, in reset and in the context clear
  function void check_quiet_ports(string phase);
    if (sample_vif.tready !== 1'b0) fail($sformatf("sample TREADY not low %s", phase));
    if (axil_vif.awready !== 1'b0) fail($sformatf("AWREADY not low %s", phase));
    if (axil_vif.wready !== 1'b0) fail($sformatf("WREADY not low %s", phase));
    if (axil_vif.arready !== 1'b0) fail($sformatf("ARREADY not low %s", phase));
    if (llr_vif.tvalid !== 1'b0) fail($sformatf("LLR TVALID not low %s", phase));
    if (retune_vif.tvalid !== 1'b0) fail($sformatf("retune TVALID not low %s", phase));
    if (axil_vif.bvalid !== 1'b0) fail($sformatf("BVALID not low %s", phase));
    if (axil_vif.rvalid !== 1'b0) fail($sformatf("RVALID not low %s", phase));
  endfunction

  // The exact first accepting cycle is left to the reset test, the rest holds everywhere
  function void check_ports_after_release();
    string phase;
    if (since_release < READY_CYCLE) begin
      phase = $sformatf("in cycle %0d after reset release", since_release);
      check_quiet_ports(phase);
    end else if (first_sample_ready != 0 && sample_vif.tready !== 1'b1) begin
      fail($sformatf("sample TREADY low in cycle %0d after reset release", since_release));
    end else if (first_sample_ready == 0 && since_release > 2 * READY_CYCLE) begin
      fail($sformatf("sample TREADY still low %0d cycles after reset release", since_release));
    end
    if (first_sample_ready == 0 && sample_vif.tready === 1'b1) first_sample_ready = since_release;
    if (first_awready == 0 && axil_vif.awready === 1'b1) first_awready = since_release;
    if (first_wready == 0 && axil_vif.wready === 1'b1) first_wready = since_release;
    if (first_arready == 0 && axil_vif.arready === 1'b1) first_arready = since_release;
  endfunction

  function void tick();
    cycle++;
    if (ctrl_vif.rst_n !== 1'b1) begin
      enter_reset();
      check_quiet_ports("in reset");
      if (ctrl_vif.irq !== 1'b0) fail("irq not low in reset");
      return;
    end
    in_reset = 0;
    if (since_release < 1_000_000) since_release++;
    check_ports_after_release();
    if (ctrl_vif.irq === 1'b1 && irq_first_high < 0) irq_first_high = cycle;
    if (since_release > READY_CYCLE && $isunknown(ctrl_vif.irq)) fail("irq unknown");

    samples.observe(cycle);
    rf.observe(cycle);
    llr.observe(cycle);
    axil.observe(cycle);
    scoreboard.drain();
    resolve_landings(0);

    samples.drive(cycle);
    rf.drive();
    llr.drive();
    axil.drive(cycle);
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge ctrl_vif.clk);
  endtask

  // Assert reset somewhere inside a cycle, hold it, and release it just after a falling edge
  task apply_reset(int low_cycles);
    if (!reset_draw.randomize() with {low_cycles == local::low_cycles;})
      $fatal(1, "env: no reset timing");
    #(reset_draw.assert_ps * 1ps);
    ctrl_vif.rst_n = 1'b0;
    repeat (low_cycles) @(posedge ctrl_vif.clk);
    @(negedge ctrl_vif.clk);
    ctrl_vif.rst_n = 1'b1;
  endtask

  task wait_ready();
    while (in_reset || first_sample_ready == 0) @(posedge ctrl_vif.clk);
  endtask

  function int position(int link, int hop_index);
    return
        int'($signed(samples.count[links[link].stream(0)] - links[link].hops[hop_index].slot.base));
  endfunction

  // Wait until a link's stream has reached a slot position of one of its hops
  task wait_position(int link, int hop_index, int pos);
    while (links[link].hops.size() <= hop_index || $signed(
        samples.count[links[link].stream(0)] - links[link].hops[hop_index].slot.count_at(pos)
    ) <= 0)
      @(posedge ctrl_vif.clk);
  endtask

  // Wait until every running link has sent its last sample and the block has gone quiet
  task drain(int quiet_cycles);
    int quiet;
    bit busy;
    quiet = 0;
    while (quiet < quiet_cycles) begin
      @(posedge ctrl_vif.clk);
      busy = 0;
      for (int l = 0; l < cfg.num_links; l++)
      if (links[l].running && !links[l].stopped && (!links[l].ended || links[l].sending(
              0, samples.count[links[l].stream(0)]
          )))
        busy = 1;
      if (busy || llr_vif.tvalid === 1'b1 || retune_vif.tvalid === 1'b1) quiet = 0;
      else quiet++;
    end
  endtask

  // Cycle of the apply strobe that starts a link's hop, -1 before its apply sample is accepted.
  // The apply sample's tick comes 2 cycles after its acceptance and the strobe 3 after that.
  function longint strobe_cycle(blx_link_tx tx, int hop_index);
    blx_tx_hop hop;
    longint accepted;
    if (hop_index < 1 || hop_index > tx.hops.size()) return -1;
    hop = tx.hops[hop_index-1];
    accepted = scoreboard.reach_cycle(tx, hop, hop.slot.apply_pos());
    return (accepted < 0) ? -1 : accepted + 5;
  endfunction

  // A landing is counted against the nearer of the apply strobes around it. The strobe after it
  // is often not known yet, because the transmitter draws the next hop only at its apply sample.
  function void note_landing(int kind, int link, longint at);
    blx_pending_landing landing;
    blx_link_tx tx;
    longint next;
    tx = links[link];
    if (!tx.running || tx.hops.size() < 1) return;
    landing = new();
    landing.kind = kind;
    landing.link = link;
    landing.session = tx.session;
    landing.cycle = at;
    landing.next_hop = (tx.hops.size() > 1) ? tx.hops.size() - 1 : 1;
    next = strobe_cycle(tx, landing.next_hop);
    if (next >= 0 && next <= at) landing.next_hop++;
    landing.previous = strobe_cycle(tx, landing.next_hop - 1);
    landings_due.push_back(landing);
    resolve_landings(0);
  endfunction

  // At the end of a run the landings still waiting count against the strobe before them
  function void resolve_landings(bit flush);
    for (int i = 0; i < landings_due.size(); i++) begin
      blx_pending_landing landing;
      blx_link_tx tx;
      longint next;
      bit ended;
      landing = landings_due[i];
      tx = links[landing.link];
      ended = flush || tx.session != landing.session || !tx.running || tx.stopped;
      next = ended ? -1 : strobe_cycle(tx, landing.next_hop);
      // An unknown strobe is at least 6 cycles away, after its apply sample's acceptance
      if (next < 0 && !ended && (landing.previous < 0 || cycle + 6 - landing.cycle <= landing.cycle -
                                                        landing.previous))
        continue;
      if (next >= 0 && (landing.previous < 0 || next - landing.cycle < landing.cycle - landing.previous))
        coverage.sample_landing(landing.kind, int'(landing.cycle - next));
      else if (landing.previous >= 0)
        coverage.sample_landing(landing.kind, int'(landing.cycle - landing.previous));
      landings_due.delete(i);
      i--;
    end
  endfunction

  function void report();
    resolve_landings(1);
    for (int l = 0; l < cfg.num_links; l++) if (links[l].running) scoreboard.end_session(l, 1'b1);
    scoreboard.end_run();
    coverage.report();
    axil.report();
    $display("[env] %0d cycles, %0d samples, %0d LLR beats, %0d retunes, %0d register accesses",
             cycle, samples.accepted_total, llr.beats, rf.requests, axil.accesses);
  endfunction

  function int total_errors();
    return errors + scoreboard.errors + rf.errors + llr.errors;
  endfunction
endclass

// Cycle in which the block applies a link's settings for the hop after hop_index
function automatic longint apply_cycle(blx_env env, blx_link_tx tx, int hop_index);
  if (hop_index < 0 || hop_index >= tx.hops.size()) return -1;
  return env.strobe_cycle(tx, hop_index + 1);
endfunction

// A CFG, GAIN or ERASE_CFG write reaches the model and the transmitter in its write cycle. The settings
// apply at the apply point whose strobe comes after that cycle, which may be one whose hop the
// transmitter has already drawn.
class blx_settings_hook extends blx_write_hook;
  blx_env env;
  int link;
  int part;
  blx_link_cfg_t settings;

  // The register written: CFG_PART, GAIN_PART or ERASE_PART
  localparam int CFG_PART = 0;
  localparam int GAIN_PART = 1;
  localparam int ERASE_PART = 2;

  function new(blx_env env, int link, int part, blx_link_cfg_t settings);
    this.env = env;
    this.link = link;
    this.part = part;
    this.settings = settings;
    delay = 0;
  endfunction

  function blx_link_cfg_t merge(blx_link_cfg_t into);
    if (part == GAIN_PART) begin
      into.gain_a = settings.gain_a;
      into.gain_b = settings.gain_b;
    end else if (part == ERASE_PART) begin
      into.erase_en = settings.erase_en;
      into.erase_bin_shift = settings.erase_bin_shift;
      into.erase_burst_shift = settings.erase_burst_shift;
    end else begin
      into.mod16 = settings.mod16;
      into.smooth_en = settings.smooth_en;
      into.smooth_shift = settings.smooth_shift;
      into.miss_limit = settings.miss_limit;
      into.acq_threshold = settings.acq_threshold;
      into.track_en = settings.track_en;
      into.track_shift = settings.track_shift;
    end
    return into;
  endfunction

  virtual function void landed();
    blx_link_tx tx;
    longint applied;
    tx = env.links[link];
    tx.cfg_shadow = merge(tx.cfg_shadow);
    if (env.reference != null)
      env.reference.set_config(link, merge(env.reference.timebase[link].shadow));
    if (!tx.running || tx.hops.size() < 2) return;
    applied = apply_cycle(env, tx, tx.hops.size() - 2);
    if (applied < 0 || write_cycle < applied) begin
      if (part == CFG_PART) tx.modulate(tx.hops[$], merge(tx.hops[$].cfg));
      else tx.hops[$].cfg = merge(tx.hops[$].cfg);
    end
    env.note_landing(0, link, write_cycle);
  endfunction
endclass

// A stop or cold restart reaches the model once every sample accepted before the command took
// effect has: for a stop the samples up to 2 cycles before the write cycle, since the command
// pulse follows the write cycle and a tick in that cycle already sees it, and for a cold restart
// those whose apply strobe could come before the command pulse
class blx_command_hook extends blx_write_hook;
  blx_env env;
  int link;
  blx_cmd_e cmd;
  longint stop_count;
  bit done;

  function new(blx_env env, int link, blx_cmd_e cmd);
    this.env = env;
    this.link = link;
    this.cmd = cmd;
    delay = (cmd == CMD_STOP) ? blx_sample_driver::MODEL_DELAY - 2 :
        blx_sample_driver::MODEL_DELAY - 4;
    stop_count = -1;
  endfunction

  virtual function void landed();
    blx_link_tx tx;
    blx_cmd_t command;
    tx = env.links[link];
    command = '0;
    command.link = LINK_W'(link);
    command.cmd = cmd;
    // A diversity link has reached only what its later stream has, counted here on antenna A
    if (cmd == CMD_STOP) begin
      stop_count = longint'(env.samples.model_count(tx.stream(0)));
      for (int antenna = 1; antenna < tx.num_antennas; antenna++) begin
        longint count;
        count = longint'(env.samples.model_count(tx.stream(antenna))) -
            longint'($signed(tx.delta[antenna]));
        if (count < stop_count) stop_count = count;
      end
      if (tx.running && !tx.stopped) tx.halt(stop_count);
    end
    if (env.reference != null) env.reference.command(command);
    done = 1;
    if (cmd == CMD_COLD) env.note_landing(1, link, write_cycle + 1);
  endfunction
endclass
