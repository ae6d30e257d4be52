-f dv/formal/sol_handoff_rtl.f
dv/formal/sol_ram_sp_free.sv
dv/formal/sol_handoff_formal.sv
