[tasks]
owner
order
step_one_ptr
step_chain
step_issued
step_backlog
step_tracked
step_acq
step_young
step_rounds
step_one_apart
step_ring_span
step_props
watch_base
watch_window
watch_none
watch_some
watch_single
watch_props
watch_queue
watch_slots
watch_after
watch_before
watch_entry_order
watch_gap
watch_full
reach
watch_reach
progress
progress_any
bound

[options]
owner: mode prove
owner: depth 2
order: mode bmc
order: depth 16
step_one_ptr: mode prove
step_one_ptr: depth 1
step_chain: mode prove
step_chain: depth 1
step_issued: mode prove
step_issued: depth 1
step_backlog: mode prove
step_backlog: depth 1
step_tracked: mode prove
step_tracked: depth 1
step_acq: mode prove
step_acq: depth 1
step_young: mode prove
step_young: depth 1
step_rounds: mode prove
step_rounds: depth 1
step_one_apart: mode prove
step_one_apart: depth 1
step_ring_span: mode prove
step_ring_span: depth 1
step_props: mode prove
step_props: depth 1
watch_base: mode prove
watch_base: depth 1
watch_window: mode prove
watch_window: depth 1
watch_none: mode prove
watch_none: depth 1
watch_some: mode prove
watch_some: depth 1
watch_single: mode prove
watch_single: depth 1
watch_props: mode prove
watch_props: depth 1
watch_queue: mode prove
watch_queue: depth 1
watch_slots: mode prove
watch_slots: depth 1
watch_after: mode prove
watch_after: depth 1
watch_before: mode prove
watch_before: depth 1
watch_entry_order: mode prove
watch_entry_order: depth 1
watch_gap: mode prove
watch_gap: depth 1
watch_full: mode prove
watch_full: depth 1
reach: mode cover
reach: depth 16
watch_reach: mode cover
watch_reach: depth 16
progress: mode bmc
progress: depth 41
progress_any: mode prove
progress_any: depth 36
bound: mode cover
bound: depth 40

[engines]
owner: smtbmc bitwuzla
order: smtbmc yices
step_one_ptr: smtbmc yices
step_chain: smtbmc yices
step_issued: smtbmc yices
step_backlog: smtbmc yices
step_tracked: smtbmc yices
step_acq: smtbmc yices
step_young: smtbmc yices
step_rounds: smtbmc yices
step_one_apart: smtbmc bitwuzla
step_ring_span: smtbmc yices
step_props: smtbmc yices
watch_base: smtbmc bitwuzla
watch_window: smtbmc bitwuzla
watch_none: smtbmc bitwuzla
watch_some: smtbmc bitwuzla
watch_single: smtbmc bitwuzla
watch_props: smtbmc bitwuzla
watch_queue: smtbmc bitwuzla
watch_slots: smtbmc bitwuzla
watch_after: smtbmc bitwuzla
watch_before: smtbmc bitwuzla
watch_entry_order: smtbmc bitwuzla
watch_gap: smtbmc bitwuzla
watch_full: smtbmc bitwuzla
reach: smtbmc yices
watch_reach: smtbmc yices
progress: abc bmc3
progress_any: smtbmc bitwuzla
bound: smtbmc yices

[script]
owner: read_slang -D FORMAL -D CHECK_OWNER -D CHECK_BUDGET -D CHECK_INVARIANTS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2
order: read_slang -D FORMAL -D CHECK_ORDER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3
step_one_ptr: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=1
step_chain: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=2
step_issued: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=4
step_backlog: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=8
step_tracked: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=16
step_acq: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=32
step_young: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=64
step_rounds: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=128
step_one_apart: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=1024
step_ring_span: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=16384
step_props: read_slang -D FORMAL -D CHECK_ORDER -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=2064384
watch_base: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=15 -G WATCH_HELD=525311
watch_window: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=16 -G WATCH_HELD=525311
watch_none: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=32 -G WATCH_HELD=525311
watch_some: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=64 -G WATCH_HELD=525311
watch_single: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=128 -G WATCH_HELD=525311
watch_props: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=768 -G WATCH_HELD=525311
watch_queue: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=15360
watch_slots: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=16384
watch_after: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=32768
watch_before: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=65536
watch_entry_order: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=131072
watch_gap: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=262144
watch_full: read_slang -D FORMAL -D CHECK_WITNESS -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=524288
watch_reach: read_slang -D FORMAL -D COVER_WATCH -D ASSUME_OWNER -D ASSUME_WITNESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G WATCH_CHECK=0
reach: read_slang -D FORMAL -D COVER_DATA -D ASSUME_ORDER -D ASSUME_OWNER -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=3 -G ORDER_CHECK=0
progress: read_slang -D FORMAL -D CHECK_TAG_PROGRESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=1 -G QUIET_BY=4 -G QUIET_EXACT=1 -G TAG_BOUND=33
progress_any: read_slang -D FORMAL -D CHECK_WATCH_PROGRESS -D ASSUME_OWNER -D ASSUME_WITNESS -D ASSUME_RING_ROOM -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=1 -G TAG_BOUND=33 -G WATCH_CHECK=0
bound: read_slang -D FORMAL -D COVER_PROGRESS -D SOL_TRACKS=1 -D SOL_WINDOWS=2 -D SOL_MAX_SECTOR_BITS=256 -f dv/formal/sol_handoff.f --top sol_handoff_formal -G PASS_MAX=2 -G SETTING_MASK=1 -G QUIET_BY=4 -G QUIET_EXACT=1 -G TAG_BOUND=33
prep -top sol_handoff_formal

[files]
rtl rtl
dv/formal dv/formal
