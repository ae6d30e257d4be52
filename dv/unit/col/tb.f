rtl/sol_pkg.sv
rtl/sol_iti_soft.sv
rtl/sol_iti_adapt.sv
rtl/sol_iti.sv
rtl/sol_col_level.sv
rtl/sol_col_lane.sv
rtl/sol_col.sv
rtl/sol_pass1d.sv
dv/unit/col/sol_col_tb.sv
