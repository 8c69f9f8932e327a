// Per-link scoreboard state
class blx_link_score;
  int hop_index;
  int symbol;
  int packets;
  int dropped;
  int misses;
  int unexpected_misses;
  longint latency_sum;
  int latency_count;
  int latency_max;
  int latency_min;
  int latency_first_max;
  int exact_packets;
  int exact_mismatches;
  int eq_symbols;
  int eq_mismatches;
  int first_dropped_hop;
  int first_dropped_then_kept;
  longint bits_checked;
  longint sign_errors;
  int erased_bins;
  int erased_symbols;
  int zero_bins;
  int errors;

  function new();
    latency_min = 1 << 30;
    first_dropped_hop = -1;
  endfunction
endclass

// What the erasure tests count on one processed symbol. An erased bin is the tap's mark, a zero
// bin has every one of its LLRs zero at the output, and a corner bin was sent on a 16-QAM corner.
class blx_erase_record;
  localparam int WRONG_MIN = 8;

  int hop_index;
  int hop;
  int symbol;
  bit first;
  bit mod16;
  bit model_burst;
  bit whole;
  bit signs_known;
  longint nco_inc;
  bit erased[NUM_DATA_BINS];
  bit zero[NUM_DATA_BINS];
  bit corner[NUM_DATA_BINS];
  int wrong[NUM_DATA_BINS];
  longint csi[NUM_DATA_BINS];
  real csi_db;

  function int count_erased();
    int total;
    total = 0;
    foreach (erased[j]) total += erased[j];
    return total;
  endfunction

  function int count_zero();
    int total;
    total = 0;
    foreach (zero[j]) total += zero[j];
    return total;
  endfunction

  function int count_wrong();
    int total;
    total = 0;
    foreach (wrong[j]) total += wrong[j];
    return total;
  endfunction
endclass

// Checks every LLR packet of every link against what the transmitter sent
class blx_scoreboard;
  blx_tb_cfg cfg;
  blx_link_tx links[MAX_LINKS];
  blx_sample_driver samples;
  std::mailbox #(blx_llr_packet) packets;
  blx_coverage coverage;
  blx_ref_rx reference;
  blx_link_score score[MAX_LINKS];
  blx_link_score finished[$];
  int stray_packets;
  int errors;

  // With signs_per_run set, a session that received no hop whole is reported, and the link fails
  // only if none of its sessions did. A stop can end a session after two hops, and late retunes
  // under drawn backpressure may leave both of them unchecked.
  bit signs_per_run;
  longint run_bits_checked[MAX_LINKS];
  int run_symbols[MAX_LINKS];

  // Packets kept per link for a comparison between runs, each with the model's packet for it
  // (null where the model had none)
  bit record;
  blx_llr_packet log[MAX_LINKS][$];
  blx_ref_packet model_log[MAX_LINKS][$];

  // Equalized symbols from the tap, waiting for their packets, and those kept for a test
  blx_eq_symbol equalized[MAX_LINKS][$];
  bit record_equalized;
  blx_eq_symbol equalized_log[MAX_LINKS][$];

  // Erasure figures of every processed symbol, kept for a test
  bit record_erasure;
  blx_erase_record erase_log[MAX_LINKS][$];

  function new(blx_tb_cfg cfg, blx_sample_driver samples, std::mailbox#(blx_llr_packet) packets);
    this.cfg = cfg;
    this.samples = samples;
    this.packets = packets;
    for (int l = 0; l < MAX_LINKS; l++) score[l] = new();
  endfunction

  function void fail(int link, string text);
    errors++;
    if (link >= 0) score[link].errors++;
    $error("scoreboard: %s", text);
  endfunction

  function void session_started(int link);
    score[link] = new();
    equalized[link].delete();
  endfunction

  // Cycle in which the link reached a position of a hop, the later of its streams
  function longint reach_cycle(blx_link_tx link, blx_tx_hop hop, int pos);
    longint latest;
    latest = -1;
    for (int antenna = 0; antenna < link.num_antennas; antenna++) begin
      longint cycle;
      cycle = samples.cycle_of(link.stream(antenna), hop.slot.count_at(pos) + link.delta[antenna]);
      if (cycle < 0) return -1;
      if (cycle > latest) latest = cycle;
    end
    return latest;
  endfunction

  function void drain();
    blx_llr_packet packet;
    collect_equalized();
    while (packets.try_get(packet)) check(packet);
  endfunction

  // The equalizer's output of every link, kept until its packet comes out
  function void collect_equalized();
    while (captured.size() > 0) begin
      blx_eq_symbol symbol;
      int number;
      symbol = captured.pop_front();
      number = int'(symbol.hdr.link);
      if (symbol.count != NUM_DATA_BINS) begin
        fail(number, $sformatf("equalized %s has %0d bins", symbol.describe(), symbol.count));
        continue;
      end
      // A symbol lost during the FFT feed's reads leaves as a dropped symbol, with no bins to match
      if (symbol.hdr.lost) continue;
      if (record_equalized) equalized_log[number].push_back(symbol);
      if (reference != null) equalized[number].push_back(symbol);
    end
  endfunction

  // The equalized bins, CSI and erased marks of a processed symbol, bit for bit against the
  // model's. Returns the tap's symbol, or null when none matched.
  function blx_eq_symbol check_equalized(int number, blx_llr_packet packet,
                                         blx_ref_packet expected);
    blx_eq_symbol seen;
    blx_link_score state;
    string text;
    int wrong;
    state = score[number];
    seen  = null;
    while (equalized[number].size() > 0) begin
      blx_eq_symbol oldest;
      oldest = equalized[number].pop_front();
      if (oldest.hdr.hop == packet.user.hop && oldest.hdr.symbol == packet.user.symbol) begin
        seen = oldest;
        break;
      end
      state.eq_mismatches++;
      fail(number, $sformatf("equalized %s never came out as a packet", oldest.describe()));
    end
    if (seen == null) begin
      state.eq_mismatches++;
      fail(number, $sformatf("no equalized symbol came before %s", packet.describe()));
      return null;
    end
    state.eq_symbols++;
    text  = "";
    wrong = 0;
    if (int'(seen.hdr.epoch) != expected.epoch || seen.hdr.mod16 != expected.mod16 ||
        seen.hdr.acq_miss != expected.acq_miss) begin
      wrong++;
      text = $sformatf(" header epoch %0d mod16 %0b acq_miss %0b", seen.hdr.epoch, seen.hdr.mod16,
                       seen.hdr.acq_miss);
    end
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      if (longint'(seen.values[j].re) == expected.z[j].re &&
          longint'(seen.values[j].im) == expected.z[j].im &&
          longint'(seen.values[j].csi) == expected.csi[j] &&
          seen.values[j].erased == expected.erased[j])
        continue;
      wrong++;
      if (wrong <= 4)
        text = {
          text,
          $sformatf(
              " bin %0d (%0d, %0d) csi %0d erased %0b / (%0d, %0d) csi %0d erased %0b",
              j,
              seen.values[j].re,
              seen.values[j].im,
              seen.values[j].csi,
              seen.values[j].erased,
              expected.z[j].re,
              expected.z[j].im,
              expected.csi[j],
              expected.erased[j]
          )
        };
    end
    if (wrong > 0) begin
      state.eq_mismatches++;
      if (state.eq_mismatches <= 5)
        fail(number, $sformatf(
             "equalized %s differs from the reference, seen/expected%s", seen.describe(), text));
      else begin
        errors++;
        state.errors++;
      end
    end
    return seen;
  endfunction

  // Erasure figures of a processed symbol, from the tap, the output and the sent bits
  function void note_erasure(int number, blx_llr_packet packet, blx_ref_packet expected,
                             blx_eq_symbol seen);
    blx_erase_record record;
    blx_tx_hop hop;
    blx_link_score state;
    int per_bin;
    real csi_sum;
    state = score[number];
    hop = links[number].find_hop(packet.user.hop);
    record = new();
    record.hop = packet.user.hop;
    record.hop_index = (hop != null) ? hop.index : -1;
    record.symbol = packet.user.symbol;
    record.first = expected.first_of_hop;
    record.mod16 = packet.user.mod16;
    record.model_burst = expected.burst;
    record.nco_inc = expected.nco_inc;
    record.whole = hop != null && hop.whole() && !packet.user.acq_miss;
    per_bin = bits_per_symbol(packet.user.mod16) / NUM_DATA_BINS;
    record.signs_known = hop != null && hop.whole() && links[number].check_signs &&
        !packet.user.acq_miss && packet.user.mod16 == hop.cfg.mod16 &&
        packet.beats.size() == beats_per_symbol(hop.cfg.mod16);
    csi_sum = 0.0;
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      record.zero[j] = 1;
      for (int n = per_bin * j; n < per_bin * (j + 1); n++) begin
        int value;
        value = packet.llr(n);
        if (value != 0) record.zero[j] = 0;
        if (record.signs_known) begin
          bit sent;
          sent = hop.bit_of(record.symbol, n);
          if ((value >= blx_erase_record::WRONG_MIN && sent) ||
              (value <= -blx_erase_record::WRONG_MIN && !sent))
            record.wrong[j]++;
        end
      end
      if (seen != null) begin
        if (seen.values[j].erased && !record.zero[j])
          fail(number, $sformatf("%s: bin %0d is marked erased but its LLRs are not zero",
                                 packet.describe(), j));
        record.erased[j] = seen.values[j].erased;
        record.csi[j] = longint'(seen.values[j].csi);
      end else begin
        record.erased[j] = expected.erased[j];
        record.csi[j] = expected.csi[j];
      end
      csi_sum += real'(record.csi[j]) / 64.0;
      record.corner[j] = record.signs_known && packet.user.mod16 && hop.bit_of(
          record.symbol, 4 * j + 1) && hop.bit_of(record.symbol, 4 * j + 3);
    end
    record.csi_db = 10.0 * $log10((csi_sum > 0.0 ? csi_sum : 1.0e-6) / real'(NUM_DATA_BINS));
    // The sign check of check_content took the zero LLRs of an erased bin as wrong. They are
    // what the erasure sends, so they leave the sanity bound.
    for (int j = 0; j < NUM_DATA_BINS; j++)
    if (record.signs_known && record.erased[j] && record.zero[j]) begin
      state.bits_checked -= per_bin;
      state.sign_errors -= per_bin;
    end
    state.erased_bins += record.count_erased();
    state.zero_bins += record.count_zero();
    if (record.count_erased() == NUM_DATA_BINS) state.erased_symbols++;
    if (record_erasure) erase_log[number].push_back(record);
  endfunction

  function void check(blx_llr_packet packet);
    blx_link_tx link;
    blx_link_score state;
    blx_tx_hop hop;
    int number;

    number = packet.user.link;
    if (number >= cfg.num_links || links[number] == null || !links[number].running) begin
      stray_packets++;
      fail(-1, $sformatf("packet for a link that is not running: %s", packet.describe()));
      return;
    end
    link  = links[number];
    state = score[number];
    state.packets++;

    // Order and completeness
    if (state.hop_index >= link.hops.size()) begin
      fail(number, $sformatf("packet beyond the last scheduled hop: %s", packet.describe()));
      return;
    end
    hop = link.hops[state.hop_index];
    if (packet.user.hop != hop.slot.hop || int'(packet.user.symbol) != state.symbol) begin
      blx_tx_hop found;
      found = link.find_hop(packet.user.hop);
      fail(number, $sformatf(
           "expected hop %0d symbol %0d, got %s", hop.slot.hop, state.symbol, packet.describe()));
      if (found == null || int'(packet.user.symbol) >= NUM_DATA_SYMBOLS) return;
      if (found.index < state.hop_index ||
          (found.index == state.hop_index && int'(packet.user.symbol) < state.symbol))
        return;
      state.hop_index = found.index;
      state.symbol = packet.user.symbol;
      hop = found;
    end
    state.symbol++;
    if (state.symbol == NUM_DATA_SYMBOLS) begin
      state.symbol = 0;
      state.hop_index++;
    end
    hop.packets++;
    if (!link.closed_before_stop(hop, packet.user.symbol))
      fail(number, $sformatf("packet for a window that closed after the stop: %s", packet.describe()
           ));
    if (record) log[number].push_back(packet);
    check_content(link, hop, packet);
    if (reference != null) check_exact(number, packet);
  endfunction

  // Bit for bit against the reference model, packet by packet in link order
  function void check_exact(int number, blx_llr_packet packet);
    blx_ref_packet expected;
    blx_link_score state;
    bit same;
    state = score[number];
    if (cfg.follow_drops) begin
      // The model skips a window the design dropped, so later symbols see the same feedback
      expected = reference.process_next(number, packet.user.dropped);
      if (record) model_log[number].push_back(expected);
      if (expected == null) begin
        state.exact_mismatches++;
        fail(number, $sformatf("the reference model has no closed window for %s", packet.describe()
             ));
        return;
      end
    end else begin
      if (reference.packets[number].size() == 0) begin
        state.exact_mismatches++;
        if (record) model_log[number].push_back(null);
        fail(number, $sformatf("the reference model has no packet for %s", packet.describe()));
        return;
      end
      expected = reference.packets[number].pop_front();
      if (record) model_log[number].push_back(expected);
      if (packet.user.dropped) return;
    end
    same = packet.user == blx_llr_user_t'(expected.user()) &&
        packet.beats.size() == expected.num_beats();
    for (int b = 0; same && b < packet.beats.size(); b++)
    if (packet.beats[b] != expected.beat(b)) same = 0;
    state.exact_packets++;
    if (!packet.user.dropped) begin
      blx_eq_symbol seen;
      seen = null;
      if (cfg.eq_tap) seen = check_equalized(number, packet, expected);
      note_erasure(number, packet, expected, seen);
    end
    if (!same) begin
      state.exact_mismatches++;
      if (state.exact_mismatches <= 5) begin
        string text;
        text = "";
        for (int n = 0; n < packet.beats.size() * LLRS_PER_BEAT && n < expected.llr.size(); n++)
        if (packet.llr(n) != expected.llr[n])
          text = {text, $sformatf(" %0d:%0d/%0d", n, packet.llr(n), expected.llr[n])};
        fail(number, $sformatf(
             "%s differs from the reference %s, LLR seen/expected%s",
             packet.describe(),
             expected.sprint(),
             text
             ));
      end else begin
        errors++;
        state.errors++;
      end
    end
  endfunction

  function void check_content(blx_link_tx link, blx_tx_hop hop, blx_llr_packet packet);
    blx_link_score state;
    int number;
    int symbol;
    int expected_beats;
    int close_pos;
    longint close_cycle;
    int latency;
    int age;

    number = link.link;
    state  = score[number];
    symbol = packet.user.symbol;

    // Dropped symbol
    if (packet.user.dropped) begin
      state.dropped++;
      if (packet.beats.size() != BEATS_DROPPED || packet.beats[0] != '0 || packet.user.mod16 ||
          packet.user.acq_miss)
        fail(number, $sformatf("malformed dropped packet: %s", packet.describe()));
      if (state.dropped > ((link.drops_allowed >= 0) ? link.drops_allowed : cfg.drops_allowed))
        fail(number, $sformatf("symbol dropped within the input limits: %s", packet.describe()));
      if (!link.stopped && still_intact(link, hop, symbol, age)) begin
        fail(number, $sformatf(
             "%s dropped while still readable, %0d samples after its oldest", packet.describe(), age
             ));
      end
      if (symbol == 0) state.first_dropped_hop = hop.index;
      return;
    end
    if (symbol == 1 && state.first_dropped_hop == hop.index) state.first_dropped_then_kept++;

    // Modulation and length
    coverage.sample_packet(symbol, packet.user.mod16);
    expected_beats = beats_per_symbol(hop.cfg.mod16);
    if (packet.user.mod16 != hop.cfg.mod16)
      fail(number, $sformatf(
           "mod16 %0b, the hop's setting is %0b: %s",
           packet.user.mod16,
           hop.cfg.mod16,
           packet.describe()
           ));
    else if (packet.beats.size() != expected_beats)
      fail(number, $sformatf(
           "%0d beats, expected %0d: %s", packet.beats.size(), expected_beats, packet.describe()));
    for (int n = 0; n < packet.beats.size() * LLRS_PER_BEAT; n++)
    if (packet.llr(n) == -32) fail(number, $sformatf("LLR %0d is -32 in %s", n, packet.describe()));

    // Search outcome, one per hop
    if (!hop.outcome_seen) begin
      if (hop.outcome_assumed && packet.user.acq_miss)
        $display(
            "[sb] link %0d hop %0d: miss seen after the hit was assumed", number, hop.slot.hop
        );
      link.note_outcome(hop, packet.user.acq_miss);
      if (!packet.user.acq_miss)
        coverage.sample_hop(hop.offset, hop.slot.length, hop.slot.apply_pos());
      if (packet.user.acq_miss) begin
        state.misses++;
        $display("[sb] link %0d hop %0d: search missed, sent offset %0d, echo %0.2f at +%0d, CFO %0.0f Hz",
                 number, hop.slot.hop, hop.offset, hop.path_gain[0], hop.path_delay[0],
                 link.hop_cfo_hz(hop));
        if (reference != null)
          foreach (reference.searches[number][i])
            if (reference.searches[number][i].grant.hop == hop.slot.hop)
              $display("[sb] link %0d hop %0d: model's search %s round %0d, metric %0d",
                       number, hop.slot.hop, reference.searches[number][i].grant.cold ? "cold" :
                       "warm", reference.searches[number][i].grant.cold_round,
                       reference.searches[number][i].result.metric);
        if (hop.index >= cfg.cold_hops && hop.whole() && cfg.snr_db >= 20.0 && !link.expect_misses)
        begin
          state.unexpected_misses++;
          fail(number, $sformatf(
               "link %0d hop %0d missed its search at %0.1f dB", number, hop.slot.hop, cfg.snr_db));
        end
      end
    end else if (hop.acq_miss != packet.user.acq_miss) begin
      fail(number, $sformatf("acq_miss differs within hop: %s", packet.describe()));
    end

    // Latency from the symbol's close
    close_pos   = DATA0_LAST_POS + SYMBOL_LEN * symbol + (packet.user.acq_miss ? 0 : link.receiver_offset(hop));
    close_cycle = reach_cycle(link, hop, close_pos);
    if (close_cycle < 0 || close_cycle >= packet.first_cycle) begin
      fail(number, $sformatf(
           "packet left before its symbol closed (position %0d): %s", close_pos, packet.describe()
           ));
    end else begin
      latency = int'(packet.last_cycle - close_cycle);
      if (cfg.latency_cold_exempt && hop.index == 0 && symbol == 0) begin
        // The first data symbol after a start also waits for every link's cold search
        if (latency > state.latency_first_max) state.latency_first_max = latency;
      end else begin
        state.latency_sum += latency;
        state.latency_count++;
        if (latency > state.latency_max) state.latency_max = latency;
        if (latency < state.latency_min) state.latency_min = latency;
      end
      if (cfg.latency_max > 0 && latency > cfg.latency_max &&
          !(cfg.latency_cold_exempt && hop.index == 0 && symbol == 0))
        fail(number, $sformatf(
             "latency %0d cycles over %0d: %s", latency, cfg.latency_max, packet.describe()));
    end

    // Signs against the sent bits, on hops that were received whole
    if (hop.whole() && link.check_signs && !packet.user.acq_miss &&
        packet.user.mod16 == hop.cfg.mod16 && packet.beats.size() == expected_beats) begin
      int wrong;
      string where;
      wrong = 0;
      where = "";
      for (int n = 0; n < bits_per_symbol(hop.cfg.mod16); n++) begin
        int value;
        bit sent;
        value = packet.llr(n);
        sent  = hop.bit_of(symbol, n);
        if (value == 0 || (value > 0 && sent) || (value < 0 && !sent)) begin
          wrong++;
          where = {where, $sformatf(" %0d(%0d)", n, value)};
        end
      end
      state.bits_checked += bits_per_symbol(hop.cfg.mod16);
      state.sign_errors += wrong;
      if (wrong > 0)
        $display(
            "[sb] %0d wrong signs in %s, LLRs%s, path %0d at %0.2f, offset %0d, smoothing %0b shift %0d",
            wrong,
            packet.describe(),
            where,
            hop.path_delay[0],
            hop.path_gain[0],
            hop.offset,
            hop.cfg.smooth_en,
            hop.cfg.smooth_shift
        );
    end
  endfunction

  // A window is readable while, on every stream of its link, fewer than 128 - 16 samples have
  // come after the oldest one a reader can need. Two samples of slack cover the count that
  // leads the tile write, and the oldest sample is taken 10 before the nominal FFT window, which
  // allows for the prefix read and a fine-timing shift of -2. The window sits where the receiver
  // placed it, which after a missed search is offset 0 rather than the sent offset.
  function bit still_intact(blx_link_tx link, blx_tx_hop hop, int symbol, output int age);
    age = 0;
    for (int antenna = 0; antenna < link.num_antennas; antenna++) begin
      longint oldest;
      longint count;
      oldest = longint'(hop.slot.base) + longint'($signed(link.delta[antenna])) + 86 +
          SYMBOL_LEN * symbol + link.placed_offset(hop) - 10;
      count = longint'(samples.count[link.stream(antenna)]);
      if (count - oldest > age) age = int'(count - oldest);
      if (count - oldest + INTACT_MARGIN > TILE_DEPTH - 2) return 0;
    end
    return 1;
  endfunction

  // Offset and retune acceptance of every hop of the session, as slot positions of antenna A
  function string retune_positions(blx_link_tx link);
    string text;
    text = "";
    foreach (link.hops[i]) begin
      blx_tx_hop hop;
      hop = link.hops[i];
      if (hop.accepted)
        text = {
          text,
          $sformatf(
              " hop %0d offset %0d retune at %0d",
              hop.slot.hop,
              hop.offset,
              hop.accept_count - longint'(hop.slot.base)
          )
        };
      else text = {text, $sformatf(" hop %0d offset %0d no retune", hop.slot.hop, hop.offset)};
    end
    return text;
  endfunction

  // End of the run with signs_per_run: every link that carries a signal and was never cold
  // restarted must have had its signs checked in one of its sessions
  function void end_run();
    if (!signs_per_run) return;
    for (int number = 0; number < cfg.num_links; number++) begin
      if (links[number] == null || run_symbols[number] == 0) continue;
      if (links[number].silent || !links[number].check_signs) continue;
      if (run_bits_checked[number] == 0)
        fail(number, $sformatf(
             "link %0d: no symbol of any session was received whole, signs unchecked", number));
    end
  endfunction

  // Symbols that closed before the stimulus of a session ended, or before the receiver stopped
  function int expected_packets(blx_link_tx link);
    int total;
    foreach (link.hops[i]) begin
      blx_tx_hop hop;
      hop = link.hops[i];
      for (int symbol = 0; symbol < NUM_DATA_SYMBOLS; symbol++) begin
        int pos;
        pos = DATA0_LAST_POS + SYMBOL_LEN * symbol + link.receiver_offset(hop);
        if (link.ended && i == link.hops.size() - 1 && pos >= link.end_pos) break;
        if (!link.closed_before_stop(hop, symbol)) break;
        total++;
      end
    end
    return total;
  endfunction

  // End of a session: everything that closed must have come out, unless a reset cut it off
  function void end_session(int number, bit complete);
    blx_link_tx link;
    blx_link_score state;
    int expected;
    real ratio;
    link = links[number];
    state = score[number];
    expected = expected_packets(link);
    if (complete && state.packets != expected)
      fail(number, $sformatf(
           "link %0d: %0d packets, %0d symbols closed", number, state.packets, expected));
    ratio = (state.bits_checked > 0) ? real'(state.sign_errors) / real'(state.bits_checked) : 0.0;
    if (link.bound_signs && state.bits_checked > 0 && ratio > cfg.sign_error_max)
      fail(number, $sformatf(
           "link %0d: %0d of %0d LLR signs wrong", number, state.sign_errors, state.bits_checked));
    run_bits_checked[number] += state.bits_checked;
    run_symbols[number] += expected;
    if (complete && state.bits_checked == 0 && expected > 0 && !link.silent && link.check_signs)
    begin
      if (signs_per_run)
        $display("[sb] link %0d: no hop of this session was received whole,%s", number,
                 retune_positions(link));
      else
        fail(number, $sformatf(
             "link %0d: no symbol was received whole, signs unchecked,%s", number,
             retune_positions(link)));
    end
    if (complete && cfg.check_leftover && reference != null) begin
      int left;
      left = cfg.follow_drops ? reference.jobs[number].size() : reference.packets[number].size();
      if (left != 0)
        fail(number, $sformatf(
             "link %0d: %0d windows closed in the reference model never came out", number, left));
    end
    $display("[sb] link %0d: %0d/%0d packets, %0d dropped, %0d misses, %0d/%0d wrong signs",
             number, state.packets, expected, state.dropped, state.misses, state.sign_errors,
             state.bits_checked);
    if (reference != null) begin
      $display(
          "[sb] link %0d: %0d of %0d packets differ from the reference model",
          number,
          state.exact_mismatches,
          state.exact_packets
      );
      $display("[sb] link %0d: %0d of %0d equalized symbols differ from the reference model",
               number, state.eq_mismatches, state.eq_symbols);
      if (state.erased_bins > 0 || state.zero_bins > 0)
        $display("[sb] link %0d: %0d bins erased, %0d symbols erased whole, %0d bins of zero LLRs",
                 number, state.erased_bins, state.erased_symbols, state.zero_bins);
      if (taps_bound == 0 && !cfg.eq_tap)
        $display("[sb] link %0d: no equalizer tap (EQ_TAP=0), equalized bins not compared", number);
      else if (taps_bound == 0) fail(number, "the equalizer tap is not bound, equalized bins unchecked");
      else if (complete && state.packets > state.dropped && state.exact_packets > 0 &&
               state.eq_symbols == 0)
        fail(number, $sformatf("link %0d: no equalized symbol was compared", number));
      if (complete && equalized[number].size() > 0)
        fail(number, $sformatf(
             "link %0d: %0d equalized symbols never came out as packets",
             number,
             equalized[number].size()
             ));
    end
    if (state.latency_count > 0)
      $display(
          "[sb] link %0d latency: min %0d, mean %0d, max %0d cycles over %0d symbols",
          number,
          state.latency_min,
          int'(state.latency_sum / state.latency_count),
          state.latency_max,
          state.latency_count
      );
    finished.push_back(state);
  endfunction
endclass
