// Unit test of blx_hop_quality against the hop quality model
module tb_hop_quality;
  import blx_pkg::*;
  import blx_hopset_pkg::*;
  import blx_ref_pkg::*;
  import tb_hop_set_pkg::*;
  import tb_hop_quality_pkg::*;

  localparam int CLEAR_CYCLES = TABLE_DEPTH;
  localparam int MEASURED_WRITE_DELAY = 7;
  localparam int POINTER_WRITE_DELAY = 8;
  localparam int UPDATE_DELAY = 9;
  localparam int SCORE_READ_DELAY = 4;
  localparam int SNAPSHOT_DELAY = 2;
  localparam int LINK_SPACING = 16;
  localparam int SCORE_READ_SPACING = 3;
  localparam int TAKE_SPACING = 2;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic                        clk;
  logic                        rst_n;
  logic                        quality_busy;
  logic                        hop_end_valid;
  logic                        hop_end_ready;
  blx_hop_end_t                hop_end;
  logic                        score_read_valid;
  logic           [LINK_W-1:0] score_read_link;
  logic           [FREQ_W-1:0] score_read_freq;
  logic                        score_read_data_valid;
  blx_hop_entry_t              score_read_data;
  logic                        snap_read_valid;
  logic           [LINK_W-1:0] snap_read_link;
  logic                        snap_read_high;
  logic           [      31:0] snap_read_data;
  logic                        quality_done_valid;
  logic           [LINK_W-1:0] quality_done_link;
  logic                        quality_change_valid;
  logic           [LINK_W-1:0] quality_change_link;

  blx_hop_quality u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .quality_busy         (quality_busy),
      .hop_end_valid        (hop_end_valid),
      .hop_end_ready        (hop_end_ready),
      .hop_end              (hop_end),
      .score_read_valid     (score_read_valid),
      .score_read_link      (score_read_link),
      .score_read_freq      (score_read_freq),
      .score_read_data_valid(score_read_data_valid),
      .score_read_data      (score_read_data),
      .snap_read_valid      (snap_read_valid),
      .snap_read_link       (snap_read_link),
      .snap_read_high       (snap_read_high),
      .snap_read_data       (snap_read_data),
      .quality_done_valid   (quality_done_valid),
      .quality_done_link    (quality_done_link),
      .quality_change_valid (quality_change_valid),
      .quality_change_link  (quality_change_link)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Expected items
  typedef struct {
    longint cycle;
    int address;
    bit [31:0] word;
  } write_t;

  typedef struct {
    longint cycle;
    blx_ref_quality_update_t update;
  } visible_t;

  typedef struct {
    longint request;
    longint read;
    int link;
    int freq;
  } score_read_t;

  typedef struct {
    longint due;
    bit [31:0] word;
    int link;
    int freq;
  } score_expect_t;

  typedef struct {
    int link;
    int freq;
    longint aim;
  } score_request_t;

  typedef struct {
    longint due;
    bit [31:0] word;
    int link;
    bit high;
  } snap_expect_t;

  typedef struct {
    int link;
    bit high;
  } snap_request_t;

  blx_ref_hop_quality model;
  blx_ref_hop_snapshot snapshot;

  longint cycle;
  int errors;
  int checks;

  // Monitor state
  write_t write_q[$];
  visible_t visible_q[$];
  score_read_t score_pending[$];
  score_expect_t score_expect_q[$];
  longint recent_write_cycle[TABLE_DEPTH];
  blx_ref_hop_entry_t shown_entry[MAX_LINKS][NUM_FREQS];
  blx_ref_freq_set_t shown_proposal[MAX_LINKS];
  int shown_size[MAX_LINKS];
  int shown_count[MAX_LINKS];
  bit cleared[TABLE_DEPTH];
  bit clear_complete;
  longint reset_release;
  bit took_previous;
  bit took;
  longint take_cycles[$];
  longint last_take[MAX_LINKS];
  snap_expect_t snap_expect_q[$];
  bit snap_held;
  bit [31:0] snap_last_word;
  int last_low_link;
  bit [31:0] last_low_word;

  // What the DUT showed
  blx_ref_freq_set_t observed_proposal[MAX_LINKS];
  int observed_size[MAX_LINKS];
  int observed_snapshots;
  blx_ref_hop_entry_t observed_entry[MAX_LINKS][NUM_FREQS];
  int min_observed_size;

  // Model results of the hop ends taken, per link, for the directed checks
  blx_ref_quality_update_t history[MAX_LINKS][$];

  // Cover counts
  int read_before_write;
  int read_same_cycle;
  int read_after_write;
  int pointer_meets_freq;
  int leaves;
  int rejoins;
  int returns;
  int changes;

  // Driver state
  blx_ref_hop_end_t hop_q[$];
  score_request_t score_q[$];
  snap_request_t snap_q[$];
  longint last_score_read;
  bit auto_snapshots;
  bit random_reads;
  bit aimed_reads;
  bit drivers_on;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic blx_ref_hop_end_t from_port(blx_hop_end_t port);
    blx_ref_hop_end_t hop;
    hop.link = int'(port.link);
    hop.freq = int'(port.freq);
    hop.set = port.set;
    hop.cfg.quality_en = port.cfg.quality_en;
    hop.cfg.score_shift = int'(port.cfg.score_shift);
    hop.cfg.bad_level = int'(port.cfg.bad_level);
    hop.cfg.good_level = int'(port.cfg.good_level);
    hop.cfg.margin = int'(port.cfg.margin);
    hop.cfg.hold_time = int'(port.cfg.hold_time);
    hop.cfg.return_score = int'(port.cfg.return_score);
    hop.err_sum = int'(port.err_sum);
    hop.clean_count = int'(port.clean_count);
    hop.burst_count = int'(port.burst_count);
    hop.acq_miss = port.acq_miss;
    hop.quiet = port.quiet;
    hop.warm = port.warm;
    return hop;
  endfunction

  function automatic void reset_bench_state();
    model.reset();
    snapshot.reset();
    write_q.delete();
    visible_q.delete();
    score_pending.delete();
    score_expect_q.delete();
    foreach (recent_write_cycle[address]) recent_write_cycle[address] = -100;
    foreach (cleared[address]) cleared[address] = 1'b0;
    for (int link = 0; link < MAX_LINKS; link++) begin
      for (int freq = 0; freq < NUM_FREQS; freq++) begin
        shown_entry[link][freq] = blx_ref_hop_quality::reset_entry();
        observed_entry[link][freq] = blx_ref_hop_quality::reset_entry();
      end
      shown_proposal[link] = '1;
      shown_size[link] = NUM_FREQS;
      shown_count[link] = 0;
      observed_proposal[link] = '1;
      observed_size[link] = NUM_FREQS;
      last_take[link] = -1000;
      history[link].delete();
    end
    clear_complete = 1'b0;
    reset_release = -1;
    took_previous = 1'b0;
    snap_expect_q.delete();
    snap_held = 1'b0;
    last_low_link = -1;
  endfunction

  function automatic bit busy_expected();
    return reset_release < 0 || cycle < reset_release + CLEAR_CYCLES;
  endfunction

  // Score reads waiting for the RAM port hold the hop end off
  function automatic bit read_waiting();
    foreach (score_pending[index]) begin
      if (score_pending[index].request < cycle && score_pending[index].read >= cycle) return 1;
    end
    return 0;
  endfunction

  // Table writes of this cycle, the clear's and the updates'
  function automatic void check_writes(bit busy);
    bit wr_en;
    int address;
    bit [31:0] word;
    wr_en = u_dut.u_write_probe.table_wr_en;
    address = int'(u_dut.u_write_probe.table_wr_addr);
    word = u_dut.u_write_probe.table_wr_data;

    if (busy) begin
      if (write_q.size() > 0) fail("update write expected during the table clear");
      if (wr_en === 1'b1) begin
        if (address >= TABLE_DEPTH) fail($sformatf("clear writes address %0d", address));
        else if (word !== blx_ref_hop_quality::entry_word(blx_ref_hop_quality::reset_entry()))
          fail($sformatf("clear writes 0x%08h at %0d", word, address));
        else cleared[address] = 1'b1;
      end else if (wr_en !== 1'b0) begin
        fail("table write enable unknown");
      end
      return;
    end

    if (!clear_complete) begin
      int missing;
      missing = 0;
      foreach (cleared[index]) if (!cleared[index]) missing++;
      if (missing != 0) fail($sformatf("table clear left %0d entries unwritten", missing));
      clear_complete = 1'b1;
      checks++;
    end

    if (write_q.size() > 0 && write_q[0].cycle == cycle) begin
      write_t expected;
      expected = write_q.pop_front();
      checks++;
      if (wr_en !== 1'b1) begin
        fail($sformatf("no write of entry %0d (link %0d freq %0d), expected 0x%08h",
                       expected.address, expected.address / NUM_FREQS,
                       expected.address % NUM_FREQS, expected.word));
      end else if (address != expected.address || word !== expected.word) begin
        fail($sformatf("write of 0x%08h at %0d, expected 0x%08h at %0d (link %0d freq %0d)", word,
                       address, expected.word, expected.address,
                       expected.address / NUM_FREQS, expected.address % NUM_FREQS));
      end
      shown_entry[expected.address/NUM_FREQS][expected.address%NUM_FREQS] = '{
          member: expected.word[31],
          hold: int'(expected.word[30:16]),
          score: int'(expected.word[15:0])
      };
      recent_write_cycle[expected.address] = cycle;
    end else if (wr_en !== 1'b0) begin
      fail($sformatf("unexpected write of 0x%08h at %0d", word, address));
    end
  endfunction

  // Link state shown from the update's ninth cycle, with its strobes
  function automatic void check_updates();
    bit done_expected;
    bit change_expected;
    int link;
    done_expected = 1'b0;
    change_expected = 1'b0;
    link = 0;
    if (visible_q.size() > 0 && visible_q[0].cycle == cycle) begin
      visible_t item;
      item = visible_q.pop_front();
      link = item.update.link;
      done_expected = 1'b1;
      change_expected = item.update.changed;
      shown_proposal[link] = item.update.proposal;
      shown_size[link] = item.update.size;
      shown_count[link] = item.update.change_count;
    end
    if (quality_done_valid !== done_expected)
      fail($sformatf("quality_done_valid %b, expected %b", quality_done_valid, done_expected));
    else if (done_expected && quality_done_link !== LINK_W'(link))
      fail($sformatf("quality_done_link %0d, expected %0d", quality_done_link, link));
    if (quality_change_valid !== change_expected)
      fail($sformatf("quality_change_valid %b, expected %b (link %0d)", quality_change_valid,
                     change_expected, link));
    else if (change_expected && quality_change_link !== LINK_W'(link))
      fail($sformatf("quality_change_link %0d, expected %0d", quality_change_link, link));
    if (done_expected) begin
      checks++;
      if (auto_snapshots) begin
        snap_q.push_back('{link: link, high: 1'b0});
        snap_q.push_back('{link: link, high: 1'b1});
      end
    end
  endfunction

  // A score read's RAM read, and what it finds
  function automatic void evaluate_score_reads();
    while (score_pending.size() > 0 && score_pending[0].read == cycle) begin
      score_read_t item;
      score_expect_t expected;
      int address;
      item = score_pending.pop_front();
      address = item.link * NUM_FREQS + item.freq;
      expected.due = item.request + SCORE_READ_DELAY;
      expected.word = blx_ref_hop_quality::entry_word(shown_entry[item.link][item.freq]);
      expected.link = item.link;
      expected.freq = item.freq;
      score_expect_q.push_back(expected);
      if (recent_write_cycle[address] == cycle) read_same_cycle++;
      if (recent_write_cycle[address] == cycle - 1) read_after_write++;
      foreach (write_q[index]) if (write_q[index].cycle == cycle + 1 && write_q[index].address == address) read_before_write++;
    end
  endfunction

  function automatic void check_score_data();
    if (score_expect_q.size() > 0 && score_expect_q[0].due == cycle) begin
      score_expect_t expected;
      expected = score_expect_q.pop_front();
      checks++;
      if (score_read_data_valid !== 1'b1) begin
        fail($sformatf("no score read data for link %0d freq %0d", expected.link, expected.freq));
      end else if (score_read_data !== expected.word) begin
        fail($sformatf("score read of link %0d freq %0d gives 0x%08h, expected 0x%08h",
                       expected.link, expected.freq, score_read_data, expected.word));
      end else begin
        observed_entry[expected.link][expected.freq] = '{
            member: score_read_data.member,
            hold: int'(score_read_data.hold),
            score: int'(score_read_data.score)
        };
      end
    end else if (score_read_data_valid !== 1'b0) begin
      fail("score read data with no read");
    end
  endfunction

  // A snapshot word two cycles after its request, held until the next one
  function automatic void check_snapshot_data();
    snap_expect_t expected;
    if (snap_expect_q.size() == 0 || snap_expect_q[0].due != cycle) begin
      if (snap_held && snap_read_data !== snap_last_word)
        fail($sformatf("snapshot word changed to 0x%08h with no read", snap_read_data));
      return;
    end
    expected = snap_expect_q.pop_front();
    checks++;
    snap_held = 1'b1;
    snap_last_word = expected.word;
    if (snap_read_data !== expected.word) begin
      fail($sformatf("%s word of link %0d reads 0x%08h, expected 0x%08h",
                     expected.high ? "high" : "low", expected.link, snap_read_data, expected.word));
      last_low_link = -1;
      return;
    end
    if (!expected.high) begin
      last_low_link = expected.link;
      last_low_word = snap_read_data;
    end else if (last_low_link == expected.link) begin
      blx_ref_freq_set_t proposal;
      int size;
      proposal = {snap_read_data[7:0], last_low_word};
      size = int'(snap_read_data[13:8]);
      observed_proposal[expected.link] = proposal;
      observed_size[expected.link] = size;
      observed_snapshots++;
      if (size < min_observed_size) min_observed_size = size;
      if (blx_ref_hop_set::count(proposal) != size)
        fail($sformatf("snapshot of link %0d holds %0d frequencies and size %0d", expected.link,
                       blx_ref_hop_set::count(proposal), size));
      if (size < blx_ref_hop_quality::FLOOR_SIZE)
        fail($sformatf("snapshot of link %0d below the floor: %0d", expected.link, size));
      last_low_link = -1;
    end else begin
      last_low_link = -1;
    end
  endfunction

  // Every output of the ending cycle against the model, then the inputs taken in it
  function automatic void monitor();
    bit busy;
    bit ready;

    if (rst_n !== 1'b1) begin
      if (quality_busy !== 1'b1) fail("quality_busy low in reset");
      if (hop_end_ready !== 1'b0) fail("hop_end_ready high in reset");
      if (quality_done_valid !== 1'b0 || quality_change_valid !== 1'b0)
        fail("update strobe in reset");
      if (score_read_data_valid !== 1'b0) fail("score read data in reset");
      reset_bench_state();
      took = 1'b0;
      return;
    end
    if (reset_release < 0) reset_release = cycle;

    busy = busy_expected();
    if (quality_busy !== busy) fail($sformatf("quality_busy %b, expected %b", quality_busy, busy));
    ready = !busy && !took_previous && !read_waiting();

    check_writes(busy);
    check_updates();
    evaluate_score_reads();
    check_score_data();
    check_snapshot_data();

    if (hop_end_ready !== ready) fail($sformatf("hop_end_ready %b, expected %b", hop_end_ready, ready));

    // Hop end taken
    took = (hop_end_valid === 1'b1 && hop_end_ready === 1'b1);
    if (took) begin
      blx_ref_hop_end_t hop;
      blx_ref_quality_update_t update;
      hop = from_port(hop_end);
      update = model.update(hop);
      history[hop.link].push_back(update);
      last_take[hop.link] = cycle;
      take_cycles.push_back(cycle);
      if (update.measured_write) begin
        write_q.push_back('{
            cycle: cycle + MEASURED_WRITE_DELAY,
            address: hop.link * NUM_FREQS + update.measured_freq,
            word: blx_ref_hop_quality::entry_word(update.measured_entry)
        });
      end
      if (update.enabled) begin
        write_q.push_back('{
            cycle: cycle + POINTER_WRITE_DELAY,
            address: hop.link * NUM_FREQS + update.pointer_freq,
            word: blx_ref_hop_quality::entry_word(update.pointer_entry)
        });
      end
      visible_q.push_back('{cycle: cycle + UPDATE_DELAY, update: update});
      if (update.booked && update.pointer_freq == update.measured_freq) pointer_meets_freq++;
      if (update.left) leaves++;
      if (update.rejoined) rejoins++;
      if (update.returned) returns++;
      if (update.changed) changes++;
      if (aimed_reads && score_q.size() < 4) begin
        int offset;
        offset = $urandom_range(3, 10);
        score_q.push_back('{
            link: hop.link,
            freq: ($urandom_range(1) == 0) ? update.measured_freq : update.pointer_freq,
            aim: cycle + offset
        });
      end
    end

    // Score read requested
    if (score_read_valid === 1'b1) begin
      score_read_t item;
      item.request = cycle;
      item.link = int'(score_read_link);
      item.freq = int'(score_read_freq);
      if (!(took || took_previous)) item.read = cycle;
      else if (!took) item.read = cycle + 1;
      else item.read = cycle + 2;
      score_pending.push_back(item);
      evaluate_score_reads();
    end

    // Snapshot read requested
    if (snap_read_valid === 1'b1) begin
      snap_expect_t expected;
      expected.due = cycle + SNAPSHOT_DELAY;
      expected.link = int'(snap_read_link);
      expected.high = snap_read_high;
      expected.word = snapshot.read(expected.link, expected.high, shown_proposal[expected.link],
                                    shown_size[expected.link], shown_count[expected.link]);
      snap_expect_q.push_back(expected);
    end

    took_previous = took;
  endfunction

  always @(posedge clk) begin
    monitor();
    cycle++;
  end

  // Drivers, one cycle at a time after each edge
  task automatic drive_cycle();
    if (!drivers_on) return;

    // Hop ends, held until taken
    if (hop_end_valid && took) hop_end_valid = 1'b0;
    if (rst_n !== 1'b1) hop_end_valid = 1'b0;
    if (!hop_end_valid && drivers_on && hop_q.size() > 0) begin
      if (cycle - last_take[hop_q[0].link] >= LINK_SPACING) begin
        hop_end = to_port_hop_end(hop_q.pop_front());
        hop_end_valid = 1'b1;
      end
    end

    // Score reads, at least three cycles apart
    score_read_valid = 1'b0;
    if (drivers_on && rst_n === 1'b1 && cycle - last_score_read >= SCORE_READ_SPACING) begin
      if (score_q.size() > 0) begin
        if (score_q[0].aim <= cycle) begin
          score_request_t request;
          request = score_q.pop_front();
          score_read_valid = 1'b1;
          score_read_link = LINK_W'(request.link);
          score_read_freq = FREQ_W'(request.freq);
        end
      end else if (random_reads && $urandom_range(3) == 0) begin
        score_read_valid = 1'b1;
        score_read_link = LINK_W'($urandom_range(MAX_LINKS - 1));
        score_read_freq = FREQ_W'($urandom_range(NUM_FREQS - 1));
      end
      if (score_read_valid) last_score_read = cycle;
    end

    // Snapshot reads
    snap_read_valid = 1'b0;
    if (drivers_on && snap_q.size() > 0) begin
      snap_request_t request;
      request = snap_q.pop_front();
      snap_read_valid = 1'b1;
      snap_read_link = LINK_W'(request.link);
      snap_read_high = request.high;
    end else if (drivers_on && random_reads && $urandom_range(7) == 0) begin
      snap_read_valid = 1'b1;
      snap_read_link = LINK_W'($urandom_range(MAX_LINKS - 1));
      snap_read_high = 1'($urandom());
    end
  endtask

  initial begin
    drivers_on = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      drive_cycle();
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Wait until every queued hop end is taken and shown, and every read answered
  task automatic settle();
    do begin
      wait_cycles(1);
    end while (hop_q.size() > 0 || hop_end_valid || visible_q.size() > 0 || write_q.size() > 0 ||
               score_q.size() > 0 || score_pending.size() > 0 || score_expect_q.size() > 0 ||
               snap_q.size() > 0 || snap_expect_q.size() > 0);
    wait_cycles(2);
  endtask

  // Read one entry as the DUT shows it, once every update is in
  task automatic read_entry(int link, int freq, output blx_ref_hop_entry_t entry);
    settle();
    score_q.push_back('{link: link, freq: freq, aim: 0});
    settle();
    entry = observed_entry[link][freq];
  endtask

  // Reset held for some cycles, released with the drivers off
  task automatic apply_reset(int cycles);
    drivers_on = 1'b0;
    rst_n = 1'b0;
    hop_end_valid = 1'b0;
    score_read_valid = 1'b0;
    snap_read_valid = 1'b0;
    hop_q.delete();
    score_q.delete();
    snap_q.delete();
    wait_cycles(cycles);
  endtask

  // A hop of the link on a given frequency with all symbols at one error
  function automatic blx_ref_hop_end_t plain_hop(int link, int freq, blx_ref_quality_cfg_t cfg,
                                                 int error, int count);
    blx_ref_hop_end_t hop;
    hop.link = link;
    hop.freq = freq;
    hop.set = '1;
    hop.cfg = cfg;
    hop.err_sum = error * count;
    hop.clean_count = count;
    hop.burst_count = 0;
    hop.acq_miss = 1'b0;
    hop.quiet = 1'b0;
    hop.warm = 1'b1;
    return hop;
  endfunction

  `include "tb_hop_quality_tests.svh"

  initial begin
    model = new();
    snapshot = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    min_observed_size = NUM_FREQS;
    last_score_read = -100;
    auto_snapshots = 1'b1;
    random_reads = 1'b0;
    aimed_reads = 1'b0;
    hop_end_valid = 1'b0;
    hop_end = '0;
    score_read_valid = 1'b0;
    score_read_link = '0;
    score_read_freq = '0;
    snap_read_valid = 1'b0;
    snap_read_link = '0;
    snap_read_high = 1'b0;
    // A real falling edge, so that the asynchronous reset acts before the first clock edge
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    reset_bench_state();
    wait_cycles(3);

    test_clear_and_first_update();
    drivers_on = 1'b1;
    test_badness();
    test_unbooked();
    test_interferer();
    test_floor();
    test_return();
    test_hold_zero();
    test_margin_range();
    test_level_edges();
    test_bad_everywhere();
    test_back_to_back();
    test_closest_spacing();
    test_snapshot_across_change();
    test_random(1);
    test_reset_in_traffic();
    test_random(0);
    settle();

    $display("%0d checks, %0d leaves, %0d rejoins, %0d returns, %0d proposal changes", checks,
             leaves, rejoins, returns, changes);
    $display("score reads meeting a write of their entry: %0d a cycle before, %0d in its cycle, %0d a cycle after",
             read_before_write, read_same_cycle, read_after_write);
    $display("%0d updates with the pointer on the measured frequency, %0d snapshots, smallest size %0d",
             pointer_meets_freq, observed_snapshots, min_observed_size);
    if (read_before_write == 0 || read_same_cycle == 0 || read_after_write == 0)
      fail("no score read met a write of its entry in each of the three cycles");
    if (pointer_meets_freq == 0) fail("the pointer never met the measured frequency");
    if (leaves == 0 || rejoins == 0 || returns == 0) fail("leave, rejoin or return never seen");
    $display("%0d errors", errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    $finish;
  end
endmodule
