rtl/sol_pkg.sv
rtl/sol_sync_ring.sv
rtl/sol_sync_reader.sv
rtl/sol_sync.sv
dv/unit/sync/sol_sync_tb.sv
