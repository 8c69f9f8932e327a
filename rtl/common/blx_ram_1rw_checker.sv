// Assertions for blx_ram_1rw
`ifndef SYNTHESIS
module blx_ram_1rw_checker #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  a_addr_range :
  assert property (@(posedge clk) en === 1'b1 |-> !$isunknown({wr_en, addr}) && (32'(addr) < DEPTH))
  else $error("access to address %0d out of range or unknown", addr);

endmodule
`endif
