// Reset and interrupt of the block
interface blx_ctrl_if (
    input logic clk
);
  logic rst_n;
  logic irq;
endinterface
