// Assertions for the peak search of a sync search engine
`ifndef SYNTHESIS
module blx_acq_peak_checker
  import blx_sync_table_pkg::*;
#(
    parameter int ENERGY_W    = 31,
    parameter int THRESHOLD_W = 8,
    parameter int LIMIT_W     = 33
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_cold,
    input logic                   cold_q,
    input logic [   ENERGY_W-1:0] in_energy,
    input logic [THRESHOLD_W-1:0] in_threshold,
    input logic                   final_valid_f4,
    input logic [    LIMIT_W-1:0] lag_limit_l6,
    input logic [    LIMIT_W-1:0] pair_limit
);

  localparam int THR_SHIFT = 18;

  // The ranking's copy of the cold bit is the grant's bit at every window
  a_cold_copy :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> cold_q == in_cold)
  else $error("copy of the cold bit differs from the grant's bit");

  // The limits, formed ahead, are those of the search's own E and threshold when they are read
  logic [LIMIT_W-1:0] lag_limit;
  logic [LIMIT_W-1:0] pair_limit_expected;

  assign lag_limit = LIMIT_W'((longint'(in_energy) * longint'(in_threshold) *
                               longint'(SYNC_REF_ENERGY)) >> THR_SHIFT);
  assign pair_limit_expected = lag_limit + (lag_limit >> 3) + (lag_limit >> 4);

  a_lag_limit :
  assert property (@(posedge clk) disable iff (!rst_n) final_valid_f4 |->
      lag_limit_l6 == lag_limit && pair_limit == pair_limit_expected)
  else
    $error(
        "limits %0d and %0d, expected %0d and %0d",
        lag_limit_l6,
        pair_limit,
        lag_limit,
        pair_limit_expected
    );

endmodule
`endif
