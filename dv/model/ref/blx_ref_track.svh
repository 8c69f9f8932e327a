// Tracking: carried CFO, NCO phase anchor, CP correlation and the common-phase loop

class blx_ref_freq;
  static longint scale_table[NUM_FREQS];
  static longint recip_table[NUM_FREQS];
  static bit built;

  static function real carrier_hz(int freq);
    return (2402.0 + 2.0 * freq) * 1.0e6;
  endfunction

  static function void build();
    for (int i = 0; i < NUM_FREQS; i++) begin
      scale_table[i] = ref_round_away(carrier_hz(i) * 128.0 / 1.536e6);
      recip_table[i] = ref_round_away(1.536e6 * (2.0 ** 27) / carrier_hz(i));
    end
    built = 1;
  endfunction

  // NCO increment of a normalized CFO at a hop frequency
  static function longint inc(longint cfo_norm, int freq);
    longint scaled;
    if (!built) build();
    scaled = cfo_norm * scale_table[freq];
    return ref_umod((scaled >>> 20) + ((scaled >>> 19) & 1), PHASE_W);
  endfunction

  // A search result folded back to the carrier
  static function longint fold(blx_search_result_t result, longint base_cfo);
    longint recip;
    longint hypothesis;
    longint total;
    if (!built) build();
    recip = recip_table[result.freq];
    hypothesis = result.cold ? longint'(result.int_cfo) : 0;
    if (result.cold) base_cfo = 0;
    total = (base_cfo <<< 14) + longint'(result.residual_inc) * recip +
        ((hypothesis * recip) <<< 19) + (longint'(1) <<< 13);
    return ref_sat(total >>> 14, CFO_W);
  endfunction

  static function real cfo_hz(longint cfo_norm, int freq);
    return real'(cfo_norm) * carrier_hz(freq) / (2.0 ** 37);
  endfunction
endclass

// A hop's search result as tracking keeps it until the hop's first data job
class blx_ref_result_slot;
  bit hit;
  longint cfo;
endclass

class blx_ref_tracking;
  localparam int ANCHOR_W = 12;
  localparam int LOOP_W = 32;

  longint cfo;
  longint anchor_phase;
  longint anchor_count;
  longint anchor_inc;
  longint kick;
  longint loop_freq;
  longint phase_error;
  int shift;
  int prev_shift;
  int vote;
  int vote_count;
  bit locked;

  // The link has had a CPE without burst in its present hop
  bit clean_seen;

  // NCO terms of a granted job
  function void grant(blx_job_t job, blx_ref_result_slot result, output blx_fft_job_t fft_job);
    longint window_count;
    fft_job = '0;
    fft_job.job = job;

    if (job.first_of_hop) begin
      locked = 0;
      if (result != null) begin
        locked = result.hit;
        cfo = result.cfo;
      end
      shift = 0;
      prev_shift = 0;
      vote = 0;
      vote_count = 0;
      loop_freq = 0;
      phase_error = 0;
      kick = 0;
    end

    window_count = ref_umod(longint'(job.win_start_a) + shift, COUNT_W);
    if (job.first_of_hop) begin
      fft_job.nco_phase = '0;
      fft_job.nco_inc   = PHASE_W'(blx_ref_freq::inc(cfo, job.freq));
    end else begin
      longint delta;
      delta = ref_umod(window_count - anchor_count, ANCHOR_W);
      fft_job.nco_phase = PHASE_W'(ref_umod(anchor_phase + anchor_inc * delta + kick, PHASE_W));
      fft_job.nco_inc =
          PHASE_W'(ref_umod(blx_ref_freq::inc(cfo, job.freq) + ((loop_freq + 128) >>> 8), PHASE_W));
    end
    fft_job.shift = SHIFT_W'(shift);
    fft_job.shift_step = 2'(shift - prev_shift);

    anchor_phase = fft_job.nco_phase;
    anchor_count = ref_umod(window_count, ANCHOR_W);
    anchor_inc = fft_job.nco_inc;
    kick = 0;
    prev_shift = shift;
  endfunction

  // Early, prompt and late CP penalties from the raw samples of every antenna. Head j has
  // the count bs - 10 + j and its tail bs + 22 + j.
  function void cp_vote(input blx_ref_cint_t heads[MAX_ANTENNAS][20], input int num_antennas);
    longint penalty[3];
    longint energy[3];
    int center;
    center = (shift < 0) ? shift : 0;

    for (int w = 0; w < 3; w++) begin
      blx_ref_cint_t corr;
      longint sum_energy;
      longint x;
      longint y;
      longint magnitude;
      longint angle;
      corr = ref_cint(0, 0);
      sum_energy = 0;
      for (int a = 0; a < num_antennas; a++) begin
        for (int j = center + 2 + w; j <= center + 7 + w; j++) begin
          blx_ref_cint_t head;
          blx_ref_cint_t tail;
          blx_ref_cint_t product;
          head = heads[a][j];
          tail = heads[a][j+10];
          product = ref_cmul_conj(head, tail);
          corr.re += product.re;
          corr.im += product.im;
          sum_energy += head.re * head.re + head.im * head.im + tail.re * tail.re +
              tail.im * tail.im;
        end
      end
      x = ref_wrap(corr.re >>> 11, 18);
      y = ref_wrap(corr.im >>> 11, 18);
      energy[w] = ref_umod(sum_energy >>> 12, 18);
      blx_ref_cordic::vector(x, y, magnitude, angle);
      penalty[w] = energy[w] - magnitude;
    end

    begin
      int this_vote;
      longint margin;
      margin = energy[1] >>> 3;
      this_vote = 0;
      if (penalty[0] - penalty[2] > margin && shift < 1) this_vote = 1;
      else if (penalty[2] - penalty[0] > margin && shift > -MAX_SHIFT) this_vote = -1;

      if (this_vote == 0) begin
        vote = 0;
        vote_count = 0;
      end else if (this_vote == vote) begin
        vote_count++;
      end else begin
        vote = this_vote;
        vote_count = 1;
      end
      if (vote_count == 3) begin
        shift += vote;
        vote_count = 0;
      end
    end
  endfunction

  // Common-phase loop update from a symbol's pilot correlation
  function void cpe(blx_cpe_t measure);
    longint magnitude;
    longint angle;
    bit skip;
    skip = measure.first_of_hop || measure.burst ||
        (measure.corr_re == 0 && measure.corr_im == 0 && !clean_seen);
    if (!measure.burst) clean_seen = 1;
    else if (measure.first_of_hop) clean_seen = 0;
    if (skip) return;
    blx_ref_cordic::vector(longint'(measure.corr_re), longint'(measure.corr_im), magnitude, angle);
    phase_error = ref_wrap(phase_error + angle, 16);
    kick = ref_wrap(phase_error <<< 7, PHASE_W);
    loop_freq = ref_sat(loop_freq + (phase_error <<< 8), LOOP_W);
  endfunction
endclass
