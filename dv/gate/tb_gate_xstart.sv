// Reset of the synthesized netlist from an unknown state, with every control output known
module tb_gate_xstart
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
);

  localparam int RESET_CYCLES = 8;
  localparam int READY_EDGE = 35;
  localparam int IDLE_CYCLES = 200;
  localparam logic [AXIL_ADDR_W-1:0] ID_ADDR = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] SCRATCH_ADDR = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] GLOBAL_STATUS_ADDR = 12'h010;
  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h424C_5852;
  localparam logic [AXIL_DATA_W-1:0] SCRATCH_VALUE = 32'hA5C3_0F96;
  localparam int AXIL_TIMEOUT = 50;

  logic clk = 1'b0;
  always #1302ps clk = ~clk;

  logic                   rst_n;
  logic                   s_axis_sample_tvalid;
  logic                   s_axis_sample_tready;
  logic [           31:0] s_axis_sample_tdata;
  logic [   STREAM_W-1:0] s_axis_sample_tdest;
  logic                   m_axis_llr_tvalid;
  logic                   m_axis_llr_tready;
  logic [ LLR_DATA_W-1:0] m_axis_llr_tdata;
  logic                   m_axis_llr_tlast;
  logic [ LLR_USER_W-1:0] m_axis_llr_tuser;
  logic                   m_axis_retune_tvalid;
  logic                   m_axis_retune_tready;
  logic [           31:0] m_axis_retune_tdata;
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   irq;

  blx_ofdm_rx #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tready(s_axis_sample_tready),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tdest (s_axis_sample_tdest),
      .m_axis_llr_tvalid   (m_axis_llr_tvalid),
      .m_axis_llr_tready   (m_axis_llr_tready),
      .m_axis_llr_tdata    (m_axis_llr_tdata),
      .m_axis_llr_tlast    (m_axis_llr_tlast),
      .m_axis_llr_tuser    (m_axis_llr_tuser),
      .m_axis_retune_tvalid(m_axis_retune_tvalid),
      .m_axis_retune_tready(m_axis_retune_tready),
      .m_axis_retune_tdata (m_axis_retune_tdata),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (3'b000),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (4'hF),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (3'b000),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq)
  );

  // Control outputs, checked on every falling edge once reset has been asserted
  logic checking = 1'b0;
  int unknown_count = 0;
  logic [8:0] control;
  assign control = {
    s_axis_sample_tready,
    m_axis_llr_tvalid,
    m_axis_retune_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  always @(negedge clk) begin
    if (checking && $isunknown(control)) begin
      unknown_count++;
      $error("tb_gate_xstart: unknown control output at %0t: TREADY %b LLR TVALID %b RETUNE TVALID %b AWREADY %b WREADY %b BVALID %b ARREADY %b RVALID %b irq %b",
             $time, s_axis_sample_tready, m_axis_llr_tvalid, m_axis_retune_tvalid, s_axil_awready,
             s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq);
    end
  end

  // Register access, driven and sampled on falling edges
  int failures = 0;

  function automatic void fail(input string text);
    failures++;
    $error("tb_gate_xstart: %s", text);
  endfunction

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] address, input logic [AXIL_DATA_W-1:0] data);
    int waited;
    logic address_taken;
    logic data_taken;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = address;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    waited = 0;
    while (s_axil_awvalid || s_axil_wvalid) begin
      address_taken = s_axil_awvalid && s_axil_awready === 1'b1;
      data_taken = s_axil_wvalid && s_axil_wready === 1'b1;
      @(negedge clk);
      if (address_taken) s_axil_awvalid = 1'b0;
      if (data_taken) s_axil_wvalid = 1'b0;
      if (++waited > AXIL_TIMEOUT) $fatal(1, "tb_gate_xstart: write to %h not accepted", address);
    end
    s_axil_bready = 1'b1;
    waited = 0;
    while (s_axil_bvalid !== 1'b1) begin
      @(negedge clk);
      if (++waited > AXIL_TIMEOUT) $fatal(1, "tb_gate_xstart: no write response from %h", address);
    end
    if (s_axil_bresp !== 2'b00) fail($sformatf("write to %h answered %b", address, s_axil_bresp));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] address, output logic [AXIL_DATA_W-1:0] data);
    int waited;
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
    waited = 0;
    while (s_axil_arready !== 1'b1) begin
      @(negedge clk);
      if (++waited > AXIL_TIMEOUT) $fatal(1, "tb_gate_xstart: read of %h not accepted", address);
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    waited = 0;
    while (s_axil_rvalid !== 1'b1) begin
      @(negedge clk);
      if (++waited > AXIL_TIMEOUT) $fatal(1, "tb_gate_xstart: no read data from %h", address);
    end
    data = s_axil_rdata;
    if (s_axil_rresp !== 2'b00) fail($sformatf("read of %h answered %b", address, s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic expect_read(input logic [AXIL_ADDR_W-1:0] address, input logic [AXIL_DATA_W-1:0] expected);
    logic [AXIL_DATA_W-1:0] data;
    axil_read(address, data);
    if (data !== expected) fail($sformatf("read %h from %h, expected %h", data, address, expected));
    else $display("[xstart] read %h from %h", data, address);
  endtask

  initial begin
    int edge_count;

    // Idle inputs, reset high so that its fall is a real edge
    rst_n = 1'b1;
    s_axis_sample_tvalid = 1'b0;
    s_axis_sample_tdata = '0;
    s_axis_sample_tdest = '0;
    m_axis_llr_tready = 1'b1;
    m_axis_retune_tready = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    #100ps;
    rst_n = 1'b0;
    checking = 1'b1;

    // In reset every port refuses
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    if ({s_axis_sample_tready, m_axis_llr_tvalid, m_axis_retune_tvalid, s_axil_awready, s_axil_wready,
         s_axil_arready} !== '0) begin
      fail($sformatf("a port accepts or offers in reset (%b)", control));
    end
    rst_n = 1'b1;

    // The readies rise at the 35th rising edge after release
    edge_count = 0;
    while (s_axis_sample_tready !== 1'b1) begin
      @(posedge clk);
      #1ps;
      edge_count++;
      if (edge_count > READY_EDGE + 4) $fatal(1, "tb_gate_xstart: sample TREADY still %b after %0d edges",
                                              s_axis_sample_tready, edge_count);
    end
    $display("[xstart] sample TREADY high after %0d edges", edge_count);
    if (edge_count != READY_EDGE) fail($sformatf("TREADY rose at edge %0d, not %0d", edge_count, READY_EDGE));
    if ({s_axil_awready, s_axil_wready, s_axil_arready} !== 3'b111) begin
      fail($sformatf("AWREADY %b WREADY %b ARREADY %b after the clear", s_axil_awready, s_axil_wready,
                     s_axil_arready));
    end

    // Register port
    expect_read(ID_ADDR, ID_VALUE);
    expect_read(GLOBAL_STATUS_ADDR, 32'h1);
    axil_write(SCRATCH_ADDR, SCRATCH_VALUE);
    expect_read(SCRATCH_ADDR, SCRATCH_VALUE);

    // Idle, no link running
    repeat (IDLE_CYCLES) @(posedge clk);
    @(negedge clk);
    if ({m_axis_llr_tvalid, m_axis_retune_tvalid, irq} !== 3'b000) begin
      fail($sformatf("LLR TVALID %b, retune TVALID %b, irq %b with no link running", m_axis_llr_tvalid,
                     m_axis_retune_tvalid, irq));
    end
    if (unknown_count != 0 || failures != 0) begin
      $fatal(1, "tb_gate_xstart: %0d cycles with an unknown control output, %0d other failures",
             unknown_count, failures);
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
