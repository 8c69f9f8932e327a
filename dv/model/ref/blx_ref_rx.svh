// Whole receiver: timebase and searches in sample order, then each closed data window through
// tracking, FFT, estimation, MMSE and the demapper

class blx_ref_packet;
  int link;
  int hop;
  int symbol;
  int epoch;
  bit mod16;
  bit acq_miss;
  bit dropped;
  int llr[];

  // What led to the LLRs
  bit first_of_hop;
  int shift;
  longint nco_phase;
  longint nco_inc;
  int exponent[MAX_ANTENNAS];
  blx_ref_cint_t z[NUM_DATA_BINS];
  longint csi[NUM_DATA_BINS];
  bit erased[NUM_DATA_BINS];
  bit burst;
  blx_ref_cint_t cpe;
  longint snr;
  longint error;
  bit blended;

  function int num_beats();
    if (dropped) return BEATS_DROPPED;
    return mod16 ? BEATS_QAM16 : BEATS_QPSK;
  endfunction

  function logic [LLR_USER_W-1:0] user();
    blx_llr_user_t fields;
    fields = '0;
    fields.link = LINK_W'(link);
    fields.symbol = SYMBOL_W'(symbol);
    fields.hop = HOP_W'(hop);
    fields.mod16 = mod16;
    fields.acq_miss = acq_miss;
    fields.dropped = dropped;
    return fields;
  endfunction

  function logic [LLR_DATA_W-1:0] beat(int index);
    logic [LLR_DATA_W-1:0] data;
    data = '0;
    for (int i = 0; i < LLRS_PER_BEAT; i++) begin
      int number;
      number = LLRS_PER_BEAT * index + i;
      if (number < llr.size()) data[LLR_W*i+:LLR_W] = LLR_W'(llr[number]);
    end
    return data;
  endfunction

  function string sprint();
    return $sformatf(
        "link %0d hop %0d symbol %0d%s%s%s",
        link,
        hop,
        symbol,
        mod16 ? " 16-QAM" : " QPSK",
        acq_miss ? " acq_miss" : "",
        dropped ? " dropped" : ""
    );
  endfunction
endclass

class blx_ref_retune;
  int link;
  int freq;
  int hop;

  function logic [31:0] payload();
    blx_retune_t fields;
    fields = '0;
    fields.link = LINK_W'(link);
    fields.freq = FREQ_W'(freq);
    fields.hop = HOP_W'(hop);
    return fields;
  endfunction
endclass

class blx_ref_search;
  blx_search_t grant;
  blx_search_result_t result;
  longint cfo_norm;
  real cfo_hz;
endclass

// A closed data window with the samples that its job may read
class blx_ref_job;
  localparam int FIRST_BEFORE_START = 10;
  localparam int SPAN = 44;

  blx_job_t job;
  blx_ref_cint_t samples[MAX_ANTENNAS][SPAN];
endclass

function automatic int bits_per_bin(bit mod16);
  return mod16 ? 4 : 2;
endfunction

class blx_ref_rx extends blx_ref_searcher;
  localparam int HISTORY = 512;

  int num_antennas;
  int num_links;
  bit auto_process;

  blx_ref_timebase timebase[MAX_LINKS];
  blx_ref_tracking tracking[MAX_LINKS];
  blx_ref_eq_stream eq_state[NUM_STREAMS];
  bit [COUNT_W-1:0] count[NUM_STREAMS];
  logic [IQ_W-1:0] history[NUM_STREAMS][HISTORY];
  longint carried_cfo[MAX_LINKS];
  blx_ref_result_slot results[MAX_LINKS][int];
  bit last_valid[MAX_LINKS];
  bit [HOP_W-1:0] last_hop[MAX_LINKS];
  bit [EPOCH_W-1:0] last_epoch[MAX_LINKS];

  // Common phase step of each link's last job, its valid and steady bits and its symbol index
  blx_ref_cint_t step[MAX_LINKS];
  bit step_valid[MAX_LINKS];
  bit step_steady[MAX_LINKS];
  bit [SYMBOL_W-1:0] step_symbol[MAX_LINKS];
  bit step_burst[MAX_LINKS];

  // Symbols processed with smoothing on, and those whose pilots were blended
  int smooth_symbols[MAX_LINKS];
  int blended_symbols[MAX_LINKS];

  // Every accepted sample from count 0, kept while keep_samples is set, for a float model run
  bit keep_samples;
  logic [IQ_W-1:0] kept[NUM_STREAMS][$];

  // Hop quality: shadow settings, one slot per link and hop parity, the table and its snapshot,
  // and each link's table updates in the order of its hop ends. A slot's hop is open until its
  // symbol 13 packet books it. When an apply point or start reclaims the slot of a hop whose
  // windows have all closed and whose last packet has not been seen, the hop waits in the link's
  // reclaimed list for the rest of its packets, and its booking keeps the link's hop order. A hop
  // whose symbol 13 never closed was aborted and is dropped at the reclaim.
  blx_ref_hop_quality quality;
  blx_ref_hop_snapshot snapshot;
  blx_ref_quality_cfg_t quality_shadow[MAX_LINKS];
  int floor_shadow[MAX_LINKS];
  blx_ref_hop_end_t quality_slot[MAX_LINKS][2];
  int quality_slot_hop[MAX_LINKS][2];
  bit quality_slot_open[MAX_LINKS][2];
  bit quality_slot_closed[MAX_LINKS][2];
  blx_ref_hop_end_t quality_reclaimed[MAX_LINKS][$];
  int quality_reclaimed_hop[MAX_LINKS][$];
  int floor_slot[MAX_LINKS][2];
  blx_ref_quality_update_t quality_updates[MAX_LINKS][$];

  blx_ref_job jobs[MAX_LINKS][$];
  blx_ref_packet packets[MAX_LINKS][$];
  blx_ref_retune retunes[MAX_LINKS][$];
  blx_ref_search searches[MAX_LINKS][$];

  function new(int num_antennas);
    blx_link_cfg_t reset_cfg;
    this.num_antennas = num_antennas;
    num_links = NUM_STREAMS / num_antennas;
    auto_process = 1;
    reset_cfg = '0;
    reset_cfg.smooth_shift = 3'd2;
    reset_cfg.miss_limit = 4'd4;
    reset_cfg.acq_threshold = 8'd102;
    reset_cfg.gain_a = GAIN_W'(12'h100);
    reset_cfg.gain_b = GAIN_W'(12'h100);
    reset_cfg.erase_bin_shift = ERASE_SHIFT_W'(4);
    reset_cfg.erase_burst_shift = ERASE_SHIFT_W'(3);
    reset_cfg.track_shift = TRACK_SHIFT_W'(0);
    for (int k = 0; k < MAX_LINKS; k++) begin
      timebase[k] = new(k, num_antennas, reset_cfg);
      timebase[k].searcher = this;
      tracking[k] = new();
      step[k] = ref_cint(blx_ref_eq::UNIT_STEP, 0);
    end
    for (int s = 0; s < NUM_STREAMS; s++) eq_state[s] = new();
    quality = new();
    snapshot = new();
    snapshot.reset();
    for (int k = 0; k < MAX_LINKS; k++) begin
      quality_shadow[k] = quality_reset_cfg();
      floor_shadow[k] = 0;
      for (int slot = 0; slot < 2; slot++) begin
        quality_slot[k][slot] = '{link: k, set: '1, cfg: quality_reset_cfg(), default: 0};
        floor_slot[k][slot] = 0;
      end
    end
  endfunction

  // HOPSET_CFG, HOPSET_LEVEL and HOPSET_RETURN as reset leaves them
  static function blx_ref_quality_cfg_t quality_reset_cfg();
    blx_ref_quality_cfg_t cfg;
    cfg.quality_en = 0;
    cfg.score_shift = 5;
    cfg.bad_level = 'h8000;
    cfg.good_level = 'h4000;
    cfg.margin = 'h5000;
    cfg.hold_time = 'h0E10;
    cfg.return_score = 'h2000;
    return cfg;
  endfunction

  // Shadow quality settings from the three HOPSET words of a link
  function void set_quality_config(int link, bit [31:0] cfg_word, bit [31:0] level_word,
                                   bit [31:0] return_word);
    quality_shadow[link].quality_en = cfg_word[0];
    quality_shadow[link].score_shift = int'(cfg_word[7:4]);
    floor_shadow[link] = int'(cfg_word[15:8]);
    quality_shadow[link].hold_time = int'(cfg_word[30:16]);
    quality_shadow[link].bad_level = int'(level_word[15:0]);
    quality_shadow[link].good_level = int'(level_word[31:16]);
    quality_shadow[link].margin = int'(return_word[15:0]);
    quality_shadow[link].return_score = int'(return_word[31:16]);
  endfunction

  // A new hop's slot, filled at its apply point or start with the set the hop is drawn from
  function void open_quality_slot(int link, blx_hop_info_t info, blx_ref_freq_set_t set);
    int slot;
    slot = int'(info.hop[0]);
    if (quality_slot_open[link][slot] && quality_slot_closed[link][slot]) begin
      quality_reclaimed[link].push_back(quality_slot[link][slot]);
      quality_reclaimed_hop[link].push_back(quality_slot_hop[link][slot]);
    end
    quality_slot_hop[link][slot] = int'(info.hop);
    quality_slot_open[link][slot] = 1;
    quality_slot_closed[link][slot] = 0;
    quality_slot[link][slot] = '{default: 0};
    quality_slot[link][slot].link = link;
    quality_slot[link][slot].set = set;
    quality_slot[link][slot].cfg = quality_shadow[link];
    floor_slot[link][slot] = floor_shadow[link];
  endfunction

  // Symbol 13 of the slot's hop has closed
  function void close_quality_slot(int link, blx_hop_info_t info);
    int slot;
    slot = int'(info.hop[0]);
    if (quality_slot_open[link][slot] && quality_slot_hop[link][slot] == int'(info.hop))
      quality_slot_closed[link][slot] = 1;
  endfunction

  // A symbol's packet: its error or burst into its hop, and the hop end after symbol 13. The hop
  // is the oldest reclaimed one while the link has any, since packets leave in hop order.
  function void gather_quality(blx_ref_packet packet);
    blx_ref_hop_end_t hop;
    int link;
    int slot;
    bit reclaimed;
    link = packet.link;
    slot = packet.hop % 2;
    reclaimed = quality_reclaimed[link].size() > 0 && quality_reclaimed_hop[link][0] == packet.hop;
    if (reclaimed) hop = quality_reclaimed[link][0];
    else if (quality_slot_open[link][slot] && quality_slot_hop[link][slot] == packet.hop)
      hop = quality_slot[link][slot];
    else return;
    if (!packet.dropped) begin
      if (packet.burst) hop.burst_count++;
      else begin
        hop.err_sum += int'(packet.error);
        hop.clean_count++;
      end
    end
    if (packet.symbol == NUM_DATA_SYMBOLS - 1) begin
      quality_updates[link].push_back(quality.update(hop));
      if (reclaimed) begin
        void'(quality_reclaimed[link].pop_front());
        void'(quality_reclaimed_hop[link].pop_front());
      end else begin
        quality_slot_open[link][slot] = 0;
      end
    end else if (reclaimed) begin
      quality_reclaimed[link][0] = hop;
    end else begin
      quality_slot[link][slot] = hop;
    end
  endfunction

  // SCORE_DATA of an entry, and a read of PROPOSAL_LO or PROPOSAL_HI, with every hop end so far
  function bit [31:0] score_word(int link, int freq);
    return blx_ref_hop_quality::entry_word(quality.table_entry[link][freq]);
  endfunction

  function bit [31:0] proposal_read(int link, bit high);
    return snapshot.read(link, high, quality.proposal(link), quality.size[link],
                         quality.change_count[link]);
  endfunction

  function void set_config(int link, blx_link_cfg_t shadow);
    timebase[link].shadow = shadow;
  endfunction

  function void command(blx_cmd_t cmd, blx_ref_freq_set_t start_set = '1);
    int link;
    link = int'(cmd.link);
    if (link >= num_links) return;
    case (cmd.cmd)
      CMD_START: timebase[link].start(cmd, start_set);
      CMD_STOP:  timebase[link].stop();
      CMD_COLD:  timebase[link].cold_restart();
      default:   ;
    endcase
    drain(link);
  endfunction

  function void arm(int link, blx_ref_freq_set_t set, bit [HOP_W-1:0] instant);
    if (link < num_links) timebase[link].arm(set, instant);
  endfunction

  // One accepted sample, {Q, I} as the tile word holds it
  function void push_sample(int stream, logic [IQ_W-1:0] iq);
    bit [COUNT_W-1:0] sample_count;
    int link;
    sample_count = count[stream];
    history[stream][sample_count%HISTORY] = iq;
    if (keep_samples) kept[stream].push_back(iq);
    count[stream] = count[stream] + 1;
    link = stream / num_antennas;
    if (link >= num_links) return;
    timebase[link].tick(stream % num_antennas, sample_count);
    drain(link);
  endfunction

  function blx_ref_cint_t sample_at(int stream, bit [COUNT_W-1:0] sample_count);
    return ref_unpack_iq(history[stream][sample_count%HISTORY]);
  endfunction

  function void drain(int link);
    while (timebase[link].events.size() > 0) begin
      blx_ref_event item;
      item = timebase[link].events.pop_front();
      case (item.kind)
        REF_EV_RETUNE: begin
          blx_ref_retune request;
          open_quality_slot(link, item.info, item.set);
          request = new();
          request.link = link;
          request.freq = int'(item.info.freq);
          request.hop = int'(item.info.hop);
          retunes[link].push_back(request);
        end
        REF_EV_DATA: begin
          close_window(link, item);
          if (item.symbol == NUM_DATA_SYMBOLS - 1) close_quality_slot(link, item.info);
          if (auto_process) packets[link].push_back(process_next(link, 0));
        end
        default: ;
      endcase
    end
  endfunction

  // Sync search of the link's current hop, answered when its window closes
  virtual function blx_search_result_t search(int link, blx_hop_info_t info);
    blx_ref_search record;
    blx_ref_cint_t window[MAX_ANTENNAS][SYNC_WIN_LEN];
    blx_ref_result_slot slot;
    record = new();
    record.grant = '0;
    record.grant.link = LINK_W'(link);
    record.grant.epoch = info.epoch;
    record.grant.hop = info.hop;
    record.grant.freq = info.freq;
    record.grant.cold = info.cold;
    record.grant.cold_round = info.cold_round;
    record.grant.win_start_a = info.slot_base_a + SYNC_WIN_FIRST_POS;
    record.grant.win_start_b = (num_antennas == 2) ? info.slot_base_b + SYNC_WIN_FIRST_POS : '0;
    record.grant.gain_a = info.cfg.gain_a;
    record.grant.gain_b = info.cfg.gain_b;
    record.grant.threshold = info.cfg.acq_threshold;
    record.grant.cfo_norm = CFO_W'(carried_cfo[link]);
    record.grant.intact = 1'b1;

    for (int a = 0; a < num_antennas; a++) begin
      for (int i = 0; i < SYNC_WIN_LEN; i++) begin
        window[a][i] = sample_at(
            link * num_antennas + a,
            (a == 0 ? record.grant.win_start_a : record.grant.win_start_b) + i
        );
      end
    end
    record.result = blx_ref_acq::search(record.grant, window, num_antennas,
                                        floor_slot[link][info.hop[0]]);
    quality_slot[link][info.hop[0]].freq = int'(info.freq);
    quality_slot[link][info.hop[0]].warm = !info.cold;
    quality_slot[link][info.hop[0]].acq_miss = !record.result.hit;
    quality_slot[link][info.hop[0]].quiet = record.result.quiet;

    // Tracking folds the result at once and keeps it for the hop's first data job. A miss keeps
    // the carried CFO, so the hop flywheels on it.
    slot = new();
    slot.hit = record.result.hit;
    slot.cfo = slot.hit ? blx_ref_freq::fold(record.result, carried_cfo[link]) : carried_cfo[link];
    if (slot.hit) carried_cfo[link] = slot.cfo;
    results[link][result_key(info.epoch, info.hop)] = slot;
    record.cfo_norm = slot.cfo;
    record.cfo_hz = blx_ref_freq::cfo_hz(slot.cfo, int'(info.freq));
    searches[link].push_back(record);
    return record.result;
  endfunction

  function int result_key(bit [EPOCH_W-1:0] epoch, bit [HOP_W-1:0] hop);
    return (int'(epoch) << HOP_W) | int'(hop);
  endfunction

  function void close_window(int link, blx_ref_event item);
    blx_ref_job window;
    int offset;
    window = new();
    offset = int'(item.info.offset);
    window.job = '0;
    window.job.link = LINK_W'(link);
    window.job.epoch = item.info.epoch;
    window.job.hop = item.info.hop;
    window.job.symbol = SYMBOL_W'(item.symbol);
    window.job.freq = item.info.freq;
    window.job.acq_miss = item.info.acq_miss;
    window.job.cfg = item.info.cfg;
    window.job.win_start_a = item.info.slot_base_a + COUNT_W'(86 + SYMBOL_LEN * item.symbol + offset);
    if (num_antennas == 2)
      window.job.win_start_b = item.info.slot_base_b + COUNT_W'(86 + SYMBOL_LEN * item.symbol + offset);
    for (int a = 0; a < num_antennas; a++) begin
      bit [COUNT_W-1:0] first;
      first = ((a == 0) ? window.job.win_start_a : window.job.win_start_b) -
          COUNT_W'(blx_ref_job::FIRST_BEFORE_START);
      for (int i = 0; i < blx_ref_job::SPAN; i++) begin
        window.samples[a][i] = sample_at(link * num_antennas + a, first + i);
      end
    end
    jobs[link].push_back(window);
  endfunction

  // The oldest closed window of a link, processed or, when the design dropped it, only counted
  function blx_ref_packet process_next(int link, bit dropped);
    blx_ref_job window;
    blx_ref_packet packet;
    blx_job_t job;
    blx_fft_job_t fft_job;
    blx_ref_result_slot slot;
    blx_ref_eq_terms terms[MAX_ANTENNAS];
    blx_ref_cint_t cp[MAX_ANTENNAS][20];
    blx_ref_cint_t rho;
    blx_cpe_t cpe;
    longint csi[NUM_DATA_BINS];
    blx_ref_cint_t sig[NUM_DATA_BINS];
    int key;
    bit follows;
    blx_ref_cint_t new_step;
    bit new_valid;
    bit test_on;
    bit no_update;

    if (jobs[link].size() == 0) return null;
    window = jobs[link].pop_front();
    job = window.job;
    packet = new();
    packet.link = link;
    packet.hop = int'(job.hop);
    packet.symbol = int'(job.symbol);
    packet.epoch = int'(job.epoch);

    if (dropped) begin
      packet.dropped = 1;
      packet.llr = new[LLRS_PER_BEAT];
      foreach (packet.llr[i]) packet.llr[i] = 0;
      gather_quality(packet);
      return packet;
    end

    // Grant: first of hop and tracking terms
    job.first_of_hop = !last_valid[link] || job.hop != last_hop[link] ||
        job.epoch != last_epoch[link];
    last_valid[link] = 1;
    last_hop[link] = job.hop;
    last_epoch[link] = job.epoch;
    key = result_key(job.epoch, job.hop);
    slot = null;
    if (job.first_of_hop && results[link].exists(key)) begin
      slot = results[link][key];
      results[link].delete(key);
    end
    tracking[link].grant(job, slot, fft_job);
    packet.first_of_hop = job.first_of_hop;
    packet.shift = int'($signed(fft_job.shift));
    packet.nco_phase = longint'(fft_job.nco_phase);
    packet.nco_inc = longint'(fft_job.nco_inc);
    packet.mod16 = job.cfg.mod16;
    packet.acq_miss = job.acq_miss;

    // A job follows its predecessor within a hop with no symbol dropped or judged a burst
    // between them
    follows = !job.first_of_hop && job.symbol == step_symbol[link] + 1'b1 && !step_burst[link];
    packet.blended = job.cfg.smooth_en && step_steady[link] && follows;
    if (job.cfg.smooth_en) smooth_symbols[link]++;
    if (packet.blended) blended_symbols[link]++;

    // FFT and estimation per antenna
    rho = ref_cint(0, 0);
    packet.snr = 0;
    for (int a = 0; a < num_antennas; a++) begin
      blx_ref_cint_t input_samples[FFT_LEN];
      blx_ref_cint_t spectrum[FFT_LEN];
      blx_ref_cint_t mantissa[NUM_DATA_BINS];
      longint gain;
      int exponent;
      gain = (a == 0) ? longint'(job.cfg.gain_a) : longint'(job.cfg.gain_b);
      for (int i = 0; i < FFT_LEN; i++) begin
        input_samples[i] = blx_ref_gain::apply(
            window.samples[a][blx_ref_job::FIRST_BEFORE_START+packet.shift+i],
            gain,
            longint'(fft_job.nco_phase) + longint'(fft_job.nco_inc) * i
        );
      end
      blx_ref_fft::core(input_samples, spectrum);
      exponent = blx_ref_fft::exponent(spectrum);
      packet.exponent[a] = exponent;
      for (int j = 0; j < NUM_DATA_BINS; j++) begin
        blx_ref_cint_t value;
        value = spectrum[blx_ref_fft::bin_index(blx_ref_eq::data_bin_of(j))];
        mantissa[j] = ref_cint(blx_ref_fft::mantissa(value.re, exponent),
                               blx_ref_fft::mantissa(value.im, exponent));
      end
      terms[a] = blx_ref_eq::antenna(eq_state[link*num_antennas+a], fft_job, spectrum, mantissa,
                                     exponent, step[link], step_steady[link] && follows);
      rho.re += terms[a].rho.re;
      rho.im += terms[a].rho.im;
      packet.snr += blx_ref_eq::snr(terms[a]);

      // Raw prefix and tail for fine timing
      for (int j = 0; j < 10; j++) begin
        cp[a][j] = window.samples[a][j+2];
        cp[a][j+10] = window.samples[a][j+34];
      end
    end
    if (packet.snr > 65535) packet.snr = 65535;

    // The job is a burst when either antenna's symbol is, and the bin test needs an estimate
    // on two symbols or more on every antenna
    packet.burst = 0;
    no_update = 0;
    test_on = job.cfg.erase_en;
    for (int a = 0; a < num_antennas; a++) begin
      if (terms[a].burst) packet.burst = 1;
      if (terms[a].burst || terms[a].blind) no_update = 1;
      if (terms[a].count_after < 2) test_on = 0;
    end

    // Feedback to tracking, both before the link's next job. A burst, or a job with no clean
    // symbol of its hop before it, drops its timing vote and sends a zero correlation marked as
    // a burst.
    if (!no_update) tracking[link].cp_vote(cp, num_antennas);
    cpe = '0;
    cpe.link = LINK_W'(link);
    cpe.epoch = job.epoch;
    cpe.hop = job.hop;
    cpe.symbol = job.symbol;
    cpe.first_of_hop = job.first_of_hop;
    cpe.burst = no_update;
    if (!job.first_of_hop && !no_update) begin
      packet.cpe  = blx_ref_eq::cpe_output(rho);
      cpe.corr_re = BIN_W'(packet.cpe.re);
      cpe.corr_im = BIN_W'(packet.cpe.im);
    end
    tracking[link].cpe(cpe);
    blx_ref_eq::common_step(ref_cint(longint'(cpe.corr_re), longint'(cpe.corr_im)), follows,
                            new_step, new_valid);
    step_steady[link] = blx_ref_eq::steady_step(new_step, new_valid, step[link], step_valid[link]);
    step[link] = new_step;
    step_valid[link] = new_valid;
    step_symbol[link] = job.symbol;
    step_burst[link] = packet.burst;

    // Combining, MMSE and the demapper
    blx_ref_eq::combine(terms, num_antennas, csi, sig);
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      blx_ref_eq::mmse(csi[j], sig[j], packet.z[j], packet.csi[j]);
    end
    blx_ref_demap::symbol(job.cfg.mod16, packet.z, packet.csi, packet.llr, packet.error);

    // Erasure: every bin of a burst, and the bins that fail the test. An erased bin keeps its z
    // and csi, and its LLRs are sent as zero.
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      packet.erased[j] = packet.burst ||
          (test_on && blx_ref_eq::bin_fails(job.cfg.mod16, j, csi[j], sig[j],
                                            int'(job.cfg.erase_bin_shift)));
      if (packet.erased[j])
        for (int b = 0; b < bits_per_bin(job.cfg.mod16); b++)
          packet.llr[bits_per_bin(job.cfg.mod16)*j+b] = 0;
    end
    gather_quality(packet);
    return packet;
  endfunction
endclass
