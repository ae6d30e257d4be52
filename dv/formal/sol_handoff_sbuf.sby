[tasks]
owner

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_OWNER -D CHECK_BUFFER -D CHECK_INVARIANTS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff_sbuf.f --top sol_handoff_formal -G BUFFER=1 -G FILL_CLOCKS=16
prep -top sol_handoff_formal

[files]
rtl rtl
dv/formal dv/formal
