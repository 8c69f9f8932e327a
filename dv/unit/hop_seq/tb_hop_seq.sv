// Hop sequencer unit test against a transaction-level model of the timebase specification
module tb_hop_seq;
  logic single_done;
  logic single_passed;
  logic pair_done;
  logic pair_passed;

  // Both builds run side by side
  tb_hop_seq_run #(
      .NUM_ANTENNAS(1)
  ) u_single (
      .done  (single_done),
      .passed(single_passed)
  );

  tb_hop_seq_run #(
      .NUM_ANTENNAS(2)
  ) u_pair (
      .done  (pair_done),
      .passed(pair_passed)
  );

  initial begin
    wait (single_done === 1'b1 && pair_done === 1'b1);
    if (single_passed && pair_passed) begin
      $display("TEST PASSED");
    end else begin
      $error("single build %s, diversity build %s", single_passed ? "passed" : "failed",
             pair_passed ? "passed" : "failed");
    end
    $finish;
  end
endmodule

module tb_hop_seq_run #(
    parameter int NUM_ANTENNAS = 1
) (
    output logic done,
    output logic passed
);
  import blx_pkg::*;

  localparam int NUM_LINKS = MAX_LINKS / NUM_ANTENNAS;
  localparam int ROUND_GAP = 10;
  localparam longint WATCHDOG_CYCLES = 1_500_000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // DUT
  logic                               init_busy;
  logic                               tick_valid;
  blx_tick_t                          tick;
  logic                               cmd_valid;
  blx_cmd_t                           cmd;
  blx_link_cfg_t      [MAX_LINKS-1:0] cfg_shadow;
  logic                               result_valid;
  blx_search_result_t                 result;
  logic               [MAX_LINKS-1:0] sched_busy;
  logic                               event_valid;
  blx_event_t                         event_out;
  logic               [ SYMBOL_W-1:0] event_num;
  blx_hop_info_t      [MAX_LINKS-1:0] info_cur;
  blx_hop_info_t      [MAX_LINKS-1:0] info_prev;
  logic               [MAX_LINKS-1:0] regs_apply;
  logic               [MAX_LINKS-1:0] regs_start;
  blx_link_status_t   [MAX_LINKS-1:0] status;
  blx_link_events_t   [MAX_LINKS-1:0] stats;
  logic                               retune_valid;
  logic                               retune_ready;
  logic               [         31:0] retune_data;
  logic                               run_start_valid;
  logic               [   LINK_W-1:0] run_start_link;

  blx_hop_seq #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_busy            (init_busy),
      .ingest_hop_tick_valid(tick_valid),
      .ingest_hop_tick      (tick),
      .regs_hop_cmd_valid   (cmd_valid),
      .regs_hop_cmd         (cmd),
      .regs_cfg_shadow      (cfg_shadow),
      .regs_hop_start_set   ('1),
      .regs_hop_arm_valid   (1'b0),
      .regs_hop_arm         ('0),
      .pool_result_valid    (result_valid),
      .pool_result          (result),
      .sched_link_busy      (sched_busy),
      .hop_sched_event_valid(event_valid),
      .hop_sched_event      (event_out),
      .hop_sched_event_num  (event_num),
      .hop_info_cur         (info_cur),
      .hop_info_prev        (info_prev),
      .hop_regs_apply       (regs_apply),
      .hop_regs_start       (regs_start),
      .hop_regs_status      (status),
      .hop_stats_events     (stats),
      .hop_regs_set_status  (),
      .hop_run_start_valid  (run_start_valid),
      .hop_run_start_link   (run_start_link),
      .m_axis_retune_tvalid (retune_valid),
      .m_axis_retune_tready (retune_ready),
      .m_axis_retune_tdata  (retune_data)
  );

  // Expected items
  typedef struct {
    bit     is_data;
    int     hop;
    int     symbol;
    int     epoch;
    longint due;
  } window_t;

  typedef struct {
    int     freq;
    int     hop;
    longint start_ticks;
    bit     presented;
  } retune_t;

  typedef struct {
    longint tick_cycle;
    int     hop;
    int     epoch;
    int     freq;
    bit     cold;
    int     cold_round;
    longint base_a;
    longint base_b;
    int     prev_hop;
    int     prev_epoch;
    bit     prev_miss;
    int     prev_offset;
  } apply_t;

  // Specification-level model of one link
  class LinkModel;
    int             link;
    bit             running;
    bit             skew;
    bit             valid;
    longint         base              [2];
    longint         pos               [2];
    bit             seen              [2];
    int             slot_len;
    int             drift;
    bit      [31:0] gen;
    int             hop;
    int             freq;
    int             epoch;
    int             rec_epoch;
    bit             cold_mode;
    bit             cold_cmd;
    bit             rec_cold;
    int             cold_round;
    bit             known;
    bit             miss;
    int             offset;
    int             closed;
    bit             sync_done;
    int             miss_count;
    int             miss_limit;
    bit             last_hit;
    int             went_cold_count;
    int             skew_count;
    int             hit_count;
    int             miss_result_count;
    int             late_count;
    int             replaced_count;
    bit             late_unsure;
    window_t        windows           [$];
    retune_t        retunes           [$];
    apply_t         applies           [$];

    function new(int index);
      link = index;
      running = 0;
      valid = 0;
      epoch = 0;
      skew = 0;
    endfunction

    static function bit [31:0] gen_step(bit [31:0] state);
      bit [31:0] x;
      x = state;
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      return x;
    endfunction

    static function int gen_freq(bit [31:0] state);
      longint product;
      product = longint'(state[31:16]) * 40;
      return int'(product >> 16);
    endfunction

    function longint link_pos();
      if (!seen[0]) return -100000;
      if (NUM_ANTENNAS == 2) begin
        if (!seen[1]) return -100000;
        return (pos[0] < pos[1]) ? pos[0] : pos[1];
      end
      return pos[0];
    endfunction

    function void push_window(bit is_data, int symbol, longint now);
      window_t w;
      w.is_data = is_data;
      w.hop = hop;
      w.symbol = symbol;
      w.epoch = rec_epoch;
      w.due = now;
      windows.push_back(w);
    endfunction

    // A request that is still waiting unpresented is replaced, and that makes it late
    function void push_retune(longint first_stream_ticks);
      retune_t r;
      if (retunes.size() != 0 && !retunes[$].presented) begin
        void'(retunes.pop_back());
        late_count++;
        replaced_count++;
      end
      r.freq = freq;
      r.hop = hop;
      r.start_ticks = first_stream_ticks;
      r.presented = 0;
      retunes.push_back(r);
    endfunction

    function void start(longint boundary_a, longint boundary_b, int first_hop, bit [31:0] seed,
                        int limit, longint first_ticks);
      epoch = (epoch + 1) % 16;
      rec_epoch = epoch;
      running = 1;
      skew = 0;
      valid = 1;
      base[0] = boundary_a;
      base[1] = boundary_b;
      seen[0] = 0;
      seen[1] = 0;
      slot_len = 640;
      drift = 0;
      gen = gen_step((seed == 0) ? 32'd1 : seed);
      freq = gen_freq(gen);
      hop = first_hop % 65536;
      cold_mode = 1;
      rec_cold = 1;
      cold_round = 0;
      cold_cmd = 0;
      known = 0;
      miss = 0;
      offset = 0;
      closed = 0;
      sync_done = 0;
      miss_count = 0;
      miss_limit = limit;
      last_hit = 0;
      push_retune(first_ticks);
    endfunction

    function void stop();
      epoch = (epoch + 1) % 16;
      running = 0;
      cold_cmd = 0;
    endfunction

    function void cold();
      cold_cmd = 1;
    endfunction

    function void tick(int antenna, longint count, longint now, longint first_ticks);
      longint gap;
      longint pa;
      longint pb;
      if (!running) return;
      pos[antenna]  = count - base[antenna];
      seen[antenna] = 1;
      if (NUM_ANTENNAS == 2) begin
        pa  = seen[0] ? pos[0] : -1;
        pb  = seen[1] ? pos[1] : -1;
        gap = pa - pb;
        if ((pa >= 0 || pb >= 0) && (gap > 8 || gap < -8)) begin
          skew = 1;
          running = 0;
          skew_count++;
          return;
        end
      end
      evaluate(now, first_ticks);
    endfunction

    function void evaluate(longint now, longint first_ticks);
      longint lp;
      longint apply_pos;
      lp = link_pos();
      if (skew || !valid) return;
      if (running && !sync_done && lp >= 95) begin
        push_window(0, 0, now);
        sync_done = 1;
      end
      if (known) begin
        while (closed < 14 && lp >= 119 + 40 * closed + offset) begin
          push_window(1, closed, now);
          closed++;
        end
      end
      if (!running) return;
      apply_pos = known ? 639 + offset : 655;
      if (slot_len - 1 > apply_pos) apply_pos = slot_len - 1;
      if (lp >= apply_pos) begin
        if (!known) $error("model: link %0d reached its apply point without an outcome", link);
        apply(now, first_ticks);
      end
    endfunction

    function void apply(longint now, longint first_ticks);
      apply_t a;
      bit next_cold;
      a.prev_hop = hop;
      a.prev_epoch = rec_epoch;
      a.prev_miss = miss;
      a.prev_offset = offset;
      for (int i = 0; i < 2; i++) begin
        base[i] += slot_len;
        pos[i] -= slot_len;
      end
      if (drift >= 8) begin
        slot_len = 641;
        drift -= 16;
      end else if (drift <= -8) begin
        slot_len = 639;
        drift += 16;
      end else begin
        slot_len = 640;
      end
      hop = (hop + 1) % 65536;
      gen = gen_step(gen);
      freq = gen_freq(gen);
      next_cold = cold_mode || cold_cmd;
      cold_round = !next_cold ? 0 : (rec_cold ? (cold_round + 1) % 3 : 0);
      rec_cold = next_cold;
      cold_mode = next_cold;
      if (cold_cmd) begin
        epoch = (epoch + 1) % 16;
        cold_cmd = 0;
      end
      rec_epoch = epoch;
      known = 0;
      miss = 0;
      offset = 0;
      closed = 0;
      sync_done = 0;
      push_retune(first_ticks);
      a.tick_cycle = now;
      a.hop = hop;
      a.epoch = rec_epoch;
      a.freq = freq;
      a.cold = rec_cold;
      a.cold_round = cold_round;
      a.base_a = base[0];
      a.base_b = base[1];
      applies.push_back(a);
    endfunction

    function void search_result(bit hit, int result_offset, longint now, longint first_ticks);
      known = 1;
      if (hit) begin
        hit_count++;
        offset = result_offset;
        miss = 0;
        miss_count = 0;
        last_hit = 1;
        cold_mode = 0;
        drift = drift + ((16 * result_offset - drift) >>> 3);
      end else begin
        miss_result_count++;
        offset = 0;
        miss = 1;
        last_hit = 0;
        if (!rec_cold) begin
          if (miss_count < 15) miss_count++;
          if (miss_limit != 0 && miss_count >= miss_limit) begin
            cold_mode  = 1;
            miss_count = 0;
            went_cold_count++;
          end
        end
      end
      evaluate(now, first_ticks);
    endfunction
  endclass

  LinkModel model                      [  NUM_LINKS];

  // Stimulus state
  longint   stream_count               [NUM_STREAMS];
  longint   stream_ticks               [NUM_STREAMS];
  bit       stream_paused              [NUM_STREAMS];
  int       start_hop                  [  NUM_LINKS];
  int       same_cycle_start_link = -1;
  int       same_cycle_start_hop = 0;
  int       search_delay               [  NUM_LINKS];
  int       errors = 0;
  int       starts_sent                [  NUM_LINKS];
  int       starts_seen                [  NUM_LINKS];
  int       last_data_epoch            [  NUM_LINKS];

  // Pool emulation: one outstanding search per link
  bit       search_waiting             [  NUM_LINKS];
  int       search_rounds              [  NUM_LINKS];
  int       search_hop                 [  NUM_LINKS];
  int       search_epoch               [  NUM_LINKS];

  // Observations
  int       max_event_num = 0;
  int       total_replaced = 0;
  int       late_group_seen            [  NUM_LINKS];
  int       observed_went_cold         [  NUM_LINKS];
  int       observed_late              [  NUM_LINKS];
  int       observed_skew              [  NUM_LINKS];
  int       observed_hit               [  NUM_LINKS];
  int       observed_miss              [  NUM_LINKS];
  int       retune_order               [          $];
  bit       record_retune_order = 0;
  bit       pending_record_check       [  NUM_LINKS];
  apply_t   pending_record             [  NUM_LINKS];

  // Search outcome plan per link and hop
  function automatic void plan(int link, int rel_hop, output bit hit, output int offset);
    hit = 1;
    offset = ((link * 7) % 33) - 16;
    case (link)
      0: offset = -16;
      1: offset = 0;
      2: offset = 16;
      3: offset = 5;
      4: offset = 16;
      5: begin
        offset = 3;
        hit = !(rel_hop >= 1 && rel_hop <= 5);
      end
      6: offset = -10;
      default: ;
    endcase
  endfunction

  // Inputs change half a cycle after the edge
  task automatic idle_cycle();
    @(negedge clk);
    tick_valid = 1'b0;
    cmd_valid = 1'b0;
    result_valid = 1'b0;
  endtask

  task automatic send_tick(int stream);
    int link;
    int antenna;
    @(negedge clk);
    cmd_valid = 1'b0;
    result_valid = 1'b0;
    tick_valid = 1'b1;
    tick.stream = STREAM_W'(stream);
    tick.count = COUNT_W'(stream_count[stream]);
    link = stream / NUM_ANTENNAS;
    antenna = stream % NUM_ANTENNAS;
    if (antenna == 0) stream_ticks[stream]++;
    if (same_cycle_start_link == link && antenna == 0) begin
      // Start whose boundary is this very sample, taken in the cycle of the tick
      same_cycle_start_link = -1;
      cmd_valid = 1'b1;
      cmd = '0;
      cmd.link = LINK_W'(link);
      cmd.cmd = CMD_START;
      cmd.boundary_a = COUNT_W'(stream_count[stream]);
      cmd.boundary_b = COUNT_W'((NUM_ANTENNAS == 2) ? stream_count[stream+1] : 0);
      cmd.hop = HOP_W'(same_cycle_start_hop);
      cmd.seed = 32'hC0FF_EE00;
      start_hop[link] = same_cycle_start_hop;
      starts_sent[link]++;
      model[link].start(longint'(cmd.boundary_a), longint'(cmd.boundary_b), same_cycle_start_hop,
                        cmd.seed, int'(cfg_shadow[link].miss_limit), stream_ticks[stream]);
    end
    model[link].tick(antenna, stream_count[stream], cycle, stream_ticks[link*NUM_ANTENNAS]);
    stream_count[stream]++;
  endtask

  task automatic send_cmd(int link, blx_cmd_e kind, longint boundary_a, longint boundary_b,
                          int first_hop, bit [31:0] seed);
    @(negedge clk);
    tick_valid = 1'b0;
    result_valid = 1'b0;
    cmd_valid = 1'b1;
    cmd.link = LINK_W'(link);
    cmd.cmd = kind;
    cmd.boundary_a = COUNT_W'(boundary_a);
    cmd.boundary_b = COUNT_W'(boundary_b);
    cmd.hop = HOP_W'(first_hop);
    cmd.seed = seed;
    case (kind)
      CMD_START: begin
        start_hop[link] = first_hop % 65536;
        starts_sent[link]++;
        model[link].start(boundary_a, boundary_b, first_hop, seed,
                          int'(cfg_shadow[link].miss_limit), stream_ticks[link*NUM_ANTENNAS]);
      end
      CMD_STOP: model[link].stop();
      CMD_COLD: model[link].cold();
      default:  ;
    endcase
  endtask

  task automatic send_result(int link);
    bit hit;
    int offset;
    int rel_hop;
    rel_hop = (search_hop[link] - start_hop[link] + 65536) % 65536;
    plan(link, rel_hop, hit, offset);
    @(negedge clk);
    tick_valid = 1'b0;
    cmd_valid = 1'b0;
    result_valid = 1'b1;
    result = '0;
    result.link = LINK_W'(link);
    result.epoch = EPOCH_W'(search_epoch[link]);
    result.hop = HOP_W'(search_hop[link]);
    result.hit = hit;
    result.offset = OFFSET_W'(offset);
    search_waiting[link] = 0;
    model[link].search_result(hit, offset, cycle, stream_ticks[link*NUM_ANTENNAS]);
  endtask

  // Start a link with its boundary a few rounds ahead of its streams
  task automatic start_link(int link, int rounds_ahead, int lag_b, int first_hop, bit [31:0] seed);
    longint boundary_a;
    longint boundary_b;
    boundary_a = stream_count[link*NUM_ANTENNAS] + rounds_ahead;
    boundary_b = (NUM_ANTENNAS == 2) ? stream_count[link*NUM_ANTENNAS+1] + rounds_ahead + lag_b : 0;
    send_cmd(link, CMD_START, boundary_a, boundary_b, first_hop, seed);
  endtask

  // One round: every unpaused stream ticks once, back to back, then a gap for commands and results
  task automatic run_round(int burst_stream);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!stream_paused[s]) begin
        send_tick(s);
        if (s == burst_stream) send_tick(s);
      end
    end
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (search_waiting[k]) search_rounds[k]++;
    end
    idle_cycle();
    idle_cycle();
    idle_cycle();
    idle_cycle();
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (search_waiting[k] && search_rounds[k] >= search_delay[k]) begin
        send_result(k);
      end
    end
    for (int g = 0; g < ROUND_GAP; g++) idle_cycle();
  endtask

  // Scheduler emulation: a link is busy while its search is outstanding
  always_comb begin
    sched_busy = '0;
    for (int k = 0; k < NUM_LINKS; k++) sched_busy[k] = search_waiting[k];
  end

  // Event monitor
  always @(posedge clk) begin
    if (rst_n && event_valid) begin
      automatic int link = int'(event_out.link);
      automatic int count = (event_out.kind == EV_DATA) ? int'(event_num) : 1;
      if (link >= NUM_LINKS) begin
        $error("event for absent link %0d", link);
        errors++;
      end else begin
        if (event_out.kind == EV_SYNC && event_num != 1) begin
          $error("link %0d: sync event with num %0d", link, event_num);
          errors++;
        end
        if (count > max_event_num) max_event_num = count;
        if (event_out.kind == EV_DATA && count > 1 && event_out.symbol == 0)
          late_group_seen[link]++;
        if (event_out.kind == EV_DATA) last_data_epoch[link] = int'(event_out.epoch);
        for (int i = 0; i < count; i++) begin
          window_t w;
          if (model[link].windows.size() == 0) begin
            $error("link %0d: unexpected event kind %0d hop %0d symbol %0d", link, event_out.kind,
                   event_out.hop, int'(event_out.symbol) + i);
            errors++;
            break;
          end
          w = model[link].windows.pop_front();
          if (w.is_data != (event_out.kind == EV_DATA) || w.hop != int'(event_out.hop) ||
              (w.is_data && w.symbol != int'(event_out.symbol) + i) || w.epoch != int'(event_out.epoch)) begin
            $error(
                "link %0d: event kind %0d hop %0d symbol %0d epoch %0d, expected kind %0d hop %0d symbol %0d epoch %0d",
                link, event_out.kind, event_out.hop, int'(event_out.symbol) + i, event_out.epoch,
                w.is_data, w.hop, w.symbol, w.epoch);
            errors++;
          end
          if (cycle - w.due < 3 || cycle - w.due > 100) begin
            $error("link %0d: event %0d cycles after its window closed", link, cycle - w.due);
            errors++;
          end
        end
        // The pool takes the search when the sync window closes
        if (event_out.kind == EV_SYNC) begin
          if (search_waiting[link]) begin
            $error("link %0d: second sync event while a search is outstanding", link);
            errors++;
          end
          search_waiting[link] = 1;
          search_rounds[link] = 0;
          search_hop[link] = int'(event_out.hop);
          search_epoch[link] = int'(event_out.epoch);
        end
      end
    end
  end

  // Run start pulses, one per start, a cycle after it
  always @(posedge clk) begin
    if (rst_n && run_start_valid) begin
      if (int'(run_start_link) >= NUM_LINKS) begin
        $error("run start for absent link %0d", run_start_link);
        errors++;
      end else begin
        starts_seen[run_start_link]++;
        if (starts_seen[run_start_link] != starts_sent[run_start_link]) begin
          $error("link %0d: run start %0d seen after %0d starts", run_start_link,
                 starts_seen[run_start_link], starts_sent[run_start_link]);
          errors++;
        end
      end
    end
  end

  // Retune monitor
  always @(posedge clk) begin
    if (rst_n && retune_valid) begin
      automatic int link = int'(retune_data[LINK_W-1:0]);
      if (link < NUM_LINKS && model[link].retunes.size() != 0) model[link].retunes[0].presented = 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && retune_valid && retune_ready) begin
      automatic blx_retune_t r = blx_retune_t'(retune_data);
      automatic int link = int'(r.link);
      if (record_retune_order) retune_order.push_back(link);
      if (link >= NUM_LINKS || model[link].retunes.size() == 0) begin
        $error("unexpected retune for link %0d", link);
        errors++;
      end else begin
        automatic retune_t e = model[link].retunes.pop_front();
        automatic longint  waited = stream_ticks[link*NUM_ANTENNAS] - e.start_ticks;
        if (waited >= 42) model[link].late_count++;
        else if (waited > 38) model[link].late_unsure = 1;
        if (e.freq != int'(r.freq) || e.hop != int'(r.hop) || r.reserved != 0) begin
          $error("link %0d: retune freq %0d hop %0d, expected freq %0d hop %0d", link, r.freq,
                 r.hop, e.freq, e.hop);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NUM_LINKS; k++) begin
        if (stats[k].retune_late) observed_late[k]++;
        if (stats[k].went_cold) observed_went_cold[k]++;
        if (stats[k].skew_error) observed_skew[k]++;
        if (stats[k].search_hit) observed_hit[k]++;
        if (stats[k].search_miss) observed_miss[k]++;
        if (stats[k].dropped) begin
          $error("link %0d: dropped strobe from the timebase", k);
          errors++;
        end
      end
    end
  end

  // Links past the build's count stay quiet
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = NUM_LINKS; k < MAX_LINKS; k++) begin
        if (regs_apply[k] !== 1'b0 || regs_start[k] !== 1'b0) begin
          $error("link %0d is not in the build, but apply %0b start %0b", k, regs_apply[k],
                 regs_start[k]);
          errors++;
        end
      end
    end
  end

  // Apply strobe and records
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NUM_LINKS; k++) begin
        if (pending_record_check[k]) begin
          automatic apply_t a = pending_record[k];
          pending_record_check[k] = 0;
          if (info_cur[k].valid !== 1'b1 || int'(info_cur[k].hop) != a.hop ||
              int'(info_cur[k].epoch) != a.epoch || int'(info_cur[k].freq) != a.freq ||
              info_cur[k].cold != a.cold || int'(info_cur[k].cold_round) != a.cold_round ||
              info_cur[k].outcome_known !== 1'b0 || longint'(info_cur[k].slot_base_a) != (a.base_a & 64'hFFFF_FFFF) ||
              (NUM_ANTENNAS == 2 && longint'(info_cur[k].slot_base_b) != (a.base_b & 64'hFFFF_FFFF)) ||
              info_cur[k].cfg != cfg_shadow[k]) begin
            $error(
                "link %0d: record after apply hop %0d epoch %0d freq %0d cold %0d round %0d base %0d, expected hop %0d epoch %0d freq %0d cold %0d round %0d base %0d",
                k, info_cur[k].hop, info_cur[k].epoch, info_cur[k].freq, info_cur[k].cold,
                info_cur[k].cold_round, info_cur[k].slot_base_a, a.hop, a.epoch, a.freq, a.cold,
                a.cold_round, a.base_a);
            errors++;
          end
          if (int'(info_prev[k].hop) != a.prev_hop || info_prev[k].outcome_known !== 1'b1 ||
              info_prev[k].acq_miss != a.prev_miss || int'(info_prev[k].epoch) != a.prev_epoch ||
              int'(info_prev[k].offset) != a.prev_offset) begin
            $error(
                "link %0d: previous record hop %0d miss %0d offset %0d, expected hop %0d miss %0d offset %0d",
                k, info_prev[k].hop, info_prev[k].acq_miss, info_prev[k].offset, a.prev_hop,
                a.prev_miss, a.prev_offset);
            errors++;
          end
        end
        if (regs_start[k] && !regs_apply[k]) begin
          $error("link %0d: start flag without an apply strobe", k);
          errors++;
        end
        if (regs_apply[k]) begin
          if (model[k].applies.size() == 0) begin
            // The strobe that follows a start
            if (status[k].running !== 1'b1 || regs_start[k] !== 1'b1) begin
              $error("link %0d: apply strobe without a start or apply point, running %0d start %0d",
                     k, status[k].running, regs_start[k]);
              errors++;
            end
          end else if (model[k].applies[0].tick_cycle + 3 == cycle) begin
            pending_record[k] = model[k].applies.pop_front();
            pending_record_check[k] = 1;
            if (regs_start[k] !== 1'b0) begin
              $error("link %0d: apply point of hop %0d flagged as a start", k, pending_record[k].hop);
              errors++;
            end
          end else if (model[k].applies[0].tick_cycle + 3 < cycle) begin
            $error("link %0d: apply strobe %0d cycles after the apply tick, expected 3", k,
                   cycle - model[k].applies[0].tick_cycle);
            errors++;
            void'(model[k].applies.pop_front());
          end
        end else if (model[k].applies.size() != 0 && model[k].applies[0].tick_cycle + 3 < cycle) begin
          $error("link %0d: no apply strobe 3 cycles after the apply tick", k);
          errors++;
          void'(model[k].applies.pop_front());
        end
      end
    end
  end

  // Phases
  int round = 0;

  task automatic run_rounds(int count, int burst_stream);
    for (int i = 0; i < count; i++) begin
      run_round(burst_stream);
      round++;
    end
  endtask

  task automatic run_until_pos(int link, int rel_hop, longint position);
    int guard = 0;
    while (!((model[link].hop - start_hop[link] + 65536) % 65536 == rel_hop &&
             model[link].link_pos() >= position)) begin
      run_round(-1);
      round++;
      guard++;
      if (guard > 20000)
        $fatal(1, "link %0d never reached hop %0d position %0d", link, rel_hop, position);
    end
  endtask

  task automatic wait_idle(int link);
    int guard = 0;
    while (status[link].idle !== 1'b1) begin
      run_round(-1);
      round++;
      guard++;
      if (guard > 400) begin
        $error("link %0d did not become idle after its stop", link);
        errors++;
        break;
      end
    end
  endtask

  // Ticks of the link's streams that bring its later stream one sample on, the later stream
  // last, followed in the next cycle by a stop. The last tick's sample is accepted two cycles
  // before the stop's write, so its sync close or apply point must still take place.
  task automatic close_then_stop(int link);
    int first;
    int last;
    first = link * NUM_ANTENNAS;
    last = first;
    if (NUM_ANTENNAS == 2) begin
      if (model[link].pos[0] < model[link].pos[1]) first = first + 1;
      else last = last + 1;
      send_tick(first);
    end
    send_tick(last);
    send_cmd(link, CMD_STOP, 0, 0, 0, 0);
  endtask

  // A cold restart some cycles ahead of the apply sample, then that sample and a stop right
  // after it. The apply point made in the stop's tail must take the cold restart.
  task automatic cold_close_then_stop(int link, int lead);
    send_cmd(link, CMD_COLD, 0, 0, 0, 0);
    repeat (lead) idle_cycle();
    close_then_stop(link);
  endtask

  task automatic check_status_after_stop(int link, string what);
    if (status[link].epoch != EPOCH_W'(model[link].epoch) ||
        status[link].cold !== model[link].cold_mode ||
        status[link].locked !== (model[link].last_hit && !model[link].cold_mode) ||
        int'(status[link].hop) != model[link].hop) begin
      $error("link %0d, %s: status hop %0d epoch %0d cold %0d locked %0d, expected hop %0d epoch %0d cold %0d locked %0d",
             link, what, status[link].hop, status[link].epoch, status[link].cold,
             status[link].locked, model[link].hop, model[link].epoch, model[link].cold_mode,
             model[link].last_hit && !model[link].cold_mode);
      errors++;
    end
  endtask

  function automatic longint model_apply_pos(int link);
    longint position;
    position = model[link].known ? 639 + model[link].offset : 655;
    if (model[link].slot_len - 1 > position) position = model[link].slot_len - 1;
    return position;
  endfunction

  task automatic check_retune_rotation();
    int wraps = 0;
    for (int i = 1; i < retune_order.size(); i++) begin
      if (retune_order[i] <= retune_order[i-1]) wraps++;
    end
    if (retune_order.size() < 6 || wraps > 1) begin
      $error("retunes not sent in rotating order: %p", retune_order);
      errors++;
    end
  endtask

  initial begin
    bit [31:0] seeds[4];
    done = 1'b0;
    passed = 1'b0;
    seeds[0] = 32'd0;
    seeds[1] = 32'h1234_5678;
    seeds[2] = 32'hFFFF_FFFF;
    seeds[3] = 32'hACE1_0001;

    init_busy = 1'b1;
    tick_valid = 1'b0;
    cmd_valid = 1'b0;
    result_valid = 1'b0;
    tick = '0;
    cmd = '0;
    result = '0;
    retune_ready = 1'b1;
    for (int k = 0; k < MAX_LINKS; k++) begin
      cfg_shadow[k] = '0;
      cfg_shadow[k].mod16 = k[0];
      cfg_shadow[k].gain_a = GAIN_W'(256 + k);
      cfg_shadow[k].miss_limit = (k == 5) ? 4'd2 : 4'd0;
    end
    for (int k = 0; k < NUM_LINKS; k++) begin
      model[k] = new(k);
      search_waiting[k] = 0;
      search_delay[k] = 3;
      start_hop[k] = 0;
      pending_record_check[k] = 0;
      starts_sent[k] = 0;
      starts_seen[k] = 0;
      last_data_epoch[k] = -1;
    end
    search_delay[3] = 150;
    search_delay[6] = 60;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_count[s]  = longint'(s) * 1000 + 77;
      stream_ticks[s]  = 0;
      stream_paused[s] = 0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Ticks during the context clear are ignored
    send_tick(0);
    stream_count[0]--;
    idle_cycle();
    init_busy = 1'b0;
    idle_cycle();

    // Start every link except the rotation group, first retunes flow freely
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (NUM_ANTENNAS == 1 && k >= 8 && k < 16) continue;
      if (k >= 16 || (NUM_ANTENNAS == 2 && k >= 12)) begin
        // Aligned group: every sync window closes in the same round
        start_link(k, 6, (NUM_ANTENNAS == 2) ? (k % 3) : 0, 100 * k, seeds[k%4] + 32'(k));
      end else begin
        start_link(k, 4 + 3 * k, (NUM_ANTENNAS == 2) ? (k % 5) : 0, 65530 + k,
                   seeds[k%4] ^ 32'(k << 8));
      end
    end
    run_rounds(2, -1);

    // Rotation group: requests pile up behind a stalled stream
    if (NUM_ANTENNAS == 1) begin
      @(negedge clk);
      retune_ready = 1'b0;
      for (int k = 8; k < 16; k++) begin
        start_link(k, 20, 0, 7 * k, seeds[k%4] + 32'(3 * k));
      end
      run_rounds(3, -1);
      record_retune_order = 1;
      @(negedge clk);
      retune_ready = 1'b1;
      run_rounds(1, -1);
      record_retune_order = 0;
      check_retune_rotation();
    end

    // Offsets, late outcomes, drift and misses over several hops, with same-link bursts
    run_until_pos(6, 0, 300);
    send_cmd(6, CMD_COLD, 0, 0, 0, 0);
    run_rounds(1, 1);
    run_until_pos(6, 2, 115);
    send_cmd(6, CMD_STOP, 0, 0, 0, 0);
    run_rounds(1, 1);
    if (status[6].epoch != EPOCH_W'(model[6].epoch) || status[6].running !== 1'b0) begin
      $error("link 6: status after stop epoch %0d running %0d, expected epoch %0d",
             status[6].epoch, status[6].running, model[6].epoch);
      errors++;
    end
    wait_idle(6);
    same_cycle_start_link = 6;
    same_cycle_start_hop  = 4000;
    run_rounds(1, -1);
    if (status[6].epoch != EPOCH_W'(model[6].epoch) || status[6].idle !== 1'b0) begin
      $error("link 6: status after restart epoch %0d idle %0d", status[6].epoch, status[6].idle);
      errors++;
    end

    // A late retune: the stream stalls across the apply point of the rotation group
    if (NUM_ANTENNAS == 1) begin
      run_until_pos(8, (model[8].hop - start_hop[8] + 65536) % 65536 + 1, 630);
      @(negedge clk);
      retune_ready = 1'b0;
      run_rounds(60, -1);
      @(negedge clk);
      retune_ready = 1'b1;
    end else begin
      // Skew: antenna B of link 3 stalls for 12 samples
      run_until_pos(3, (model[3].hop - start_hop[3] + 65536) % 65536 + 1, 300);
      stream_paused[7] = 1;
      run_rounds(12, -1);
      stream_paused[7] = 0;
      run_rounds(2, -1);
      if (status[3].skew_error !== 1'b1 || status[3].running !== 1'b0) begin
        $error("link 3: no skew error after antenna B stalled");
        errors++;
      end
      wait_idle(3);
      start_link(3, 8, 1, 9000, 32'h5EED_0003);
      run_rounds(2, -1);
      if (status[3].skew_error !== 1'b0) begin
        $error("link 3: skew error not cleared by the restart");
        errors++;
      end
    end

    run_until_pos(5, 7, 200);

    // Restarts that bring the epoch back to that of the link's last data event. The new run's
    // events start again at its own first hop, which the checker must take as a new run.
    begin
      int link;
      int pairs;
      int old_epoch;
      link = 2;
      run_until_pos(link, (model[link].hop - start_hop[link] + 65536) % 65536 + 1, 300);
      send_cmd(link, CMD_STOP, 0, 0, 0, 0);
      wait_idle(link);
      old_epoch = last_data_epoch[link];
      pairs = 0;
      while ((model[link].epoch + 1) % 16 != last_data_epoch[link]) begin
        start_link(link, 40, 1, 700, 32'h0BAD_5EED);
        repeat (20) idle_cycle();
        send_cmd(link, CMD_STOP, 0, 0, 0, 0);
        wait_idle(link);
        pairs++;
      end
      start_link(link, 6, 1, 700, 32'h0BAD_5EED);
      if (pairs != 7 || model[link].rec_epoch != old_epoch) begin
        $error("link %0d: restart after %0d start and stop pairs at epoch %0d, last data epoch %0d",
               link, pairs, model[link].rec_epoch, old_epoch);
        errors++;
      end
      run_until_pos(link, 1, 300);
    end

    // A stop written two cycles after the sample that closes the sync window still has the
    // window searched, and one after an apply sample still has the apply point
    begin
      int link;
      link = 4;
      run_until_pos(link, (model[link].hop - start_hop[link] + 65536) % 65536 + 1, 94);
      close_then_stop(link);
      wait_idle(link);
      if (model[link].known !== 1'b1 || info_cur[link].outcome_known !== 1'b1) begin
        $error("link %0d: sync window closed before the stop was not searched", link);
        errors++;
      end
      start_link(link, 6, 2, 1200, 32'h0DD_F00D);
      run_until_pos(link, 0, 400);
      run_until_pos(link, 0, model_apply_pos(link) - 1);
      close_then_stop(link);
      wait_idle(link);
      if ((model[link].hop - start_hop[link] + 65536) % 65536 != 1 ||
          int'(info_cur[link].hop) != model[link].hop) begin
        $error("link %0d: apply point before the stop missed, hop %0d", link, info_cur[link].hop);
        errors++;
      end
    end

    // A warm link with a cold restart pending, stopped right after its apply sample: the new hop
    // is cold with the cold restart's epoch, and the stop steps the epoch once more
    begin
      int link;
      int leads[2];
      link = 4;
      leads = '{3, 14};
      foreach (leads[i]) begin
        int epoch_before;
        start_link(link, 6, 1, 1400 + 100 * i, 32'h0C01_D000 + 32'(i));
        run_until_pos(link, 1, 400);
        run_until_pos(link, 1, model_apply_pos(link) - 1);
        if (model[link].cold_mode || !model[link].last_hit) begin
          $error("link %0d: not warm and locked before the cold restart", link);
          errors++;
        end
        epoch_before = model[link].epoch;
        cold_close_then_stop(link, leads[i]);
        wait_idle(link);
        if (model[link].epoch != (epoch_before + 2) % 16 || !model[link].rec_cold ||
            model[link].rec_epoch != (epoch_before + 1) % 16) begin
          $error("model: link %0d cold restart before the stop not taken", link);
          errors++;
        end
        if (info_cur[link].cold !== 1'b1 || int'(info_cur[link].epoch) != model[link].rec_epoch) begin
          $error("link %0d: hop %0d after the stop has cold %0d epoch %0d, expected cold with epoch %0d",
                 link, info_cur[link].hop, info_cur[link].cold, info_cur[link].epoch,
                 model[link].rec_epoch);
          errors++;
        end
        check_status_after_stop(link, $sformatf("cold restart %0d cycles ahead", leads[i]));
      end
    end


    // Stall the retune stream over a whole slot, so waiting requests are replaced
    @(negedge clk);
    retune_ready = 1'b0;
    run_rounds(1300, -1);
    @(negedge clk);
    retune_ready = 1'b1;
    run_rounds(50, -1);

    // Drain
    for (int i = 0; i < 200; i++) idle_cycle();

    // Totals
    for (int k = 0; k < NUM_LINKS; k++) begin
      if (model[k].windows.size() != 0) begin
        $error("link %0d: %0d window events never arrived, first hop %0d symbol %0d", k,
               model[k].windows.size(), model[k].windows[0].hop, model[k].windows[0].symbol);
        errors++;
      end
      if (model[k].retunes.size() != 0) begin
        $error("link %0d: %0d retunes never sent", k, model[k].retunes.size());
        errors++;
      end
      if (observed_went_cold[k] != model[k].went_cold_count) begin
        $error("link %0d: %0d went-cold strobes, expected %0d", k, observed_went_cold[k],
               model[k].went_cold_count);
        errors++;
      end
      if (observed_skew[k] != model[k].skew_count) begin
        $error("link %0d: %0d skew strobes, expected %0d", k, observed_skew[k],
               model[k].skew_count);
        errors++;
      end
      if (observed_hit[k] != model[k].hit_count || observed_miss[k] != model[k].miss_result_count) begin
        $error("link %0d: hit/miss strobes %0d/%0d, expected %0d/%0d", k, observed_hit[k],
               observed_miss[k], model[k].hit_count, model[k].miss_result_count);
        errors++;
      end
      if (!model[k].late_unsure && observed_late[k] != model[k].late_count) begin
        $error("link %0d: %0d late retunes, expected %0d", k, observed_late[k],
               model[k].late_count);
        errors++;
      end
      if (status[k].locked != (model[k].last_hit && !model[k].cold_mode) ||
          status[k].cold != model[k].cold_mode) begin
        $error("link %0d: status locked %0d cold %0d, expected %0d %0d", k, status[k].locked,
               status[k].cold, model[k].last_hit && !model[k].cold_mode, model[k].cold_mode);
        errors++;
      end
    end

    for (int k = 0; k < NUM_LINKS; k++) begin
      if (starts_seen[k] != starts_sent[k]) begin
        $error("link %0d: %0d run start pulses for %0d starts", k, starts_seen[k], starts_sent[k]);
        errors++;
      end
    end

    // Directed expectations on the scenario itself
    if (late_group_seen[3] == 0) begin
      $error("link 3: late outcome never closed several data symbols in one event");
      errors++;
    end
    if (model[5].went_cold_count == 0) begin
      $error("link 5 never went cold");
      errors++;
    end
    total_replaced = 0;
    for (int k = 0; k < NUM_LINKS; k++) total_replaced += model[k].replaced_count;
    if (total_replaced < NUM_LINKS / 2) begin
      $error("no retune was replaced in the stalled slot");
      errors++;
    end
    if (NUM_ANTENNAS == 1 && observed_late[8] == 0) begin
      $error("no late retune in the stalled phase");
      errors++;
    end
    if (NUM_ANTENNAS == 2 && observed_skew[3] == 0) begin
      $error("no skew strobe for link 3");
      errors++;
    end
    if ((model[5].hop - start_hop[5] + 65536) % 65536 < 7) begin
      $error("scenario too short for the cold rounds of link 5");
      errors++;
    end

    $display("%0d antenna build: largest data event %0d symbols, %0d retunes replaced",
             NUM_ANTENNAS, max_event_num, total_replaced);
    passed = (errors == 0);
    if (errors != 0) $error("%0d antenna build: %0d errors", NUM_ANTENNAS, errors);
    done = 1'b1;
  end

endmodule
