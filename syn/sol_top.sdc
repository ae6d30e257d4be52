# Solingen-TDMR timing constraints (ASAP7, time unit ps)

set clock_period 2500
set io_max [expr {0.4 * $clock_period}]
set io_min 20

# Clock tree insertion delay at the fast corner
set tree_latency 420

create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against a virtual clock that arrives as late as the tree, because
# the registers beyond them sit on the same tree in the parent. The latency of the
# internal clock stands in for the tree until it is built and propagated.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_io]
set_clock_latency $tree_latency [get_clocks clk]

# Keep the hold uncertainty small, because jitter does not act on a hold check
# and the layout times hold with the propagated clock tree.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# Constrain every data port, minimum and maximum
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -max $io_max -clock clk_io $data_inputs
set_input_delay -min $io_min -clock clk_io $data_inputs
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# Leave the reset untimed in synthesis because it is not buffered before
# placement; the layout times it with the same delays as the data inputs.
set_input_delay -max $io_max -clock clk_io [get_ports rst_n]
set_input_delay -min $io_min -clock clk_io [get_ports rst_n]
if {![info exists ::env(SOL_TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
