// Assertions of the LLR stage: metric ranges, copies and erased bins
`ifndef SYNTHESIS
module blx_demap_llr_checker
  import blx_pkg::*;
#(
    parameter int THR_W   = 28,
    parameter int AXIS_W  = 33,
    parameter int INNER_W = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s2_valid,
    input logic        [  THR_W-1:0] s1_threshold,
    input logic signed [ AXIS_W-1:0] re_u,
    input logic signed [INNER_W-1:0] re_inner,
    input logic signed [ AXIS_W-1:0] re_outer,
    input logic signed [ AXIS_W-1:0] im_u,
    input logic signed [INNER_W-1:0] im_inner,
    input logic signed [ AXIS_W-1:0] im_outer,

    // Copies of the modulation, one for each piece of each LLR's scale product
    input logic            s3_valid,
    input logic [3:0][1:0] s3_mod16,

    // Bins in and LLRs out
    input logic                  in_valid,
    input logic                  in_erased,
    input logic                  llr_valid,
    input logic [3:0][LLR_W-1:0] llr
);

  localparam int LLR_LATENCY = 6;

  function automatic longint magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  // The metrics are joined from their parts in stage 3, a cycle after the threshold is formed
  logic [THR_W-1:0] threshold_s2;

  always_ff @(posedge clk) threshold_s2 <= s1_threshold;

  // The level metric thr - |u| is kept in INNER_W bits and must equal the exact value
  a_re_inner_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid |-> longint'(re_inner) == longint'(threshold_s2) - magnitude(
      longint'(re_u)
  ))
  else $error("level metric %0d does not fit %0d bits", $sampled(re_inner), INNER_W);

  a_im_inner_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid |-> longint'(im_inner) == longint'(threshold_s2) - magnitude(
      longint'(im_u)
  ))
  else $error("level metric %0d does not fit %0d bits", $sampled(im_inner), INNER_W);

  // Beyond the threshold the sign metric 2 |u| - thr, with the sign of u, fits in AXIS_W bits
  a_re_outer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && re_inner < 0 |-> longint'(re_outer) == 2 * longint'(re_u)
        + ((re_u < 0) ? longint'(threshold_s2) : -longint'(threshold_s2)))
  else $error("sign metric %0d does not fit %0d bits", $sampled(re_outer), AXIS_W);

  a_im_outer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && im_inner < 0 |-> longint'(im_outer) == 2 * longint'(im_u)
        + ((im_u < 0) ? longint'(threshold_s2) : -longint'(threshold_s2)))
  else $error("sign metric %0d does not fit %0d bits", $sampled(im_outer), AXIS_W);

  a_mod16_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid |-> s3_mod16 == '0 || s3_mod16 == '1)
  else $error("copies of the modulation differ: %b", $sampled(s3_mod16));

  // An erased bin leaves as four zero LLRs
  a_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_erased |-> ##LLR_LATENCY llr_valid && llr == '0)
  else $error("erased bin left with nonzero LLRs");

endmodule
`endif
