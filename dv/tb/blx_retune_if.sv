// Retune request stream to the RF front end
interface blx_retune_if
  import blx_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;

  property hold_until_ready;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    );
  endproperty

  assert_retune_hold :
  assert property (hold_until_ready)
  else $error("retune output: request withdrawn or changed before it was accepted");
  assert_retune_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tdata[31:27] == '0 && !$isunknown(
      tdata
  ))
  else $error("retune output: reserved or unknown bits in a valid request");
  assert_retune_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("retune output: TVALID unknown");
endinterface
