// Context clear of the receiver and the reset gate of its port handshakes. With the reset
// synchronizer, it holds all of the top's own logic, so that a layout of the units one by one
// covers every cell of the design.
module blx_rx_ctrl
  import blx_pkg::*;
#(
    parameter int NUM_GATED = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 init_busy,
    output logic                 init_clear_valid,
    output logic [   LINK_W-1:0] init_clear_index,
    // Handshake outputs of the ports as the units drive them, and as the ports show them
    input  logic [NUM_GATED-1:0] gate_in,
    output logic [NUM_GATED-1:0] gate_out
);

  blx_init_seq u_init_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_busy       (init_busy),
      .init_clear_valid(init_clear_valid),
      .init_clear_index(init_clear_index)
  );

  // rst_n is the synchronized reset. Every handshake output is low while it is, whatever the
  // units' flops hold.
  assign gate_out = rst_n ? gate_in : '0;

endmodule
