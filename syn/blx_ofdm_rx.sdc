# Timing constraints for blx_ofdm_rx, one clock at 384 MHz. Times are in picoseconds, the
# time unit of the ASAP7 libraries.
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: the neighbours register every port, so we give each side 40 percent
set io_max [expr {0.4 * $clock_period}]
set io_min 20
set data_inputs [get_ports {s_axis_sample_tvalid s_axis_sample_tdata* s_axis_sample_tdest* m_axis_llr_tready
  m_axis_retune_tready s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid s_axil_wdata*
  s_axil_wstrb* s_axil_bready s_axil_arvalid s_axil_araddr* s_axil_arprot* s_axil_rready}]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is asynchronous and released through the synchronizer
set_false_path -from [get_ports rst_n]
