// Jobs, completions and FFT offers at the scheduler's ports
module blx_sched_probe
  import blx_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              sched_trk_job_valid,
    input blx_job_t          sched_trk_job,
    input logic              fft_sched_ready,
    input logic              demap_sched_done_valid,
    input logic [LINK_W-1:0] demap_sched_done_link
);
  longint cycle = 0;

  initial blx_probe_pkg::sched_probes++;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (sched_trk_job_valid)
        blx_probe_pkg::jobs.push_back('{
            cycle: cycle,
            link: int'(sched_trk_job.link),
            hop: sched_trk_job.hop,
            symbol: int'(sched_trk_job.symbol),
            mod16: sched_trk_job.cfg.mod16
        });
      if (demap_sched_done_valid)
        blx_probe_pkg::completions.push_back('{cycle: cycle, link: int'(demap_sched_done_link)});
      if (fft_sched_ready) blx_probe_pkg::note_offer(cycle);
    end
  end
endmodule
