// Apply strobes of the hop sequencer
module blx_hop_probe
  import blx_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [MAX_LINKS-1:0] hop_regs_apply
);
  longint cycle = 0;

  initial blx_probe_pkg::hop_probes++;

  always @(posedge clk) begin
    cycle++;
    if (rst_n)
      for (int link = 0; link < MAX_LINKS; link++)
      if (hop_regs_apply[link]) blx_probe_pkg::applies.push_back('{cycle: cycle, link: link});
  end
endmodule
