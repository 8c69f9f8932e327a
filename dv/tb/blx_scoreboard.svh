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
  int exact_packets;
  int exact_mismatches;
  longint bits_checked;
  longint sign_errors;
  int errors;

  function new();
    latency_min = 1 << 30;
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
    while (packets.try_get(packet)) check(packet);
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
    check_content(link, hop, packet);
    if (reference != null) check_exact(number, packet);
  endfunction

  // Bit for bit against the reference model, packet by packet in link order
  function void check_exact(int number, blx_llr_packet packet);
    blx_ref_packet expected;
    blx_link_score state;
    bit same;
    state = score[number];
    if (reference.packets[number].size() == 0) begin
      state.exact_mismatches++;
      fail(number, $sformatf("the reference model has no packet for %s", packet.describe()));
      return;
    end
    expected = reference.packets[number].pop_front();
    if (packet.user.dropped) return;
    same = packet.user == blx_llr_user_t'(expected.user()) &&
        packet.beats.size() == expected.num_beats();
    for (int b = 0; same && b < packet.beats.size(); b++)
    if (packet.beats[b] != expected.beat(b)) same = 0;
    state.exact_packets++;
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

    number = link.link;
    state  = score[number];
    symbol = packet.user.symbol;

    // Dropped symbol
    if (packet.user.dropped) begin
      state.dropped++;
      if (packet.beats.size() != BEATS_DROPPED || packet.beats[0] != '0 || packet.user.mod16 ||
          packet.user.acq_miss)
        fail(number, $sformatf("malformed dropped packet: %s", packet.describe()));
      if (state.dropped > cfg.drops_allowed)
        fail(number, $sformatf("symbol dropped within the input limits: %s", packet.describe()));
      return;
    end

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
        $display("[sb] link %0d hop %0d: search missed", number, hop.slot.hop);
        if (hop.index >= cfg.cold_hops && hop.whole() && cfg.snr_db >= 20.0) begin
          state.unexpected_misses++;
          fail(number, $sformatf(
               "link %0d hop %0d missed its search at %0.1f dB", number, hop.slot.hop, cfg.snr_db));
        end
      end
    end else if (hop.acq_miss != packet.user.acq_miss) begin
      fail(number, $sformatf("acq_miss differs within hop: %s", packet.describe()));
    end

    // Latency from the symbol's close
    close_pos   = DATA0_LAST_POS + SYMBOL_LEN * symbol + (packet.user.acq_miss ? 0 : hop.offset);
    close_cycle = reach_cycle(link, hop, close_pos);
    if (close_cycle < 0 || close_cycle >= packet.first_cycle) begin
      fail(number, $sformatf(
           "packet left before its symbol closed (position %0d): %s", close_pos, packet.describe()
           ));
    end else begin
      latency = int'(packet.last_cycle - close_cycle);
      state.latency_sum += latency;
      state.latency_count++;
      if (latency > state.latency_max) state.latency_max = latency;
      if (latency < state.latency_min) state.latency_min = latency;
      if (cfg.latency_max > 0 && latency > cfg.latency_max)
        fail(number, $sformatf(
             "latency %0d cycles over %0d: %s", latency, cfg.latency_max, packet.describe()));
    end

    // Signs against the sent bits, on hops that were received whole
    if (hop.whole() && !packet.user.acq_miss && packet.user.mod16 == hop.cfg.mod16 &&
        packet.beats.size() == expected_beats) begin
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

  // Symbols that closed before the stimulus of a session ended
  function int expected_packets(blx_link_tx link);
    int total;
    foreach (link.hops[i]) begin
      blx_tx_hop hop;
      hop = link.hops[i];
      for (int symbol = 0; symbol < NUM_DATA_SYMBOLS; symbol++) begin
        int pos;
        pos = DATA0_LAST_POS + SYMBOL_LEN * symbol + hop.slot.offset;
        if (link.ended && i == link.hops.size() - 1 && pos >= cfg.end_pos) break;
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
    if (state.bits_checked > 0 && ratio > cfg.sign_error_max)
      fail(number, $sformatf(
           "link %0d: %0d of %0d LLR signs wrong", number, state.sign_errors, state.bits_checked));
    if (complete && state.bits_checked == 0 && expected > 0)
      fail(number, $sformatf("link %0d: no symbol was received whole, signs unchecked", number));
    $display("[sb] link %0d: %0d/%0d packets, %0d dropped, %0d misses, %0d/%0d wrong signs",
             number, state.packets, expected, state.dropped, state.misses, state.sign_errors,
             state.bits_checked);
    if (reference != null)
      $display(
          "[sb] link %0d: %0d of %0d packets differ from the reference model",
          number,
          state.exact_mismatches,
          state.exact_packets
      );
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
