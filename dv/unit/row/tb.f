rtl/sol_pkg.sv
-f rtl/macros/macros.f
rtl/sol_ram_sp.sv
rtl/sol_row_bm.sv
rtl/sol_row_acs.sv
rtl/sol_row_combine.sv
rtl/sol_row_lane.sv
rtl/sol_row.sv
dv/unit/row/sol_row_tb.sv
