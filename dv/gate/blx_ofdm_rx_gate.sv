// Shell with the top's name, parameter and ports around the synthesized netlist
module blx_ofdm_rx
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_axis_sample_tvalid,
    output logic                   s_axis_sample_tready,
    input  logic [           31:0] s_axis_sample_tdata,
    input  logic [   STREAM_W-1:0] s_axis_sample_tdest,
    output logic                   m_axis_llr_tvalid,
    input  logic                   m_axis_llr_tready,
    output logic [ LLR_DATA_W-1:0] m_axis_llr_tdata,
    output logic                   m_axis_llr_tlast,
    output logic [ LLR_USER_W-1:0] m_axis_llr_tuser,
    output logic                   m_axis_retune_tvalid,
    input  logic                   m_axis_retune_tready,
    output logic [           31:0] m_axis_retune_tdata,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   irq
);

  // The netlist is built for one value of NUM_ANTENNAS, given by the file list
  localparam int NETLIST_ANTENNAS = `BLX_NETLIST_ANTENNAS;

  initial begin
    if (NUM_ANTENNAS != NETLIST_ANTENNAS) begin
      $fatal(1, "blx_ofdm_rx: netlist of %0d antennas asked for %0d", NETLIST_ANTENNAS, NUM_ANTENNAS);
    end
  end

  blx_ofdm_rx_netlist u_netlist (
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
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq)
  );
endmodule
