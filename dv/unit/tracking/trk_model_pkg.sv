// Reference model of tracking, written from the tracking section of the specification
package trk_model_pkg;
  import blx_pkg::*;

  localparam longint SAMPLE_RATE_HZ = 1536000;

  function automatic longint freq_scale(int freq);
    longint carrier;
    carrier = (2402 + 2 * longint'(freq)) * 1000000;
    return (carrier * 256 + SAMPLE_RATE_HZ) / (2 * SAMPLE_RATE_HZ);
  endfunction

  function automatic longint freq_recip(int freq);
    longint carrier;
    carrier = (2402 + 2 * longint'(freq)) * 1000000;
    return (SAMPLE_RATE_HZ * (longint'(1) << 28) + carrier) / (2 * carrier);
  endfunction

  function automatic longint wrap(longint value, int width);
    longint mask;
    mask = (longint'(1) << width) - 1;
    return value & mask;
  endfunction

  function automatic longint to_signed(longint value, int width);
    longint masked;
    masked = wrap(value, width);
    if (masked >= (longint'(1) << (width - 1))) return masked - (longint'(1) << width);
    return masked;
  endfunction

  function automatic longint saturate(longint value, int width);
    longint high;
    high = (longint'(1) << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  class trk_link_state;
    longint cfo;
    longint carried;
    longint loop_freq;
    longint phase_error;
    longint kick;
    longint anchor_phase;
    longint anchor_count;
    longint anchor_inc;
    int shift;
    int last_shift;
    int vote;
    int count;
    bit locked;
    bit clean;  // a CPE with burst clear came in the current hop
    bit redo_first;  // the link's last job was a lost first job
    int job_epoch;
    int job_hop;
    bit pending_valid[2];
    int pending_hop[2];
    int pending_epoch[2];
    bit pending_hit[2];
    longint pending_cfo[2];
  endclass

  class trk_expected;
    bit first;
    int shift;
    int shift_step;
    longint nco_phase;
    longint nco_inc;
  endclass

  class trk_model;
    trk_link_state link[MAX_LINKS];
    // Each link's state before its last grant, and whether that job started its hop
    trk_link_state before_grant[MAX_LINKS];
    bit granted_first[MAX_LINKS];

    function new();
      foreach (link[l]) link[l] = new();
    endfunction

    // Residual folded back to the carrier, on top of the carried CFO for a warm search. A miss
    // keeps the carried CFO for its hop.
    function void result(blx_search_result_t r);
      trk_link_state st;
      longint sum;
      int slot;
      st = link[r.link];
      slot = r.hop[0];
      sum = (r.cold ? 0 : st.carried <<< 14) + longint'(r.residual_inc) * freq_recip(r.freq) +
          ((r.cold ? longint'(r.int_cfo) : 0) * freq_recip(r.freq) <<< 19) + (1 << 13);
      if (r.hit) st.carried = saturate(sum >>> 14, CFO_W);
      st.pending_valid[slot] = 1'b1;
      st.pending_hop[slot]   = r.hop;
      st.pending_epoch[slot] = r.epoch;
      st.pending_hit[slot]   = r.hit;
      st.pending_cfo[slot]   = st.carried;
    endfunction

    // A start empties the link's result slots
    function void run_start(int link_index);
      link[link_index].pending_valid[0] = 1'b0;
      link[link_index].pending_valid[1] = 1'b0;
    endfunction

    function trk_expected grant(blx_job_t job);
      trk_link_state st;
      trk_expected e;
      bit first;
      bit take;
      bit hit;
      int slot;
      longint cfo_used;
      longint window_first;
      longint delta;
      longint inc;
      longint phase;
      longint scaled;
      before_grant[job.link] = new link[job.link];
      st = link[job.link];
      e = new();
      first = job.first_of_hop || st.redo_first;
      st.redo_first = 1'b0;
      granted_first[job.link] = first;
      e.first = first;
      slot = job.hop[0];
      take = first && st.pending_valid[slot] && st.pending_hop[slot] == job.hop &&
          st.pending_epoch[slot] == job.epoch;
      hit = take && st.pending_hit[slot];
      e.shift = first ? 0 : st.shift;
      e.shift_step = first ? 0 : e.shift - st.last_shift;
      window_first = wrap(longint'(job.win_start_a) + e.shift, 12);
      delta = wrap(window_first - st.anchor_count, 12);
      cfo_used = take ? st.pending_cfo[slot] : st.cfo;
      scaled = cfo_used * freq_scale(job.freq);
      inc = (scaled >>> 20) + ((scaled >>> 19) & 1);
      if (!first) begin
        inc += (st.loop_freq + 128) >>> 8;
        phase = st.anchor_phase + st.anchor_inc * delta + st.kick;
      end else begin
        phase = 0;
      end
      e.nco_inc = wrap(inc, PHASE_W);
      e.nco_phase = wrap(phase, PHASE_W);
      st.anchor_phase = e.nco_phase;
      st.anchor_count = window_first;
      st.anchor_inc = e.nco_inc;
      st.kick = 0;
      st.last_shift = e.shift;
      st.job_epoch = job.epoch;
      st.job_hop = job.hop;
      if (first) begin
        st.cfo = cfo_used;
        st.loop_freq = 0;
        st.phase_error = 0;
        st.shift = 0;
        st.vote = 0;
        st.count = 0;
        st.locked = hit;
        if (take) st.pending_valid[slot] = 1'b0;
      end
      return e;
    endfunction

    // A job that the FFT feed lost leaves the link as it was before the grant, and when it started
    // its hop the link's next job starts it instead
    function void lost(int link_index);
      link[link_index] = before_grant[link_index];
      link[link_index].redo_first = granted_first[link_index];
    endfunction

    // Truncated window sums of one job's CP beats, antennas summed
    longint cordic_re  [3];
    longint cordic_im  [3];
    longint half_energy[3];

    function void cp_sums(int link_index, int antennas, logic [IQ_W-1:0] beats[2][20]);
      longint sum_re[3];
      longint sum_im[3];
      longint energy[3];
      int centre;
      centre = link[link_index].shift > 0 ? 0 : link[link_index].shift;
      for (int w = 0; w < 3; w++) begin
        sum_re[w] = 0;
        sum_im[w] = 0;
        energy[w] = 0;
      end
      for (int a = 0; a < antennas; a++) begin
        for (int j = 0; j < 10; j++) begin
          longint hr;
          longint hi;
          longint tr;
          longint ti;
          hr = to_signed(beats[a][j][11:0], 12);
          hi = to_signed(beats[a][j][23:12], 12);
          tr = to_signed(beats[a][j+10][11:0], 12);
          ti = to_signed(beats[a][j+10][23:12], 12);
          for (int w = 0; w < 3; w++) begin
            if (j - centre >= 2 + w && j - centre < 8 + w) begin
              sum_re[w] += hr * tr + hi * ti;
              sum_im[w] += hi * tr - hr * ti;
              energy[w] += hr * hr + hi * hi + tr * tr + ti * ti;
            end
          end
        end
      end
      for (int w = 0; w < 3; w++) begin
        cordic_re[w]   = to_signed(sum_re[w] >>> 11, 18);
        cordic_im[w]   = to_signed(sum_im[w] >>> 11, 18);
        half_energy[w] = wrap(energy[w] >>> 12, 18);
      end
    endfunction

    // Vote on the penalties, given the three correlation magnitudes, then the hysteresis
    function void cp_vote(int link_index, longint magnitude[3]);
      trk_link_state st;
      longint penalty_early;
      longint penalty_late;
      longint margin;
      int vote;
      bit early;
      bit late;
      st = link[link_index];
      penalty_early = half_energy[0] - magnitude[0];
      penalty_late = half_energy[2] - magnitude[2];
      margin = half_energy[1] >>> 3;
      late = penalty_early - penalty_late > margin;
      early = penalty_late - penalty_early > margin;
      vote = 0;
      if (early && st.shift > -2) vote = -1;
      else if (late && st.shift < 1) vote = 1;
      if (vote == 0) begin
        st.vote  = 0;
        st.count = 0;
      end else if (vote == st.vote && st.count == 2) begin
        st.shift += vote;
        st.vote  = 0;
        st.count = 0;
      end else if (vote == st.vote) begin
        st.count++;
      end else begin
        st.vote  = vote;
        st.count = 1;
      end
    endfunction

    // Whether the loop takes a CPE, and the hop's clean bit after it. A zero correlation is left
    // out while every CPE of the hop so far had burst set.
    function bit cpe_used(int link_index, bit first, bit burst, bit zero);
      trk_link_state st;
      bit used;
      st = link[link_index];
      used = !first && !burst && !(zero && !st.clean);
      if (!burst) st.clean = 1'b1;
      else if (first) st.clean = 1'b0;
      return used;
    endfunction

    function void cpe(int link_index, int angle);
      trk_link_state st;
      st = link[link_index];
      st.phase_error = to_signed(st.phase_error + angle, 16);
      st.kick = st.phase_error <<< 7;
      st.loop_freq = saturate(st.loop_freq + (st.phase_error <<< 8), 32);
    endfunction
  endclass

endpackage
