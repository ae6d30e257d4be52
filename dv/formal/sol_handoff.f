-f dv/formal/sol_handoff_rtl.f
rtl/sol_ram_sp.sv
dv/formal/sol_handoff_formal.sv
