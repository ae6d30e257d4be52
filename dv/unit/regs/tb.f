rtl/sol_pkg.sv
rtl/sol_fifo.sv
rtl/sol_regs.sv
dv/unit/regs/sol_regs_tb.sv
