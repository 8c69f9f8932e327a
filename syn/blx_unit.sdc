# Constraints for one unit of blx_ofdm_rx on its own, with the clock and budgets of blx_ofdm_rx.sdc
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Most unit ports are driven straight from a register of the neighbouring unit. We still give every
# port the top's 40 percent budget, so a path from a port is timed more harshly than in the whole
# design, and the 20 ps minimum leaves out the clock tree of the launching register.
set io_max [expr {0.4 * $clock_period}]
set io_min 20
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# A unit's rst_n is the synchronized reset, released on a clock edge, so unlike the top's pad it
# is timed (recovery and removal)
