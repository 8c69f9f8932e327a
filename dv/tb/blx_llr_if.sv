// LLR output stream
interface blx_llr_if
  import blx_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                  tvalid;
  logic                  tready;
  logic [LLR_DATA_W-1:0] tdata;
  logic                  tlast;
  logic [LLR_USER_W-1:0] tuser;

  property hold_until_ready;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tlast
    ) && $stable(
        tuser
    );
  endproperty

  property reserved_zero;
    @(posedge clk) disable iff (!rst_n)
    tvalid |-> tdata[LLR_DATA_W-1:LLRS_PER_BEAT*LLR_W] == '0 && tuser[LLR_USER_W-1:28] == '0;
  endproperty

  property known_when_valid;
    @(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
        {tdata, tlast, tuser}
    );
  endproperty

  assert_llr_hold :
  assert property (hold_until_ready)
  else $error("LLR output: beat changed or withdrawn before it was accepted");
  assert_llr_reserved :
  assert property (reserved_zero)
  else $error("LLR output: reserved bits set");
  assert_llr_known :
  assert property (known_when_valid)
  else $error("LLR output: unknown bits in a valid beat");
  assert_llr_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("LLR output: TVALID unknown");
endinterface
