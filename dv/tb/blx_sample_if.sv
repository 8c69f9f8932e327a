// Sample input stream
interface blx_sample_if
  import blx_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                tvalid;
  logic                tready;
  logic [        31:0] tdata;
  logic [STREAM_W-1:0] tdest;

  // Driver side of the handshake
  property hold_until_ready;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tdest
    );
  endproperty

  assert_sample_hold :
  assert property (hold_until_ready)
  else $error("sample input: beat changed before it was accepted");
endinterface
