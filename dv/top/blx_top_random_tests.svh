// Random regression over every link of the build

// The draws below give each action its share through a roll alone and decide in post_randomize.
// Under Verilator a constraint of the form x == (roll < pct ? a : b) did not keep those shares,
// and left near landings and early cold restarts out altogether.

// What a link does in one hop, besides receiving it
class blx_hop_plan;
  rand int settings_roll;
  rand int cold_roll;
  rand int stop_roll;
  rand int probe_roll;
  bit change_settings;
  bit cold;
  bit stop;
  bit start_probe;

  int settings_pct = 50;
  int cold_pct = 15;
  int stop_pct = 8;
  int probe_pct = 15;
  bit stop_allowed;

  constraint c_rolls {
    settings_roll inside {[0 : 99]};
    cold_roll inside {[0 : 99]};
    stop_roll inside {[0 : 99]};
    probe_roll inside {[0 : 99]};
  }

  function void post_randomize();
    change_settings = settings_roll < settings_pct;
    cold = cold_roll < cold_pct;
    stop = stop_allowed && stop_roll < stop_pct;
    start_probe = probe_roll < probe_pct;
  endfunction
endclass

// Whether a link carries a signal or noise alone
class blx_link_role;
  rand int roll;
  bit silent;
  bit silent_allowed = 1;
  int silent_pct = 20;

  constraint c_role {roll inside {[0 : 99]};}

  function void post_randomize();
    silent = silent_allowed && roll < silent_pct;
  endfunction
endclass

// Where a command lands in a hop: near the apply point in near_pct percent of the draws, where
// that fits between first and last, and anywhere between them otherwise. A near landing is aimed
// at a cycle around the apply strobe in aim_pct percent of them, because a position is 64 or more
// cycles long and the strobe's edges are single cycles, and lies within two positions of the
// apply point in the rest.
class blx_apply_landing;
  rand int near_roll;
  rand int aim_roll;
  rand int near_offset;
  rand int free_position;
  rand int strobe_offset;
  int first;
  int last;
  int apply_pos;
  int near_pct;
  int aim_pct = 50;
  int position;
  bit aimed;

  constraint c_draw {
    near_roll inside {[0 : 99]};
    aim_roll inside {[0 : 99]};
    near_offset inside {[-2 : 2]};
    free_position inside {[first : last]};
    strobe_offset inside {[-9 : 3]};
  }

  function void post_randomize();
    int near_position;
    aimed = 0;
    near_position = apply_pos + near_offset;
    position = free_position;
    if (near_roll < near_pct && apply_pos >= first && apply_pos <= last && aim_roll < aim_pct) begin
      position = apply_pos;
      aimed = 1;
    end else if (near_roll < near_pct && near_position >= first && near_position <= last) begin
      position = near_position;
    end
  endfunction

  // Draws a landing between first and last
  function int draw(int first, int last);
    this.first = first;
    this.last  = last;
    if (!randomize()) $fatal(1, "no landing between %0d and %0d", first, last);
    return position;
  endfunction
endclass

// One action of a link in a hop, with its landing
typedef struct {
  int position;
  int kind;
  bit aimed;
  int strobe_offset;
} blx_hop_action_t;

// One stream pair fed too fast for part of a hop, and one output stall long enough to drop
class blx_overload_plan;
  rand int link_index;
  rand int overfeed_hop;
  rand int overfeed_pos;
  rand int overfeed_samples;
  rand int overfeed_period;
  rand int stall_hop;
  rand int stall_pos;
  rand int stall_cycles;
  int num_links;
  int hops;

  // A stall of 12,000 cycles outlasts a window's 110 samples in the sample buffer at any rate
  // the test uses, so it always drops
  constraint c_overfeed {
    link_index inside {[0 : num_links - 1]};
    overfeed_hop inside {[1 : hops - 2]};
    overfeed_pos inside {[100 : 400]};
    overfeed_samples inside {[150 : 470]};
    overfeed_period inside {[2 : 4]};
  }
  constraint c_stall {
    stall_hop inside {[1 : hops - 2]};
    stall_hop != overfeed_hop;
    stall_pos inside {[100 : 500]};
    stall_cycles inside {[12000 : 16000]};
  }
endclass

class blx_random_test extends blx_load_test;
  localparam int LAST_POSITION = NOMINAL_SLOT_LEN + 2 * MAX_OFFSET;
  // A write's handshake comes 1 to 4 cycles after the test hands it to the driver, and the
  // cold restart's command pulse one cycle after that
  localparam int ISSUE_LEAD = 3;
  // STATUS may show an apply point's epoch a few cycles after its strobe
  localparam int STATUS_MARGIN = 3;
  localparam int LATE_MARGIN = 5;
  localparam int ACTION_SETTINGS = 0;
  localparam int ACTION_COLD = 1;
  localparam int ACTION_PROBE = 2;
  localparam int ACTION_STOP = 3;

  int overfed;
  int dropped_before[MAX_LINKS];
  int stops;
  int colds;
  int writes;
  int probes;
  int epoch_checks;
  int commands[MAX_LINKS];
  int undecided_epochs;
  int double_epochs;
  // The hop whose apply point takes the link's last cold restart, -1 when none is pending in
  // this session. A restart that was still pending at a stop may or may not be taken at the first
  // apply point of the next session, which the timebase section leaves open, so it is unsure.
  int cold_hop[MAX_LINKS];
  bit cold_sure[MAX_LINKS];

  function new(blx_env env);
    super.new(env);
    foreach (cold_hop[i]) cold_hop[i] = -1;
  endfunction

  // Apply point of a hop as far as it is known, from the receiver's offset
  function int apply_estimate(int link, int hop_index);
    blx_tx_hop hop;
    int offset;
    hop = tx(link).hops[hop_index];
    offset = tx(link).receiver_offset(hop);
    return (hop.slot.length - 1 > 639 + offset) ? hop.slot.length - 1 : 639 + offset;
  endfunction

  task test_random();
    blx_overload_plan overload;
    int finished;
    int dropped;

    bring_up();
    env.scoreboard.signs_per_run = 1;

    // Backpressure, with stalls in some spans
    env.llr.ready_pattern.pct_min = 40;
    env.llr.ready_pattern.pct_max = 100;
    env.llr.ready_pattern.stall_pct = 10;
    env.llr.ready_pattern.stall_min = 200;
    env.llr.ready_pattern.stall_max = 3000;
    env.rf.ready_pattern.pct_min = 30;
    env.rf.ready_pattern.pct_max = 100;
    env.rf.ready_pattern.stall_pct = 10;
    env.rf.ready_pattern.stall_min = 500;
    env.rf.ready_pattern.stall_max = 4000;

    overload = new();
    overload.num_links = cfg.run_links.size();
    overload.hops = cfg.hops;
    if (!overload.randomize()) $fatal(1, "no overload plan");
    overfed = cfg.run_links[overload.link_index];

    // Roles and first settings
    foreach (cfg.run_links[i]) begin
      int link;
      blx_link_role role;
      link = cfg.run_links[i];
      role = new();
      role.silent_allowed = link != overfed;
      if (!role.randomize()) $fatal(1, "no role for link %0d", link);
      env.links[link].drops_allowed = 1 << 20;
      if (role.silent) begin
        env.links[link].silent = 1;
        env.links[link].expect_misses = 1;
        env.links[link].check_signs = 0;
      end
      write_shadow(link, draw_settings(link));
    end

    foreach (cfg.run_links[i]) begin
      if (!start_draw.randomize() with {delay_cycles <= 3000;}) $fatal(1, "no start delay");
      env.wait_cycles(start_draw.delay_cycles);
      start_link(cfg.run_links[i], cfg.hops);
    end

    finished = 0;
    foreach (cfg.run_links[i]) begin
      automatic int link = cfg.run_links[i];
      fork
        begin
          run_link(link);
          finished++;
        end
      join_none
    end
    fork
      overfeed(overload);
      long_stall(overload);
    join_none
    while (finished < cfg.run_links.size()) env.wait_cycles(1);
    env.drain(6000);

    dropped = 0;
    foreach (cfg.run_links[i]) dropped += env.scoreboard.score[cfg.run_links[i]].dropped;
    check_counters();
    $display(
        "[test] random: %0d links, %0d settings writes, %0d cold restarts, %0d stops, %0d refused starts, %0d epoch checks (%0d of two steps, %0d undecided)",
        cfg.run_links.size(), writes, colds, stops, probes, epoch_checks, double_epochs,
        undecided_epochs);
    $display("[test] random: %0d symbols dropped in the last sessions, link %0d overfed", dropped,
             overfed);
    if (dropped == 0) fail("the long output stall dropped no symbol");
  endtask

  // Every group of settings drawn anew
  function blx_link_cfg_t draw_settings(int link);
    blx_link_settings draw;
    draw = new();
    draw.follow(tx(link).cfg_shadow);
    draw.keep_mod = 0;
    draw.keep_smoothing = 0;
    draw.keep_acq = 0;
    draw.keep_gains = 0;
    if (!draw.randomize()) $fatal(1, "no settings for link %0d", link);
    return draw.value();
  endfunction

  // One link's hops, with its actions of each hop in position order
  task run_link(int link);
    blx_hop_plan plan;
    blx_apply_landing where;
    bit stopped_once;
    int hop_index;
    plan = new();
    where = new();
    where.near_pct = 30;
    stopped_once = 0;
    hop_index = 0;
    while (hop_index < tx(link).hops_planned - 1) begin
      int apply;
      blx_hop_action_t actions[$];
      bit restarted;
      plan.stop_allowed = !stopped_once && link != overfed && hop_index >= 1 &&
          hop_index < tx(link).hops_planned - 2;
      if (!plan.randomize()) $fatal(1, "no plan for link %0d", link);
      env.wait_position(link, hop_index, 200);
      apply = apply_estimate(link, hop_index);
      where.apply_pos = apply;

      // Settings writes and cold restarts land around the apply point, the rest inside the hop
      if (plan.change_settings) add_action(actions, where, 210, LAST_POSITION, ACTION_SETTINGS);
      if (plan.cold) add_action(actions, where, 210, LAST_POSITION, ACTION_COLD);
      if (plan.start_probe) add_action(actions, where, 210, 600, ACTION_PROBE);
      if (plan.stop) add_action(actions, where, 210, 600, ACTION_STOP);

      // A stop ends the session, and what the plan had after it is dropped
      restarted = 0;
      while (actions.size() > 0 && !restarted) begin
        int first;
        longint aim;
        first = 0;
        foreach (actions[i]) if (actions[i].position < actions[first].position) first = i;
        aim = -1;
        if (actions[first].aimed) aim_cycle(link, hop_index, apply, actions[first].strobe_offset, aim);
        else env.wait_position(link, hop_index, actions[first].position);
        case (actions[first].kind)
          ACTION_SETTINGS: begin
            while (env.cycle < aim) env.wait_cycles(1);
            write_shadow(link, draw_settings(link));
            writes++;
          end
          ACTION_COLD: cold_with_epoch(link, aim);
          ACTION_PROBE: begin
            expect_start_refused(link, "while it runs");
            probes++;
          end
          default: begin
            stop_and_restart(link);
            stopped_once = 1;
            restarted = 1;
          end
        endcase
        actions.delete(first);
      end
      hop_index = restarted ? 0 : hop_index + 1;
    end
  endtask

  function void add_action(ref blx_hop_action_t actions[$], input blx_apply_landing where,
                           input int first, input int last, input int kind);
    blx_hop_action_t action;
    action.position = where.draw(first, last);
    action.kind = kind;
    action.aimed = where.aimed;
    action.strobe_offset = where.strobe_offset;
    actions.push_back(action);
  endfunction

  // Cycle to hand a write to the driver so that it lands about strobe_offset cycles from the apply
  // strobe of the hop, predicted from the sample before the apply sample and the stream's period
  task aim_cycle(int link, int hop_index, int apply, int strobe_offset, output longint aim);
    blx_tx_hop hop;
    longint previous;
    hop = tx(link).hops[hop_index];
    env.wait_position(link, hop_index, apply - 1);
    previous = env.scoreboard.reach_cycle(tx(link), hop, apply - 1);
    while (previous < 0) begin
      env.wait_cycles(1);
      previous = env.scoreboard.reach_cycle(tx(link), hop, apply - 1);
    end
    aim = previous + env.samples.period[tx(link).stream(0)] + 5 + strobe_offset - ISSUE_LEAD;
  endtask

  // A stop inside the hop, the link's last windows out, idle, and a start of a new session that
  // makes up the hops left
  task stop_and_restart(int link);
    blx_command_hook hook;
    longint strobe;
    int left;
    left = cfg.hops - tx(link).hops.size() + 1;
    if (left < 2) left = 2;
    commands[link]++;
    issue_command(link, CMD_STOP, hook);
    $display("[test] link %0d stopped at count %0d", link, tx(link).stop_count);
    stops++;

    // A cold restart whose apply strobe had not clearly passed before the stop is unsure
    if (cold_hop[link] >= 0) begin
      strobe = env.strobe_cycle(tx(link), cold_hop[link]);
      cold_sure[link] = 0;
      cold_hop[link] = (strobe >= 0 && strobe + STATUS_MARGIN < hook.write_cycle) ? -1 : 1;
    end

    wait_idle(link);
    finish_session(link);
    dropped_before[link] += env.scoreboard.score[link].dropped;
    start_link(link, left);
  endtask

  // A cold restart, after which this session's hops may miss or lock to a wrong subcarrier. The
  // epoch in STATUS steps at the apply point after the command pulse, once for every restart
  // before it, which is checked beside the link's later actions unless another command comes
  // first. The STATUS read before the restart may come before the apply point of an earlier
  // restart, which then steps the epoch too.
  task cold_with_epoch(int link, longint aim);
    bit [AXIL_DATA_W-1:0] epoch_word;
    bit [1:0] resp;
    longint read_cycle;
    blx_command_hook hook;
    longint applied;
    longint earlier;
    int target;
    int issued;
    int steps;
    bit decided;
    env.axil.read_at(regs.link_reg(link, regs.STATUS), epoch_word, resp, read_cycle);
    check_resp(resp, "STATUS read");
    while (env.cycle < aim) env.wait_cycles(1);
    issue_command(link, CMD_COLD, hook);
    colds++;
    commands[link]++;
    issued = commands[link];
    env.links[link].expect_misses = 1;
    env.links[link].check_signs = 0;

    // Taken at the first apply point whose apply sample came 3 cycles before the write cycle or
    // later, which is the first strobe after the command pulse
    target = tx(link).hops.size() - 1;
    applied = env.strobe_cycle(tx(link), target);
    if (target == 0 || (applied >= 0 && applied <= hook.write_cycle + 1)) target++;

    // Steps between the STATUS read and the check
    steps = 1;
    decided = 1;
    earlier = -1;
    if (cold_hop[link] >= 0 && cold_hop[link] < target) begin
      earlier = env.strobe_cycle(tx(link), cold_hop[link]);
      if (earlier >= read_cycle - STATUS_MARGIN && earlier <= read_cycle + STATUS_MARGIN) begin
        decided = 0;
      end else if (earlier < 0 || earlier > read_cycle) begin
        steps = 2;
        decided = cold_sure[link];
      end
    end
    cold_hop[link] = target;
    cold_sure[link] = 1;
    if (target >= tx(link).hops_planned) return;
    if (!decided) begin
      undecided_epochs++;
      return;
    end
    if (steps == 2) begin
      double_epochs++;
      $display("[test] link %0d: cold restart in cycle %0d follows one whose apply point came after the STATUS read in cycle %0d",
               link, hook.write_cycle, read_cycle);
    end
    fork
      check_epoch(link, target, issued, epoch_word[11:8], 4'(steps), $sformatf(
                  "STATUS read in cycle %0d, write cycle %0d, earlier restart's strobe in cycle %0d",
                  read_cycle, hook.write_cycle, earlier));
    join_none
  endtask

  task check_epoch(int link, int target, int issued, bit [3:0] epoch_before, bit [3:0] steps,
                   string detail);
    bit [AXIL_DATA_W-1:0] after;
    env.wait_position(link, target, 120);
    if (commands[link] != issued || tx(link).stopped) return;
    read_word(regs.link_reg(link, regs.STATUS), after, "STATUS read");
    if (commands[link] != issued) return;
    epoch_checks++;
    if (after[11:8] != epoch_before + steps)
      fail($sformatf(
           "link %0d: epoch %0d before the cold restart, %0d expected and %0d seen in hop %0d, whose strobe came in cycle %0d (%s)",
           link,
           epoch_before,
           epoch_before + steps,
           after[11:8],
           tx(link).hops[target].slot.hop,
           env.strobe_cycle(tx(link), target),
           detail
           ));
  endtask

  task overfeed(blx_overload_plan plan);
    int link;
    int saved;
    link = overfed;
    env.wait_position(link, plan.overfeed_hop, plan.overfeed_pos);
    saved = env.samples.period[tx(link).stream(0)];
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
      env.samples.set_period(tx(link).stream(antenna), plan.overfeed_period);
    env.wait_position(link, plan.overfeed_hop, plan.overfeed_pos + plan.overfeed_samples);
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++)
      env.samples.set_period(tx(link).stream(antenna), saved);
    $display("[test] link %0d fed at %0d cycles a sample from position %0d to %0d of hop %0d",
             link, plan.overfeed_period, plan.overfeed_pos,
             plan.overfeed_pos + plan.overfeed_samples, plan.overfeed_hop);
  endtask

  task long_stall(blx_overload_plan plan);
    env.wait_position(overfed, plan.stall_hop, plan.stall_pos);
    env.llr.ready_pattern.stall_now(plan.stall_cycles, plan.stall_cycles);
    $display("[test] LLR output stalled for %0d cycles", plan.stall_cycles);
  endtask

  // Retunes of the session that waited for 40 samples of antenna A, counting only samples accepted
  // after the apply strobe and at least LATE_MARGIN cycles before the TREADY handshake. The block
  // sees a sample through its tick, which reaches the link 3 cycles after acceptance, so one
  // accepted just before the handshake may not have counted yet. The RF model's own count takes
  // every sample after the apply sample up to the handshake cycle, and can be one higher.
  function int clearly_late(int link, bit report);
    int late;
    late = 0;
    for (int i = 1; i < tx(link).hops.size(); i++) begin
      blx_tx_hop hop;
      longint strobe;
      longint accepted;
      int counted;
      hop = tx(link).hops[i];
      strobe = env.strobe_cycle(tx(link), i);
      if (!hop.accepted || hop.pending_count < 0 || strobe < 0) continue;
      counted = 0;
      for (longint count = hop.pending_count + 1; count <= hop.accept_count; count++) begin
        accepted = env.samples.cycle_of(tx(link).stream(0), COUNT_W'(count));
        if (accepted < 0 || accepted > hop.accept_cycle - LATE_MARGIN) break;
        if (accepted > strobe) counted++;
      end
      if (counted >= RETUNE_LATE_SAMPLES) late++;
      if (hop.late && report)
        $display("[test] link %0d hop %0d: retune shown %0d and taken %0d cycles after the apply strobe, its 40th sample accepted after %0d, %0d samples counted%s",
                 link, hop.slot.hop, hop.request_cycle - strobe, hop.accept_cycle - strobe,
                 env.samples.cycle_of(tx(link).stream(0), COUNT_W'(
                 hop.pending_count + RETUNE_LATE_SAMPLES)) - strobe, counted,
                 (counted < RETUNE_LATE_SAMPLES) ? ", left undecided" : "");
    end
    return late;
  endfunction

  // Drop counts and interrupt causes against the packets. Interrupt status outlives a start.
  task check_counters();
    foreach (cfg.run_links[i]) begin
      int link;
      bit [AXIL_DATA_W-1:0] word;
      int late;
      link = cfg.run_links[i];
      read_word(regs.link_reg(link, regs.EVENT_COUNT), word, "EVENT_COUNT read");
      if (int'(word[15:0]) != env.scoreboard.score[link].dropped)
        fail($sformatf(
             "link %0d: EVENT_COUNT shows %0d dropped symbols, %0d came out",
             link,
             word[15:0],
             env.scoreboard.score[link].dropped
             ));
      late = int'(word[31:16]);
      if (late < clearly_late(link, 1))
        fail($sformatf(
             "link %0d: EVENT_COUNT shows %0d late retunes, the RF model saw %0d, %0d of them clearly late",
             link,
             late,
             env.rf.late_count[link],
             clearly_late(link, 0)
             ));
      read_word(regs.link_reg(link, regs.IRQ_STATUS), word, "IRQ_STATUS read");
      if (word[regs.IRQ_DROPPED] != (env.scoreboard.score[link].dropped + dropped_before[link] > 0))
        fail($sformatf(
             "link %0d: IRQ_STATUS %h with %0d dropped symbols",
             link,
             word,
             env.scoreboard.score[link].dropped + dropped_before[link]
             ));
    end
  endtask
endclass
