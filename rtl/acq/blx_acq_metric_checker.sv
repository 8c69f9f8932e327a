// Assertions for the window metric stream of a sync search engine
`ifndef SYNTHESIS
module blx_acq_metric_checker
  import blx_pkg::*;
#(
    parameter int PASS_W  = 2,
    parameter int INDEX_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               lag_valid_p3,
    input logic [        1:0] flush,
    input logic               window_valid_p6,
    input logic [        3:0] lag_strong_p6,
    input logic               out_valid,
    input logic               out_first,
    input logic               out_last,
    input logic [INDEX_W-1:0] out_index,
    input logic [ PASS_W-1:0] out_pass
);

  localparam int LAST_TIMING = 2 * MAX_OFFSET;

  // The zero lags +17 and +18 fall in the gap before the next pass
  a_flush_gap :
  assert property (@(posedge clk) disable iff (!rst_n) (|flush) |-> !lag_valid_p3)
  else $error("zero lag meets a correlator lag");

  // Timings of a pass leave in order, one per cycle
  a_timing_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_index != '0 |-> $past(
      out_valid
  ) && $past(
      out_index
  ) == out_index - 1'b1 && $past(
      out_pass
  ) == out_pass)
  else $error("window timing %0d out of order", out_index);

  a_timing_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      out_index <= INDEX_W'(LAST_TIMING))
  else $error("window timing index %0d outside the search", out_index);

  a_first_window :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_first |->
      out_index == '0 && out_pass == '0)
  else $error("first window of a search at timing index %0d", out_index);

  a_last_window :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_last |->
      out_index == INDEX_W'(LAST_TIMING))
  else $error("last window of a search at timing index %0d", out_index);

  // The strongest lag always holds a quarter of the window
  a_strong_lag :
  assert property (@(posedge clk) disable iff (!rst_n) window_valid_p6 |-> |lag_strong_p6)
  else $error("window cross term without a lag");

endmodule
`endif
