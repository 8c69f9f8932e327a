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
