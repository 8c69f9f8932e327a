// Hop ends taken by the quality table, decoded by the descriptor layout of the hop-set section
module blx_quality_probe (
    input logic         clk,
    input logic         rst_n,
    input logic         hop_end_valid,
    input logic         hop_end_ready,
    input logic [165:0] hop_end
);
  longint cycle = 0;

  initial blx_probe_pkg::quality_probes++;

  // From the top: link, freq, set, the 84 bits of settings led by quality_en, then the inputs
  always @(posedge clk) begin
    cycle++;
    if (rst_n && hop_end_valid && hop_end_ready)
      blx_probe_pkg::hop_ends.push_back('{
          cycle: cycle,
          link: int'(hop_end[165:161]),
          freq: int'(hop_end[160:155]),
          quality_en: hop_end[114],
          err_sum: int'(hop_end[30:11]),
          clean_count: int'(hop_end[10:7]),
          burst_count: int'(hop_end[6:3]),
          acq_miss: hop_end[2],
          quiet: hop_end[1],
          warm: hop_end[0]
      });
  end
endmodule
