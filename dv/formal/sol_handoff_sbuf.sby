[tasks]
owner

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_OWNER -D CHECK_BUFFER -D CHECK_INVARIANTS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff_sbuf.f --top sol_handoff_formal -G BUFFER=1 -G FILL_CLOCKS=16
prep -top sol_handoff_formal

[files]
dv/formal/sol_handoff_sbuf.f
dv/formal/sol_handoff_formal.sv
dv/formal/sol_ram_sp_free.sv
rtl/sol_pkg.sv
rtl/sol_itc_pkg.sv
rtl/sol_sbuf_stream.sv
rtl/sol_sbuf_writer.sv
rtl/sol_sbuf_out.sv
rtl/sol_sbuf_ext.sv
rtl/sol_sbuf.sv
rtl/sol_itc_acq.sv
rtl/sol_itc_sums.sv
rtl/sol_itc_msg.sv
rtl/sol_itc_verdict.sv
rtl/sol_itc_pick.sv
rtl/sol_itc_engine.sv
rtl/sol_itc.sv
