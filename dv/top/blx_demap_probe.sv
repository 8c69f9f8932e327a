// Accepted last beats of the LLR stream, as the demapper drives it
module blx_demap_probe (
    input logic clk,
    input logic rst_n,
    input logic m_axis_llr_tvalid,
    input logic m_axis_llr_tready,
    input logic m_axis_llr_tlast
);
  longint cycle = 0;

  initial blx_probe_pkg::demap_probes++;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tlast)
      blx_probe_pkg::llr_last_beats.push_back(cycle);
  end
endmodule
