// AXI4-Lite control port
interface blx_axil_if
  import blx_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic [            2:0] awprot;
  logic                   wvalid;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [            3:0] wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic [            2:0] arprot;
  logic                   rvalid;
  logic                   rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;

  // Slave side of the handshakes
  assert_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("AXI4-Lite: write response changed before it was accepted");
  assert_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("AXI4-Lite: read data changed before it was accepted");
  assert_slave_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ))
  else $error("AXI4-Lite: unknown handshake output");
endinterface
