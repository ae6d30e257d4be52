[tasks]
owner
order
reach
progress
bound

[options]
owner: mode prove
owner: depth 2
order: mode bmc
order: depth 16
reach: mode cover
reach: depth 16
progress: mode bmc
progress: depth 41
bound: mode cover
bound: depth 40

[engines]
owner: smtbmc bitwuzla
order: smtbmc yices
reach: smtbmc yices
progress: abc bmc3
bound: smtbmc yices

[script]
owner: read_slang -D FORMAL -D CHECK_OWNER -D CHECK_BUDGET -D CHECK_INVARIANTS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2
order: read_slang -D FORMAL -D CHECK_ORDER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3
reach: read_slang -D FORMAL -D COVER_DATA -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3
progress: read_slang -D FORMAL -D CHECK_TAG_PROGRESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=1 -G QUIET_BY=4 -G QUIET_EXACT=1 -G TAG_BOUND=33
bound: read_slang -D FORMAL -D COVER_PROGRESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=1 -G QUIET_BY=4 -G QUIET_EXACT=1 -G TAG_BOUND=33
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
