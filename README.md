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

- Per reader: quadratic MR-asymmetry correction, gain and baseline loops with
  a preamble estimate of gain and baseline, and a thermal-asperity detector
  whose erasure flags travel with the samples.
- Per reader: interpolated timing recovery with a cubic Farrow interpolator,
  tentative decisions taken one bit late from two samples, preamble-aided
  tracking until the sync search opens, a Mueller-Muller detector, a
  second-order loop and feed-forward acquisition on the preamble.
- Sync-mark search that tolerates up to two bit errors, per-reader skew
  measurement and deskew rings of 160 bits, with a missing reader realigned
  from its last skew and corrected to its preamble phase.
- Per track: a READERS-input 10-tap FIR adapted by sign-data LMS toward a
  monic GPR target that adapts too, with updates held on words that repeat
  the previous word's decisions.
- A triple-buffered sector store per track on ASAP7 fakeram macros. Every
  setting a sector uses after its last bit (detector, canceller, target) is
  held in its slot, so retry rounds use the sector's own settings.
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
| `doc/performance.rst` | throughput, latency and accuracy measurements |
| `syn/README.rst` | synthesis and layout, with measured results |
| `tools/README.rst` | which tool runs each step, and their versions |

## Running

The test command is `make check`. It runs these targets, which you can also
run one at a time.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build of the parameter ranges |
| `make elab` | synthesis elaboration of every build, refusing latches, loops and bad drivers |
| `make test` | unit testbenches in the simulator and Verilator, the model self-tests, the top-level suite and the throughput group |
| `make mutants` | the drawn RTL mutants of the units whose tests pass |
| `make formal` | bounded proofs of the scheduler and sector-buffer handoff |
| `make coverage` | line and branch coverage under Verilator |

Every top-level test matches each message bit-exactly with the model and also
counts each track's wrong hard decisions against the written bits, within a
limit that its case file states (zero unless given). `make test-long` runs a
full 36,864-bit sector, and `make accuracy` compares the bit error rate with
the double-precision model, both outside CI. `make synth`, `make pnr`,
`make equiv` and `make gate-sim` run synthesis, layout, equivalence and the
gate-level test (see `syn/README.rst`). The tool bindings are in `tools/`.

## Measured results

Each figure names the target that measured it. The targets are the
requirements' figures. Synthesis and layout figures are for earlier revisions,
named in `syn/README.rst`.

| Target | Result |
|---|---|
| `make lint` | 15 builds (the default and every parameter value alone) clean in Verilator `-Wall` and slang |
| `make elab` | 15 builds clean: no latch, loop, undriven or multiply driven net |
| `make test-units` | sync 17,653 checks, row 3,212 (revision 991379a), itc 968, col 189,063, regs 754, fe 3,682, eq2d 115, all passing in the simulator and Verilator; itr 587 passed and 11 failed on the acquisition target (known issue) |
| `make test-model` | 13 detection and 53 sample-path model self-tests pass; the timing-target self-test fails as a known issue |
| `make test-top` | 55 of 68 top-level tests pass, from a random start state, with every message matching the model and every track within its bit-error limit; 13 fail as listed known issues, one of them (`settings_nominal`) on the model match and the others on the bit-error or delivery check; the 68 include eleven drawn random cases (`dv/tests/make_random.py`) |
| `make test-throughput` | six back-to-back full sectors on three tracks at 1.5 Gb/s, two passes, no cut or overrun: worst latency 14,827 clocks (1.51 sector times) with the sink ready 90%, 14,276 (1.45) always ready, 19,009 (1.93) with a 4,915-clock stall per sector, against 2 sector times; the 28 dB variant fails as a known issue |
| `make test-long` | a 36,864-bit sector on three tracks, two passes, matches the model with 0 bit errors in 110,592 |
| `make accuracy` | target missed: at BER 1e-3 the fixed-point chain needs about 21.1 dB on the tracks that keep timing lock, and the double-precision chain is below 1e-3 at 19 dB, so the gap exceeds 2 dB against 0.3 dB (see `doc/performance.rst`) |
| `make mutants` | 24 of the 30 drawn mutants run: 19 killed, 4 proved equivalent, 1 waived; the 6 of sol_itr wait for its unit test to pass |
| `make formal` | 6 bounded proofs pass at depths 16 to 39 (see `dv/formal/README.rst`), and the harness passes in both simulators |
| `make coverage` | not measured to the end on this revision, because its run was still compiling the single-track model when these results were written; the last complete figure, 99.0% of lines and 97.2% of branches, is from an earlier revision without the single-track build (see `dv/coverage/README.rst`) |
| `make synth` | default build: 1,746,688 cells and 1,920 macros, 0.92 mm2, 23 ps of setup slack at 2.5 ns at the slow corner after the repair estimate, with the smallest-area macro mapping |
| `make pnr` | not routed on the current revision; after detailed placement the reduced build failed setup by 1,032 ps on the sector buffer's paths into the macro enables, before the pass reads were registered |
| `make unit-itr` (the acquisition target) | 53 of 64 runs acquire within 100 bit times (worst 177 bits, rate 0.94, -0.5%); every run stays under 2% RMS phase error (worst 0.0173 bit) and makes no wrong tentative decision from bit 128 on |

## Known issues

The failing tests stay in the suites and are listed, with their reasons, in
`dv/known_issues.txt`, which the runners read. The block is not ready for
release.

- Sync and deskew. A reader that trails the earliest one by exactly 64 bits,
  which the formatter rules allow, can find no mark within the 64-position
  limit, because a mark position can come out one bit off. It is then declared
  missing and placed one bit early from its stored skew, or 64 bits off in the
  first sector after reset, and its track decodes as noise (`random_09`,
  `random_41`).
- Timing recovery. Acquisition within 100 bit times is missed in 11 of 64 unit
  runs. A reader whose signal carries two tracks loses timing lock in data
  (`readers_4`, `tracks_2`), and with two readers over tracks 0 and 2 no
  reader reads track 1 (`readers_2`). Data of period six (111000) decodes with
  a quarter of its bits wrong, because the tentative decisions already miss the
  pattern (`freeze_periodic`). For the target (16, 32, 16) the slicer can hold
  a state one bit off on 110-periodic data (third review, F1).
- The accuracy target is missed by more than 2 dB, and at the SNRs where the
  bit error rate reaches 1e-3 some full sectors abort or lose timing lock in
  both models, so the gap cannot be measured as the target defines it.
  `throughput_snr28` has 11 bit errors on one track against a limit of 10.
- With the reset hangover of 16 samples, a 200-bit asperity whose tail decays
  slowly leaves 21 wrong decisions outside the erased span (`asperity`). In
  `stat_missing` the asperity over reader 2's mark reaches 10 bits into the
  data unflagged and gives one wrong decision.
- The third review of the latest plan changes found seven open faults
  (`doc/design_review.rst`): the slicer state above, an asperity over a
  preamble window, undefined collisions at the end of acquisition, a stored
  skew two bits off, the baseline estimate with the gain frozen, a missing rule
  in the absorbed-stall figure and the value of an APB read across reset.
- The mutants of sol_itr wait for its unit test to pass. m26 is equivalent by
  reasoning but not proved.
- The proofs are bounded. No unbounded proof of order, ownership or budget has
  converged.
- `make pnr` has not reached a routed layout on the current revision, and the
  proof of the synthesized reduced build ran out of time without an answer.
  The smallest-area macro mapping makes the sector buffer's paths into the
  macro enables the worst in placement. The pass reads are now registered one
  clock early, which has not been timed.
- The reset tests run in the default build only, one reset per test. The
  top-level tests run under Verilator only through `make vtest-top`, not in CI,
  because each build takes several minutes.
