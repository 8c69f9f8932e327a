# Timing constraints for blx_ofdm_rx, one clock at 384 MHz
set clock_period 2.604
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.05 [get_clocks clk]

# Port budgets: the neighbours register every port, so we give each side 40 percent
set io_max [expr {0.4 * $clock_period}]
set io_min 0.02
set data_inputs [remove_from_collection [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is asynchronous and released through the synchronizer
set_false_path -from [get_ports rst_n]
