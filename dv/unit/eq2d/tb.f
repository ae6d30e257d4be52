rtl/sol_pkg.sv
rtl/sol_eq2d.sv
dv/unit/eq2d/sol_eq2d_tb.sv
