// Top-level testbench, NUM_ANTENNAS comes from the build's file list
module tb_top
  import blx_pkg::*;
  import blx_tb_pkg::*;
  import blx_top_tests_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
);

  logic clk = 1'b0;
  always #1302ps clk = ~clk;

  blx_ctrl_if ctrl (.clk(clk));
  blx_sample_if sample (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  blx_llr_if llr (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  blx_retune_if retune (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  blx_axil_if axil (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  blx_ofdm_rx #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) dut (
      .clk                 (clk),
      .rst_n               (ctrl.rst_n),
      .s_axis_sample_tvalid(sample.tvalid),
      .s_axis_sample_tready(sample.tready),
      .s_axis_sample_tdata (sample.tdata),
      .s_axis_sample_tdest (sample.tdest),
      .m_axis_llr_tvalid   (llr.tvalid),
      .m_axis_llr_tready   (llr.tready),
      .m_axis_llr_tdata    (llr.tdata),
      .m_axis_llr_tlast    (llr.tlast),
      .m_axis_llr_tuser    (llr.tuser),
      .m_axis_retune_tvalid(retune.tvalid),
      .m_axis_retune_tready(retune.tready),
      .m_axis_retune_tdata (retune.tdata),
      .s_axil_awvalid      (axil.awvalid),
      .s_axil_awready      (axil.awready),
      .s_axil_awaddr       (axil.awaddr),
      .s_axil_awprot       (axil.awprot),
      .s_axil_wvalid       (axil.wvalid),
      .s_axil_wready       (axil.wready),
      .s_axil_wdata        (axil.wdata),
      .s_axil_wstrb        (axil.wstrb),
      .s_axil_bvalid       (axil.bvalid),
      .s_axil_bready       (axil.bready),
      .s_axil_bresp        (axil.bresp),
      .s_axil_arvalid      (axil.arvalid),
      .s_axil_arready      (axil.arready),
      .s_axil_araddr       (axil.araddr),
      .s_axil_arprot       (axil.arprot),
      .s_axil_rvalid       (axil.rvalid),
      .s_axil_rready       (axil.rready),
      .s_axil_rdata        (axil.rdata),
      .s_axil_rresp        (axil.rresp),
      .irq                 (ctrl.irq)
  );

`ifndef BLX_NETLIST_ANTENNAS
  blx_reset_pulse u_reset_pulse (
      .clk (clk),
      .ctrl(ctrl)
  );
`endif

  // Cycle watchdog
  longint cycles;
  longint watchdog_limit;
  initial begin
    watchdog_limit = 2_000_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
  end
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) $fatal(1, "tb_top: watchdog after %0d cycles", cycles);
  end

  initial begin
    blx_tb_cfg cfg;
    blx_env env;
    blx_top_test test;
    blx_corner_test corner_test;
    cfg = new();
    cfg.num_antennas = NUM_ANTENNAS;
    cfg.read_plusargs();
    apply_test_defaults(cfg);
    cfg.read_plusargs();
    cfg.pick_links();
    // rst_n starts high and falls before the first clock edge. A simulator clears the
    // synchronizer's flops only on that edge, where silicon clears them by the level, so without
    // it flops that start high would hold the block released. +RESET_AT_ZERO puts the fall in
    // time step zero itself.
    ctrl.rst_n = 1'b1;
    if ($test$plusargs("RESET_AT_ZERO")) #0;
    else #100ps;
    ctrl.rst_n = 1'b0;
    env = new(cfg, ctrl, sample, llr, retune, axil);
    corner_test = new(env);
    test = corner_test;
    fork
      env.run();
    join_none
    test.run();
    $finish;
  end
endmodule

// Pulse on rst_n in the low half of a clock cycle, with the reset synchronizer's flops held set
// as a pulse too short to clear them leaves them. It has its own picosecond precision, because
// the rest of the testbench steps in whole nanoseconds.
module blx_reset_pulse (
    input logic clk,
    blx_ctrl_if ctrl
);
  timeunit 1ns; timeprecision 1ps;

  always @(posedge blx_probe_pkg::reset_pulse_request) begin
    @(negedge clk);
    #100ps;
    blx_probe_pkg::reset_sync_held = 1'b1;
    force tb_top.dut.u_reset_sync.meta_n = 1'b1;
    force tb_top.dut.u_reset_sync.release_n = 1'b1;
    #100ps;
    ctrl.rst_n = 1'b0;
    #400ps;
    ctrl.rst_n = 1'b1;
    #100ps;
    release tb_top.dut.u_reset_sync.meta_n;
    release tb_top.dut.u_reset_sync.release_n;
    blx_probe_pkg::reset_sync_held = 1'b0;
    #100ps;
    blx_probe_pkg::reset_pulse_request = 1'b0;
  end
endmodule
