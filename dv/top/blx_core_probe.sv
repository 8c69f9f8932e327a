// Runs of consecutive output bins of the FFT core
module blx_core_probe
  import blx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_valid
);
  longint cycle = 0;
  int length = 0;

  initial blx_probe_pkg::core_probes++;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      length = 0;
    end else if (out_valid) begin
      length++;
    end else if (length > 0) begin
      blx_probe_pkg::core_runs.push_back('{cycle: cycle - 1, length: length});
      length = 0;
    end
  end
endmodule
