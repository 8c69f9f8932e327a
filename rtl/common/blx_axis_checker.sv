// AXI4-Stream handshake checker, bound at the top to each stream port
`ifndef SYNTHESIS
module blx_axis_checker #(
    parameter int WIDTH = 32,
    parameter bit ASSERT_ON = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tvalid,
    input logic             tready,
    input logic [WIDTH-1:0] tpayload
);

  // Rule violations as signals, so a testbench can watch them with ASSERT_ON cleared
  logic stalled_q;
  logic [WIDTH-1:0] payload_q;
  logic valid_dropped;
  logic payload_changed;
  logic valid_unknown;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= tvalid && !tready;
    end
  end

  always_ff @(posedge clk) begin
    if (tvalid) begin
      payload_q <= tpayload;
    end
  end

  assign valid_dropped   = rst_n && stalled_q && !tvalid;
  assign payload_changed = rst_n && stalled_q && tvalid && (tpayload !== payload_q);
  assign valid_unknown   = rst_n && $isunknown(tvalid);

  if (ASSERT_ON) begin : g_assert
    a_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_dropped)
    else $error("TVALID dropped before TREADY");

    a_payload_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !payload_changed)
    else $error("payload changed while stalled");

    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_unknown)
    else $error("TVALID unknown after reset");
  end

endmodule
`endif
