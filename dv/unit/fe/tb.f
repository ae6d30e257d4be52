rtl/sol_pkg.sv
rtl/sol_fe.sv
dv/unit/fe/sol_fe_tb.sv
