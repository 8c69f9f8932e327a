// Tracking specification, Common-phase loop and Lost jobs: the first CPE of a link after reset
// whose job was not lost is a first-of-hop CPE. A link's first job after reset is first of hop
// (scheduler section), and when it is lost the link's next job goes to the FFT with first_of_hop
// set, which the equalizer copies into its CPE. The tracking checker asserts the same rule in
// simulation (a_first_cpe_of_hop).
import blx_pkg::*;

blx_cpe_t rule_cpe;
logic rule_cpe_writes;
logic [MAX_LINKS-1:0] reference_written;
logic [MAX_LINKS-1:0] reference_written_next;

// A lost job's CPE leaves the reference bit as it was, so a link counts as written only after a CPE
// of a job that was not lost. Counting every CPE, as the rule did before lost jobs were handled,
// fails on a legal input: the CPE of a link's first job after reset when the FFT feed lost that job.
// The lost mark is set some 30 cycles before the job's CPE and cleared only by the next grant.
assign rule_cpe = est_trk_cpe;
assign rule_cpe_writes = est_trk_cpe_valid && !q_job_lost[rule_cpe.link];

always_comb begin
  reference_written_next = reference_written;
  if (rule_cpe_writes) reference_written_next[rule_cpe.link] = 1'b1;
  if (!rst_n) reference_written_next = '0;
end

always_ff @(posedge clk) reference_written <= reference_written_next;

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
  if (rst_n && rule_cpe_writes && !reference_written[rule_cpe.link]) assume (rule_cpe.first_of_hop);
end

// A link's reference bit agrees once a CPE has written it
always_comb begin
  for (int l = 0; l < MAX_LINKS; l++) begin
    if (rst_n && reference_written[l]) assume (gold_q_cpe_reference[l] == gate_q_cpe_reference[l]);
    if (reference_written_next[l]) assert (gold_d_cpe_reference[l] == gate_d_cpe_reference[l]);
  end
end
