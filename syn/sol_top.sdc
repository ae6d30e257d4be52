# Solingen-TDMR timing constraints (ASAP7, time unit ps)

set clock_period 2500
set io_max [expr {0.4 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Keep the hold uncertainty small, because jitter does not act on a hold check
# and the layout times hold with the propagated clock tree.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# Time the ports from the clock's arrival at a register of this block, because
# the registers beyond them sit on the same tree in the parent. The arrival
# follows the built tree at each corner and is the ideal clock before it. On
# the RTL, where the register has no cell yet, the ports count from the clock.
set port_reference [get_pins -quiet {read_gate_q*/CLK}]
if { [llength $port_reference] > 0 } {
  set port_clock [list -clock clk -reference_pin [lindex $port_reference 0]]
} else {
  set port_clock [list -clock clk]
}

# Constrain every data port, minimum and maximum
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -max $io_max {*}$port_clock $data_inputs
set_input_delay -min $io_min {*}$port_clock $data_inputs
set_output_delay -max $io_max {*}$port_clock [all_outputs]
set_output_delay -min $io_min {*}$port_clock [all_outputs]

# Leave the reset untimed in synthesis because it is not buffered before
# placement. The layout times it with the same delays as the data inputs.
set_input_delay -max $io_max {*}$port_clock [get_ports rst_n]
set_input_delay -min $io_min {*}$port_clock [get_ports rst_n]
if {![info exists ::env(SOL_TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
