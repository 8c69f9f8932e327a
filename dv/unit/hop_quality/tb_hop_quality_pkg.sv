// Stimulus of the hop quality test: settings, per-link scenes and hop ends
package tb_hop_quality_pkg;
  import blx_pkg::*;
  import blx_hopset_pkg::*;
  import blx_ref_pkg::*;
  import tb_hop_set_pkg::*;

  localparam int CEILING = 65535;
  localparam int MAX_SYMBOL_ERROR = 65535;

  function automatic blx_hop_quality_cfg_t to_port_cfg(blx_ref_quality_cfg_t cfg);
    blx_hop_quality_cfg_t port;
    port.quality_en   = cfg.quality_en;
    port.score_shift  = SCORE_SHIFT_W'(cfg.score_shift);
    port.bad_level    = SCORE_W'(cfg.bad_level);
    port.good_level   = SCORE_W'(cfg.good_level);
    port.margin       = SCORE_W'(cfg.margin);
    port.hold_time    = HOLD_W'(cfg.hold_time);
    port.return_score = SCORE_W'(cfg.return_score);
    return port;
  endfunction

  function automatic blx_hop_end_t to_port_hop_end(blx_ref_hop_end_t hop);
    blx_hop_end_t port;
    port.link        = LINK_W'(hop.link);
    port.freq        = FREQ_W'(hop.freq);
    port.set         = hop.set;
    port.cfg         = to_port_cfg(hop.cfg);
    port.err_sum     = ERR_SUM_W'(hop.err_sum);
    port.clean_count = SYMBOL_COUNT_W'(hop.clean_count);
    port.burst_count = SYMBOL_COUNT_W'(hop.burst_count);
    port.acq_miss    = hop.acq_miss;
    port.quiet       = hop.quiet;
    port.warm        = hop.warm;
    return port;
  endfunction

  // The register reset values of the proposed registers, with the update enabled
  function automatic blx_ref_quality_cfg_t reset_cfg();
    blx_ref_quality_cfg_t cfg;
    cfg.quality_en   = 1'b1;
    cfg.score_shift  = 5;
    cfg.bad_level    = 'h8000;
    cfg.good_level   = 'h4000;
    cfg.margin       = 'h5000;
    cfg.hold_time    = 'h0E10;
    cfg.return_score = 'h2000;
    return cfg;
  endfunction

  // Settings of a hop, mostly in the ranges a link would use
  // Each field is drawn as a roll and a value, and chosen in post_randomize, because Verilator's
  // solver does not draw dist weights.
  class tb_quality_settings;
    rand int enable_roll;
    rand int shift_roll;
    rand int level_roll;
    rand int hold_roll;
    rand int small_shift;
    rand int any_shift;
    rand int usual_bad;
    rand int any_bad;
    rand int good_fraction;
    rand int usual_margin;
    rand int any_margin;
    rand int usual_return;
    rand int any_return;
    rand int short_hold;
    rand int long_hold;
    blx_ref_quality_cfg_t value;

    constraint rolls {
      enable_roll inside {[0 : 19]};
      shift_roll inside {[0 : 9]};
      level_roll inside {[0 : 9]};
      hold_roll inside {[0 : 8]};
    }
    constraint ranges {
      small_shift inside {[0 : 4]};
      any_shift inside {[0 : 15]};
      usual_bad inside {[16'h2000 : 16'hC000]};
      any_bad inside {[0 : 16'hFFFF]};
      good_fraction inside {[0 : 16]};
      usual_margin inside {[0 : 16'h4000]};
      any_margin inside {[0 : 16'hFFFF]};
      usual_return inside {[0 : 16'h3FFF]};
      any_return inside {[0 : 16'hFFFF]};
      short_hold inside {[1 : 3]};
      long_hold inside {[4 : 32767]};
    }

    function void post_randomize();
      bit usual;
      usual = (level_roll != 0);
      value.quality_en = (enable_roll != 0);
      value.score_shift = (shift_roll < 8) ? small_shift : any_shift;
      value.bad_level = usual ? usual_bad : any_bad;
      value.good_level = (value.bad_level * good_fraction) / 16;
      value.margin = usual ? usual_margin : any_margin;
      value.return_score = usual ? usual_return : any_return;
      if (hold_roll == 0) value.hold_time = 0;
      else if (hold_roll < 8) value.hold_time = short_hold;
      else value.hold_time = long_hold;
    endfunction

    function blx_ref_quality_cfg_t cfg();
      return value;
    endfunction
  endclass

  // The symbols of one hop: dropped, burst or equalized with a decision error
  // Drawn with $urandom rather than randomize(), because every hop draws one and Verilator's
  // randomize() manages about a hundred calls a second.
  class tb_hop_symbols;
    int error_level;
    int error_spread;
    int err_sum;
    int clean_count;
    int burst_count;

    function void draw();
      int drop_roll;
      int dropped;
      int equalized;
      drop_roll = $urandom_range(15);
      if (drop_roll < 12) dropped = 0;
      else if (drop_roll < 15) dropped = $urandom_range(1, NUM_DATA_SYMBOLS - 1);
      else dropped = NUM_DATA_SYMBOLS;
      equalized = NUM_DATA_SYMBOLS - dropped;
      burst_count = ($urandom_range(9) == 0) ? $urandom_range(1, NUM_DATA_SYMBOLS) : 0;
      if (burst_count > equalized) burst_count = equalized;
      clean_count = equalized - burst_count;
      err_sum = 0;
      for (int symbol = 0; symbol < clean_count; symbol++) begin
        int error;
        error = error_level + $urandom_range(2 * error_spread) - error_spread;
        if (error < 0) error = 0;
        if (error > MAX_SYMBOL_ERROR) error = MAX_SYMBOL_ERROR;
        err_sum += error;
      end
    endfunction
  endclass

  // One link: its set, the frequencies an interferer holds, and how its hops come out
  class tb_link_scene;
    int link;
    blx_ref_freq_set_t set;
    bit interfered[NUM_FREQS];
    int clean_error;
    int bad_error;
    int error_spread;
    int loud_miss_percent;
    int bad_miss_percent;
    int quiet_miss_percent;
    int cold_percent;
    int outside_percent;
    bit body_pack_off;
    bit quiet_when_off;
    blx_ref_quality_cfg_t cfg;
    blx_ref_hop_gen generator;
    tb_hop_symbols symbols;

    function new(int link);
      this.link = link;
      set = '1;
      foreach (interfered[freq]) interfered[freq] = 0;
      clean_error = 1000;
      bad_error = 30000;
      error_spread = 300;
      loud_miss_percent = 0;
      bad_miss_percent = 50;
      quiet_miss_percent = 0;
      cold_percent = 0;
      outside_percent = 0;
      body_pack_off = 0;
      quiet_when_off = 0;
      cfg = reset_cfg();
      generator = new();
      generator.load(SEED_W'($urandom()));
      symbols = new();
    endfunction

    function void interfere(blx_ref_freq_set_t frequencies);
      foreach (interfered[freq]) interfered[freq] = frequencies[freq];
    endfunction

    // The next hop of the link, on the set select's frequency
    function blx_ref_hop_end_t next_hop();
      blx_ref_hop_end_t hop;
      bit bad;

      generator.step();
      hop.link = link;
      hop.set = set;
      hop.cfg = cfg;
      hop.freq = blx_ref_hop_set::freq(generator.state, set);
      if (outside_percent > 0 && $urandom_range(99) < outside_percent) begin
        int outside[$];
        for (int freq = 0; freq < NUM_FREQS; freq++) if (!set[freq]) outside.push_back(freq);
        if (outside.size() > 0) hop.freq = outside[$urandom_range(outside.size() - 1)];
      end
      hop.warm = !($urandom_range(99) < cold_percent);
      hop.acq_miss = 0;
      hop.quiet = 0;
      bad = interfered[hop.freq];

      if (body_pack_off) begin
        hop.acq_miss = 1;
        hop.quiet = quiet_when_off;
      end else if (bad && $urandom_range(99) < bad_miss_percent) begin
        hop.acq_miss = 1;
      end else if ($urandom_range(99) < quiet_miss_percent) begin
        hop.acq_miss = 1;
        hop.quiet = 1;
      end else if ($urandom_range(99) < loud_miss_percent) begin
        hop.acq_miss = 1;
      end

      symbols.error_level = bad ? bad_error : clean_error;
      symbols.error_spread = error_spread;
      symbols.draw();
      hop.err_sum = symbols.err_sum;
      hop.clean_count = symbols.clean_count;
      hop.burst_count = symbols.burst_count;
      return hop;
    endfunction
  endclass
endpackage
