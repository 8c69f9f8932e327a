// Directed and random cases of the hop quality test, included in tb_hop_quality

// Table clear after reset, reads during it, and a hop end held from the release
// High words of the first links are read first, for captures that a reset must have dropped.
task automatic test_clear_and_first_update(int captured_links = 0);
  blx_ref_quality_cfg_t cfg;
  longint first_take;
  drivers_on = 1'b0;
  cfg = reset_cfg();
  rst_n = 1'b1;
  hop_end = to_port_hop_end(plain_hop(0, 5, cfg, 3000, 14));
  hop_end_valid = 1'b1;
  wait_cycles(1);
  for (int link = 0; link < captured_links; link++) begin
    snap_read_valid = 1'b1;
    snap_read_link = LINK_W'(link);
    snap_read_high = 1'b1;
    wait_cycles(1);
  end
  snap_read_valid = 1'b0;
  for (int read = 0; read < 40; read++) begin
    score_read_valid = 1'b1;
    score_read_link = LINK_W'($urandom_range(MAX_LINKS - 1));
    score_read_freq = FREQ_W'($urandom_range(NUM_FREQS - 1));
    snap_read_valid = 1'b1;
    snap_read_link = LINK_W'($urandom_range(MAX_LINKS - 1));
    snap_read_high = 1'($urandom());
    wait_cycles(1);
    score_read_valid = 1'b0;
    snap_read_valid = 1'b0;
    wait_cycles(SCORE_READ_SPACING - 1);
  end
  while (!took) wait_cycles(1);
  hop_end_valid = 1'b0;
  first_take = take_cycles[$];
  checks++;
  if (first_take != reset_release + CLEAR_CYCLES)
    fail($sformatf("first hop end taken %0d cycles after the release, expected %0d",
                   first_take - reset_release, CLEAR_CYCLES));
  drivers_on = 1'b1;
  settle();
endtask

// Badness for 1 to 14 symbols, bursts at the ceiling, shown by the score with k = 0
task automatic test_badness();
  blx_ref_quality_cfg_t cfg;
  blx_ref_hop_entry_t entry;
  int link;
  link = 0;
  cfg = reset_cfg();
  cfg.score_shift = 0;
  cfg.bad_level = 'hFFFF;
  cfg.good_level = 0;
  cfg.hold_time = 0;

  // Equal errors give the error back exactly
  for (int count = 1; count <= NUM_DATA_SYMBOLS; count++) begin
    int error;
    error = (count == NUM_DATA_SYMBOLS) ? MAX_SYMBOL_ERROR : $urandom_range(MAX_SYMBOL_ERROR);
    if (blx_ref_hop_quality::mean_badness(error * count, count, 0) != error)
      fail($sformatf("model's mean of %0d errors of %0d is not the error", count, error));
    hop_q.push_back(plain_hop(link, count, cfg, error, count));
    read_entry(link, count, entry);
    checks++;
    if (entry.score != error)
      fail($sformatf("%0d symbols at error %0d leave score %0d", count, error, entry.score));
  end

  // The example of the specification
  begin
    blx_ref_hop_end_t hop;
    hop = plain_hop(link, 20, cfg, 0, 5);
    hop.err_sum = 262_144;
    hop_q.push_back(hop);
    read_entry(link, 20, entry);
    checks++;
    if (entry.score != 52_429) fail($sformatf("five symbols summing to 262,144 give %0d", entry.score));
  end

  // Random sums with bursts, within one of the true mean
  for (int index = 0; index < 60; index++) begin
    blx_ref_hop_end_t hop;
    int clean;
    int bursts;
    longint total;
    int freq;
    freq = 21 + index % 19;
    clean = $urandom_range(NUM_DATA_SYMBOLS);
    bursts = $urandom_range(NUM_DATA_SYMBOLS - clean);
    if (clean + bursts == 0) clean = 1;
    hop = plain_hop(link, freq, cfg, 0, clean);
    hop.burst_count = bursts;
    hop.err_sum = 0;
    for (int symbol = 0; symbol < clean; symbol++) hop.err_sum += $urandom_range(MAX_SYMBOL_ERROR);
    total = longint'(hop.err_sum) + longint'(CEILING) * bursts;
    hop_q.push_back(hop);
    read_entry(link, freq, entry);
    checks++;
    if (longint'(entry.score) != total / (clean + bursts) &&
        longint'(entry.score) != total / (clean + bursts) + 1)
      fail($sformatf("sum %0d over %0d symbols gives %0d", total, clean + bursts, entry.score));
  end
endtask

// Hops that must leave the score alone, and a loud miss at the ceiling
task automatic test_unbooked();
  blx_ref_quality_cfg_t cfg;
  blx_ref_hop_entry_t original;
  blx_ref_hop_entry_t changed;
  blx_ref_hop_end_t hop;
  int link;
  int freq;
  link = 0;
  freq = 7;
  cfg = reset_cfg();
  cfg.score_shift = 0;
  cfg.bad_level = 'hFFFF;
  cfg.good_level = 0;
  cfg.hold_time = 0;
  hop_q.push_back(plain_hop(link, freq, cfg, 2222, 14));
  read_entry(link, freq, original);

  for (int kind = 0; kind < 6; kind++) begin
    string what;
    hop = plain_hop(link, freq, cfg, 60000, 14);
    case (kind)
      0: begin
        what = "cold hop";
        hop.warm = 1'b0;
      end
      1: begin
        what = "quiet miss";
        hop.acq_miss = 1'b1;
        hop.quiet = 1'b1;
      end
      2: begin
        what = "hit with every symbol dropped";
        hop.err_sum = 0;
        hop.clean_count = 0;
      end
      3: begin
        what = "update disabled";
        hop.cfg.quality_en = 1'b0;
      end
      4: begin
        what = "frequency outside the hop's set";
        hop.set[freq] = 1'b0;
      end
      default: begin
        what = "quiet miss of a cold hop";
        hop.acq_miss = 1'b1;
        hop.quiet = 1'b1;
        hop.warm = 1'b0;
      end
    endcase
    hop_q.push_back(hop);
    read_entry(link, freq, changed);
    checks++;
    if (changed != original)
      fail($sformatf("%s moved the entry from %0d to %0d", what, original.score, changed.score));
  end

  // A loud miss books the ceiling whatever its symbols gave
  hop = plain_hop(link, freq, cfg, 100, 14);
  hop.acq_miss = 1'b1;
  hop_q.push_back(hop);
  read_entry(link, freq, changed);
  checks++;
  if (changed.score != CEILING) fail($sformatf("loud miss leaves score %0d", changed.score));
endtask

// Send hops of a few links' scenes in rounds, the sets following the proposal when asked
task automatic run_scenes(tb_link_scene scenes[$], int rounds, bit follow);
  for (int round = 0; round < rounds; round++) begin
    foreach (scenes[index]) hop_q.push_back(scenes[index].next_hop());
    if (follow && round % 4 == 3) begin
      settle();
      foreach (scenes[index]) scenes[index].set = observed_proposal[scenes[index].link];
    end
  end
  settle();
endtask

function automatic blx_ref_freq_set_t random_frequencies(int count);
  tb_set_draw sets;
  sets = new();
  return sets.draw_set(count);
endfunction

// Bookings at the ceiling that take a score from start past the threshold
function automatic int bookings_to_pass(int start, int threshold, int shift);
  int score;
  int bookings;
  score = start;
  bookings = 0;
  while (score <= threshold && bookings < 1000) begin
    score = blx_ref_hop_quality::filtered_score(score, CEILING, shift);
    bookings++;
  end
  return bookings;
endfunction

// An interferer's frequencies leave within a bounded number of bookings, clean ones never, with
// the reset settings
task automatic test_interferer();
  tb_link_scene scene;
  tb_link_scene scenes[$];
  blx_ref_freq_set_t bad;
  int link;
  int bound;
  int worst_mean;
  int clean_most;
  int bookings[NUM_FREQS];
  int left_after[NUM_FREQS];

  link = 1;
  scene = new(link);
  bad = random_frequencies(8);
  scene.interfere(bad);
  scene.bad_miss_percent = 100;
  scene.cfg.hold_time = 1000;
  scenes.push_back(scene);
  run_scenes(scenes, 2000, 0);

  clean_most = scene.clean_error + scene.error_spread;
  worst_mean = ((NUM_FREQS - 8) * clean_most + 8 * CEILING + NUM_FREQS - 1) / NUM_FREQS;
  bound = bookings_to_pass(clean_most, (scene.cfg.bad_level > worst_mean + scene.cfg.margin) ?
                           scene.cfg.bad_level : worst_mean + scene.cfg.margin, scene.cfg.score_shift);
  foreach (bookings[freq]) begin
    bookings[freq] = 0;
    left_after[freq] = 0;
  end
  for (int index = 0; index < history[link].size(); index++) begin
    blx_ref_quality_update_t update;
    update = history[link][index];
    if (update.booked) bookings[update.measured_freq]++;
    if (update.left) left_after[update.measured_freq] = bookings[update.measured_freq];
  end
  for (int freq = 0; freq < NUM_FREQS; freq++) begin
    checks++;
    if (bad[freq]) begin
      if (observed_proposal[link][freq]) fail($sformatf("interfered frequency %0d still proposed", freq));
      else if (left_after[freq] > bound)
        fail($sformatf("interfered frequency %0d left changed %0d bookings, bound %0d", freq,
                       left_after[freq], bound));
    end else if (!observed_proposal[link][freq] || left_after[freq] != 0) begin
      fail($sformatf("clean frequency %0d left the proposal", freq));
    end
  end
  $display("interferer on %0d frequencies: all out within %0d bookings each, clean ones kept",
           blx_ref_hop_set::count(bad), bound);
endtask

// A link bad on 21 frequencies keeps 20, with the short settings of the specification's example
task automatic test_floor();
  tb_link_scene scene;
  tb_link_scene scenes[$];
  blx_ref_freq_set_t bad;
  int link;
  link = 2;
  scene = new(link);
  bad = random_frequencies(21);
  scene.interfere(bad);
  scene.bad_miss_percent = 100;
  scene.cfg.score_shift = 3;
  scene.cfg.margin = 'h2000;
  scene.cfg.hold_time = 1000;
  scenes.push_back(scene);
  run_scenes(scenes, 1200, 0);
  checks++;
  if (observed_size[link] != blx_ref_hop_quality::FLOOR_SIZE ||
      (observed_proposal[link] & ~bad) != ~bad ||
      blx_ref_hop_set::count(observed_proposal[link] & bad) != 1)
    fail($sformatf("link bad on 21 frequencies proposes %h (size %0d), bad %h",
                   observed_proposal[link], observed_size[link], bad));
  $display("link bad on 21 frequencies: proposal %h of size %0d", observed_proposal[link],
           observed_size[link]);
endtask

// Return at the hold time's visit and a second exit while the interferer stays, short settings
task automatic test_return();
  tb_link_scene scene;
  tb_link_scene scenes[$];
  int link;
  int hold;
  int second_exits;
  int checked_returns;
  link = 5;
  hold = 2;
  scene = new(link);
  scene.interfere(random_frequencies(3));
  scene.bad_miss_percent = 100;
  scene.cfg.score_shift = 3;
  scene.cfg.margin = 'h2000;
  scene.cfg.hold_time = hold;
  scene.cfg.return_score = 2000;
  scenes.push_back(scene);
  run_scenes(scenes, 900, 1);

  second_exits = 0;
  checked_returns = 0;
  for (int freq = 0; freq < NUM_FREQS; freq++) begin
    int exits;
    int left_at;
    exits = 0;
    left_at = -1;
    for (int index = 0; index < history[link].size(); index++) begin
      blx_ref_quality_update_t update;
      update = history[link][index];
      if (update.left && update.measured_freq == freq) begin
        exits++;
        left_at = index;
      end
      if (update.returned && update.pointer_freq == freq) begin
        int distance;
        distance = index - left_at;
        checked_returns++;
        checks++;
        if (left_at < 0 || distance < NUM_FREQS * (hold - 1) + 1 || distance > NUM_FREQS * hold)
          fail($sformatf("frequency %0d returned %0d hop ends changed it left (hold %0d)", freq,
                         distance, hold));
        left_at = -1;
      end
    end
    if (exits >= 2) second_exits++;
  end
  checks++;
  if (checked_returns == 0 || second_exits == 0)
    fail($sformatf("%0d returns and %0d second exits seen", checked_returns, second_exits));
  $display("return with hold %0d: %0d returns checked, %0d frequencies out a second time", hold,
           checked_returns, second_exits);
endtask

// A hold time of zero turns the return off, short settings
task automatic test_hold_zero();
  tb_link_scene scene;
  tb_link_scene scenes[$];
  blx_ref_freq_set_t bad;
  int link;
  link = 6;
  scene = new(link);
  bad = random_frequencies(3);
  scene.interfere(bad);
  scene.bad_miss_percent = 100;
  scene.cfg.score_shift = 3;
  scene.cfg.margin = 'h2000;
  scene.cfg.hold_time = 0;
  scenes.push_back(scene);
  run_scenes(scenes, 600, 1);
  for (int index = 0; index < history[link].size(); index++) begin
    if (history[link][index].returned) fail("a frequency returned with hold time 0");
  end
  checks++;
  if ((observed_proposal[link] & bad) != 0)
    fail($sformatf("hold time 0: proposal %h keeps a bad frequency of %h", observed_proposal[link], bad));
endtask

// Products of the margin rule at their largest: nothing may leave
task automatic test_margin_range();
  blx_ref_quality_cfg_t cfg;
  int link;
  link = 8;
  cfg = reset_cfg();
  cfg.score_shift = 0;
  cfg.margin = 'hFFFF;
  cfg.hold_time = 1000;
  for (int round = 0; round < 2; round++) begin
    for (int freq = 0; freq < NUM_FREQS; freq++) begin
      blx_ref_hop_end_t hop;
      hop = plain_hop(link, freq, cfg, 0, 14);
      hop.acq_miss = 1'b1;
      hop_q.push_back(hop);
    end
  end
  settle();
  checks++;
  if (observed_size[link] != NUM_FREQS)
    fail($sformatf("margin 0xFFFF with every score at the ceiling leaves size %0d", observed_size[link]));

  // Margin 0: a score equal to the mean stays, one above it leaves
  cfg.margin = 0;
  hop_q.push_back(plain_hop(link, 3, cfg, CEILING, 14));
  for (int freq = 0; freq < NUM_FREQS; freq++) hop_q.push_back(plain_hop(link, freq, cfg, 40000, 14));
  hop_q.push_back(plain_hop(link, 9, cfg, 40000, 14));
  settle();
  checks++;
  if (observed_size[link] != NUM_FREQS) fail("a score equal to the mean left with margin 0");
  hop_q.push_back(plain_hop(link, 9, cfg, 40001, 14));
  settle();
  checks++;
  if (observed_proposal[link][9] || observed_size[link] != NUM_FREQS - 1)
    fail($sformatf("a score one over the mean with margin 0 gives proposal %h", observed_proposal[link]));
endtask

// A link bad on every frequency proposes nothing out, with the reset settings
task automatic test_bad_everywhere();
  tb_link_scene scene;
  tb_link_scene scenes[$];
  int off_link;
  int noisy_link;
  off_link = 9;
  noisy_link = 10;

  scene = new(off_link);
  scenes.push_back(scene);
  scene = new(noisy_link);
  scenes.push_back(scene);
  run_scenes(scenes, 200, 0);

  scenes[0].body_pack_off = 1'b1;
  scenes[1].clean_error = 45000;
  scenes[1].error_spread = 3000;
  run_scenes(scenes, 3000, 0);
  for (int index = 0; index < 2; index++) begin
    int link;
    link = scenes[index].link;
    checks++;
    $display("%s: proposal %h, size %0d",
             index == 0 ? "body pack off, every miss loud" : "uniform error of 45,000",
             observed_proposal[link], observed_size[link]);
    if (observed_size[link] != NUM_FREQS || shown_count[link] != 0)
      fail($sformatf("%s: %0d frequencies proposed out, %0d proposal changes",
                     index == 0 ? "body pack off" : "uniformly low SNR",
                     NUM_FREQS - observed_size[link], shown_count[link]));
  end
endtask

// Hop ends of every link at once: one taken every two cycles, at most three with score reads
task automatic test_back_to_back();
  tb_link_scene scenes[$];
  for (int link = 0; link < MAX_LINKS; link++) begin
    tb_link_scene scene;
    scene = new(link);
    scene.cfg.score_shift = 2;
    scenes.push_back(scene);
  end
  for (int pass = 0; pass < 2; pass++) begin
    int first;
    int widest;
    int narrowest;
    settle();
    random_reads = (pass == 1);
    first = take_cycles.size();
    foreach (scenes[index]) hop_q.push_back(scenes[index].next_hop());
    settle();
    random_reads = 1'b0;
    widest = 0;
    narrowest = 1000;
    for (int index = first + 1; index < take_cycles.size(); index++) begin
      int gap;
      gap = int'(take_cycles[index] - take_cycles[index-1]);
      if (gap > widest) widest = gap;
      if (gap < narrowest) narrowest = gap;
    end
    checks++;
    $display("32 hop ends back to back%s: %0d to %0d cycles apart",
             pass ? " with score reads" : "", narrowest, widest);
    if (take_cycles.size() - first != MAX_LINKS) fail("not every hop end was taken");
    if (narrowest != TAKE_SPACING || widest > (pass ? TAKE_SPACING + 1 : TAKE_SPACING))
      fail($sformatf("hop ends taken %0d to %0d cycles apart", narrowest, widest));
  end
endtask

// A low word read original a proposal change and the high word changed it
task automatic test_snapshot_across_change();
  blx_ref_quality_cfg_t cfg;
  int link;
  link = 7;
  cfg = reset_cfg();
  cfg.score_shift = 0;
  cfg.hold_time = 1000;
  settle();
  auto_snapshots = 1'b0;
  for (int trial = 0; trial < 4; trial++) begin
    int freq;
    bit [31:0] held_high;
    freq = (trial % 2 == 0) ? 32 + trial : trial;
    snap_q.push_back('{link: link, high: 1'b0});
    settle();
    held_high = blx_ref_hop_snapshot::high_of(shown_proposal[link], shown_size[link],
                                              shown_count[link]);
    begin
      blx_ref_hop_end_t hop;
      hop = plain_hop(link, freq, cfg, 0, 14);
      hop.acq_miss = 1'b1;
      hop_q.push_back(hop);
    end
    settle();
    checks++;
    if (blx_ref_hop_snapshot::high_of(shown_proposal[link], shown_size[link],
                                      shown_count[link]) == held_high)
      fail($sformatf("frequency %0d did not change the proposal of link %0d", freq, link));
    snap_q.push_back('{link: link, high: 1'b1});
    settle();
  end

  // Without a capture the high word is the current one, and a second low read replaces it
  snap_q.push_back('{link: link, high: 1'b1});
  snap_q.push_back('{link: link, high: 1'b0});
  snap_q.push_back('{link: link, high: 1'b0});
  snap_q.push_back('{link: link, high: 1'b1});
  settle();
  auto_snapshots = 1'b1;
endtask

// Every link on a scene of its own, with drawn settings and reads aimed at the updates
task automatic test_random(bit follow);
  tb_link_scene scenes[$];
  tb_quality_settings settings;
  tb_set_draw sets;
  settings = new();
  sets = new();
  for (int link = 0; link < MAX_LINKS; link++) begin
    tb_link_scene scene;
    scene = new(link);
    if (!sets.randomize()) $fatal(1, "set draw failed");
    scene.set = sets.set;
    scene.interfere(random_frequencies($urandom_range(0, 12)));
    scene.bad_miss_percent = $urandom_range(0, 100);
    scene.bad_error = $urandom_range(8000, 65535);
    scene.clean_error = $urandom_range(0, 6000);
    scene.error_spread = $urandom_range(0, 2000);
    scene.quiet_miss_percent = $urandom_range(0, 5);
    scene.loud_miss_percent = $urandom_range(0, 3);
    scene.cold_percent = $urandom_range(0, 5);
    scene.outside_percent = $urandom_range(0, 2);
    if (!settings.randomize()) $fatal(1, "settings draw failed");
    scene.cfg = settings.cfg();
    scenes.push_back(scene);
  end
  random_reads = 1'b1;
  aimed_reads = 1'b1;
  for (int block = 0; block < 12; block++) begin
    foreach (scenes[index]) begin
      if ($urandom_range(9) == 0) begin
        if (!settings.randomize()) $fatal(1, "settings draw failed");
        scenes[index].cfg = settings.cfg();
      end
    end
    run_scenes(scenes, 20, follow);
  end
  random_reads = 1'b0;
  aimed_reads = 1'b0;
  settle();
endtask

// Reset with updates and reads in flight, then the clear and a hop end from its first cycle
task automatic test_reset_in_traffic();
  tb_link_scene scenes[$];
  for (int link = 0; link < MAX_LINKS; link++) begin
    tb_link_scene scene;
    scene = new(link);
    scene.interfere(random_frequencies(4));
    scene.cfg.score_shift = 1;
    scenes.push_back(scene);
  end
  random_reads = 1'b1;
  aimed_reads = 1'b1;
  for (int round = 0; round < 6; round++) foreach (scenes[index]) hop_q.push_back(scenes[index].next_hop());
  wait_cycles($urandom_range(100, 400));
  random_reads = 1'b0;
  aimed_reads = 1'b0;

  // Captures held across the reset must not survive it
  auto_snapshots = 1'b0;
  snap_q.delete();
  for (int link = 0; link < 8; link++) snap_q.push_back('{link: link, high: 1'b0});
  wait_cycles(9);
  apply_reset($urandom_range(1, 6));
  auto_snapshots = 1'b1;
  test_clear_and_first_update(8);
endtask

// Scores exactly at the levels: at bad_level a frequency stays, at good_level it stays out
task automatic test_level_edges();
  blx_ref_quality_cfg_t cfg;
  int link;
  int freq;
  int steps[4];
  bit proposed[4];
  link = 11;
  freq = 4;
  cfg = reset_cfg();
  cfg.score_shift = 0;
  cfg.margin = 0;
  cfg.hold_time = 1000;
  steps = '{cfg.bad_level, cfg.bad_level + 1, cfg.good_level, cfg.good_level - 1};
  proposed = '{1'b1, 1'b0, 1'b0, 1'b1};
  for (int other = 0; other < NUM_FREQS; other++) hop_q.push_back(plain_hop(link, other, cfg, 1000, 14));
  foreach (steps[index]) begin
    hop_q.push_back(plain_hop(link, freq, cfg, steps[index], 14));
    settle();
    checks++;
    if (observed_proposal[link][freq] != proposed[index])
      fail($sformatf("score 0x%04h (bad_level 0x%04h, good_level 0x%04h) leaves member %b",
                     steps[index], cfg.bad_level, cfg.good_level, observed_proposal[link][freq]));
  end
endtask

// One link alone at the closest spacing, on the frequency the pointer visits and its neighbours
task automatic test_closest_spacing();
  blx_ref_quality_cfg_t cfg;
  int link;
  int first;
  int widest;
  int start;
  link = 12;
  cfg = reset_cfg();
  cfg.score_shift = 1;
  cfg.margin = 'h1000;
  cfg.hold_time = 1;
  settle();
  first = take_cycles.size();
  start = model.pointer[link];
  for (int hop = 0; hop < 120; hop++) begin
    int freq;
    freq = (start + hop + ((hop % 3 == 0) ? 0 : $urandom_range(1, 2))) % NUM_FREQS;
    hop_q.push_back(plain_hop(link, freq, cfg, (hop % 4 == 0) ? 60000 : 500, 14));
  end
  settle();
  widest = 0;
  for (int index = first + 1; index < take_cycles.size(); index++) begin
    if (take_cycles[index] - take_cycles[index-1] > widest)
      widest = int'(take_cycles[index] - take_cycles[index-1]);
  end
  checks++;
  if (widest != LINK_SPACING) fail($sformatf("one link's hop ends up to %0d cycles apart", widest));
endtask
