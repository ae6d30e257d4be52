rtl/sol_pkg.sv
rtl/sol_itr_trellis.sv
dv/unit/trellis/sol_itr_trellis_tb.sv
