// Checker binding for the register file
`ifndef SYNTHESIS
bind blx_regfile blx_regfile_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS)
) u_regfile_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_busy         (init_busy),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awprot     (s_axil_awprot),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arprot     (s_axil_arprot),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .regs_cfg_shadow   (regs_cfg_shadow),
    .regs_cfg_active   (regs_cfg_active),
    .regs_hop_cmd_valid(regs_hop_cmd_valid),
    .regs_hop_cmd      (regs_hop_cmd),
    .hop_regs_apply    (hop_regs_apply),
    .hop_regs_start    (hop_regs_start),
    .hop_regs_status   (hop_regs_status),
    .wr_valid          (wr_valid),
    .quality_wr_hit    (quality_wr_hit),
    .set_wr_mapped     (set_wr_mapped),
    .rd_addr           (rd_addr),
    .rd_sel            (rd_sel_q)
);
`endif
