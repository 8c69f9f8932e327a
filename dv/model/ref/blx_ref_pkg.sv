// Bit-accurate transaction-level reference model of the receiver
//
// Use from a testbench:
//   blx_ref_rx model = new(NUM_ANTENNAS);
//   model.set_config(link, shadow);   shadow settings, taken at the link's next apply point or start
//   model.command(cmd);               start, stop or cold restart, at this point of the sample order
//   model.push_sample(stream, iq);    every accepted sample in acceptance order, iq = {Q, I}
//
// The model follows sample counts only, so it needs no cycles. A sync window is searched as soon
// as it closes, and a closed data window becomes a job in model.jobs[link]. With auto_process set
// (the default) every job is processed at once and its packet lands in model.packets[link].
// Retune requests land in model.retunes[link] and search outcomes in model.searches[link], each
// in per-link order.
//
// Dropped symbols depend on load and output backpressure, which the model does not see. A dropped
// symbol changes no feedback state, so a later symbol of its link can differ from the packet that
// an eager model predicted. A scoreboard that must follow drops clears auto_process and calls
// model.process_next(link, dut_dropped) for every packet the design outputs on that link: the
// model then skips the window without touching any state, or processes it, and returns the
// expected packet. A scoreboard that only counts drops can keep auto_process set and accept a
// dropped packet in place of the expected one.
//
// blx_ref_link_stats takes a link's packets in order and gives the QUALITY word they leave.
//
// The hop-set classes stand alone, since their units are not yet part of the receiver:
//   blx_ref_hop_set::freq(state, set)  frequency of a hop from the generator state and a set
//   quality.update(hop_end)            one hop end of blx_ref_hop_quality, in the order taken
//   snapshot.read(link, high, ...)     a proposal word, with the per-link capture
package blx_ref_pkg;
  import blx_pkg::*;

  `include "blx_ref_math.svh"
  `include "blx_ref_gain.svh"
  `include "blx_ref_fft.svh"
  `include "blx_ref_track.svh"
  `include "blx_ref_hopset.svh"
  `include "blx_ref_timebase.svh"
  `include "blx_ref_acq.svh"
  `include "blx_ref_ddt.svh"
  `include "blx_ref_eq.svh"
  `include "blx_ref_demap.svh"
  `include "blx_ref_rx.svh"
  `include "blx_ref_stats.svh"
endpackage
