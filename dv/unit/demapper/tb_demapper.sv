// Demapper unit test against an independent max-log model of the LLR and error definitions
module tb_demapper;
  import blx_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NUM_SYMBOLS = 3000;
  localparam int LOST_BATCH = 80;
  localparam int NUM_TEST_LINKS = 8;
  localparam longint THRESHOLD_STEP = 2591;
  localparam longint SCALE_QPSK = 1448;
  localparam longint SCALE_QAM16 = 648;

  logic clk;
  logic rst_n;
  logic init_busy;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Design ports
  logic mmse_demap_valid;
  logic mmse_demap_first;
  logic mmse_demap_last;
  blx_sym_hdr_t mmse_demap_hdr;
  blx_eq_bin_t mmse_demap_bin;
  logic sched_demap_drop_valid;
  logic sched_demap_drop_ready;
  blx_drop_t sched_demap_drop;
  logic demap_sched_credit;
  logic demap_sched_done_valid;
  logic [LINK_W-1:0] demap_sched_done_link;
  logic demap_stats_valid;
  logic [LINK_W-1:0] demap_stats_link;
  logic [15:0] demap_stats_err;
  logic demap_stats_hop_parity;
  logic demap_stats_lost_valid;
  logic [LINK_W-1:0] demap_stats_lost_link;
  logic demap_hop_end_valid;
  logic [LINK_W-1:0] demap_hop_end_link;
  logic demap_hop_end_parity;
  logic m_axis_llr_tvalid;
  logic m_axis_llr_tready;
  logic [LLR_DATA_W-1:0] m_axis_llr_tdata;
  logic m_axis_llr_tlast;
  logic [LLR_USER_W-1:0] m_axis_llr_tuser;

  blx_demapper u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_busy             (init_busy),
      .mmse_demap_valid      (mmse_demap_valid),
      .mmse_demap_first      (mmse_demap_first),
      .mmse_demap_last       (mmse_demap_last),
      .mmse_demap_hdr        (mmse_demap_hdr),
      .mmse_demap_bin        (mmse_demap_bin),
      .sched_demap_drop_valid(sched_demap_drop_valid),
      .sched_demap_drop_ready(sched_demap_drop_ready),
      .sched_demap_drop      (sched_demap_drop),
      .demap_sched_credit    (demap_sched_credit),
      .demap_sched_done_valid(demap_sched_done_valid),
      .demap_sched_done_link (demap_sched_done_link),
      .demap_stats_valid     (demap_stats_valid),
      .demap_stats_link      (demap_stats_link),
      .demap_stats_err       (demap_stats_err),
      .demap_stats_hop_parity(demap_stats_hop_parity),
      .demap_stats_lost_valid(demap_stats_lost_valid),
      .demap_stats_lost_link (demap_stats_lost_link),
      .demap_hop_end_valid   (demap_hop_end_valid),
      .demap_hop_end_link    (demap_hop_end_link),
      .demap_hop_end_parity  (demap_hop_end_parity),
      .m_axis_llr_tvalid     (m_axis_llr_tvalid),
      .m_axis_llr_tready     (m_axis_llr_tready),
      .m_axis_llr_tdata      (m_axis_llr_tdata),
      .m_axis_llr_tlast      (m_axis_llr_tlast),
      .m_axis_llr_tuser      (m_axis_llr_tuser)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference model, written from the max-log definition

  // Nearest level of a set, judged in the u domain where level a sits at a * thr / 2
  function automatic int nearest(longint u, longint threshold, int levels[2]);
    longint best_distance;
    int best;
    best = levels[0];
    best_distance = (2 * u - levels[0] * threshold);
    best_distance = best_distance < 0 ? -best_distance : best_distance;
    for (int k = 1; k < 2; k++) begin
      longint distance;
      distance = 2 * u - levels[k] * threshold;
      distance = distance < 0 ? -distance : distance;
      if (distance < best_distance) begin
        best_distance = distance;
        best = levels[k];
      end
    end
    return best;
  endfunction

  // Max-log metric of a bit whose zero set and one set are given, in units of u
  function automatic longint bit_metric(longint u, longint threshold, int zero_set[2],
                                        int one_set[2]);
    int a;
    int b;
    a = nearest(u, threshold, one_set);
    b = nearest(u, threshold, zero_set);
    return (longint'(b - a) * (4 * u - longint'(a + b) * threshold)) / 8;
  endfunction

  function automatic int to_llr(longint metric, longint scale);
    longint scaled;
    longint rounded;
    scaled  = metric * scale + (longint'(1) << 25);
    rounded = scaled >>> 26;
    if (rounded > 31) begin
      return 31;
    end else if (rounded < -31) begin
      return -31;
    end
    return int'(rounded);
  endfunction

  typedef struct {
    int llr[4];
    int point_re;
    int point_im;
  } bin_result_t;

  function automatic bin_result_t model_bin(blx_eq_bin_t bin, bit mod16);
    bin_result_t result;
    longint weight;
    longint u_re;
    longint u_im;
    longint threshold;
    int zero_sign[2];
    int one_sign[2];
    int zero_inner[2];
    int one_inner[2];
    weight = longint'(bin.csi) + 64;
    u_re = longint'(bin.re) * weight;
    u_im = longint'(bin.im) * weight;
    threshold = longint'(bin.csi) * THRESHOLD_STEP;
    // An erased bin sends zero LLRs but keeps its decision and its share of the error
    if (bin.csi == 0 || bin.erased) begin
      result.llr = '{0, 0, 0, 0};
    end else if (!mod16) begin
      result.llr[0] = to_llr(u_re, SCALE_QPSK);
      result.llr[1] = to_llr(u_im, SCALE_QPSK);
      result.llr[2] = 0;
      result.llr[3] = 0;
    end else begin
      zero_sign = '{1, 3};
      one_sign = '{-1, -3};
      result.llr[0] = to_llr(bit_metric(u_re, threshold, zero_sign, one_sign), SCALE_QAM16);
      result.llr[2] = to_llr(bit_metric(u_im, threshold, zero_sign, one_sign), SCALE_QAM16);
      zero_inner = '{1, -1};
      one_inner = '{3, -3};
      result.llr[1] = to_llr(bit_metric(u_re, threshold, zero_inner, one_inner), SCALE_QAM16);
      result.llr[3] = to_llr(bit_metric(u_im, threshold, zero_inner, one_inner), SCALE_QAM16);
    end
    if (!mod16) begin
      result.point_re = u_re >= 0 ? 2896 : -2896;
      result.point_im = u_im >= 0 ? 2896 : -2896;
    end else begin
      result.point_re = (u_re >= 0 ? 1 : -1) * ((u_re >= 0 ? u_re : -u_re) <= threshold ? 1295 : 3886);
      result.point_im = (u_im >= 0 ? 1 : -1) * ((u_im >= 0 ? u_im : -u_im) <= threshold ? 1295 : 3886);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected packets per link

  typedef struct {
    bit dropped;
    blx_llr_user_t user;
    logic [LLR_DATA_W-1:0] beats[8];
    int num_beats;
    int err;
  } packet_t;

  packet_t expected[NUM_TEST_LINKS][$];
  int expected_stats[$];
  int expected_stats_link[$];
  bit expected_stats_parity[$];

  // Hop ends owed per link, by the hop parity of each packet of symbol 13 in write order
  bit expected_ends[NUM_TEST_LINKS][$];
  int hop_ends_seen;
  int expected_done[$];
  int expected_lost[$];
  int credits;
  int beats_popped;
  int credit_pulses;
  int packets_out;
  int drops_out;
  int link_busy[NUM_TEST_LINKS];
  int erased_bins_sent;
  int erased_symbols_sent;
  int refunds_owed;
  int lost_sent;
  int tready_percent;
  int max_fifo;

  function automatic packet_t make_packet(blx_sym_hdr_t hdr,
                                          blx_eq_bin_t bin_values[NUM_DATA_BINS]);
    packet_t packet;
    int llrs[80];
    int count;
    longint energy;
    packet.dropped = 1'b0;
    packet.user = '0;
    packet.user.link = hdr.link;
    packet.user.symbol = hdr.symbol;
    packet.user.hop = hdr.hop;
    packet.user.mod16 = hdr.mod16;
    packet.user.acq_miss = hdr.acq_miss;
    count = 0;
    energy = 0;
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      bin_result_t result;
      longint error_re;
      longint error_im;
      result = model_bin(bin_values[j], hdr.mod16);
      for (int k = 0; k < (hdr.mod16 ? 4 : 2); k++) begin
        llrs[count] = result.llr[k];
        count++;
      end
      error_re = longint'(bin_values[j].re) - result.point_re;
      error_im = longint'(bin_values[j].im) - result.point_im;
      energy += error_re * error_re + error_im * error_im;
    end
    packet.num_beats = count / LLRS_PER_BEAT;
    for (int beat = 0; beat < packet.num_beats; beat++) begin
      packet.beats[beat] = '0;
      for (int slot = 0; slot < LLRS_PER_BEAT; slot++) begin
        packet.beats[beat][slot*LLR_W+:LLR_W] = LLR_W'(llrs[beat*LLRS_PER_BEAT+slot]);
      end
    end
    packet.err = (energy >> 12) > 65535 ? 65535 : int'(energy >> 12);
    return packet;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  function automatic logic signed [EQ_W-1:0] random_axis(bit mod16, int kind);
    int level;
    int noise;
    case (kind)
      0: return EQ_W'($urandom_range(0, 65535));
      1: return $urandom_range(0, 1) ? 16'sh7fff : 16'sh8000;
      2: return '0;
      default: begin
        if (mod16) begin
          level = ($urandom_range(0, 1) ? 1295 : 3886) * ($urandom_range(0, 1) ? 1 : -1);
        end else begin
          level = $urandom_range(0, 1) ? 2896 : -2896;
        end
        noise = $urandom_range(0, 1200) - 600;
        return EQ_W'(level + noise);
      end
    endcase
  endfunction

  function automatic logic [CSI_W-1:0] random_csi();
    case ($urandom_range(
        0, 9
    ))
      0: return '0;
      1: return 16'hffff;
      2: return CSI_W'($urandom_range(0, 64));
      3: return CSI_W'($urandom_range(0, 65535));
      default: return CSI_W'($urandom_range(64, 64 * 1000));
    endcase
  endfunction

  // A bin sitting exactly on the 16-QAM inner/outer threshold: (csi + 64) z = 2591 csi
  function automatic blx_eq_bin_t threshold_bin();
    blx_eq_bin_t bin;
    int csi;
    for (int tries = 0; tries < 1000; tries++) begin
      csi = $urandom_range(1, 4000);
      if (((csi * 2591) % (csi + 64)) == 0 && (csi * 2591) / (csi + 64) < 32768) begin
        bin.csi = CSI_W'(csi);
        bin.re  = EQ_W'(((csi * 2591) / (csi + 64)) * ($urandom_range(0, 1) ? 1 : -1));
        bin.im  = EQ_W'(-int'(bin.re));
        bin.erased = 1'b0;
        return bin;
      end
    end
    bin.csi = 16'd64;
    bin.re  = 16'sd1295;
    bin.im  = -16'sd1295;
    bin.erased = 1'b0;
    return bin;
  endfunction

  task automatic wait_credits(int beats);
    while (credits < beats) begin
      @(negedge clk);
    end
  endtask

  task automatic send_symbol(int link, bit mod16, bit lost = 1'b0);
    blx_sym_hdr_t hdr;
    blx_eq_bin_t bin_values[NUM_DATA_BINS];
    int kind;
    int erase_kind;
    packet_t packet;
    hdr.link = LINK_W'(link);
    hdr.epoch = EPOCH_W'($urandom_range(0, 15));
    hdr.hop = HOP_W'($urandom());
    hdr.symbol = SYMBOL_W'($urandom_range(0, NUM_DATA_SYMBOLS - 1));
    hdr.mod16 = mod16;
    hdr.acq_miss = 1'($urandom_range(0, 1));
    hdr.lost = lost;
    if (lost && $urandom_range(0, 1)) hdr.symbol = SYMBOL_W'(NUM_DATA_SYMBOLS - 1);
    kind = $urandom_range(0, 9);
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      if (kind == 0 && $urandom_range(0, 3) == 0) begin
        bin_values[j] = threshold_bin();
      end else begin
        bin_values[j].csi = random_csi();
        bin_values[j].re  = random_axis(mod16, kind < 3 ? kind : 3 + $urandom_range(0, 9) / 9);
        bin_values[j].im  = random_axis(mod16, kind < 3 ? kind : 3 + $urandom_range(0, 9) / 9);
      end
    end

    // Erasure: a burst symbol with every bin erased, a few bins erased, or none
    erase_kind = $urandom_range(0, 9);
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      bin_values[j].erased = (erase_kind == 0) || (erase_kind <= 2 && $urandom_range(0, 3) == 0);
      if (bin_values[j].erased) erased_bins_sent++;
    end
    if (erase_kind == 0) erased_symbols_sent++;

    // One axis of one bin past 2^14 but short of saturating the error sum
    if (kind == 9) begin
      int j;
      int value;
      j = $urandom_range(0, NUM_DATA_BINS - 1);
      value = $urandom_range(16384, 19000) * ($urandom_range(0, 1) ? 1 : -1);
      if ($urandom_range(0, 1)) begin
        bin_values[j].re = EQ_W'(value);
      end else begin
        bin_values[j].im = EQ_W'(value);
      end
    end
    packet = make_packet(hdr, bin_values);
    wait_credits(packet.num_beats);
    credits -= packet.num_beats;
    if (lost) begin
      // The scheduler reserved the whole packet, and all but one beat come back unread
      refunds_owed += packet.num_beats - BEATS_DROPPED;
      lost_sent++;
      packet.dropped = 1'b1;
      packet.user = '0;
      packet.user.link = hdr.link;
      packet.user.hop = hdr.hop;
      packet.user.symbol = hdr.symbol;
      packet.user.dropped = 1'b1;
      packet.num_beats = BEATS_DROPPED;
      packet.beats[0] = '0;
      packet.err = 0;
    end
    expected[link].push_back(packet);
    if (!lost) begin
      expected_stats.push_back(packet.err);
      expected_stats_link.push_back(link);
      expected_stats_parity.push_back(hdr.hop[0]);
    end
    if (hdr.symbol == SYMBOL_W'(NUM_DATA_SYMBOLS - 1)) expected_ends[link].push_back(hdr.hop[0]);
    expected_done.push_back(link);
    if (lost) expected_lost.push_back(link);
    link_busy[link]++;
    for (int j = 0; j < NUM_DATA_BINS; j++) begin
      mmse_demap_valid = 1'b1;
      mmse_demap_first = (j == 0);
      mmse_demap_last  = (j == NUM_DATA_BINS - 1);
      mmse_demap_hdr   = hdr;
      mmse_demap_bin   = bin_values[j];
      @(negedge clk);
    end
    mmse_demap_valid = 1'b0;
    mmse_demap_first = 1'b0;
    mmse_demap_last  = 1'b0;
    mmse_demap_hdr   = '0;
    mmse_demap_bin   = '0;
  endtask

  // Dropped symbols come from their own process, as the scheduler's would
  int drops_to_send;

  initial begin : drop_driver
    sched_demap_drop_valid = 1'b0;
    sched_demap_drop = '0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (drops_to_send > 0 && $urandom_range(0, 19) == 0) begin
        int link;
        packet_t packet;
        link = $urandom_range(0, NUM_TEST_LINKS - 1);
        if (link_busy[link] == 0 && credits >= BEATS_DROPPED) begin
          credits -= BEATS_DROPPED;
          sched_demap_drop_valid = 1'b1;
          sched_demap_drop.link = LINK_W'(link);
          sched_demap_drop.epoch = EPOCH_W'($urandom_range(0, 15));
          sched_demap_drop.hop = HOP_W'($urandom());
          sched_demap_drop.symbol = SYMBOL_W'($urandom_range(0, NUM_DATA_SYMBOLS - 1));
          packet.dropped = 1'b1;
          packet.user = '0;
          packet.user.link = sched_demap_drop.link;
          packet.user.hop = sched_demap_drop.hop;
          packet.user.symbol = sched_demap_drop.symbol;
          packet.user.dropped = 1'b1;
          packet.num_beats = 1;
          packet.beats[0] = '0;
          packet.err = 0;
          expected[link].push_back(packet);
          if (sched_demap_drop.symbol == SYMBOL_W'(NUM_DATA_SYMBOLS - 1))
            expected_ends[link].push_back(sched_demap_drop.hop[0]);
          drops_to_send--;
          while (!sched_demap_drop_ready) begin
            @(negedge clk);
          end
          @(negedge clk);
          sched_demap_drop_valid = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checks on the outputs

  int beat_in_packet;
  int fifo_model;

  // Sampled mid-cycle: TREADY for this cycle is chosen first, then this cycle's transfers are
  // counted, which is what the coming clock edge will see
  always @(negedge clk) begin
    m_axis_llr_tready = ($urandom_range(1, 100) <= tready_percent);
    if (rst_n) begin
      // Stream
      if (m_axis_llr_tvalid && m_axis_llr_tready) begin
        blx_llr_user_t user;
        int link;
        user = m_axis_llr_tuser;
        link = int'(user.link);
        beats_popped++;
        if (link >= NUM_TEST_LINKS || expected[link].size() == 0) begin
          $error("beat for link %0d with nothing expected", link);
          errors++;
        end else begin
          packet_t packet;
          packet = expected[link][0];
          if (user !== packet.user) begin
            $error("link %0d beat %0d: TUSER %h, expected %h", link, beat_in_packet, user,
                   packet.user);
            errors++;
          end
          if (m_axis_llr_tdata !== packet.beats[beat_in_packet]) begin
            $error("link %0d beat %0d: data %h, expected %h", link, beat_in_packet,
                   m_axis_llr_tdata, packet.beats[beat_in_packet]);
            errors++;
          end
          if (m_axis_llr_tlast !== (beat_in_packet == packet.num_beats - 1)) begin
            $error("link %0d beat %0d: TLAST %0b", link, beat_in_packet, m_axis_llr_tlast);
            errors++;
          end
          if (m_axis_llr_tlast) begin
            beat_in_packet = 0;
            void'(expected[link].pop_front());
            packets_out++;
            if (packet.dropped) begin
              drops_out++;
            end
          end else begin
            beat_in_packet++;
          end
        end
      end

      // Credits come back one per beat read
      if (demap_sched_credit) begin
        credits++;
        credit_pulses++;
      end

      // Completions free the link
      if (demap_sched_done_valid) begin
        if (expected_done.size() == 0 || int'(demap_sched_done_link) != expected_done[0]) begin
          $error("unexpected completion for link %0d", demap_sched_done_link);
          errors++;
        end else begin
          link_busy[expected_done.pop_front()]--;
        end
      end

      // Lost symbols reported to the statistics, each with its completion
      if (demap_stats_lost_valid) begin
        if (expected_lost.size() == 0 || int'(demap_stats_lost_link) != expected_lost[0] ||
            !demap_sched_done_valid || demap_sched_done_link != demap_stats_lost_link) begin
          $error("lost symbol reported for link %0d, expected %s", demap_stats_lost_link,
                 expected_lost.size() == 0 ? "none" : $sformatf("link %0d", expected_lost[0]));
          errors++;
        end else begin
          void'(expected_lost.pop_front());
        end
      end

      // Decision error per symbol
      if (demap_stats_valid) begin
        if (expected_stats.size() == 0) begin
          $error("unexpected error statistic");
          errors++;
        end else begin
          int err;
          int link;
          bit parity;
          err  = expected_stats.pop_front();
          link = expected_stats_link.pop_front();
          parity = expected_stats_parity.pop_front();
          if (demap_stats_hop_parity !== parity) begin
            $error("error statistic of link %0d with hop parity %0d, expected %0d", link,
                   demap_stats_hop_parity, parity);
            errors++;
          end
          if (int'(demap_stats_err) != err || int'(demap_stats_link) != link) begin
            $error("error statistic link %0d value %0d, expected link %0d value %0d",
                   demap_stats_link, demap_stats_err, link, err);
            errors++;
          end
        end
      end

      // Hop end after the last packet of a hop
      if (demap_hop_end_valid) begin
        int link;
        link = int'(demap_hop_end_link);
        hop_ends_seen++;
        if (link >= NUM_TEST_LINKS || expected_ends[link].size() == 0) begin
          $error("hop end of link %0d that no packet of symbol 13 owed", link);
          errors++;
        end else if (expected_ends[link].pop_front() !== demap_hop_end_parity) begin
          $error("hop end of link %0d with hop parity %0d, the packet's is the other", link,
                 demap_hop_end_parity);
          errors++;
        end
      end

      if (int'(u_dut.fifo_count) > max_fifo) begin
        max_fifo = int'(u_dut.fifo_count);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic int pending_packets();
    int total;
    total = 0;
    for (int link = 0; link < NUM_TEST_LINKS; link++) begin
      total += expected[link].size();
    end
    return total;
  endfunction

  task automatic send_batch(int count, int gap_max, int lost_percent = 0);
    for (int k = 0; k < count; k++) begin
      int link;
      link = $urandom_range(0, NUM_TEST_LINKS - 1);
      send_symbol(link, 1'($urandom_range(0, 1)), $urandom_range(1, 100) <= lost_percent);
      repeat ($urandom_range(0, gap_max)) @(negedge clk);
    end
  endtask

  initial begin : main
    cycle = 0;
    errors = 0;
    credits = OUT_FIFO_DEPTH;
    beats_popped = 0;
    credit_pulses = 0;
    packets_out = 0;
    drops_out = 0;
    drops_to_send = 0;
    refunds_owed = 0;
    lost_sent = 0;
    beat_in_packet = 0;
    max_fifo = 0;
    tready_percent = 100;
    for (int link = 0; link < NUM_TEST_LINKS; link++) begin
      link_busy[link] = 0;
    end
    erased_bins_sent = 0;
    erased_symbols_sent = 0;
    rst_n = 1'b0;
    init_busy = 1'b1;
    mmse_demap_valid = 1'b0;
    mmse_demap_first = 1'b0;
    mmse_demap_last = 1'b0;
    mmse_demap_hdr = '0;
    mmse_demap_bin = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (32) @(negedge clk);
    if (sched_demap_drop_ready || m_axis_llr_tvalid) begin
      $error("ports active during the context clear");
      errors++;
    end
    init_busy = 1'b0;
    @(negedge clk);

    // Back to back, full rate output, dropped symbols interleaved
    drops_to_send = 100;
    send_batch(NUM_SYMBOLS / 3, 0);

    // Random gaps and random backpressure
    tready_percent = 50;
    send_batch(NUM_SYMBOLS / 3, 12);

    // Output stalled long enough to fill the FIFO, then slow
    tready_percent = 0;
    drops_to_send  = 40;
    fork
      send_batch(40, 4);
      begin
        repeat (3000) @(negedge clk);
        tready_percent = 10;
      end
    join
    tready_percent = 70;
    send_batch(NUM_SYMBOLS / 3 - 40, 6);

    // Symbols that the FFT feed lost, between processed ones and dropped ones, back to back
    // and with gaps, under backpressure and a stall
    drops_to_send = 30;
    tready_percent = 60;
    send_batch(LOST_BATCH, 0, 30);
    send_batch(LOST_BATCH, 8, 30);
    tready_percent = 0;
    fork
      send_batch(LOST_BATCH / 2, 2, 50);
      begin
        repeat (1500) @(negedge clk);
        tready_percent = 40;
      end
    join

    // Drain
    tready_percent = 100;
    while ((pending_packets() != 0 || drops_to_send != 0) && cycle < WATCHDOG_CYCLES - 100) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);

    if (pending_packets() != 0) begin
      $error("%0d packets never came out", pending_packets());
      errors++;
    end
    if (credits != OUT_FIFO_DEPTH || credit_pulses != beats_popped + refunds_owed) begin
      $error("credits %0d, pulses %0d for %0d beats and %0d unused beats of lost symbols",
             credits, credit_pulses, beats_popped, refunds_owed);
      errors++;
    end
    if (expected_stats.size() != 0 || expected_done.size() != 0 ||
        expected_lost.size() != 0) begin
      $error("missing statistics or completions");
      errors++;
    end
    if (max_fifo != OUT_FIFO_DEPTH) begin
      $error("FIFO never filled: %0d beats at most", max_fifo);
      errors++;
    end
    $display("packets %0d (dropped %0d, of them %0d lost), beats %0d, FIFO held %0d beats at most",
             packets_out, drops_out, lost_sent, beats_popped, max_fifo);
    if (lost_sent < LOST_BATCH / 2) begin
      $error("only %0d lost symbols sent", lost_sent);
      errors++;
    end
    $display("erased bins sent %0d, of them %0d symbols with every bin erased", erased_bins_sent,
             erased_symbols_sent);
    if (erased_symbols_sent == 0 || erased_bins_sent <= NUM_DATA_BINS * erased_symbols_sent) begin
      $error("the stimulus erased too little: %0d bins, %0d whole symbols", erased_bins_sent,
             erased_symbols_sent);
      errors++;
    end
    $display("hop ends: %0d", hop_ends_seen);
    if (hop_ends_seen == 0) begin
      $error("no packet of symbol 13, so the hop end went untested");
      errors++;
    end
    for (int link = 0; link < NUM_TEST_LINKS; link++) begin
      if (expected_ends[link].size() != 0) begin
        $error("link %0d: %0d hop ends never raised", link, expected_ends[link].size());
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
