localparam int FAR_CYCLES = 1 << 20;

// Cover points of the test plan
class blx_coverage;
  int symbol;
  bit mod16;
  int offset;
  int slot_length;
  bit apply_late;
  bit retune_late;
  bit retune_at_once;
  bit shadow_near_apply;
  int landing_kind;
  int landing_cycles;

  covergroup packet_cg;
    cp_symbol: coverpoint symbol {bins index[] = {[0 : 13]};}
    cp_mod16: coverpoint mod16;
    symbol_by_mod: cross cp_symbol, cp_mod16;
  endgroup

  covergroup hop_cg;
    cp_offset: coverpoint offset {
      bins earliest = {-16};
      bins early = {[-15 : -1]};
      bins centred = {0};
      bins late = {[1 : 15]};
      bins latest = {16};
    }
    cp_length: coverpoint slot_length {
      bins short_slot = {639}; bins nominal = {640}; bins long_slot = {641};
    }
    cp_apply_late: coverpoint apply_late {bins after_639 = {1};}
  endgroup

  covergroup retune_cg;
    cp_late: coverpoint retune_late {bins late = {1};}
    cp_at_once: coverpoint retune_at_once {bins at_once = {1};}
  endgroup

  covergroup shadow_cg;
    cp_near_apply: coverpoint shadow_near_apply {bins last_40_samples = {1};}
  endgroup

  // Write cycle of a settings write, or command pulse of a cold restart, against the apply strobe
  // of the hop it came nearest to
  covergroup landing_cg;
    cp_kind: coverpoint landing_kind {bins settings = {0}; bins cold = {1};}
    cp_cycles: coverpoint landing_cycles {
      bins earlier = {[-FAR_CYCLES : -9]};
      bins just_before = {[-8 : -2]};
      bins cycle_before = {-1};
      bins apply_cycle = {0};
      bins just_after = {[1 : 8]};
      bins later = {[9 : FAR_CYCLES]};
    }
    kind_by_cycles: cross cp_kind, cp_cycles;
  endgroup

  int llr_stalls_in_packet;
  int first_cycle_accesses;
  int landings_near[2];

  function new();
    packet_cg = new();
    hop_cg = new();
    retune_cg = new();
    shadow_cg = new();
    landing_cg = new();
  endfunction

  function void sample_landing(int kind, int cycles);
    landing_kind = kind;
    landing_cycles = cycles;
    if (cycles >= -8 && cycles <= 8) landings_near[kind]++;
    landing_cg.sample();
  endfunction

  function void sample_packet(int symbol, bit mod16);
    this.symbol = symbol;
    this.mod16  = mod16;
    packet_cg.sample();
  endfunction

  function void sample_hop(int offset, int slot_length, int apply_pos);
    this.offset = offset;
    this.slot_length = slot_length;
    apply_late = apply_pos > NOMINAL_SLOT_LEN - 1;
    hop_cg.sample();
  endfunction

  function void sample_retune(bit late, bit at_once);
    retune_late = late;
    retune_at_once = at_once;
    retune_cg.sample();
  endfunction

  function void sample_shadow(int samples_to_apply);
    shadow_near_apply = samples_to_apply >= 0 && samples_to_apply < 40;
    shadow_cg.sample();
  endfunction

  function void report();
    $display(
        "[cov] packets %0.1f%%, hops %0.1f%%, retunes %0.1f%%, shadow writes %0.1f%%, landings %0.1f%%",
        packet_cg.get_coverage(), hop_cg.get_coverage(), retune_cg.get_coverage(),
        shadow_cg.get_coverage(), landing_cg.get_coverage());
    $display(
        "[cov] LLR TREADY low inside a packet %0d times, %0d accesses in the first ready cycle",
        llr_stalls_in_packet, first_cycle_accesses);
    $display("[cov] %0d settings writes and %0d cold restarts within 8 cycles of an apply strobe",
             landings_near[0], landings_near[1]);
  endfunction
endclass
