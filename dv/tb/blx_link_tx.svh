// Oscillator offset of one link, as the CFO it gives at the top frequency
class blx_link_draw;
  rand int cfo_hz;
  int cfo_hz_max;
  constraint c_cfo {cfo_hz inside {[-cfo_hz_max : cfo_hz_max]};}
endclass

// Timing, CFO step and two-path channel of one hop, antenna A and B
class blx_hop_draw;
  rand int offset;
  rand int cfo_step_hz;
  rand int echo_permille_a;
  rand int echo_permille_b;
  rand int echo_phase_a;
  rand int echo_phase_b;
  rand int echo_delay_a;
  rand int echo_delay_b;
  rand int carrier_phase_a;
  rand int carrier_phase_b;
  int guard_roll;
  bit guard_noise;

  // Bounds from the test knobs, and an offset the test pins
  int offset_max;
  int cfo_step_max;
  int echo_permille_max;
  int delay_min;
  int delay_max;
  int guard_pct;
  bit pin_offset;
  int pinned_offset;

  // Phases are in 1/1024 of a turn
  constraint c_offset {
    offset inside {[-offset_max : offset_max]};
    pin_offset -> offset == pinned_offset;
  }
  constraint c_cfo {cfo_step_hz inside {[-cfo_step_max : cfo_step_max]};}
  constraint c_echo {
    echo_permille_a inside {[0 : echo_permille_max]};
    echo_permille_b inside {[0 : echo_permille_max]};
    echo_phase_a inside {[0 : 1023]};
    echo_phase_b inside {[0 : 1023]};
    echo_delay_a inside {[delay_min : delay_max]};
    echo_delay_b inside {[delay_min : delay_max]};
  }
  constraint c_carrier {
    carrier_phase_a inside {[0 : 1023]};
    carrier_phase_b inside {[0 : 1023]};
  }

  function new(blx_tb_cfg cfg);
    offset_max = cfg.offset_max;
    cfo_step_max = cfg.cfo_step_hz;
    echo_permille_max = int'(cfg.path_gain_max * 1000.0);
    delay_min = cfg.delay_min;
    delay_max = cfg.delay_max;
    guard_pct = cfg.guard_noise_pct;
  endfunction

  // Rolled here rather than by the solver, whose rolls are uneven under Verilator
  function void post_randomize();
    guard_roll = $urandom_range(99, 0);
    guard_noise = guard_roll < guard_pct;
  endfunction

  function real echo_gain(int antenna);
    return real'((antenna == 0) ? echo_permille_a : echo_permille_b) / 1000.0;
  endfunction

  function real echo_phase(int antenna);
    return 2.0 * PI * real'((antenna == 0) ? echo_phase_a : echo_phase_b) / 1024.0;
  endfunction

  function int echo_delay(int antenna);
    return (antenna == 0) ? echo_delay_a : echo_delay_b;
  endfunction

  function real carrier_phase(int antenna);
    return 2.0 * PI * real'((antenna == 0) ? carrier_phase_a : carrier_phase_b) / 1024.0;
  endfunction
endclass

// Interference on one hop of one link, as the tests narrow it. Symbols count as in a hop's
// packets (0 to 13 for data, -1 for the sync symbol). The tone sits on a subcarrier of the
// link's own frame, so it lands on that bin after the receiver's CFO correction, and its power is
// given over the noise that the same bin collects. A coherent tone reaches every antenna with
// that antenna's carrier phase, so maximal-ratio combining adds it up as it adds the signal in a
// flat channel. The burst is noise over a span of symbols, ending burst_trim samples short of
// the span's end.
class blx_interference;
  rand bit tone_on;
  rand int tone_bin;
  rand int tone_db;
  rand int tone_offset_hz;
  rand int tone_phase;
  rand bit tone_coherent;
  rand int tone_first;
  rand int tone_last;
  rand bit burst_on;
  rand int burst_db;
  rand int burst_first;
  rand int burst_symbols;
  rand int burst_trim;
  rand bit [1:0] antennas;

  constraint c_tone {
    tone_bin inside {[-16 : 15]};
    tone_db inside {[0 : 30]};
    tone_offset_hz inside {[-24000 : 24000]};
    tone_phase inside {[0 : 1023]};
    tone_first inside {[-1 : NUM_DATA_SYMBOLS - 1]};
    tone_last inside {[tone_first : NUM_DATA_SYMBOLS - 1]};
  }
  constraint c_tone_soft {
    soft tone_offset_hz == 0;
    soft tone_coherent == 0;
    soft tone_first == -1;
    soft tone_last == NUM_DATA_SYMBOLS - 1;
  }
  constraint c_burst {
    burst_db inside {[0 : 30]};
    burst_first inside {[0 : NUM_DATA_SYMBOLS - 1]};
    burst_symbols inside {[1 : NUM_DATA_SYMBOLS - burst_first]};
    burst_trim inside {[0 : SYMBOL_LEN - 1]};
  }
  constraint c_burst_soft {soft burst_trim == 0;}
  constraint c_antennas {
    antennas != 2'b00;
    soft antennas == 2'b11;
  }

  function bit hits(int antenna);
    return antennas[antenna];
  endfunction

  // Slot positions of a symbol's prefix start, before the hop's timing offset
  static function int symbol_pos(int symbol);
    return ACTIVE_FIRST_POS + SYMBOL_LEN * (symbol + 1);
  endfunction

  function bit tone_at(int pos);
    return tone_on && pos >= symbol_pos(tone_first) && pos < symbol_pos(tone_last + 1);
  endfunction

  function bit burst_at(int pos);
    return burst_on && pos >= symbol_pos(burst_first) &&
        pos < symbol_pos(burst_first + burst_symbols) - burst_trim;
  endfunction

  function bit burst_symbol(int symbol);
    return burst_on && symbol >= burst_first && symbol < burst_first + burst_symbols;
  endfunction

  function bit tone_symbol(int symbol);
    return tone_on && symbol >= tone_first && symbol <= tone_last;
  endfunction

  function string describe();
    string text;
    text = "";
    if (tone_on)
      text = $sformatf("tone on bin %0d (%0d Hz off), %0d dB over the bin's noise, symbols %0d to %0d",
                       tone_bin, tone_offset_hz, tone_db, tone_first, tone_last);
    if (burst_on)
      text = {
        text,
        (text == "") ? "" : ", ",
        $sformatf(
            "burst %0d dB over the floor on symbols %0d to %0d",
            burst_db,
            burst_first,
            burst_first + burst_symbols - 1
        )
      };
    if (text == "") text = "none";
    return text;
  endfunction
endclass

// Transmitter and channel state of one hop of one link
class blx_tx_hop;
  blx_slot slot;
  int index;
  int offset;
  int cfo_step_hz;
  blx_link_cfg_t cfg;
  bit guard_noise;
  bit bits[];
  real wave_re[];
  real wave_im[];

  // Two-path channel per antenna
  real path_gain[MAX_ANTENNAS];
  real path_phase[MAX_ANTENNAS];
  int path_delay[MAX_ANTENNAS];
  real carrier_phase[MAX_ANTENNAS];

  // Tone and burst on this hop, null when the hop is clean
  blx_interference interference;

  // Retune request for this hop
  longint pending_count;
  longint pending_cycle;
  bit request_seen;
  longint request_cycle;
  bit accepted;
  longint accept_count;
  longint accept_cycle;
  bit late;

  // What the output said about the search
  bit outcome_seen;
  bit acq_miss;
  bit outcome_assumed;
  int packets;

  function bit bit_of(int symbol, int number);
    return bits[symbol*bits_per_symbol(cfg.mod16)+number];
  endfunction

  // The hop's LLR signs are checked only when its retune landed before the sync window
  function bit whole();
    return accepted && $signed(accept_count - longint'(slot.base)) <= SYNC_WIN_FIRST_POS;
  endfunction
endclass

// One link as the far-end transmitter sends it, seen through its receive channel
class blx_link_tx;
  int link;
  int num_antennas;
  blx_tb_cfg cfg;
  bit [31:0] key;

  bit running;
  int session;
  blx_timebase timebase;
  blx_tx_hop hops[$];
  int hops_planned;
  bit [COUNT_W-1:0] delta[MAX_ANTENNAS];
  // The count offset of each antenna as the start loaded it into the receiver. A test may move
  // delta to shift what an antenna carries, but the receiver's slots keep this one.
  bit [COUNT_W-1:0] start_delta[MAX_ANTENNAS];
  longint end_count;
  bit ended;

  blx_link_cfg_t cfg_shadow;
  real cfo_ppm;
  int tuned_freq;

  // Draws, seeded from the link, session and hop so that a hop's samples never depend on when
  // or beside what it is sent
  blx_link_draw link_draw;
  blx_hop_draw hop_draw;
  blx_hop_draw common_draw;

  // Search outcomes of the model, for hops whose first packet is held up at the output
  blx_ref_rx reference;

  // Test controls: forced offsets by hop index, a link that sends no signal, per-link checks,
  // interference by hop index
  int offset_force[int];
  blx_interference interference_plan[int];
  bit silent;
  bit [NUM_FREQS-1:0] silent_freqs;
  bit expect_misses;
  bit check_signs;
  bit bound_signs;
  int drops_allowed;
  int end_pos;

  // A stop or skew error ends the link's windows at this count of antenna A
  bit stopped;
  longint stop_count;
  int stop_hop_index;

  function new(int link, int num_antennas, blx_tb_cfg cfg);
    this.link = link;
    this.num_antennas = num_antennas;
    this.cfg = cfg;
    timebase = new();
    link_draw = new();
    link_draw.cfo_hz_max = int'(cfg.cfo_hz_max) - cfg.cfo_step_hz;
    hop_draw = new(cfg);
    common_draw = new(cfg);
    tuned_freq = -1;
    cfg_shadow = link_cfg_reset();
    drops_allowed = -1;
    check_signs = 1;
    bound_signs = 1;
  endfunction

  function int stream(int antenna);
    return link * num_antennas + antenna;
  endfunction

  // Start of a session, as the start command loads it
  function void start(bit [COUNT_W-1:0] boundary_a, bit [COUNT_W-1:0] boundary_b,
                      bit [HOP_W-1:0] hop, bit [SEED_W-1:0] seed, int planned,
                      bit [NUM_FREQS-1:0] start_set = '1);
    session++;
    key = blx_noise::mix({link[7:0], session[7:0], seed[15:0]});
    link_draw.srandom(key ^ 32'hc0f0);
    if (!link_draw.randomize()) $fatal(1, "link %0d: no CFO satisfies the constraints", link);
    cfo_ppm = real'(link_draw.cfo_hz) / freq_mhz(NUM_FREQS - 1);
    delta[0] = '0;
    delta[1] = boundary_b - boundary_a;
    start_delta = delta;
    hops.delete();
    hops_planned = planned;
    ended = 0;
    end_count = -1;
    end_pos = cfg.end_pos;
    stopped = 0;
    stop_count = -1;
    tuned_freq = -1;
    timebase.start(boundary_a, hop, seed, start_set);
    add_hop(timebase.slots[$], -1, -1);
    running = 1;
  endfunction

  function void stop();
    running = 0;
  endfunction

  // The receiver stopped taking windows at this count, while the far end keeps sending
  function void halt(longint count);
    stopped = 1;
    stop_count = count;
    stop_hop_index = hops.size() - 1;
  endfunction

  // The offset the receiver places the hop's symbols with. The search may report any timing
  // that holds the paths at -1 to +2, so the model's search decides before the packets have
  // told, and the sent offset is only a guess without the model.
  function int receiver_offset(blx_tx_hop hop);
    bit hit;
    int offset;
    if (hop.slot.outcome_known) return hop.slot.offset;
    hit = 1;
    offset = hop.offset;
    if (model_outcome(hop, hit, offset)) return hit ? offset : 0;
    return silent ? 0 : hop.offset;
  endfunction

  // Every path of the hop on the antennas in use lies at -1 to +2 samples from the timing
  function bit holds_paths(blx_tx_hop hop, int timing);
    for (int antenna = 0; antenna < num_antennas; antenna++) begin
      if (hop.offset < timing - 1 || hop.offset > timing + 2) return 0;
      if (hop.path_gain[antenna] > 0.0 && (hop.offset + hop.path_delay[antenna] < timing - 1 ||
                                           hop.offset + hop.path_delay[antenna] > timing + 2))
        return 0;
    end
    return 1;
  endfunction

  function bit closed_before_stop(blx_tx_hop hop, int symbol);
    if (!stopped) return 1;
    return longint'(hop.slot.base) + DATA0_LAST_POS + SYMBOL_LEN * symbol + receiver_offset(
        hop
    ) < stop_count;
  endfunction

  function real cfo_hz(int freq);
    return cfo_ppm * freq_mhz(freq);
  endfunction

  function real hop_cfo_hz(blx_tx_hop hop);
    return cfo_hz(hop.slot.freq) + real'(hop.cfo_step_hz);
  endfunction

  // Draw and modulate a new hop. With common offsets every link on the same hop counter shares
  // the offset, drawn from the hop counter alone.
  function void add_hop(blx_slot slot, longint pending_count, longint pending_cycle);
    blx_tx_hop hop;
    bit [31:0] hop_key;
    hop = new();
    hop.slot = slot;
    hop.index = hops.size();
    hop.pending_count = pending_count;
    hop.pending_cycle = pending_cycle;
    hop_key = blx_noise::mix(key ^ {16'h4b1d, slot.hop});
    hop_draw.pin_offset = 0;
    if (cfg.common_offsets) begin
      common_draw.srandom(blx_noise::mix({16'h0ff5, slot.hop}));
      if (!common_draw.randomize()) $fatal(1, "hop %0d: no common offset", slot.hop);
      hop_draw.pin_offset = 1;
      hop_draw.pinned_offset = common_draw.offset;
    end
    if (interference_plan.exists(hop.index)) hop.interference = interference_plan[hop.index];
    if (offset_force.exists(hop.index)) begin
      hop_draw.pin_offset = 1;
      hop_draw.pinned_offset = offset_force[hop.index];
    end
    hop_draw.srandom(hop_key);
    if (!hop_draw.randomize())
      $fatal(1, "link %0d hop %0d: no channel satisfies the constraints", link, slot.hop);
    hop.offset = hop_draw.offset;
    hop.cfo_step_hz = hop_draw.cfo_step_hz;
    hop.guard_noise = hop_draw.guard_noise;
    for (int antenna = 0; antenna < MAX_ANTENNAS; antenna++) begin
      hop.path_gain[antenna] = hop_draw.echo_gain(antenna);
      hop.path_phase[antenna] = hop_draw.echo_phase(antenna);
      hop.path_delay[antenna] = hop_draw.echo_delay(antenna);
      hop.carrier_phase[antenna] = hop_draw.carrier_phase(antenna);
    end
    modulate(hop, cfg_shadow);
    hops.push_back(hop);
  endfunction

  // Bits and waveform of a hop's sync and data symbols, from position 40 on. A settings write
  // that the receiver applies to a hop already drawn modulates it again, which is safe until
  // position 40 of the new slot.
  function void modulate(blx_tx_hop hop, blx_link_cfg_t settings);
    bit [31:0] hop_key;
    int num_bits;
    real scale;
    hop.cfg = settings;
    hop_key = blx_noise::mix(key ^ {16'h4b1d, hop.slot.hop});
    num_bits = bits_per_symbol(hop.cfg.mod16);
    hop.bits = new[NUM_DATA_SYMBOLS * num_bits];
    foreach (hop.bits[i]) hop.bits[i] = blx_noise::mix(hop_key ^ 32'hb175 ^ 32'(i << 8)) >> 31;

    scale = cfg.rms / $sqrt(real'(NUM_USED));
    hop.wave_re = new[(NUM_DATA_SYMBOLS + 1) * SYMBOL_LEN];
    hop.wave_im = new[(NUM_DATA_SYMBOLS + 1) * SYMBOL_LEN];
    for (int symbol = 0; symbol <= NUM_DATA_SYMBOLS; symbol++) begin
      real bin_re [FFT_LEN];
      real bin_im [FFT_LEN];
      real time_re[FFT_LEN];
      real time_im[FFT_LEN];
      foreach (bin_re[k]) begin
        bin_re[k] = 0.0;
        bin_im[k] = 0.0;
      end
      if (symbol == 0) begin
        for (int i = 0; i < NUM_USED; i++) begin
          bin_re[fft_index(used_bin(i))] = SYNC_RE[i];
          bin_im[fft_index(used_bin(i))] = SYNC_IM[i];
        end
      end else begin
        bit symbol_bits[];
        symbol_bits = new[num_bits];
        foreach (symbol_bits[n]) symbol_bits[n] = hop.bits[(symbol-1)*num_bits+n];
        for (int p = 0; p < NUM_PILOTS; p++) bin_re[fft_index(PILOT_BIN[p])] = PILOT_VALUE[p];
        for (int j = 0; j < NUM_DATA_BINS; j++) begin
          blx_cplx_t point;
          point = map_bin(hop.cfg.mod16, symbol_bits, j);
          bin_re[fft_index(DATA_BIN[j])] = point.re;
          bin_im[fft_index(DATA_BIN[j])] = point.im;
        end
      end
      blx_dft::transform(bin_re, bin_im, 1, time_re, time_im);
      for (int n = 0; n < SYMBOL_LEN; n++) begin
        int source;
        source = (n < CP_LEN) ? n + FFT_LEN - CP_LEN : n - CP_LEN;
        hop.wave_re[symbol*SYMBOL_LEN+n] = scale * time_re[source];
        hop.wave_im[symbol*SYMBOL_LEN+n] = scale * time_im[source];
      end
    end
  endfunction

  // Called before a sample of antenna A with this count is generated. At the apply sample the
  // next hop is drawn with the shadow settings as they stand, as the receiver copies them there.
  function void prepare(bit [COUNT_W-1:0] count, longint cycle);
    blx_tx_hop last;
    int pos;
    if (!running) return;
    forever begin
      last = hops[$];
      pos  = int'($signed(count - last.slot.base));
      if (!last.slot.outcome_known && pos >= NOMINAL_SLOT_LEN - 2) begin
        bit hit;
        int offset;
        hit = 1;
        offset = last.offset;
        void'(model_outcome(last, hit, offset));
        timebase.set_outcome(last.slot, hit, offset);
        last.outcome_assumed = 1;
      end
      if (last.index == hops_planned - 1) begin
        if (!ended) begin
          end_count = longint'(last.slot.base) + cfg.end_pos;
          ended = 1;
        end
        return;
      end
      if (!last.slot.outcome_known || pos < last.slot.apply_pos()) return;
      add_hop(timebase.advance(), longint'(last.slot.base) + last.slot.apply_pos(), cycle);
    end
  endfunction

  // The model's search of a hop, when it has made one
  function bit model_outcome(blx_tx_hop hop, inout bit hit, inout int offset);
    if (reference == null) return 0;
    for (int i = reference.searches[link].size() - 1; i >= 0; i--) begin
      blx_ref_search search;
      search = reference.searches[link][i];
      if (search.grant.hop != hop.slot.hop) continue;
      hit = search.result.hit;
      offset = int'(search.result.offset);
      return 1;
    end
    return 0;
  endfunction

  // Offset of the hop's windows in the receiver, for judging a drop. A dropped packet carries no
  // search outcome, and a hop may miss after a late retune, so the model's search decides first.
  // Without either we take the lower of the sent offset and the miss offset 0, the older window.
  function int placed_offset(blx_tx_hop hop);
    bit hit;
    int offset;
    hit = 1;
    offset = hop.offset;
    if (model_outcome(hop, hit, offset)) return hit ? offset : 0;
    if (hop.slot.outcome_known) return hop.slot.offset;
    return (hop.offset < 0) ? hop.offset : 0;
  endfunction

  // Output of the search, as the LLR packets show it
  function void note_outcome(blx_tx_hop hop, bit acq_miss);
    if (hop.outcome_seen) return;
    hop.outcome_seen = 1;
    hop.acq_miss = acq_miss;
    if (!hop.slot.outcome_known) begin
      bit hit;
      int offset;
      hit = !acq_miss;
      offset = hop.offset;
      void'(model_outcome(hop, hit, offset));
      timebase.set_outcome(hop.slot, !acq_miss, offset);
    end
  endfunction

  function blx_tx_hop find_hop(bit [HOP_W-1:0] hop);
    foreach (hops[i]) if (hops[i].slot.hop == hop) return hops[i];
    return null;
  endfunction

  function bit sending(int antenna, bit [COUNT_W-1:0] count);
    if (!running || !ended) return running;
    return $signed(count - delta[antenna]) < $signed(COUNT_W'(end_count));
  endfunction

  function real guard_sample(blx_tx_hop hop, int antenna, int pos, bit imag);
    real re;
    real im;
    if (!hop.guard_noise) return 0.0;
    blx_noise::gaussian(key ^ 32'h9a4d ^ 32'(antenna << 4), {hop.slot.hop, 16'(pos)}, re, im);
    return (imag ? im : re) * cfg.rms / $sqrt(2.0);
  endfunction

  // Noise-free received signal of one antenna at a stream count, on the tuned frequency
  function void signal(int antenna, bit [COUNT_W-1:0] count, output real re, output real im);
    re = 0.0;
    im = 0.0;
    if (!running || silent || tuned_freq < 0) return;
    for (int i = hops.size() - 1; i >= 0 && i >= hops.size() - 3; i--) begin
      blx_tx_hop hop;
      real hop_re;
      real hop_im;
      real angle;
      hop = hops[i];
      if (hop.slot.freq != tuned_freq || silent_freqs[hop.slot.freq]) continue;
      hop_re = 0.0;
      hop_im = 0.0;
      for (int tap = 0; tap < 2; tap++) begin
        int  pos;
        real x_re;
        real x_im;
        real gain_re;
        real gain_im;
        pos = int'($signed(count - hop.slot.base - delta[antenna] - COUNT_W'(hop.offset)));
        if (tap == 1) pos -= hop.path_delay[antenna];
        if (pos >= ACTIVE_FIRST_POS && pos < NOMINAL_SLOT_LEN) begin
          x_re = hop.wave_re[pos-ACTIVE_FIRST_POS];
          x_im = hop.wave_im[pos-ACTIVE_FIRST_POS];
        end else if (pos >= 0 && pos < ACTIVE_FIRST_POS) begin
          x_re = guard_sample(hop, antenna, pos, 0);
          x_im = guard_sample(hop, antenna, pos, 1);
        end else begin
          continue;
        end
        gain_re = (tap == 0) ? 1.0 : hop.path_gain[antenna] * $cos(hop.path_phase[antenna]);
        gain_im = (tap == 0) ? 0.0 : hop.path_gain[antenna] * $sin(hop.path_phase[antenna]);
        hop_re += gain_re * x_re - gain_im * x_im;
        hop_im += gain_re * x_im + gain_im * x_re;
      end
      angle = hop.carrier_phase[antenna] + 2.0 * PI * hop_cfo_hz(hop) * real'(count) / SAMPLE_RATE_HZ;
      re += hop_re * $cos(angle) - hop_im * $sin(angle);
      im += hop_re * $sin(angle) + hop_im * $cos(angle);
    end
  endfunction
  // Tone and burst of one antenna at a stream count, with sigma the stream's noise per part.
  // They do not pass through the link's channel, and the burst noise has its own key, so a
  // hop's interference never depends on when or beside what it is sent.
  function void interference(int antenna, bit [COUNT_W-1:0] count, real sigma, output real re,
                             output real im);
    re = 0.0;
    im = 0.0;
    if (!running || tuned_freq < 0) return;
    for (int i = hops.size() - 1; i >= 0 && i >= hops.size() - 3; i--) begin
      blx_tx_hop hop;
      blx_interference plan;
      int pos;
      hop  = hops[i];
      plan = hop.interference;
      if (plan == null || hop.slot.freq != tuned_freq || !plan.hits(antenna)) continue;
      pos = int'($signed(count - hop.slot.base - delta[antenna] - COUNT_W'(hop.offset)));
      if (plan.tone_at(pos)) begin
        real amplitude;
        real angle;
        amplitude = sigma * $sqrt(2.0 * $pow(10.0, real'(plan.tone_db) / 10.0) / real'(FFT_LEN));
        angle = 2.0 * PI * real'(plan.tone_phase + (plan.tone_coherent ? 0 : 256 * antenna)) /
            1024.0 + (plan.tone_coherent ? hop.carrier_phase[antenna] : 0.0) +
            2.0 * PI * (real'(plan.tone_bin) / real'(FFT_LEN) +
                        (hop_cfo_hz(hop) + real'(plan.tone_offset_hz)) / SAMPLE_RATE_HZ) *
            real'(count - delta[antenna]);
        re += amplitude * $cos(angle);
        im += amplitude * $sin(angle);
      end
      if (plan.burst_at(pos)) begin
        real noise_re;
        real noise_im;
        real scale;
        scale = sigma * $pow(10.0, real'(plan.burst_db) / 20.0);
        blx_noise::gaussian(key ^ 32'hb0a5_7000 ^ 32'(antenna << 8), {hop.slot.hop, 16'(pos)},
                            noise_re, noise_im);
        re += scale * noise_re;
        im += scale * noise_im;
      end
    end
  endfunction
endclass
