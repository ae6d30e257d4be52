# Solingen-TDMR

Solingen-TDMR is a two-dimensional magnetic recording read detector in
SystemVerilog. It takes four 6-bit ADC samples per clock from each of two to
four readers and delivers soft decisions for up to three adjacent tracks on one
AXI4-Stream per track. It runs on one 400 MHz clock and is written for ASAP7.

```
 per reader (READERS)                                      per track (TRACKS)
 ADC x4 --> sol_fe --> sol_itr --> sol_sync ----------> sol_eq2d --> sol_sbuf write port
             ^  loop error  |      (mark, skew,                       |
             +--------------+       deskew rings)          row port   v       ^ write-back
                                                   sol_iti --> sol_row --> sol_col (all tracks)
                                                         output port v        ^ verdicts
                                                                 sol_llr (LLR out, verdict in)
 sol_itc   slots, passes, rounds, cuts, aborts       sol_regs   APB4, setting banks, IRQ, statistics
```

## Features

- Per reader: quadratic MR-asymmetry correction, gain and baseline loops, and a
  thermal-asperity detector whose erasure flags travel with the samples.
- Per reader: interpolated timing recovery with a cubic Farrow interpolator,
  a Mueller-Muller detector, a second-order loop and feed-forward acquisition
  on the preamble.
- Sync-mark search that tolerates up to two bit errors, per-reader skew
  measurement and deskew rings of 160 bits, with a missing reader realigned
  from its last skew.
- Per track: a READERS-input 10-tap FIR adapted by sign-data LMS toward a
  monic GPR target that adapts too.
- A triple-buffered sector store per track on ASAP7 fakeram macros.
- Per track: WINDOWS max-log-MAP lanes over 2^ISI_MEM states with warm-up
  recursions, modulo path metrics and a relative-to-state-0 combine.
- An ITI canceller with five adaptive taps per neighbour and a column trellis
  across the tracks (left out when TRACKS is 1).
- On-the-fly rounds of up to eight passes with early stop, retry rounds driven
  by the decoder's verdicts, pressure cuts, and one-beat abort, sync-fail and
  overrun messages that merge when the sink stalls.
- APB4 registers with a shadow setting set copied at the sector pulse, a level
  interrupt and a statistics queue. `sw/sol_regs.h` is the register header.

The build parameters are fields of one struct, `sol_cfg_t` in
`rtl/sol_pkg.sv`: READERS 2 to 4, TRACKS 1 to 3, ISI_MEM 2 to 4, WINDOWS 2 to
8 and LLR_W 5 to 7. Select a build with `CFG`, for example
`make test CFG="TRACKS=2 WINDOWS=4"`.

## Documents

| Document | Contents |
|---|---|
| `doc/spec.rst` and `doc/spec/` | the design and the exact arithmetic of every unit |
| `doc/interface.rst` | ports, stream formats, message order, registers and reset |
| `doc/design_review.rst` | the review findings, their fixes and the tests that cover them |
| `doc/test_plan.rst` | features and corner cases against tests and cover points |
| `syn/README.rst` | synthesis and layout, with measured results |
| `tools/README.rst` | which tool runs each step, and their versions |

## Running

The test command is `make check`. It runs these targets, which you can also
run one at a time.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build of the parameter ranges |
| `make elab` | synthesis elaboration of every build, refusing latches, loops and bad drivers |
| `make test` | unit testbenches in the simulator and Verilator, then the top-level suite |
| `make mutants` | the drawn RTL mutants of the units whose tests pass |
| `make formal` | bounded proofs of the scheduler and sector-buffer handoff |
| `make coverage` | line and branch coverage under Verilator |

`make test-long` runs a full 36,864-bit sector. `make synth`, `make pnr` and
`make equiv` run synthesis, layout and equivalence (see `syn/README.rst`).
The tool bindings are in `tools/`.

## Measured results

Each figure names the target that measured it. The synthesis figures were
measured on the revision before the last change to the timing recovery, which
gates the NCO in the first clock after reset.

| Target | Result |
|---|---|
| `make lint` | 15 builds (the default and every parameter value alone) clean in Verilator `-Wall` and slang |
| `make elab` | 15 builds clean: no latch, loop, undriven or multiply driven net |
| `make test-units` | sync 14,183 checks, row 2,092, itc 616, col 189,063, regs 754, all passing in the simulator and Verilator; itr 429 passed and 22 failed on the acquisition target (known issue) |
| `make test-top` | 27 of 28 top-level tests match the bit-exact model, from a random start state; `reset_mid` fails as a known issue |
| `make vtest-top` | the 12 default-build tests under Verilator: 10 pass, 2 fail as the same known issues |
| `make test-long` | a 36,864-bit sector on three tracks, two passes, matches the model (6 bit errors in 110,592) |
| `make mutants` | 19 of 30 drawn mutants run: 16 killed, 2 proved equivalent, 1 waived |
| `make formal` | 6 bounded proofs pass at depths 16 to 39 (see `dv/formal/README.rst`), and the harness passes in both simulators |
| `make coverage` | 99.0% of RTL lines and 97.2% of branches, measured on an earlier revision without the single-track build (see `dv/coverage/README.rst`) |
| `make synth` | default build: 1,733,293 cells and 480 macros, 1.32 mm2, 24 ps of setup slack at 2.5 ns at the slow corner after the repair estimate |
| `make synth-units` | every unit meets 2.5 ns alone except sol_itc, which misses by 14 ps on an input-port path (see `syn/README.rst`) |
| `unit-itr` (the acquisition target) | 42 of 64 runs acquire within 100 bit times; every run stays under 2% RMS phase error |

## Known issues

The failing tests stay in the suites and are listed, with their reasons, in
`dv/known_issues.txt`, which the runners read.

- The tentative-decision slicer of the timing recovery is not stable on the 2T
  preamble with the nominal target (16, 32, 16). In about a third of the test
  sectors one reader's slicer falls into a state one bit off, the
  Mueller-Muller error changes sign and the loop runs away, so that reader's
  track comes out with about half its bits wrong. Design and model agree bit for
  bit. Feeding the known preamble symbols to the slicer until the sync mark is
  the likely fix and is not built. The accuracy target is therefore not met.
- Acquisition within 100 bit times is missed in 22 of 64 unit runs, worst 695
  bits (rate 0.94, offset -0.5%).
- `reset_mid` fails: after a reset in mid-traffic the next two messages of every
  track differ from the model, from state that the model does not yet carry
  across the reset.
- Two self-tests of the sample-path model fail (the timing target, and a
  missing reader realigned one bit off after a change of start phase), and the
  model self-tests do not run in CI.
- The throughput, latency and accuracy targets are not measured by any test,
  and no top-level test checks a bit-error limit, only the match with the model.
- Retry rounds, verdict matching and pressure cuts are tested in the scheduler
  testbench and the proofs, but not at the top level. The release of a waiting
  slot under pressure is built and has no test yet.
- Of the 30 drawn mutants, the 6 of sol_fe and sol_itr wait for their unit test
  to pass, and the 5 of sol_eq2d and sol_pass1d stay out of CI because three of
  them (m04, m15, m08) survive the top-level tests they run against. Those
  need new tests or proofs.
- The proofs are bounded. No unbounded proof of order, ownership or budget has
  converged.
- The sector buffer maps each bank to the fewest macros, which costs 63% more
  macro area than the smallest-area mapping. Its address path to the macro
  enables is the tightest path after placement.
- `make pnr` was last run on an earlier revision. It routed with no DRC
  violation but failed setup by 312 ps on the APB read path, since fixed in the
  RTL, and hold by 35 ps between the row detector and the column stage.
- The top-level tests run under Verilator only through `make vtest-top`, not in
  CI, because each build takes about seven minutes.
- The slot descriptor does not capture the canceller settings, so a sector that
  is still iterating reads them from the bank it was filled from.
