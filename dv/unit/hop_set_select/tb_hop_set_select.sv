// Unit test of blx_hop_set_select against the hop set model
module tb_hop_set_select;
  import blx_pkg::*;
  import blx_ref_pkg::*;
  import blx_hopset_pkg::DRAW_W;
  import blx_hopset_pkg::SET_SIZE_W;
  import blx_hopset_pkg::blx_freq_set_t;
  import tb_hop_set_pkg::*;

  localparam int LATENCY = 5;
  localparam int TAG_W = 7;
  localparam int RELEASE_DRAWS = 40_000;
  localparam int RANDOM_REQUESTS = 40_000;
  localparam int SPREAD_DRAWS = 8_192;
  localparam real SPREAD_TAIL = 0.01;
  localparam real NORMAL_QUANTILE_99 = 2.326348;
  localparam int WATCHDOG_CYCLES = 400_000;

  logic                   clk;
  logic                   rst_n;
  logic                   in_valid;
  logic [     DRAW_W-1:0] in_draw;
  blx_freq_set_t          in_set;
  logic [ SET_SIZE_W-1:0] in_size;
  logic [      TAG_W-1:0] in_tag;
  logic                   out_valid;
  logic [ SET_SIZE_W-1:0] out_rank;
  logic [     FREQ_W-1:0] out_freq;
  logic [      TAG_W-1:0] out_tag;

  blx_hop_set_select #(
      .TAG_W(TAG_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_draw  (in_draw),
      .in_set   (in_set),
      .in_size  (in_size),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_rank (out_rank),
      .out_freq (out_freq),
      .out_tag  (out_tag)
  );

  typedef struct {
    int rank;
    int freq;
    int due;
    int tag;
  } expected_t;

  expected_t expected_q[$];
  int cycle;
  int errors;
  int compared;
  int requests;
  int frequency_counts[NUM_FREQS];
  bit counting;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endfunction

  // Scoreboard, sampled after each edge
  always @(posedge clk) begin
    #2;
    if (!rst_n) begin
      if (out_valid !== 1'b0) fail("out_valid high in reset");
    end else if (expected_q.size() > 0 && expected_q[0].due == cycle) begin
      expected_t item;
      item = expected_q.pop_front();
      compared++;
      if (out_valid !== 1'b1) fail($sformatf("no result for request %0d", item.tag));
      else if (out_rank !== SET_SIZE_W'(item.rank) || out_freq !== FREQ_W'(item.freq) ||
               out_tag !== TAG_W'(item.tag))
        fail($sformatf("request %0d: rank %0d freq %0d tag %0d, expected rank %0d freq %0d tag %0d",
                       item.tag, out_rank, out_freq, out_tag, item.rank, item.freq,
                       TAG_W'(item.tag)));
      else if (counting) frequency_counts[out_freq]++;
    end else if (out_valid !== 1'b0) begin
      fail("result with no request");
    end
  end

  task automatic idle();
    in_valid = 1'b0;
    in_draw  = '0;
    in_set   = '0;
    in_size  = '0;
    in_tag   = '0;
  endtask

  // One request in this cycle, result due LATENCY edges later
  // A release frequency given replaces the model's as the expected frequency
  task automatic request(bit [15:0] draw, blx_ref_freq_set_t set, int release_freq = -1);
    expected_t item;
    int size;
    size = blx_ref_hop_set::count(set);
    in_valid = 1'b1;
    in_draw  = draw;
    in_set   = set;
    in_size  = SET_SIZE_W'(size);
    in_tag   = TAG_W'(requests);
    item.rank = blx_ref_hop_set::rank(draw, size);
    item.freq = (release_freq >= 0) ? release_freq : blx_ref_hop_set::member(set, item.rank);
    item.due  = cycle + LATENCY;
    item.tag  = requests++;
    expected_q.push_back(item);
    @(posedge clk);
    #1;
    idle();
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic drain();
    while (expected_q.size() > 0) @(posedge clk);
    @(posedge clk);
    #1;
  endtask

  // With all 40 the frequency is the release's exactly
  task automatic release_frequencies();
    blx_ref_hop_gen generator;
    int mismatches;
    generator = new();
    mismatches = 0;
    for (int draw = 0; draw < RELEASE_DRAWS; draw++) begin
      if (draw % 1000 == 0) generator.load(SEED_W'($urandom()));
      generator.step();
      if (blx_ref_hop_set::freq(generator.state, '1) != generator.freq()) mismatches++;
      request(generator.state[31:16], '1, generator.freq());
    end
    drain();
    if (mismatches != 0) fail($sformatf("model differs from the release on %0d draws", mismatches));
    $display("release frequencies: %0d generator values with all 40", RELEASE_DRAWS);
  endtask

  // Draws at the edges of every rank, for every size the port takes
  task automatic rank_edges();
    tb_set_draw sets;
    sets = new();
    for (int size = 1; size <= NUM_FREQS; size++) begin
      blx_ref_freq_set_t set;
      set = sets.draw_set(size);
      request(16'h0000, set);
      request(16'hFFFF, set);
      for (int rank = 1; rank < size; rank++) begin
        int first;
        first = ((rank << 16) + size - 1) / size;
        request(16'(first), set);
        request(16'(first - 1), set);
      end
    end
    drain();
  endtask

  // Random sets and draws, back to back or with gaps
  task automatic random_requests();
    tb_set_draw sets;
    sets = new();
    for (int index = 0; index < RANDOM_REQUESTS; index++) begin
      if (index % 8 == 0) begin
        if (!sets.randomize()) $fatal(1, "set draw failed");
      end
      request(16'($urandom()), sets.set);
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(1, 4));
    end
    drain();
  endtask

  // Use of every member and a chi-square test of the counts over one link's generator values
  task automatic spread(int size);
    tb_set_draw sets;
    blx_ref_hop_gen generator;
    blx_ref_freq_set_t set;
    int counts[];
    int unused;
    real statistic;
    real critical;
    real approximation;

    sets = new();
    generator = new();
    set = sets.draw_set(size);
    generator.load(SEED_W'($urandom()));
    frequency_counts = '{default: 0};
    counting = 1'b1;
    for (int draw = 0; draw < SPREAD_DRAWS; draw++) begin
      generator.step();
      request(generator.state[31:16], set);
    end
    drain();
    counting = 1'b0;

    counts = new[size];
    unused = 0;
    for (int position = 0; position < size; position++) begin
      counts[position] = frequency_counts[blx_ref_hop_set::member(set, position)];
      if (counts[position] == 0) unused++;
    end
    for (int freq = 0; freq < NUM_FREQS; freq++) begin
      if (!set[freq] && frequency_counts[freq] != 0)
        fail($sformatf("frequency %0d outside the set used %0d times", freq, frequency_counts[freq]));
    end
    statistic = tb_chi_square::statistic(counts, real'(SPREAD_DRAWS) / size);
    critical = tb_chi_square::critical(size - 1, SPREAD_TAIL);
    approximation = tb_chi_square::critical_approximation(size - 1, NORMAL_QUANTILE_99);
    $display("spread over %0d frequencies (set %h): %0d draws, chi-square %.2f, 1%% critical %.3f",
             size, set, SPREAD_DRAWS, statistic, critical);
    if (unused != 0) fail($sformatf("%0d of %0d set frequencies never used", unused, size));
    if (critical < 0.99 * approximation || critical > 1.01 * approximation)
      fail($sformatf("critical value %.3f far from its approximation %.3f", critical,
                     approximation));
    if (!(statistic < critical))
      fail($sformatf("chi-square %.2f over its critical value %.3f", statistic, critical));
  endtask

  // Reset with requests in flight, then a request in the first cycle after reset
  task automatic reset_in_traffic();
    tb_set_draw sets;
    sets = new();
    if (!sets.randomize()) $fatal(1, "set draw failed");
    repeat (LATENCY - 1) begin
      in_valid = 1'b1;
      in_draw  = 16'($urandom());
      in_set   = sets.set;
      in_size  = SET_SIZE_W'(sets.size);
      in_tag   = TAG_W'($urandom());
      @(posedge clk);
      #1;
    end
    idle();
    rst_n = 1'b0;
    expected_q.delete();
    wait_cycles(3);
    rst_n = 1'b1;
    request(16'($urandom()), sets.set);
    drain();
  endtask

  initial begin
    errors = 0;
    compared = 0;
    counting = 1'b0;
    idle();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    request(16'($urandom()), '1);

    release_frequencies();
    rank_edges();
    random_requests();
    spread(20);
    spread(32);
    reset_in_traffic();
    random_requests();

    $display("%0d results compared, %0d errors", compared, errors);
    if (errors == 0 && compared > 0) $display("TEST PASSED");
    $finish;
  end
endmodule
