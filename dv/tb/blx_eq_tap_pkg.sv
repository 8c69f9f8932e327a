// Equalized symbols as the bound equalizer tap captured them, in output order
package blx_eq_tap_pkg;
  import blx_pkg::*;

  class blx_eq_symbol;
    blx_sym_hdr_t hdr;
    blx_eq_bin_t values[NUM_DATA_BINS];
    int count;
    longint last_time;

    function string describe();
      return $sformatf("link %0d hop %0d symbol %0d epoch %0d", hdr.link, hdr.hop, hdr.symbol,
                       hdr.epoch);
    endfunction
  endclass

  // Set by every bound tap, so a testbench can tell a missing bind from a quiet equalizer
  int taps_bound;
  blx_eq_symbol captured[$];

  function automatic void register_tap();
    taps_bound++;
  endfunction

  function automatic void deliver(blx_sym_hdr_t hdr, blx_eq_bin_t values[NUM_DATA_BINS], int count);
    blx_eq_symbol symbol;
    symbol = new();
    symbol.hdr = hdr;
    symbol.values = values;
    symbol.count = count;
    symbol.last_time = longint'($time);
    captured.push_back(symbol);
  endfunction
endpackage
