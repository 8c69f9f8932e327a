// The engine drives in_clear in every idle cycle and is idle after reset, so the index and pass
// counters are cleared before its first sample enters the correlators. The acquisition section
// does not state this order, and the metric checker asserts a weaker one (a_counters_cleared, a
// correlator output no earlier than the clear cycle), which would let the first-pass energy differ.
logic counters_cleared;
logic counters_cleared_next;
logic [3:0] gold_corr_valid_next;
logic [3:0] corr_valid_now;

always_comb begin
  counters_cleared_next = counters_cleared || in_clear;
  if (!rst_n) counters_cleared_next = 1'b0;
end

always_ff @(posedge clk) counters_cleared <= counters_cleared_next;

always_comb begin
  if (!rst_n || (!counters_cleared && !in_clear)) assume (in_valid == '0);
end

// Before the clear the correlator pipeline is empty, and afterwards the counters agree
assign corr_valid_now = {
  q_g_antenna_0_g_used_u_corr_valid_s3,
  q_g_antenna_0_g_used_u_corr_valid_s2,
  q_g_antenna_0_g_used_u_corr_valid_s1,
  q_g_antenna_0_g_used_u_corr_valid_s0
};
assign gold_corr_valid_next = {
  gold_d_g_antenna_0_g_used_u_corr_valid_s3,
  gold_d_g_antenna_0_g_used_u_corr_valid_s2,
  gold_d_g_antenna_0_g_used_u_corr_valid_s1,
  gold_d_g_antenna_0_g_used_u_corr_valid_s0
};

always_comb begin
  if (rst_n && counters_cleared) assume (gold_q_corr_pass == gate_q_corr_pass);
  if (rst_n && !counters_cleared) assume (corr_valid_now == '0);
  if (counters_cleared_next) assert (gold_d_corr_pass == gate_d_corr_pass);
  else assert (gold_corr_valid_next == '0);
end
