rtl/sol_pkg.sv
dv/unit/sol_tb_random_pkg.sv
rtl/sol_itr_trellis.sv
dv/unit/trellis/sol_itr_trellis_tb.sv
