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
      reference = new(cfg.num_antennas);
      reference.auto_process = !cfg.follow_drops;
      samples.reference = reference;
      scoreboard.reference = reference;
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
    // From a random start state the reset synchronizer may already read 0, so no edge reaches
    // the flops behind it before the first clock. The power-on edge is therefore not checked.
    if (ctrl_vif.rst_n !== 1'b1) begin
      enter_reset();
      if (cycle > 1) check_quiet_ports("in reset");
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
    #($urandom_range(900, 100) * 1ps);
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

  function void report();
    for (int l = 0; l < cfg.num_links; l++) if (links[l].running) scoreboard.end_session(l, 1'b1);
    coverage.report();
    $display("[env] %0d cycles, %0d samples, %0d LLR beats, %0d retunes, %0d register accesses",
             cycle, samples.accepted_total, llr.beats, rf.requests, axil.accesses);
  endfunction

  function int total_errors();
    return errors + scoreboard.errors + rf.errors + llr.errors;
  endfunction
endclass
