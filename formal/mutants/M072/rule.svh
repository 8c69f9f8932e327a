// Invariant of the real axis through stages 0 to 2, assumed on the present values of the cut
// flops and asserted on their next values, so the proof itself shows that every valid stage keeps
// it. The mutant reads only the real axis, and the imaginary axis is the same in both copies.
import blx_pkg::*;

localparam longint CSI_ONE = 64;
localparam longint THRESHOLD_STEP = 2591;
localparam longint THRESHOLD_MAX = THRESHOLD_STEP * ((longint'(1) << CSI_W) - 1);
localparam longint Z_FULL_SCALE = longint'(1) << (EQ_W - 1);

function automatic longint magnitude(input longint value);
  return value < 0 ? -value : value;
endfunction

// |u| <= 2^15 (csi + 64), written against the threshold 2591 csi so that no divide is needed
function automatic logic within_weight(input longint u_magnitude, input longint threshold);
  return THRESHOLD_STEP * u_magnitude <= Z_FULL_SCALE * (threshold + THRESHOLD_STEP * CSI_ONE);
endfunction

// Stage 0: -|z|, the weights csi + 64 and csi against the sign of z
function automatic logic stage0_holds(input logic signed [EQ_W-1:0] z, input logic [CSI_W-1:0] csi,
                                      input logic signed [EQ_W-1:0] level,
                                      input logic [CSI_W:0] weight,
                                      input logic [CSI_W:0] level_weight,
                                      input logic signed [CSI_W:0] csi_signed);
  return level == (z[EQ_W-1] ? z : -z)
      && weight == (CSI_W + 1)'(csi) + (CSI_W + 1)'(CSI_ONE)
      && level_weight == weight
      && csi_signed == (z[EQ_W-1] ? {1'b0, csi} : -{1'b0, csi});
endfunction

// Stage 1: the two parts of u and of -|u| as the next stage adds them, and the threshold. Only
// the low 24 bits of each high part reach the sum.
function automatic logic stage1_holds(input logic signed [EQ_W-1:0] z, input logic [23:0] high,
                                      input logic [25:0] low, input logic [23:0] level_high,
                                      input logic [25:0] level_low, input logic [27:0] threshold,
                                      input logic [28:0] threshold_signed);
  logic signed [32:0] u;
  logic signed [32:0] level;
  u = {high, 9'b0} + {{7{low[25]}}, low};
  level = {level_high, 9'b0} + {{7{level_low[25]}}, level_low};
  return longint'(threshold) <= THRESHOLD_MAX
      && threshold_signed == (z[EQ_W-1] ? {1'b0, threshold} : -{1'b0, threshold})
      && level == (z[EQ_W-1] ? u : -u)
      && (z[EQ_W-1] ? u <= 0 : u >= 0)
      && within_weight(magnitude(longint'(u)), longint'(threshold));
endfunction

// Stage 2: the threshold is recovered from the level metric, inner = thr - |u|, and the sign
// metric must be 2u - thr for z >= 0 and 2u + thr for z < 0, in u's width
function automatic logic stage2_holds(input logic signed [EQ_W-1:0] z, input logic signed [32:0] u,
                                      input logic signed [31:0] inner,
                                      input logic signed [32:0] outer);
  longint threshold;
  logic signed [32:0] sign_metric;
  threshold = longint'(inner) + (z[EQ_W-1] ? -longint'(u) : longint'(u));
  sign_metric = 33'(2 * longint'(u) + (z[EQ_W-1] ? threshold : -threshold));
  return threshold >= 0
      && threshold <= THRESHOLD_MAX
      && (z[EQ_W-1] ? u <= 0 : u >= 0)
      && within_weight(magnitude(longint'(u)), threshold)
      && outer == sign_metric;
endfunction

always_comb begin
  if (q_s0_valid) begin
    assume (stage0_holds(q_s0_z_re, q_s0_csi, q_s0_level_re, q_s0_weight_re, q_s0_level_weight_re,
                         q_s0_csi_re));
  end
  if (q_s1_valid) begin
    assume (stage1_holds(q_s1_z_re, q_s1_re_high[23:0], q_s1_re_low, q_s1_re_level_high[23:0],
                         q_s1_re_level_low, q_s1_threshold, q_s1_threshold_re));
  end
  if (q_s2_valid) begin
    assume (stage2_holds(q_s2_z_re, q_s2_sums_re_u, q_s2_sums_re_inner, q_s2_sums_re_outer));
  end

  if (gold_d_s0_valid) begin
    assert (stage0_holds(gold_d_s0_z_re, gold_d_s0_csi, gold_d_s0_level_re, gold_d_s0_weight_re,
                         gold_d_s0_level_weight_re, gold_d_s0_csi_re));
  end
  if (gold_d_s1_valid) begin
    assert (stage1_holds(gold_d_s1_z_re, gold_d_s1_re_high, gold_d_s1_re_low,
                         gold_d_s1_re_level_high, gold_d_s1_re_level_low, gold_d_s1_threshold,
                         gold_d_s1_threshold_re));
  end
  if (gold_d_s2_valid) begin
    assert (stage2_holds(gold_d_s2_z_re, gold_d_s2_sums_re_u, gold_d_s2_sums_re_inner,
                         gold_d_s2_sums_re_outer));
  end
end
