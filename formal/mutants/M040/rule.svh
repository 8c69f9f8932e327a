// Tracking specification, Common-phase loop: the first CPE of every link after reset is a
// first-of-hop CPE. The scheduler section sets first_of_hop on a link's first job after reset, and
// the tracking checker asserts the order in simulation (a_first_cpe_of_hop).
import blx_pkg::*;

blx_cpe_t rule_cpe;
logic [MAX_LINKS-1:0] cpe_seen;
logic [MAX_LINKS-1:0] cpe_seen_next;

assign rule_cpe = est_trk_cpe;

always_comb begin
  cpe_seen_next = cpe_seen;
  if (est_trk_cpe_valid) cpe_seen_next[rule_cpe.link] = 1'b1;
  if (!rst_n) cpe_seen_next = '0;
end

always_ff @(posedge clk) cpe_seen <= cpe_seen_next;

// Nothing arrives during reset
always_comb begin
  if (!rst_n) begin
    assume (!sched_trk_job_valid);
    assume (!pool_result_valid);
    assume (!fft_trk_cp_valid);
    assume (!est_trk_cpe_valid);
  end
end

always_comb begin
  if (rst_n && est_trk_cpe_valid && !cpe_seen[rule_cpe.link]) assume (rule_cpe.first_of_hop);
end

// A link's reference bit agrees once the link has had a CPE
always_comb begin
  for (int l = 0; l < MAX_LINKS; l++) begin
    if (rst_n && cpe_seen[l]) assume (gold_q_cpe_reference[l] == gate_q_cpe_reference[l]);
    if (cpe_seen_next[l]) assert (gold_d_cpe_reference[l] == gate_d_cpe_reference[l]);
  end
end
