// AXI4-Lite slave-port checker: handshakes of the five channels and response ordering
`ifndef SYNTHESIS
module blx_axil_checker #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32,
    parameter bit ASSERT_ON = 1'b1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic [  ADDR_W-1:0] s_axil_awaddr,
    input logic [         2:0] s_axil_awprot,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic [  DATA_W-1:0] s_axil_wdata,
    input logic [DATA_W/8-1:0] s_axil_wstrb,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [  ADDR_W-1:0] s_axil_araddr,
    input logic [         2:0] s_axil_arprot,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    input logic [  DATA_W-1:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp
);

  localparam int PENDING_W = 8;

  // Channel handshakes
  blx_axis_checker #(
      .WIDTH    (ADDR_W + 3),
      .ASSERT_ON(ASSERT_ON)
  ) u_aw (
      .clk     (clk),
      .rst_n   (rst_n),
      .tvalid  (s_axil_awvalid),
      .tready  (s_axil_awready),
      .tpayload({s_axil_awaddr, s_axil_awprot})
  );

  blx_axis_checker #(
      .WIDTH    (DATA_W + DATA_W / 8),
      .ASSERT_ON(ASSERT_ON)
  ) u_w (
      .clk     (clk),
      .rst_n   (rst_n),
      .tvalid  (s_axil_wvalid),
      .tready  (s_axil_wready),
      .tpayload({s_axil_wdata, s_axil_wstrb})
  );

  blx_axis_checker #(
      .WIDTH    (2),
      .ASSERT_ON(ASSERT_ON)
  ) u_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .tvalid  (s_axil_bvalid),
      .tready  (s_axil_bready),
      .tpayload(s_axil_bresp)
  );

  blx_axis_checker #(
      .WIDTH    (ADDR_W + 3),
      .ASSERT_ON(ASSERT_ON)
  ) u_ar (
      .clk     (clk),
      .rst_n   (rst_n),
      .tvalid  (s_axil_arvalid),
      .tready  (s_axil_arready),
      .tpayload({s_axil_araddr, s_axil_arprot})
  );

  blx_axis_checker #(
      .WIDTH    (DATA_W + 2),
      .ASSERT_ON(ASSERT_ON)
  ) u_r (
      .clk     (clk),
      .rst_n   (rst_n),
      .tvalid  (s_axil_rvalid),
      .tready  (s_axil_rready),
      .tpayload({s_axil_rdata, s_axil_rresp})
  );

  // Accepted requests not yet answered
  logic [PENDING_W-1:0] aw_pending;
  logic [PENDING_W-1:0] w_pending;
  logic [PENDING_W-1:0] ar_pending;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic response_early;
  logic response_unexpected;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending <= '0;
      w_pending  <= '0;
      ar_pending <= '0;
    end else begin
      aw_pending <= aw_pending + PENDING_W'(aw_fire) - PENDING_W'(b_fire);
      w_pending  <= w_pending + PENDING_W'(w_fire) - PENDING_W'(b_fire);
      ar_pending <= ar_pending + PENDING_W'(ar_fire) - PENDING_W'(r_fire);
    end
  end

  // A response needs both halves of its write, or its read address, accepted in an earlier cycle
  assign response_early = rst_n && s_axil_bvalid && (aw_pending == '0 || w_pending == '0);
  assign response_unexpected = rst_n && s_axil_rvalid && ar_pending == '0;

  if (ASSERT_ON) begin : g_assert
    a_write_response_ordered :
    assert property (@(posedge clk) disable iff (!rst_n) !response_early)
    else $error("BVALID before the write address and data were accepted");

    a_read_response_ordered :
    assert property (@(posedge clk) disable iff (!rst_n) !response_unexpected)
    else $error("RVALID without an accepted read address");
  end

endmodule
`endif
