// Pilot SNR and EVM estimate of one link, as QUALITY shows them

class blx_ref_link_stats;
  localparam longint FIELD_MAX = 65535;

  longint snr;
  longint evm_state;

  // A taken start clears both
  function void clear();
    snr = 0;
    evm_state = 0;
  endfunction

  // One packet in link order. A dropped packet, lost ones included, reports neither value.
  function void report(blx_ref_packet packet);
    longint error;
    if (packet.dropped) return;
    snr = (packet.snr > FIELD_MAX) ? FIELD_MAX : packet.snr;
    error = (packet.error > FIELD_MAX) ? FIELD_MAX : packet.error;
    evm_state = evm_state + ((16 * error - evm_state) >>> 4);
  endfunction

  function longint evm();
    return evm_state >> 4;
  endfunction

  function bit [31:0] quality_word();
    return {16'(evm()), 16'(snr)};
  endfunction
endclass
