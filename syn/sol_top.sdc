# Solingen-TDMR timing constraints (ASAP7, time unit ps)

set clock_period 2500
set io_max [expr {0.4 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Keep the hold uncertainty small, because jitter does not act on a hold check
# and the layout times hold with the propagated clock tree.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Constrain every data port, minimum and maximum
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Leave the reset untimed in synthesis because it is not buffered before
# placement; the layout times it with the same delays as the data inputs.
set_input_delay -max $io_max -clock clk [get_ports rst_n]
set_input_delay -min $io_min -clock clk [get_ports rst_n]
if {![info exists ::env(SOL_TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
