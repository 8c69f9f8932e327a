// Unit test of blx_link_stats against the statistics model
module tb_link_stats;
  import blx_pkg::*;
  import blx_regs_pkg::*;
  import link_stats_model_pkg::*;

  localparam int NUM_LINKS = MAX_LINKS;
  localparam int RANDOM_CYCLES = 40000;
  // Long enough for the burst counter too, which counts on 15 of every 16 cycles there
  localparam int SATURATION_CYCLES = 70000;
  localparam int MAX_ERASED_BINS = 20;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SATURATED_LINK = 3;

  logic                               clk;
  logic                               rst_n;
  logic                               pool_result_valid;
  blx_search_result_t                 pool_result;
  blx_link_events_t   [MAX_LINKS-1:0] hop_stats_events;
  logic               [MAX_LINKS-1:0] sched_stats_dropped;
  logic                               demap_stats_lost_valid;
  logic               [   LINK_W-1:0] demap_stats_lost_link;
  logic                               est_stats_valid;
  logic               [   LINK_W-1:0] est_stats_link;
  logic               [         15:0] est_stats_snr;
  logic                               demap_stats_valid;
  logic               [   LINK_W-1:0] demap_stats_link;
  logic               [         15:0] demap_stats_err;
  logic                               eq_stats_erase_valid;
  logic                  [LINK_W-1:0] eq_stats_erase_link;
  logic            [ERASE_BINS_W-1:0] eq_stats_erase_bins;
  logic                               eq_stats_erase_burst;
  logic               [MAX_LINKS-1:0] quality_stats_change;
  logic               [MAX_LINKS-1:0] regs_stats_clear;
  logic               [MAX_LINKS-1:0] set_stats_refused;
  blx_irq_causes_t    [MAX_LINKS-1:0] regs_stats_irq_ack;
  blx_irq_causes_t    [MAX_LINKS-1:0] regs_stats_irq_enable;
  blx_link_stats_t    [MAX_LINKS-1:0] stats_regs_info;
  blx_irq_causes_t    [MAX_LINKS-1:0] stats_regs_irq_status;
  logic               [MAX_LINKS-1:0] stats_regs_irq_pending;
  logic                               irq;

  blx_link_stats #(
      .NUM_LINKS(NUM_LINKS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result),
      .hop_stats_events      (hop_stats_events),
      .sched_stats_dropped   (sched_stats_dropped),
      .demap_stats_lost_valid(demap_stats_lost_valid),
      .demap_stats_lost_link (demap_stats_lost_link),
      .est_stats_valid       (est_stats_valid),
      .est_stats_link        (est_stats_link),
      .est_stats_snr         (est_stats_snr),
      .demap_stats_valid     (demap_stats_valid),
      .demap_stats_link      (demap_stats_link),
      .demap_stats_err       (demap_stats_err),
      .eq_stats_erase_valid  (eq_stats_erase_valid),
      .eq_stats_erase_link   (eq_stats_erase_link),
      .eq_stats_erase_bins   (eq_stats_erase_bins),
      .eq_stats_erase_burst  (eq_stats_erase_burst),
      .set_stats_refused     (set_stats_refused),
      .quality_stats_change  (quality_stats_change),
      .regs_stats_clear      (regs_stats_clear),
      .regs_stats_irq_ack    (regs_stats_irq_ack),
      .regs_stats_irq_enable (regs_stats_irq_enable),
      .stats_regs_info       (stats_regs_info),
      .stats_regs_irq_status (stats_regs_irq_status),
      .stats_regs_irq_pending(stats_regs_irq_pending),
      .irq                   (irq)
  );

  link_stats_model model;
  int errors;
  int checks;
  bit expected_irq;
  int recent_demap_link[2];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic idle_inputs();
    pool_result_valid   = 1'b0;
    pool_result         = '0;
    hop_stats_events    = '0;
    sched_stats_dropped = '0;
    demap_stats_lost_valid = 1'b0;
    demap_stats_lost_link  = '0;
    est_stats_valid     = 1'b0;
    est_stats_link      = '0;
    est_stats_snr       = '0;
    demap_stats_valid   = 1'b0;
    demap_stats_link    = '0;
    demap_stats_err     = '0;
    eq_stats_erase_valid = 1'b0;
    eq_stats_erase_link = '0;
    eq_stats_erase_bins = '0;
    eq_stats_erase_burst = 1'b0;
    regs_stats_clear    = '0;
    quality_stats_change = '0;
    regs_stats_irq_ack  = '0;
    set_stats_refused   = '0;
  endtask

  function automatic void mismatch(string what, int link, int got, int want);
    errors++;
    $error("%s link %0d: got 0x%0h, expected 0x%0h", what, link, got, want);
  endfunction

  // Compare every output with the model, after the edge
  task automatic compare();
    checks++;
    for (int link = 0; link < MAX_LINKS; link++) begin
      if (stats_regs_info[link].search_hits !== model.hits[link])
        mismatch("hits", link, stats_regs_info[link].search_hits, model.hits[link]);
      if (stats_regs_info[link].search_misses !== model.misses[link])
        mismatch("misses", link, stats_regs_info[link].search_misses, model.misses[link]);
      if (stats_regs_info[link].dropped !== model.dropped[link])
        mismatch("dropped", link, stats_regs_info[link].dropped, model.dropped[link]);
      if (stats_regs_info[link].retunes_late !== model.late[link])
        mismatch("late", link, stats_regs_info[link].retunes_late, model.late[link]);
      if (stats_regs_info[link].snr !== model.snr[link])
        mismatch("snr", link, stats_regs_info[link].snr, model.snr[link]);
      if (stats_regs_info[link].evm !== model.evm(link))
        mismatch("evm", link, stats_regs_info[link].evm, model.evm(link));
      if (stats_regs_info[link].erased_bins !== model.erased_bins[link])
        mismatch("erased bins", link, stats_regs_info[link].erased_bins, model.erased_bins[link]);
      if (stats_regs_info[link].bursts !== model.bursts[link])
        mismatch("bursts", link, stats_regs_info[link].bursts, model.bursts[link]);
      if (stats_regs_irq_status[link] !== model.irq_status[link])
        mismatch("irq status", link, stats_regs_irq_status[link], model.irq_status[link]);
      if (stats_regs_irq_pending[link] !== model.pending(link))
        mismatch("irq pending", link, stats_regs_irq_pending[link], model.pending(link));
    end
    if (irq !== expected_irq) mismatch("irq", 0, irq, expected_irq);
  endtask

  // Drive one cycle of stimulus, step the model through the edge and compare
  // A job reports either its bin test's count or a burst with no bins
  function automatic int random_bins();
    case ($urandom_range(3))
      0: return 0;
      1: return MAX_ERASED_BINS;
      default: return $urandom_range(MAX_ERASED_BINS);
    endcase
  endfunction

  task automatic run_cycle(input int hit_link, input int drop_link, input int late_link,
                           input int random_level, input int erase_link = -1,
                           input int erase_bins = 0, input bit erase_burst = 1'b0,
                           input int lost_link = -1);
    blx_link_events_t [MAX_LINKS-1:0] events;
    logic [MAX_LINKS-1:0] drops;
    int lost_pick;
    blx_irq_causes_t [MAX_LINKS-1:0] acks;
    logic [MAX_LINKS-1:0] clears;
    logic [MAX_LINKS-1:0] changes;
    logic [MAX_LINKS-1:0] refusals;
    logic result_valid;
    blx_search_result_t result;
    logic snr_valid;
    logic [LINK_W-1:0] snr_link;
    logic [15:0] snr_value;
    logic err_valid;
    logic [LINK_W-1:0] err_link;
    logic [15:0] err_value;
    logic erase_valid;
    logic [LINK_W-1:0] erase_link_value;
    int erase_count;
    bit burst;

    events = '0;
    drops = '0;
    lost_pick = -1;
    acks = '0;
    clears = '0;
    changes = '0;
    result = '0;
    result_valid = 1'b0;
    snr_valid = 1'b0;
    snr_link = '0;
    snr_value = '0;
    err_valid = 1'b0;
    err_link = '0;
    err_value = '0;
    erase_valid = 1'b0;
    erase_link_value = '0;
    erase_count = 0;
    burst = 1'b0;

    // Random traffic
    if (random_level > 0) begin
      result_valid = ($urandom_range(99) < 30);
      result.link  = LINK_W'($urandom_range(NUM_LINKS - 1));
      result.hit   = 1'($urandom_range(1));
      result.epoch = EPOCH_W'($urandom());
      result.hop   = HOP_W'($urandom());
      for (int link = 0; link < NUM_LINKS; link++) begin
        events[link].search_hit  = ($urandom_range(99) < 2);
        events[link].search_miss = ($urandom_range(99) < 2);
        events[link].went_cold   = ($urandom_range(99) < 1);
        events[link].retune_late = ($urandom_range(99) < 2);
        events[link].skew_error  = ($urandom_range(199) < 1);
        drops[link]              = ($urandom_range(99) < 2);
        if ($urandom_range(99) < 3) acks[link] = NUM_IRQ_CAUSES'($urandom());
        if ($urandom_range(999) < 2) clears[link] = 1'b1;
        changes[link] = ($urandom_range(99) < 2);
      end
      // The demapper writes at most one lost symbol a cycle
      if ($urandom_range(99) < 30) lost_pick = $urandom_range(NUM_LINKS - 1);
      snr_valid = ($urandom_range(99) < 20);
      snr_link  = LINK_W'($urandom_range(NUM_LINKS - 1));
      snr_value = 16'($urandom());
      // Same-link decision errors must be three cycles apart
      err_valid = ($urandom_range(99) < 40);
      err_link  = LINK_W'($urandom_range(NUM_LINKS - 1));
      err_value = 16'($urandom());
      if (int'(err_link) == recent_demap_link[0] || int'(err_link) == recent_demap_link[1])
        err_valid = 1'b0;
      erase_valid = ($urandom_range(99) < 30);
      erase_link_value = LINK_W'($urandom_range(NUM_LINKS - 1));
      burst = ($urandom_range(99) < 15);
      erase_count = burst ? 0 : random_bins();
    end

    // Directed parts of the cycle
    if (hit_link >= 0) begin
      clears[hit_link] = 1'b0;
      result_valid = 1'b1;
      result.link = LINK_W'(hit_link);
      result.hit = 1'b1;
    end
    if (drop_link >= 0) drops[drop_link] = 1'b1;
    if (lost_link >= 0) lost_pick = lost_link;
    if (late_link >= 0) events[late_link].retune_late = 1'b1;
    if (erase_link >= 0) begin
      clears[erase_link] = 1'b0;
      erase_valid = 1'b1;
      erase_link_value = LINK_W'(erase_link);
      erase_count = erase_bins;
      burst = erase_burst;
    end

    pool_result_valid    = result_valid;
    pool_result          = result;
    hop_stats_events     = events;
    sched_stats_dropped  = drops;
    demap_stats_lost_valid = (lost_pick >= 0);
    demap_stats_lost_link  = (lost_pick >= 0) ? LINK_W'(lost_pick) : '0;
    est_stats_valid      = snr_valid;
    est_stats_link       = snr_link;
    est_stats_snr        = snr_value;
    demap_stats_valid    = err_valid;
    demap_stats_link     = err_link;
    demap_stats_err      = err_value;
    eq_stats_erase_valid = erase_valid;
    eq_stats_erase_link  = erase_link_value;
    eq_stats_erase_bins  = ERASE_BINS_W'(erase_count);
    eq_stats_erase_burst = burst;
    regs_stats_clear     = clears;
    regs_stats_irq_ack   = acks;
    quality_stats_change = changes;
    for (int link = 0; link < MAX_LINKS; link++) begin
      refusals[link] = (random_level > 0) && ($urandom_range(63) == 0);
    end
    set_stats_refused    = refusals;

    recent_demap_link[1] = recent_demap_link[0];
    recent_demap_link[0] = err_valid ? int'(err_link) : -1;

    // Model of this cycle
    expected_irq         = |model.pending_vector();
    if (result_valid) model.search_result(int'(result.link), result.hit);
    if (snr_valid) model.pilot_snr(int'(snr_link), snr_value);
    if (err_valid) model.decision_error(int'(err_link), err_value);
    if (erase_valid) model.erase_report(int'(erase_link_value), erase_count, burst);
    for (int link = 0; link < NUM_LINKS; link++) begin
      bit burst_here;
      bit lost_here;
      burst_here = erase_valid && burst && int'(erase_link_value) == link;
      lost_here = (lost_pick == link);
      if (drops[link]) model.symbol_dropped(link);
      if (lost_here) model.symbol_dropped(link);
      if (events[link].retune_late) model.retune_late(link);
      model.irq_cycle(link, link_stats_model::causes_of(events[link],
                                                        drops[link] | lost_here,
                                                        burst_here,
                                                        refusals[link], changes[link]),
                     acks[link]);
      if (clears[link]) model.clear(link);
    end

    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    compare();
  endtask

  task automatic set_enables(input bit all_on);
    blx_irq_causes_t [MAX_LINKS-1:0] enables;
    for (int link = 0; link < NUM_LINKS; link++) begin
      enables[link] = all_on ? '1 : NUM_IRQ_CAUSES'($urandom());
      model.irq_enable[link] = enables[link];
    end
    regs_stats_irq_enable = enables;
  endtask

  // W1C of a cause in the cycle the same cause sets again
  task automatic ack_in_set_cycle();
    blx_link_events_t [MAX_LINKS-1:0] events;
    blx_irq_causes_t  [MAX_LINKS-1:0] acks;
    events = '0;
    acks = '0;

    // Set search_miss and skew_error on link 5
    events[5].search_miss = 1'b1;
    events[5].skew_error = 1'b1;
    hop_stats_events = events;
    expected_irq = |model.pending_vector();
    model.irq_cycle(5, link_stats_model::causes_of(events[5], 1'b0), '0);
    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    hop_stats_events = '0;
    compare();

    // Ack both while search_miss sets again
    events = '0;
    events[5].search_miss = 1'b1;
    acks[5] = 5'b10001;
    hop_stats_events = events;
    regs_stats_irq_ack = acks;
    expected_irq = |model.pending_vector();
    model.irq_cycle(5, link_stats_model::causes_of(events[5], 1'b0), acks[5]);
    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    hop_stats_events   = '0;
    regs_stats_irq_ack = '0;
    compare();
    if (stats_regs_irq_status[5] !== 5'b00001) begin
      errors++;
      $error("ack in set cycle: status 0x%0h, expected search_miss kept and skew_error cleared",
             stats_regs_irq_status[5]);
    end
  endtask

  // EVM filter against the worked example of the statistics section
  task automatic evm_example();
    localparam int LINK = 7;
    int symbol;
    regs_stats_clear = MAX_LINKS'(1) << LINK;
    model.clear(LINK);
    expected_irq = |model.pending_vector();
    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    regs_stats_clear = '0;
    quality_stats_change = '0;
    for (symbol = 1; symbol <= 150; symbol++) begin
      demap_stats_valid = 1'b1;
      demap_stats_link  = LINK_W'(LINK);
      demap_stats_err   = 16'd1000;
      model.decision_error(LINK, 16'd1000);
      repeat (4) begin
        expected_irq = |model.pending_vector();
        @(posedge clk);
        model.evm_edge();
        @(negedge clk);
        demap_stats_valid = 1'b0;
      end
      compare();
      if ((symbol == 1 && stats_regs_info[LINK].evm !== 16'd62) ||
          (symbol == 2 && stats_regs_info[LINK].evm !== 16'd121) ||
          (symbol == 16 && stats_regs_info[LINK].evm !== 16'd643) ||
          (symbol == 100 && stats_regs_info[LINK].evm !== 16'd997) ||
          (symbol == 150 && stats_regs_info[LINK].evm !== 16'd999)) begin
        mismatch($sformatf("evm after %0d symbols", symbol), LINK, stats_regs_info[LINK].evm, -1);
      end
    end
  endtask

  // Erasure reports of one link after a start: what erasure off reports, then the register map's
  // example of 3 bins erased in one symbol and a burst symbol after it
  task automatic erase_example();
    localparam int LINK = 9;
    regs_stats_clear = MAX_LINKS'(1) << LINK;
    model.clear(LINK);
    expected_irq = |model.pending_vector();
    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    regs_stats_clear = '0;
    compare();
    repeat (3) run_cycle(-1, -1, -1, 0, LINK, 0, 1'b0);
    if (stats_regs_info[LINK].erased_bins !== 16'd0 || stats_regs_info[LINK].bursts !== 16'd0 ||
        stats_regs_irq_status[LINK].burst !== 1'b0) begin
      errors++;
      $error("a report of no bins and no burst moved the erasure statistics of link %0d", LINK);
    end
    run_cycle(-1, -1, -1, 0, LINK, 3, 1'b0);
    run_cycle(-1, -1, -1, 0, LINK, 0, 1'b1);
    if ({stats_regs_info[LINK].bursts, stats_regs_info[LINK].erased_bins} !== 32'h0001_0003 ||
        stats_regs_irq_status[LINK].burst !== 1'b1) begin
      errors++;
      $error("3 erased bins and a burst read 0x%08h with burst cause %0b on link %0d",
             {stats_regs_info[LINK].bursts, stats_regs_info[LINK].erased_bins},
             stats_regs_irq_status[LINK].burst, LINK);
    end
  endtask

  // W1C of the burst cause in the cycle a burst is reported again
  task automatic burst_ack_in_set_cycle();
    localparam int LINK = 11;
    blx_irq_causes_t [MAX_LINKS-1:0] acks;
    run_cycle(-1, -1, -1, 0, LINK, 0, 1'b1);
    acks = '0;
    acks[LINK].burst = 1'b1;
    acks[LINK].went_cold = 1'b1;
    regs_stats_irq_ack = acks;
    expected_irq = |model.pending_vector();
    model.erase_report(LINK, 0, 1'b1);
    model.irq_cycle(LINK, link_stats_model::causes_of('0, 1'b0, 1'b1), acks[LINK]);
    eq_stats_erase_valid = 1'b1;
    eq_stats_erase_link  = LINK_W'(LINK);
    eq_stats_erase_bins  = '0;
    eq_stats_erase_burst = 1'b1;
    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    idle_inputs();
    compare();
    if (stats_regs_irq_status[LINK].burst !== 1'b1) begin
      errors++;
      $error("burst cause acknowledged in the cycle a burst set it was cleared");
    end
  endtask

  // Symbols lost in the FFT feed count and interrupt as dropped symbols: alone, with a scheduler
  // drop of the same link in the same cycle, and with one of another link
  task automatic lost_symbols();
    localparam int LINK = 12;
    localparam int OTHER = 13;
    blx_irq_causes_t [MAX_LINKS-1:0] acks;
    regs_stats_clear = (MAX_LINKS'(1) << LINK) | (MAX_LINKS'(1) << OTHER);
    acks = '0;
    acks[LINK] = '1;
    acks[OTHER] = '1;
    regs_stats_irq_ack = acks;
    model.clear(LINK);
    model.clear(OTHER);
    model.irq_cycle(LINK, '0, '1);
    model.irq_cycle(OTHER, '0, '1);
    expected_irq = |model.pending_vector();
    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    idle_inputs();
    compare();

    run_cycle(-1, -1, -1, 0, -1, 0, 1'b0, LINK);
    if (stats_regs_info[LINK].dropped !== 16'd1 || stats_regs_irq_status[LINK].dropped !== 1'b1)
    begin
      errors++;
      $error("a lost symbol left %0d dropped symbols and dropped cause %0b on link %0d",
             stats_regs_info[LINK].dropped, stats_regs_irq_status[LINK].dropped, LINK);
    end

    run_cycle(-1, LINK, -1, 0, -1, 0, 1'b0, LINK);
    if (stats_regs_info[LINK].dropped !== 16'd3) begin
      errors++;
      $error("a lost symbol and a drop of link %0d in one cycle counted %0d, expected 3 in all",
             LINK, stats_regs_info[LINK].dropped);
    end

    run_cycle(-1, OTHER, -1, 0, -1, 0, 1'b0, LINK);
    if (stats_regs_info[LINK].dropped !== 16'd4 || stats_regs_info[OTHER].dropped !== 16'd1 ||
        stats_regs_irq_status[OTHER].dropped !== 1'b1) begin
      errors++;
      $error("a lost symbol of link %0d with a drop of link %0d counted %0d and %0d, expected 4 and 1",
             LINK, OTHER, stats_regs_info[LINK].dropped, stats_regs_info[OTHER].dropped);
    end

    run_cycle(-1, LINK, -1, 0, -1, 0, 1'b0, OTHER);
    if (stats_regs_info[LINK].dropped !== 16'd5 || stats_regs_info[OTHER].dropped !== 16'd2) begin
      errors++;
      $error("a drop of link %0d with a lost symbol of link %0d counted %0d and %0d, expected 5 and 2",
             LINK, OTHER, stats_regs_info[LINK].dropped, stats_regs_info[OTHER].dropped);
    end

    // Acknowledged in the cycle a lost symbol sets the cause again, it stays set
    idle_inputs();
    acks = '0;
    acks[OTHER].dropped = 1'b1;
    regs_stats_irq_ack = acks;
    demap_stats_lost_valid = 1'b1;
    demap_stats_lost_link = LINK_W'(OTHER);
    expected_irq = |model.pending_vector();
    model.symbol_dropped(OTHER);
    model.irq_cycle(OTHER, link_stats_model::causes_of('0, 1'b1), acks[OTHER]);
    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    idle_inputs();
    compare();
    if (stats_regs_irq_status[OTHER].dropped !== 1'b1 || stats_regs_info[OTHER].dropped !== 16'd3)
    begin
      errors++;
      $error("lost symbol in the acknowledge cycle: dropped cause %0b, count %0d on link %0d",
             stats_regs_irq_status[OTHER].dropped, stats_regs_info[OTHER].dropped, OTHER);
    end
  endtask

  initial begin
    model = new(NUM_LINKS);
    errors = 0;
    checks = 0;
    expected_irq = 1'b0;
    recent_demap_link = '{-1, -1};
    rst_n = 1'b0;
    regs_stats_irq_enable = '0;
    idle_inputs();
    repeat (4) @(posedge clk);
    @(negedge clk);
    compare();
    rst_n = 1'b1;

    // Random traffic with every cause enabled, then with random enables
    set_enables(1'b1);
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if (cycle % 5000 == 2500) set_enables(1'b0);
      run_cycle(-1, -1, -1, 1);
    end

    // Quiet cycles let the irq line fall once every status is acknowledged
    idle_inputs();
    expected_irq = |model.pending_vector();
    for (int link = 0; link < NUM_LINKS; link++) model.irq_cycle(link, '0, '1);
    begin
      blx_irq_causes_t [MAX_LINKS-1:0] all_acks;
      all_acks = '1;
      regs_stats_irq_ack = all_acks;
    end
    @(posedge clk);
    model.evm_edge();
    @(negedge clk);
    regs_stats_irq_ack = '0;
    compare();
    for (int cycle = 0; cycle < 4; cycle++) run_cycle(-1, -1, -1, 0);
    if (irq !== 1'b0) begin
      errors++;
      $error("irq still high with every status acknowledged");
    end

    ack_in_set_cycle();
    evm_example();
    erase_example();
    burst_ack_in_set_cycle();
    lost_symbols();

    // Saturation of every counter on one link. The erased bin count goes up by 20 on every
    // sixteenth cycle, so it passes 0xFFFF by more than one, and a burst comes on the others. A
    // lost symbol comes with the drop on two of every three cycles.
    for (int cycle = 0; cycle < SATURATION_CYCLES; cycle++) begin
      run_cycle(SATURATED_LINK, SATURATED_LINK, SATURATED_LINK, (cycle % 16 == 0) ? 1 : 0,
                SATURATED_LINK, (cycle % 16 == 0) ? MAX_ERASED_BINS : 0, cycle % 16 != 0,
                (cycle % 3 != 0) ? SATURATED_LINK : -1);
    end
    if (stats_regs_info[SATURATED_LINK].search_hits !== 16'hFFFF ||
        stats_regs_info[SATURATED_LINK].dropped !== 16'hFFFF ||
        stats_regs_info[SATURATED_LINK].retunes_late !== 16'hFFFF ||
        stats_regs_info[SATURATED_LINK].erased_bins !== 16'hFFFF ||
        stats_regs_info[SATURATED_LINK].bursts !== 16'hFFFF) begin
      errors++;
      $error("counters of link %0d did not saturate", SATURATED_LINK);
    end

    // Reset in mid-traffic clears everything
    run_cycle(-1, -1, -1, 1);
    rst_n = 1'b0;
    @(posedge clk);
    model.reset();
    set_enables(1'b1);
    idle_inputs();
    expected_irq = 1'b0;
    @(negedge clk);
    compare();
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 200; cycle++) run_cycle(-1, -1, -1, 1);

    $display("%0d cycles compared, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
