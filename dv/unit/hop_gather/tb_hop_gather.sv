// Unit test of blx_hop_gather against a model of each hop's descriptor and booking order
module tb_hop_gather;
  import blx_pkg::*;
  import blx_hopset_pkg::*;

  localparam int NUM_LINKS = MAX_LINKS;
  localparam int ROUNDS = 24;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int FIRST_HOP = 100;

  // Kinds of hop the rounds draw from
  typedef enum int {
    KIND_CLEAN,
    KIND_BURSTS,
    KIND_DROPS,
    KIND_ALL_DROPPED,
    KIND_MISS_LOUD,
    KIND_MISS_QUIET,
    KIND_COLD,
    KIND_NO_RESULT,
    NUM_KINDS
  } hop_kind_e;

  logic                                                   clk;
  logic                                                   rst_n;
  logic                 [MAX_LINKS-1:0]                   hop_regs_apply;
  logic                 [MAX_LINKS-1:0]                   apply_start;
  logic                 [MAX_LINKS-1:0]                   apply_parity;
  blx_hop_quality_cfg_t [MAX_LINKS-1:0]                   apply_cfg;
  logic                 [MAX_LINKS-1:0][FLOOR_LEVEL_W-1:0] apply_floor_level;
  blx_freq_set_t        [MAX_LINKS-1:0]                   apply_set;
  logic [MAX_LINKS-1:0][HOP_SLOTS-1:0][FLOOR_LEVEL_W-1:0] slot_floor_level;
  logic                                                   pool_result_valid;
  blx_search_result_t                                     pool_result;
  logic                                                   eq_stats_erase_valid;
  logic                 [   LINK_W-1:0]                   eq_stats_erase_link;
  logic                                                   eq_stats_erase_burst;
  logic                                                   demap_stats_valid;
  logic                 [   LINK_W-1:0]                   demap_stats_link;
  logic                                                   demap_stats_hop_parity;
  logic                 [  SCORE_W-1:0]                   demap_stats_err;
  logic                                                   demap_hop_end_valid;
  logic                 [   LINK_W-1:0]                   demap_hop_end_link;
  logic                                                   demap_hop_end_parity;
  logic                                                   hop_end_valid;
  logic                                                   hop_end_ready;
  blx_hop_end_t                                           hop_end;

  blx_hop_gather #(
      .NUM_LINKS(NUM_LINKS)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hop_regs_apply        (hop_regs_apply),
      .apply_start           (apply_start),
      .apply_parity          (apply_parity),
      .apply_cfg             (apply_cfg),
      .apply_floor_level     (apply_floor_level),
      .apply_set             (apply_set),
      .slot_floor_level      (slot_floor_level),
      .pool_result_valid     (pool_result_valid),
      .pool_result           (pool_result),
      .eq_stats_erase_valid  (eq_stats_erase_valid),
      .eq_stats_erase_link   (eq_stats_erase_link),
      .eq_stats_erase_burst  (eq_stats_erase_burst),
      .demap_stats_valid     (demap_stats_valid),
      .demap_stats_link      (demap_stats_link),
      .demap_stats_hop_parity(demap_stats_hop_parity),
      .demap_stats_err       (demap_stats_err),
      .demap_hop_end_valid   (demap_hop_end_valid),
      .demap_hop_end_link    (demap_hop_end_link),
      .demap_hop_end_parity  (demap_hop_end_parity),
      .hop_end_valid         (hop_end_valid),
      .hop_end_ready         (hop_end_ready),
      .hop_end               (hop_end)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int errors;
  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  // Model state: what each link's open hop has gathered, and the descriptors owed per link
  blx_hop_end_t open_hop[NUM_LINKS][2];
  hop_kind_e open_kind[NUM_LINKS][2];
  blx_hop_end_t owed[NUM_LINKS][$];
  hop_kind_e owed_kind[NUM_LINKS][$];
  int delivered[NUM_KINDS];
  int hop_ends_taken;
  int waits_behind_next_apply;

  // A hop is booked at its end, or at the apply point that reclaims its slot when that comes
  // first and the hop has closed (its next apply point has come). The link then skips the late
  // end and every error before it. A start aborts the other slot's open hop.
  bit slot_live[NUM_LINKS][2];
  bit slot_closed[NUM_LINKS][2];
  int ends_owed[NUM_LINKS];
  int bookings_expected;
  int reclaim_bookings;
  int skipped_ends;
  int skipped_errors;
  longint last_take[NUM_LINKS];

  function automatic void book(int link, int slot);
    owed[link].push_back(open_hop[link][slot]);
    owed_kind[link].push_back(open_kind[link][slot]);
    bookings_expected++;
  endfunction

  function automatic void model_apply(int link, int hop, bit start);
    int slot;
    slot = hop % 2;
    if (slot_live[link][slot] && slot_closed[link][slot]) begin
      book(link, slot);
      ends_owed[link]++;
      reclaim_bookings++;
    end
    if (start) begin
      slot_live[link][1-slot] = 1'b0;
      slot_closed[link][1-slot] = 1'b0;
    end else begin
      slot_closed[link][1-slot] = 1'b1;
    end
    slot_live[link][slot] = 1'b1;
    slot_closed[link][slot] = 1'b0;
  endfunction

  function automatic void model_error(int link, int hop, bit burst, logic [SCORE_W-1:0] err);
    int slot;
    slot = hop % 2;
    if (ends_owed[link] > 0) begin
      skipped_errors++;
    end else if (burst) begin
      open_hop[link][slot].burst_count++;
    end else begin
      open_hop[link][slot].err_sum += ERR_SUM_W'(err);
      open_hop[link][slot].clean_count++;
    end
  endfunction

  function automatic void model_end(int link, int hop);
    if (ends_owed[link] > 0) begin
      ends_owed[link]--;
      skipped_ends++;
    end else begin
      book(link, hop % 2);
      slot_live[link][hop%2] = 1'b0;
    end
  endfunction

  // Table side: ready is dropped at random, as the table does while it works, and held low on
  // demand
  bit ready_hold;

  always @(posedge clk) begin
    hop_end_ready <= rst_n && !ready_hold && ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && hop_end_valid && hop_end_ready) begin
      int link;
      blx_hop_end_t expected;
      link = int'(hop_end.link);
      hop_ends_taken++;
      if (cycle - last_take[link] < 16)
        fail($sformatf("link %0d: hop ends taken %0d cycles apart", link, cycle - last_take[link]));
      last_take[link] = cycle;
      if (owed[link].size() == 0) begin
        fail($sformatf("link %0d: hop end that no hop owed", link));
      end else begin
        expected = owed[link].pop_front();
        delivered[owed_kind[link].pop_front()]++;
        if (hop_end !== expected)
          fail($sformatf("link %0d: hop end %h, the model gives %h", link, hop_end, expected));
      end
    end
  end

  // Drivers
  task automatic idle_inputs();
    hop_regs_apply       <= '0;
    apply_start          <= '0;
    pool_result_valid    <= 1'b0;
    eq_stats_erase_valid <= 1'b0;
    demap_stats_valid    <= 1'b0;
    demap_hop_end_valid  <= 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    idle_inputs();
  endtask

  function automatic blx_hop_quality_cfg_t random_cfg();
    blx_hop_quality_cfg_t cfg;
    cfg = {$urandom(), $urandom(), $urandom()};
    return cfg;
  endfunction

  // Apply points of every link, several links in one cycle at times
  task automatic apply_round(int hop);
    int order[$];
    for (int link = 0; link < NUM_LINKS; link++) order.push_back(link);
    order.shuffle();
    foreach (order[i]) begin
      int link;
      int slot;
      hop_kind_e kind;
      link = order[i];
      slot = hop % 2;
      kind = hop_kind_e'($urandom_range(0, NUM_KINDS - 1));
      hop_regs_apply[link] <= 1'b1;
      apply_parity[link] <= 1'(hop);
      apply_cfg[link] <= random_cfg();
      apply_floor_level[link] <= FLOOR_LEVEL_W'($urandom());
      apply_set[link] <= {$urandom(), $urandom()};
      #0;
      model_apply(link, hop, 1'b0);
      open_kind[link][slot] = kind;
      open_hop[link][slot] = '0;
      open_hop[link][slot].link = LINK_W'(link);
      if ($urandom_range(0, 2) == 0) @(posedge clk) idle_inputs();
    end
    step();
    foreach (order[i]) begin
      int link;
      link = order[i];
      open_hop[link][hop % 2].cfg = apply_cfg[link];
      open_hop[link][hop % 2].set = apply_set[link];
    end
  endtask

  // A processed symbol's burst verdict, then its decision error a few cycles later
  task automatic send_error(int link, int hop, bit burst, logic [SCORE_W-1:0] err);
    eq_stats_erase_valid <= 1'b1;
    eq_stats_erase_link <= LINK_W'(link);
    eq_stats_erase_burst <= burst;
    step();
    repeat ($urandom_range(2, 7)) step();
    demap_stats_valid <= 1'b1;
    demap_stats_link <= LINK_W'(link);
    demap_stats_hop_parity <= 1'(hop);
    demap_stats_err <= err;
    model_error(link, hop, burst, err);
  endtask

  task automatic search_result(int link, int hop);
    int slot;
    hop_kind_e kind;
    blx_search_result_t result;
    slot = hop % 2;
    kind = open_kind[link][slot];
    if (kind == KIND_NO_RESULT) return;
    result = '0;
    result.link = LINK_W'(link);
    result.hop = HOP_W'(hop);
    result.epoch = EPOCH_W'($urandom());
    result.freq = FREQ_W'($urandom_range(0, NUM_FREQS - 1));
    result.cold = (kind == KIND_COLD);
    result.hit = !(kind inside {KIND_MISS_LOUD, KIND_MISS_QUIET}) && ($urandom_range(0, 3) != 0
        || kind != KIND_COLD);
    result.quiet = (kind == KIND_MISS_QUIET) || (result.hit && $urandom_range(0, 1) == 1);
    result.metric = METRIC_W'($urandom());
    pool_result_valid <= 1'b1;
    pool_result <= result;
    step();
    open_hop[link][slot].freq = result.freq;
    open_hop[link][slot].warm = !result.cold;
    open_hop[link][slot].acq_miss = !result.hit;
    open_hop[link][slot].quiet = result.quiet;
  endtask

  // One data symbol: its burst verdict, then its error a few cycles later, or nothing if dropped.
  // The hop end of symbol 13 comes with the last error, as in the block, or some cycles later.
  task automatic symbol(int link, int hop, int index);
    int slot;
    hop_kind_e kind;
    bit dropped;
    bit burst;
    logic [SCORE_W-1:0] err;
    slot = hop % 2;
    kind = open_kind[link][slot];
    dropped = (kind == KIND_ALL_DROPPED) || (kind == KIND_DROPS && $urandom_range(0, 2) == 0);
    burst = (kind == KIND_BURSTS && $urandom_range(0, 2) == 0) ||
        (kind != KIND_CLEAN && $urandom_range(0, 19) == 0);
    err = ($urandom_range(0, 9) == 0) ? SCORE_W'('hFFFF) : SCORE_W'($urandom());
    if (!dropped) send_error(link, hop, burst, err);
    if (index == NUM_DATA_SYMBOLS - 1) begin
      if (!dropped && $urandom_range(0, 1) == 1) begin
        step();
        repeat ($urandom_range(0, 3)) step();
      end
      demap_hop_end_valid <= 1'b1;
      demap_hop_end_link <= LINK_W'(link);
      demap_hop_end_parity <= 1'(hop);
      model_end(link, hop);
    end
    step();
  endtask

  // A symbol that leaves after its hop's slot may have been reclaimed: dropped, or processed
  // with its error (above the rated input an admitted job can finish that late)
  task automatic late_symbol(int link, int hop, int index, bit dropped);
    bit burst;
    logic [SCORE_W-1:0] err;
    burst = $urandom_range(0, 4) == 0;
    err = SCORE_W'($urandom());
    if (!dropped) send_error(link, hop, burst, err);
    if (index == NUM_DATA_SYMBOLS - 1) begin
      demap_hop_end_valid <= 1'b1;
      demap_hop_end_link <= LINK_W'(link);
      demap_hop_end_parity <= 1'(hop);
      model_end(link, hop);
    end
    step();
  endtask

  // Apply point or start of one link
  task automatic apply_one(int link, int hop, bit start);
    blx_hop_quality_cfg_t cfg;
    blx_freq_set_t set;
    int slot;
    slot = hop % 2;
    cfg = random_cfg();
    set = {$urandom(), $urandom()};
    hop_regs_apply[link] <= 1'b1;
    apply_start[link] <= start;
    apply_parity[link] <= 1'(hop);
    apply_cfg[link] <= cfg;
    apply_floor_level[link] <= FLOOR_LEVEL_W'($urandom());
    apply_set[link] <= set;
    model_apply(link, hop, start);
    open_kind[link][slot] = KIND_CLEAN;
    open_hop[link][slot] = '0;
    open_hop[link][slot].link = LINK_W'(link);
    open_hop[link][slot].cfg = cfg;
    open_hop[link][slot].set = set;
    step();
  endtask

  // Output stall on some links: hop h keeps back symbol 13, h + 1 symbols 12 and 13, and h + 2
  // and h + 3 everything, so that the apply points of h + 2 and h + 3 reclaim the slots of h and
  // h + 1 before their ends. The other links run as usual beside them.
  int stalled_back[NUM_LINKS][$];

  task automatic stall_round(int hop, int first_held[NUM_LINKS]);
    int order[$];
    apply_round(hop);
    for (int link = 0; link < NUM_LINKS; link++) order.push_back(link);
    order.shuffle();
    foreach (order[i]) search_result(order[i], hop);
    for (int index = 0; index < NUM_DATA_SYMBOLS; index++) begin
      order.shuffle();
      foreach (order[i]) begin
        if (index < first_held[order[i]]) symbol(order[i], hop, index);
        else stalled_back[order[i]].push_back(NUM_DATA_SYMBOLS * hop + index);
      end
    end
  endtask

  task automatic stall_phase(int hop);
    int stalled[$];
    int first_held[NUM_LINKS];
    int order[$];
    for (int link = 0; link < NUM_LINKS; link++) order.push_back(link);
    order.shuffle();
    for (int i = 0; i < NUM_LINKS / 4; i++) stalled.push_back(order[i]);
    for (int round = 0; round < 4; round++) begin
      for (int link = 0; link < NUM_LINKS; link++) first_held[link] = NUM_DATA_SYMBOLS;
      foreach (stalled[i]) first_held[stalled[i]] = (round == 0) ? 13 : (round == 1) ? 12 : 0;
      stall_round(hop + round, first_held);
    end

    // The stall ends: the first held symbol was admitted and brings its error late, the others
    // were overwritten and leave as dropped symbols
    stalled.shuffle();
    foreach (stalled[i]) begin
      int link;
      link = stalled[i];
      foreach (stalled_back[link][j]) begin
        late_symbol(link, stalled_back[link][j] / NUM_DATA_SYMBOLS,
                    stalled_back[link][j] % NUM_DATA_SYMBOLS, j != 0);
      end
      stalled_back[link].delete();
    end
    repeat (200) step();
  endtask

  // Stop and start on a few links: hop g ends while the table holds off, hop g + 1 is aborted
  // after six symbols, and the start loads hop g's slot while its end still waits
  task automatic restart_phase(int hop);
    int links[$];
    int order[$];
    for (int link = 0; link < NUM_LINKS; link++) order.push_back(link);
    order.shuffle();
    for (int i = 0; i < 4; i++) links.push_back(order[i]);
    foreach (links[i]) begin
      apply_one(links[i], hop, 1'b0);
      search_result(links[i], hop);
    end
    for (int index = 0; index < NUM_DATA_SYMBOLS - 1; index++) begin
      foreach (links[i]) symbol(links[i], hop, index);
    end
    foreach (links[i]) begin
      apply_one(links[i], hop + 1, 1'b0);
      search_result(links[i], hop + 1);
    end
    ready_hold = 1'b1;
    foreach (links[i]) symbol(links[i], hop, NUM_DATA_SYMBOLS - 1);
    for (int index = 0; index < 6; index++) begin
      foreach (links[i]) symbol(links[i], hop + 1, index);
    end
    repeat (5) step();
    foreach (links[i]) apply_one(links[i], hop + 10, 1'b1);
    repeat (5) step();
    ready_hold = 1'b0;

    // The new run: the first apply point finds the aborted hop's slot dead
    for (int run_hop = hop + 10; run_hop < hop + 13; run_hop++) begin
      if (run_hop != hop + 10) foreach (links[i]) apply_one(links[i], run_hop, 1'b0);
      foreach (links[i]) search_result(links[i], run_hop);
      for (int index = 0; index < NUM_DATA_SYMBOLS; index++) begin
        foreach (links[i]) symbol(links[i], run_hop, index);
      end
    end
    repeat (200) step();
  endtask

  // A round: apply, search, symbols 0 to 12 of every link, and symbol 13 of half of the links.
  // The rest end their hop after the next round's apply point.
  int late_links[$];

  task automatic run_round(int hop);
    int order[$];
    int next_late[$];
    apply_round(hop);
    foreach (late_links[i]) begin
      symbol(late_links[i], hop - 1, NUM_DATA_SYMBOLS - 1);
      waits_behind_next_apply++;
    end
    for (int link = 0; link < NUM_LINKS; link++) order.push_back(link);
    order.shuffle();
    foreach (order[i]) search_result(order[i], hop);
    for (int index = 0; index < NUM_DATA_SYMBOLS - 1; index++) begin
      order.shuffle();
      foreach (order[i]) symbol(order[i], hop, index);
    end
    order.shuffle();
    foreach (order[i]) begin
      if ($urandom_range(0, 1) == 1) next_late.push_back(order[i]);
      else symbol(order[i], hop, NUM_DATA_SYMBOLS - 1);
    end
    late_links = next_late;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    hop_ends_taken = 0;
    waits_behind_next_apply = 0;
    bookings_expected = 0;
    reclaim_bookings = 0;
    skipped_ends = 0;
    skipped_errors = 0;
    ready_hold = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++) last_take[link] = -16;
    apply_parity = '0;
    apply_cfg = '0;
    apply_floor_level = '0;
    apply_set = '0;
    pool_result = '0;
    eq_stats_erase_link = '0;
    eq_stats_erase_burst = 1'b0;
    demap_stats_link = '0;
    demap_stats_hop_parity = 1'b0;
    demap_stats_err = '0;
    demap_hop_end_link = '0;
    demap_hop_end_parity = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    step();

    // Reset state of the slots
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int slot = 0; slot < HOP_SLOTS; slot++) begin
        if (slot_floor_level[link][slot] !== '0)
          fail($sformatf("link %0d slot %0d: floor level %0d after reset", link, slot,
                         slot_floor_level[link][slot]));
      end
    end

    for (int round = 0; round < ROUNDS; round++) begin
      run_round(FIRST_HOP + round);

      // Floor levels of the slots the apply points loaded
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (slot_floor_level[link][(FIRST_HOP + round) % 2] !== apply_floor_level[link])
          fail($sformatf("link %0d: slot floor level %0d, the apply point gave %0d", link,
                         slot_floor_level[link][(FIRST_HOP + round) % 2],
                         apply_floor_level[link]));
      end
    end
    foreach (late_links[i]) symbol(late_links[i], FIRST_HOP + ROUNDS - 1, NUM_DATA_SYMBOLS - 1);
    repeat (200) step();
    stall_phase(FIRST_HOP + ROUNDS);
    restart_phase(FIRST_HOP + ROUNDS + 4);

    for (int link = 0; link < NUM_LINKS; link++) begin
      if (owed[link].size() != 0)
        fail($sformatf("link %0d: %0d hop ends never left", link, owed[link].size()));
    end
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      hop_kind_e name;
      name = hop_kind_e'(kind);
      $display("%s: %0d hop ends", name.name(), delivered[kind]);
      if (delivered[kind] < 20) fail($sformatf("%s: only %0d hop ends", name.name(),
                                               delivered[kind]));
    end
    $display("%0d hop ends taken, %0d ended after the next apply point", hop_ends_taken,
             waits_behind_next_apply);
    $display("%0d hops booked at a reclaim, %0d late ends and %0d late errors skipped",
             reclaim_bookings, skipped_ends, skipped_errors);
    if (hop_ends_taken != bookings_expected)
      fail($sformatf("%0d hop ends taken, %0d expected", hop_ends_taken, bookings_expected));
    if (bookings_expected != NUM_LINKS * (ROUNDS + 4) + 4 * 4)
      fail($sformatf("%0d hops booked in the model", bookings_expected));
    if (reclaim_bookings != NUM_LINKS / 2 || skipped_ends != NUM_LINKS / 2 ||
        skipped_errors != NUM_LINKS / 4)
      fail("the stall did not bring every held hop's end after its reclaim");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
