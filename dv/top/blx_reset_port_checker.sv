// Handshake outputs and the interrupt at the top's ports, low for as long as rst_n is low
module blx_reset_port_checker (
    input logic clk,
    input logic rst_n,
    input logic s_axis_sample_tready,
    input logic m_axis_llr_tvalid,
    input logic m_axis_retune_tvalid,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic irq
);
  // Picosecond time of its own, so that the check after a fall lands after the flops' updates
  // and not in the fall's own time step
  timeunit 1ps; timeprecision 1ps;

  // Settling after rst_n falls
  localparam time SETTLE = 1ps;

  initial blx_probe_pkg::reset_port_checkers++;

  // Every edge in reset
  always @(posedge clk) if (rst_n === 1'b0) blx_probe_pkg::reset_port_edges++;

  assert_sample_tready_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> s_axis_sample_tready === 1'b0)
  else $error("reset ports: sample TREADY not low at a clock edge in reset");
  assert_llr_tvalid_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> m_axis_llr_tvalid === 1'b0)
  else $error("reset ports: LLR TVALID not low at a clock edge in reset");
  assert_retune_tvalid_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> m_axis_retune_tvalid === 1'b0)
  else $error("reset ports: retune TVALID not low at a clock edge in reset");
  assert_awready_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> s_axil_awready === 1'b0)
  else $error("reset ports: AWREADY not low at a clock edge in reset");
  assert_wready_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> s_axil_wready === 1'b0)
  else $error("reset ports: WREADY not low at a clock edge in reset");
  assert_bvalid_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> s_axil_bvalid === 1'b0)
  else $error("reset ports: BVALID not low at a clock edge in reset");
  assert_arready_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> s_axil_arready === 1'b0)
  else $error("reset ports: ARREADY not low at a clock edge in reset");
  assert_rvalid_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> s_axil_rvalid === 1'b0)
  else $error("reset ports: RVALID not low at a clock edge in reset");
  assert_irq_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 |-> irq === 1'b0)
  else $error("reset ports: irq not low at a clock edge in reset");

  // Also between a fall of rst_n and the next edge. The synchronizer's flops are cleared by the
  // level of rst_n, so the outputs go low within the fall's own time step, before any edge and
  // whatever the other flops hold. A fall while a test holds those flops set stands for a pulse
  // too short to clear them, and the test itself checks that no output moves.
  always begin
    wait (rst_n === 1'b0);
    #SETTLE;
    if (rst_n === 1'b0 && blx_probe_pkg::reset_sync_held) begin
      blx_probe_pkg::reset_port_held_falls++;
    end else if (rst_n === 1'b0) begin
      blx_probe_pkg::reset_port_falls++;
      assert_sample_tready_at_fall :
      assert (s_axis_sample_tready === 1'b0)
      else $error("reset ports: sample TREADY %b just after rst_n fell", s_axis_sample_tready);
      assert_llr_tvalid_at_fall :
      assert (m_axis_llr_tvalid === 1'b0)
      else $error("reset ports: LLR TVALID %b just after rst_n fell", m_axis_llr_tvalid);
      assert_retune_tvalid_at_fall :
      assert (m_axis_retune_tvalid === 1'b0)
      else $error("reset ports: retune TVALID %b just after rst_n fell", m_axis_retune_tvalid);
      assert_awready_at_fall :
      assert (s_axil_awready === 1'b0)
      else $error("reset ports: AWREADY %b just after rst_n fell", s_axil_awready);
      assert_wready_at_fall :
      assert (s_axil_wready === 1'b0)
      else $error("reset ports: WREADY %b just after rst_n fell", s_axil_wready);
      assert_bvalid_at_fall :
      assert (s_axil_bvalid === 1'b0)
      else $error("reset ports: BVALID %b just after rst_n fell", s_axil_bvalid);
      assert_arready_at_fall :
      assert (s_axil_arready === 1'b0)
      else $error("reset ports: ARREADY %b just after rst_n fell", s_axil_arready);
      assert_rvalid_at_fall :
      assert (s_axil_rvalid === 1'b0)
      else $error("reset ports: RVALID %b just after rst_n fell", s_axil_rvalid);
      assert_irq_at_fall :
      assert (irq === 1'b0)
      else $error("reset ports: irq %b just after rst_n fell", irq);
    end
    wait (rst_n !== 1'b0);
  end
endmodule
