// Assertions for the CP correlator
`ifndef SYNTHESIS
module blx_trk_cp_corr_checker #(
    parameter int NUM_WINDOWS = 3,
    parameter int SUM_KINDS   = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   pair_valid_s2,
    input logic                   restart,
    input logic [NUM_WINDOWS-1:0] window_add_s2  [SUM_KINDS],
    input logic [NUM_WINDOWS-1:0] window_clear_s2[SUM_KINDS]
);

  // Every sum's flags are copies of the first sum's
  for (genvar kind = 1; kind < SUM_KINDS; kind++) begin : g_kind
    a_add_copy :
    assert property (@(posedge clk) disable iff (!rst_n) window_add_s2[kind] == window_add_s2[0])
    else $error("window add flags of sum %0d differ from those of sum 0", kind);

    a_clear_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
      window_clear_s2[kind] == window_clear_s2[0])
    else $error("window clear flags of sum %0d differ from those of sum 0", kind);
  end

  // A pair is added only in its cycle, and it starts the sums anew exactly when they restart
  a_add_with_pair :
  assert property (@(posedge clk) disable iff (!rst_n) window_add_s2[0] != '0 |-> pair_valid_s2)
  else $error("window sum added without a pair");

  a_clear_is_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_clear_s2[0] == {NUM_WINDOWS{pair_valid_s2 && restart}})
  else $error("window clear flags disagree with the restart");

endmodule
`endif
