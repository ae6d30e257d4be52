[tasks]
order
owner
budget
progress

[options]
mode bmc
order: depth 12
owner: depth 16
budget: depth 16
progress: depth 40

[engines]
smtbmc yices

[script]
order: read_slang -D FORMAL -D CHECK_ORDER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal
owner: read_slang -D FORMAL -D CHECK_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal
budget: read_slang -D FORMAL -D CHECK_BUDGET -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal
progress: read_slang -D FORMAL -D CHECK_PROGRESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal
prep -top sol_handoff_formal

[files]
dv/formal/sol_handoff.f
dv/formal/sol_handoff_formal.sv
rtl/sol_pkg.sv
rtl/sol_itc_pkg.sv
rtl/sol_ram_sp.sv
rtl/sol_sbuf_stream.sv
rtl/sol_sbuf_writer.sv
rtl/sol_sbuf_out.sv
rtl/sol_sbuf_ext.sv
rtl/sol_sbuf.sv
rtl/sol_itc_acq.sv
rtl/sol_itc_sums.sv
rtl/sol_itc_msg.sv
rtl/sol_itc_verdict.sv
rtl/sol_itc.sv
