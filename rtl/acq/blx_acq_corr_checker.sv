// Assertions for the sync-body correlator of one antenna
`ifndef SYNTHESIS
module blx_acq_corr_checker
  import blx_pkg::*;
#(
    parameter int ACC_W  = 19,
    parameter int COPIES = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         out_valid,
    input logic [COPIES-1:0][ACC_W-1:0] out_c1_re,
    input logic [COPIES-1:0][ACC_W-1:0] out_c1_im,
    input logic [COPIES-1:0][ACC_W-1:0] out_c2_re,
    input logic [COPIES-1:0][ACC_W-1:0] out_c2_im
);

  localparam int HALF_LEN = FFT_LEN / 2;
  localparam int HISTORY_W = $clog2(HALF_LEN + 1);

  // Second-half outputs of the last 16 valid cycles
  logic [ACC_W-1:0] c2_re_history[HALF_LEN];
  logic [ACC_W-1:0] c2_im_history[HALF_LEN];
  logic [HISTORY_W-1:0] history_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_count <= '0;
    end else if (out_valid && history_count != HISTORY_W'(HALF_LEN)) begin
      history_count <= history_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      c2_re_history[0] <= out_c2_re[0];
      c2_im_history[0] <= out_c2_im[0];
      for (int i = 1; i < HALF_LEN; i++) begin
        c2_re_history[i] <= c2_re_history[i-1];
        c2_im_history[i] <= c2_im_history[i-1];
      end
    end
  end

  // The first half of a lag is the second half 16 outputs earlier, gaps between searches included
  a_first_half_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && history_count == HISTORY_W'(HALF_LEN) |->
      out_c1_re[0] === c2_re_history[HALF_LEN-1] && out_c1_im[0] === c2_im_history[HALF_LEN-1])
  else $error("first-half correlation is not the second half of 16 outputs before");

  for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy
    a_copies_equal :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
        out_c1_re[copy] === out_c1_re[0] && out_c1_im[copy] === out_c1_im[0] &&
        out_c2_re[copy] === out_c2_re[0] && out_c2_im[copy] === out_c2_im[0])
    else $error("correlator copy %0d differs from copy 0", copy);
  end

endmodule
`endif
