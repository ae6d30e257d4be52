rtl/sol_pkg.sv
rtl/sol_itc_pkg.sv
rtl/sol_ram_sp.sv
-f rtl/macros/macros.f
rtl/sol_sbuf_stream.sv
rtl/sol_sbuf.sv
rtl/sol_itc.sv
dv/unit/itc/sol_itc_tb.sv
