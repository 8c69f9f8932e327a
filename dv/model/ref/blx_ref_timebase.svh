// Hop generator and per-link slot timing

class blx_ref_hop_gen;
  bit [31:0] state;

  function void load(bit [SEED_W-1:0] seed);
    state = (seed == 0) ? 32'd1 : seed;
  endfunction

  function void step();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
  endfunction

  function int freq();
    return int'((longint'(state[31:16]) * NUM_FREQS) >>> 16);
  endfunction
endclass

// What the timebase hands on: a closed window, an apply point or a retune
typedef enum {
  REF_EV_SYNC,
  REF_EV_DATA,
  REF_EV_RETUNE
} blx_ref_event_kind_e;

class blx_ref_event;
  blx_ref_event_kind_e kind;
  int link;
  int symbol;
  blx_hop_info_t info;
  blx_ref_freq_set_t set;
endclass

// The search behind a sync close, answered at once
virtual class blx_ref_searcher;
  pure virtual function blx_search_result_t search(int link, blx_hop_info_t info);
endclass

class blx_ref_timebase;
  blx_ref_searcher searcher;
  int link;
  int num_antennas;

  bit running;
  bit skew_error;
  bit [COUNT_W-1:0] slot_base[MAX_ANTENNAS];
  bit ticked[MAX_ANTENNAS];
  int position[MAX_ANTENNAS];
  int link_position;
  int slot_len;
  int drift;
  bit [HOP_W-1:0] hop;
  bit [EPOCH_W-1:0] epoch;
  blx_ref_hop_gen generator;
  bit cold_mode;
  bit cold_pending;
  bit last_hit;
  int misses;
  int data_closed;
  blx_hop_info_t info_cur;
  blx_hop_info_t info_prev;
  blx_link_cfg_t shadow;

  // Hop set: the active set, one armed change and the code of the last refusal
  blx_ref_freq_set_t active_set;
  bit armed;
  blx_ref_freq_set_t armed_set;
  bit [HOP_W-1:0] instant;
  int refusal;
  int refused_count;

  blx_ref_event events[$];

  function new(int link, int num_antennas, blx_link_cfg_t shadow);
    this.link = link;
    this.num_antennas = num_antennas;
    this.shadow = shadow;
    generator = new();
    info_cur = '0;
    info_prev = '0;
    active_set = '1;
    armed_set = '1;
  endfunction

  function int set_freq();
    return blx_ref_hop_set::freq(generator.state, active_set);
  endfunction

  // An arm, judged against the hop counter after every apply point up to its own cycle
  function void arm(blx_ref_freq_set_t set, bit [HOP_W-1:0] new_instant);
    bit [HOP_W-1:0] ahead;
    ahead = new_instant - hop;
    if (blx_ref_hop_set::count(set) < 20) begin
      refusal = 1;
      refused_count++;
    end else if (ahead < 2 || ahead > 16'h7FFF) begin
      refusal = 2;
      refused_count++;
    end else begin
      armed = 1;
      armed_set = set;
      instant = new_instant;
      refusal = 0;
    end
  endfunction

  function void post(blx_ref_event_kind_e kind, int symbol);
    blx_ref_event item;
    item = new();
    item.kind = kind;
    item.link = link;
    item.symbol = symbol;
    item.info = info_cur;
    item.set = active_set;
    events.push_back(item);
  endfunction

  function void start(blx_cmd_t cmd, blx_ref_freq_set_t start_set = '1);
    bit [HOP_W-1:0] ahead;
    ahead = instant - cmd.hop;
    if (blx_ref_hop_set::count(start_set) < 20) begin
      active_set = '1;
      refusal = 3;
      refused_count++;
    end else begin
      active_set = start_set;
    end
    if (armed && (ahead == 0 || ahead > 16'h7FFF)) armed = 0;
    running = 1;
    skew_error = 0;
    slot_base[0] = cmd.boundary_a;
    slot_base[1] = (num_antennas == 2) ? cmd.boundary_b : '0;
    for (int a = 0; a < MAX_ANTENNAS; a++) ticked[a] = 0;
    slot_len = SLOT_LEN;
    drift = 0;
    hop = cmd.hop;
    epoch = epoch + 1'b1;
    generator.load(cmd.seed);
    generator.step();
    cold_mode = 1;
    cold_pending = 0;
    misses = 0;
    data_closed = 0;
    link_position = -(1 << 30);

    info_prev = '0;
    info_cur = '0;
    info_cur.valid = 1;
    info_cur.hop = hop;
    info_cur.epoch = epoch;
    info_cur.freq = FREQ_W'(set_freq());
    info_cur.cold = 1;
    info_cur.cold_round = '0;
    info_cur.slot_base_a = slot_base[0];
    info_cur.slot_base_b = slot_base[1];
    info_cur.cfg = shadow;
    post(REF_EV_RETUNE, 0);
  endfunction

  function void stop();
    running = 0;
    cold_pending = 0;
    epoch = epoch + 1'b1;
  endfunction

  function void cold_restart();
    cold_pending = 1;
  endfunction

  // Search outcome of the current hop
  function void take_result(blx_search_result_t result);
    info_cur.outcome_known = 1;
    last_hit = result.hit;
    if (result.hit) begin
      info_cur.offset = result.offset;
      info_cur.acq_miss = 0;
      misses = 0;
      drift = drift + ((16 * int'(result.offset) - drift) >>> 3);
      cold_mode = 0;
    end else begin
      info_cur.offset   = '0;
      info_cur.acq_miss = 1;
      if (!info_cur.cold) begin
        misses++;
        if (info_cur.cfg.miss_limit != 0 && misses >= int'(info_cur.cfg.miss_limit)) begin
          cold_mode = 1;
          misses = 0;
        end
      end
    end
  endfunction

  // STATUS locked: the last taken result was a hit and the mode is warm
  function bit locked();
    return last_hit && !cold_mode;
  endfunction

  function int data_last_pos(int symbol);
    return DATA0_LAST_POS + SYMBOL_LEN * symbol + int'(info_cur.offset);
  endfunction

  function int apply_pos();
    int late_pos;
    late_pos = SLOT_LEN - 1 + int'(info_cur.offset);
    return (slot_len - 1 > late_pos) ? slot_len - 1 : late_pos;
  endfunction

  function void apply();
    bit was_cold;
    int next_round;
    was_cold = info_cur.cold;
    next_round = was_cold ? (int'(info_cur.cold_round) + 1) % 3 : 0;

    hop = hop + 1'b1;
    generator.step();
    if (armed && instant == hop) begin
      active_set = armed_set;
      armed = 0;
    end
    if (cold_pending) begin
      cold_mode = 1;
      cold_pending = 0;
      epoch = epoch + 1'b1;
    end
    for (int a = 0; a < num_antennas; a++) begin
      slot_base[a] = slot_base[a] + COUNT_W'(slot_len);
      position[a] -= slot_len;
    end
    link_position -= slot_len;

    info_prev = info_cur;
    info_cur = '0;
    info_cur.valid = 1;
    info_cur.hop = hop;
    info_cur.epoch = epoch;
    info_cur.freq = FREQ_W'(set_freq());
    info_cur.cold = cold_mode;
    info_cur.cold_round = cold_mode ? HYP_W'(next_round) : '0;
    info_cur.slot_base_a = slot_base[0];
    info_cur.slot_base_b = (num_antennas == 2) ? slot_base[1] : '0;
    info_cur.cfg = shadow;
    data_closed = 0;
    post(REF_EV_RETUNE, 0);

    if (drift >= 8) begin
      slot_len = SLOT_LEN + 1;
      drift -= 16;
    end else if (drift <= -8) begin
      slot_len = SLOT_LEN - 1;
      drift += 16;
    end else begin
      slot_len = SLOT_LEN;
    end
  endfunction

  // Data symbols whose last sample the link has reached, once the outcome is known
  function void close_data();
    if (!info_cur.outcome_known) return;
    while (data_closed < NUM_DATA_SYMBOLS && data_last_pos(
        data_closed
    ) <= link_position) begin
      post(REF_EV_DATA, data_closed);
      data_closed++;
    end
  endfunction

  // The link has reached one more position
  function void reach(int pos);
    link_position = pos;
    if (pos == SYNC_WIN_LAST_POS) begin
      post(REF_EV_SYNC, 0);
      take_result(searcher.search(link, info_cur));
    end
    close_data();
    if (info_cur.outcome_known && data_closed == NUM_DATA_SYMBOLS && pos >= apply_pos()) apply();
  endfunction

  function int lowest_position();
    int lowest;
    lowest = position[0];
    if (num_antennas == 2 && position[1] < lowest) lowest = position[1];
    return lowest;
  endfunction

  // One accepted sample of antenna a with its count
  function void tick(int antenna, bit [COUNT_W-1:0] count);
    if (!running) return;
    position[antenna] = int'(count - slot_base[antenna]);
    ticked[antenna]   = 1;

    if (num_antennas == 2) begin
      int other_pos;
      other_pos = ticked[1-antenna] ? position[1-antenna] : -1;
      if ((position[antenna] >= 0 || other_pos >= 0) &&
          (position[antenna] - other_pos > SKEW_MAX || other_pos - position[antenna] > SKEW_MAX))
      begin
        running = 0;
        skew_error = 1;
        return;
      end
      if (!ticked[1-antenna]) return;
    end

    if (lowest_position() < 0) begin
      link_position = lowest_position();
      return;
    end
    if (link_position < -1) link_position = -1;
    while (running && link_position < lowest_position()) reach(link_position + 1);
  endfunction
endclass
