// Assertions for the window metric stream of a sync search engine
`ifndef SYNTHESIS
module blx_acq_metric_checker
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1,
    parameter int PASS_W = 2,
    parameter int INDEX_W = 6,
    parameter int WINDOW_W = 33,
    parameter int STRONG_COPIES = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_clear,
    input logic [ NUM_ANTENNAS-1:0]      corr_valid,
    input logic                          lag_valid_p4,
    input logic                          flush,
    input logic                          window_valid_p7,
    input logic [              3:0]      lag_strong_p7,
    input logic [STRONG_COPIES-1:0][3:0] pair_strong_p7,
    input logic                          out_valid,
    input logic                          out_first,
    input logic                          out_last,
    input logic [      INDEX_W-1:0]      timing_index_p9,
    input logic [      INDEX_W-1:0]      out_timing,
    input logic [       PASS_W-1:0]      out_pass,
    input logic [     WINDOW_W-1:0]      out_window,
    input logic [     WINDOW_W-1:0]      out_metric
);

  localparam int LAST_TIMING = 2 * MAX_OFFSET;

  // Counters cleared before the first correlator output
  // The index and pass counters keep their reset as control state, but their reset values are
  // never read, because the engine clears them in every idle cycle and so before its first search.
  logic counters_cleared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_cleared <= 1'b0;
    end else if (in_clear) begin
      counters_cleared <= 1'b1;
    end
  end

  a_counters_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (|corr_valid) |->
      counters_cleared || in_clear)
  else $error("correlator output before the index and pass counters were cleared");

  // The zero lag after a pass falls in the gap before the next pass
  a_flush_gap :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !lag_valid_p4)
  else $error("zero lag meets a correlator lag");

  // Timings of a pass leave in order, one per cycle
  a_timing_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && timing_index_p9 != '0 |-> $past(
      out_valid
  ) && $past(
      timing_index_p9
  ) == timing_index_p9 - 1'b1 && $past(
      out_pass
  ) == out_pass)
  else $error("window timing %0d out of order", timing_index_p9);

  a_timing_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      timing_index_p9 <= INDEX_W'(LAST_TIMING))
  else $error("window timing index %0d outside the search", timing_index_p9);

  a_first_window :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_first |->
      timing_index_p9 == '0 && out_pass == '0)
  else $error("first window of a search at timing index %0d", timing_index_p9);

  a_last_window :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_last |->
      timing_index_p9 == INDEX_W'(LAST_TIMING))
  else $error("last window of a search at timing index %0d", timing_index_p9);

  // The first strong lag lies inside the window, and the timing inside the search
  a_first_strong_lag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      out_timing >= timing_index_p9 && out_timing <= INDEX_W'(LAST_TIMING) &&
      out_timing <= timing_index_p9 + INDEX_W'(ACQ_WINDOW_LAGS - 1))
  else $error("timing %0d outside window %0d", out_timing, timing_index_p9);

  // S sums some of the lags that M sums
  a_strong_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_metric <= out_window)
  else $error("window metric S %0d above M %0d", out_metric, out_window);

  // Every copy of the strong flags holds the flags
  for (genvar copy = 0; copy < STRONG_COPIES; copy++) begin : g_strong_copy
    a_strong_copy :
    assert property (@(posedge clk) disable iff (!rst_n) window_valid_p7 |->
        pair_strong_p7[copy] == lag_strong_p7)
    else $error("strong flag copy %0d differs from the strong flags", copy);
  end

  // The strongest lag always holds a quarter of the window
  a_strong_lag :
  assert property (@(posedge clk) disable iff (!rst_n) window_valid_p7 |-> |lag_strong_p7)
  else $error("window cross term without a lag");

endmodule
`endif
