-f rtl/sol_sim.f
-f rtl/sol.f
dv/tb/sol_tb_pkg.sv
dv/tb/sol_tb_adc.sv
dv/tb/sol_tb_apb.sv
dv/tb/sol_tb_decoder.sv
dv/tb/sol_tb_scoreboard.sv
dv/tb/sol_tb_bit_check.sv
dv/tb/sol_tb_axis_check.sv
dv/tb/sol_tb_lane_monitor.sv
dv/tb/sol_tb_taps_monitor.sv
dv/tb/sol_tb_latency.sv
dv/tb/sol_tb_lifecycle_monitor.sv
dv/tb/sol_tb.sv
