// Hop set select and per-frequency quality table

typedef bit [NUM_FREQS-1:0] blx_ref_freq_set_t;

class blx_ref_hop_set;
  static function int count(blx_ref_freq_set_t set);
    int total;
    total = 0;
    for (int freq = 0; freq < NUM_FREQS; freq++) total += set[freq];
    return total;
  endfunction

  static function int rank(bit [15:0] draw, int size);
    return int'((longint'(draw) * size) >> 16);
  endfunction

  // The set's member of the given rank, counted from the lowest frequency, or -1 past the last
  static function int member(blx_ref_freq_set_t set, int position);
    int seen;
    seen = 0;
    for (int freq = 0; freq < NUM_FREQS; freq++) begin
      if (set[freq]) begin
        if (seen == position) return freq;
        seen++;
      end
    end
    return -1;
  endfunction

  static function int freq(bit [31:0] state, blx_ref_freq_set_t set);
    return member(set, rank(state[31:16], count(set)));
  endfunction
endclass

// Settings that a hop end carries, as the hop's descriptor holds them
typedef struct {
  bit quality_en;
  int score_shift;
  int bad_level;
  int good_level;
  int margin;
  int hold_time;
  int return_score;
} blx_ref_quality_cfg_t;

typedef struct {
  int link;
  int freq;
  blx_ref_freq_set_t set;
  blx_ref_quality_cfg_t cfg;
  int err_sum;
  int clean_count;
  int burst_count;
  bit acq_miss;
  bit quiet;
  bit warm;
} blx_ref_hop_end_t;

typedef struct {
  bit member;
  int hold;
  int score;
} blx_ref_hop_entry_t;

// What one hop end did, for a testbench to time
typedef struct {
  int link;
  bit enabled;
  bit booked;
  int badness;
  bit left;
  bit rejoined;
  bit returned;
  bit measured_write;
  int measured_freq;
  blx_ref_hop_entry_t measured_entry;
  int pointer_freq;
  blx_ref_hop_entry_t pointer_entry;
  blx_ref_freq_set_t proposal_before;
  blx_ref_freq_set_t proposal;
  int size;
  int score_sum;
  int pointer;
  int change_count;
  bit changed;
} blx_ref_quality_update_t;

class blx_ref_hop_quality;
  static const int CEILING = 65535;
  static const int FLOOR_SIZE = 20;
  static const int HOLD_MAX = (1 << 15) - 1;
  static const int CHANGE_COUNT_MOD = 1 << 16;

  blx_ref_hop_entry_t table_entry[MAX_LINKS][NUM_FREQS];
  int size[MAX_LINKS];
  int score_sum[MAX_LINKS];
  int pointer[MAX_LINKS];
  int change_count[MAX_LINKS];

  function new();
    reset();
  endfunction

  function void reset();
    for (int link = 0; link < MAX_LINKS; link++) begin
      for (int freq = 0; freq < NUM_FREQS; freq++) table_entry[link][freq] = reset_entry();
      size[link] = NUM_FREQS;
      score_sum[link] = 0;
      pointer[link] = 0;
      change_count[link] = 0;
    end
  endfunction

  static function blx_ref_hop_entry_t reset_entry();
    blx_ref_hop_entry_t entry;
    entry.member = 1'b1;
    entry.hold = 0;
    entry.score = 0;
    return entry;
  endfunction

  static function bit [31:0] entry_word(blx_ref_hop_entry_t entry);
    return {entry.member, 15'(entry.hold), 16'(entry.score)};
  endfunction

  static function int reciprocal(int count);
    return (count >= 1 && count <= 14) ? int'(((longint'(1) << 20) + count - 1) / count) : 0;
  endfunction

  // Mean error of the hop's equalized symbols, bursts at the ceiling
  static function int mean_badness(int err_sum, int clean_count, int burst_count);
    longint total;
    total = longint'(err_sum) + longint'(CEILING) * burst_count;
    return int'((total * reciprocal(clean_count + burst_count)) >> 20);
  endfunction

  static function bit booked(blx_ref_hop_end_t hop, output int badness);
    badness = 0;
    if (!hop.cfg.quality_en || hop.freq < 0 || hop.freq >= NUM_FREQS) return 0;
    if (!hop.set[hop.freq] || !hop.warm) return 0;
    if (hop.acq_miss) begin
      badness = CEILING;
      return !hop.quiet;
    end
    if (hop.clean_count + hop.burst_count == 0) return 0;
    badness = mean_badness(hop.err_sum, hop.clean_count, hop.burst_count);
    return 1;
  endfunction

  // s + ((b - s) >>> k) on the signed difference, which rounds towards minus infinity
  static function int filtered_score(int score, int badness, int shift);
    return score + ((badness - score) >>> shift);
  endfunction

  function blx_ref_freq_set_t proposal(int link);
    blx_ref_freq_set_t bits;
    for (int freq = 0; freq < NUM_FREQS; freq++) bits[freq] = table_entry[link][freq].member;
    return bits;
  endfunction

  function blx_ref_quality_update_t update(blx_ref_hop_end_t hop);
    blx_ref_quality_update_t result;
    blx_ref_hop_entry_t entry;
    int link;
    int visited;

    link = hop.link;
    result = '{default: 0};
    result.link = link;
    result.enabled = hop.cfg.quality_en;
    result.proposal_before = proposal(link);
    result.measured_freq = hop.freq;
    result.pointer_freq = pointer[link];

    // Measurement
    if (booked(hop, result.badness)) begin
      int score;
      result.booked = 1;
      entry = table_entry[link][hop.freq];
      score = filtered_score(entry.score, result.badness, hop.cfg.score_shift);
      if (entry.member) begin
        if (score > hop.cfg.bad_level &&
            longint'(score) * size[link] > longint'(score_sum[link]) + longint'(hop.cfg.margin) * size[link] &&
            size[link] > FLOOR_SIZE) begin
          result.left = 1;
          score_sum[link] -= entry.score;
          size[link]--;
          entry.member = 0;
          entry.hold = hop.cfg.hold_time;
        end else begin
          score_sum[link] += score - entry.score;
        end
      end else if (score < hop.cfg.good_level) begin
        result.rejoined = 1;
        score_sum[link] += score;
        size[link]++;
        entry.member = 1;
        entry.hold = 0;
      end
      entry.score = score;
      table_entry[link][hop.freq] = entry;
      result.measured_entry = entry;
      result.measured_write = (pointer[link] != hop.freq);
    end

    // Pointer step
    if (hop.cfg.quality_en) begin
      visited = pointer[link];
      entry = table_entry[link][visited];
      if (!entry.member && entry.hold != 0 && !(result.left && visited == hop.freq)) begin
        entry.hold--;
        if (entry.hold == 0) begin
          result.returned = 1;
          entry.score = hop.cfg.return_score;
          entry.member = 1;
          score_sum[link] += hop.cfg.return_score;
          size[link]++;
        end
      end
      table_entry[link][visited] = entry;
      result.pointer_entry = entry;
      pointer[link] = (visited == NUM_FREQS - 1) ? 0 : visited + 1;
    end

    result.proposal = proposal(link);
    result.changed = (result.proposal != result.proposal_before);
    if (result.changed) change_count[link] = (change_count[link] + 1) % CHANGE_COUNT_MOD;
    result.size = size[link];
    result.score_sum = score_sum[link];
    result.pointer = pointer[link];
    result.change_count = change_count[link];
    return result;
  endfunction
endclass

// Two-word proposal snapshot with its per-link capture
class blx_ref_hop_snapshot;
  bit held[MAX_LINKS];
  bit [31:0] high_word[MAX_LINKS];

  function void reset();
    foreach (held[link]) held[link] = 0;
  endfunction

  static function bit [31:0] high_of(blx_ref_freq_set_t proposal, int size, int change_count);
    return {16'(change_count), 2'b00, 6'(size), proposal[NUM_FREQS-1:32]};
  endfunction

  // The word a read returns, from the link's state in the read's cycle
  function bit [31:0] read(int link, bit high, blx_ref_freq_set_t proposal, int size,
                           int change_count);
    bit [31:0] word;
    if (high) begin
      word = held[link] ? high_word[link] : high_of(proposal, size, change_count);
      held[link] = 0;
    end else begin
      word = proposal[31:0];
      high_word[link] = high_of(proposal, size, change_count);
      held[link] = 1;
    end
    return word;
  endfunction
endclass
