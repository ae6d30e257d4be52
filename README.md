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

- A reader layout for every build (positions, width, carried tracks and
  timing sources, in the specification), which the channel generator and the
  register reset values follow.
- Per reader: quadratic MR-asymmetry correction, gain and baseline loops with
  a preamble estimate of gain and baseline, and a thermal-asperity detector
  that looks ahead 15 samples so its flag covers the rising edge, holds
  through a decaying tail, releases once the window sums stay small (so an
  asperity on the preamble leaves the sync mark clear), and replaces flagged
  samples by zero.
- Per reader: interpolated timing recovery with a cubic Farrow interpolator,
  tentative decisions from a 4-state trellis with a 14-bit decision delay, a
  Mueller-Muller detector that runs on the known preamble symbols with its
  own gains until the sync search opens, a second-order loop and feed-forward
  acquisition on the preamble, with the tracking kick limited to 1/64 of a
  sample. The acquisition measures the preamble on the samples as they
  arrive and corrects the interpolator, which works 20 clocks later, before
  its preamble ends. A reader between two tracks follows a lead reader's loop
  corrections. A reader whose preamble gives no estimate takes another
  reader's frequency and flags the sector, and takes its phase from window 1
  when only window 2 is lost.
- Sync-mark search that tolerates up to two bit errors with a 3-bit
  best-match window, per-reader skew measurement and deskew rings of 172
  bits. A mark candidate that covers an erased bit is refused. Stored skews
  carry valid bits, a register write clears them, and each mark is judged
  against a reference reader, so a reader off its stored skew or missing is
  read from the reference and the sector is flagged.
- Per track: a READERS-input 10-tap FIR adapted by sign-data LMS toward a
  monic GPR target that adapts too, with 25 fraction bits in the tap and
  target accumulators so small gradients add up, and an erasure flag formed
  only from the readers that carry the track, over the FIR's support.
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
  interrupt, a statistics queue and each track's last adapted target.
  `sw/sol_regs.h` is the register header.

The build parameters are fields of one struct, `sol_cfg_t` in
`rtl/sol_pkg.sv`: READERS 2 to 4, TRACKS 1 to 3, ISI_MEM 2 to 4, WINDOWS 2 to
8 and LLR_W 5 to 7. Select a build with `CFG`, for example
`make test CFG="TRACKS=2 WINDOWS=4"`.

A build must have at least as many readers as tracks, and elaboration stops
with a message that gives this rule when TRACKS exceeds READERS. Two readers
can't be decoded over three tracks by this design, because after any
READERS-input equalizer the middle track's interference is larger than its
signal and the row-column iteration does not converge on it. That build made
572, 846 and 249 wrong bits in 2,048 on tracks 0 to 2 (`make test-top`), and a
column stage that keeps the middle track out of the first pass still left 137
wrong bits in 10,240 on it at 30 dB after eight passes in the double-precision
chain, in a study without a make target. A joint detector over the three
tracks and both readers would be needed, and it is not part of this design.
READERS 2 is built and tested with TRACKS 2 and 1 instead (see the
specification, Build configuration).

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
| `make lint` | Verilator `-Wall` and slang on every build of the parameter ranges, and a check that READERS 2 with TRACKS 3 is refused |
| `make elab` | synthesis elaboration of every build, refusing latches, loops and bad drivers |
| `make test` | unit testbenches in the simulator and Verilator, the model self-tests, the top-level suite and the throughput group |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv` on a copy of the RTL, against its test or its equivalence proof |
| `make formal` | proofs of the scheduler and sector-buffer handoff, and the same properties in simulation |
| `make coverage` | line and branch coverage over every build of the top-level suite, and the cover points of the test plan |

Every top-level test matches each message bit-exactly with the model and also
counts each track's wrong hard decisions against the written bits, within a
limit that its case file states (zero unless given). `make test-long` runs a
full 36,864-bit sector, and `make accuracy` compares the bit error rate with
the double-precision model, both outside CI, as do `make stages` and
`make lock`, the studies of `doc/performance.rst`, `make itr-seeds`,
which runs the timing recovery's unit test over many stimulus seeds, and
`make placement`. `make synth`, `make pnr`,
`make equiv` and `make gate-sim` run synthesis, layout, equivalence and the
gate-level test (see `syn/README.rst`). The tool bindings are in `tools/`.
`make acq-budget`, also outside CI, is the double-precision study behind the
acquisition budget of the timing recovery specification.

## Measured results

Each figure names the target that measured it. The targets are the
requirements' figures. The test, proof, mutant and coverage figures are those
of the integration run (`.ci/run` on a clean clone with an empty HOME) of
revision 1e557f0. `make synth` ran on 39178e6, whose RTL is that of 1e557f0,
and `make accuracy` on 1a075ec, which has the same RTL. The layout,
equivalence and gate-level figures are those of dac0d0d, whose RTL is that of
1e557f0 and which adds a slew repair on the routed wires to the layout.
`syn/README.rst` gives them in full.

| Target | Result |
|---|---|
| `make lint` | 15 builds (the default, every parameter value alone, READERS 2 with TRACKS 2) clean in Verilator `-Wall` and slang, and READERS 2 with TRACKS 3 refused with the rule by Verilator, slang and the synthesis elaboration |
| `make elab` | 15 builds clean: no latch, loop, undriven or multiply driven net |
| `make test-units` | sync 49,600 checks (49,615 under Verilator), row 3,212, itc 968, col 189,063, regs 898, itr 623, fe 3,691, eq2d 202, trellis 16, all passing in the simulator and Verilator |
| `make test-model` | 13 detection and 108 sample-path model self-tests pass, the timing targets included: 48 of 48 runs of the timing recovery acquired within 100 bits and under the 2% RMS limit |
| `make test-top` | 95 of 97 top-level tests pass, from a random start state, with every message matching the model and every track within its bit-error limit, and the asperity cases with no wrong decision outside the flagged span or on a track that the hit reader does not carry; `fe_loops` and `fe_loops_slow` fail as listed known issues; the 97 include fourteen drawn random cases (`dv/tests/make_random.py`) |
| `make test-top` (readers, acquisition and asperities) | `readers_2` (two readers over two tracks), `readers_2_tracks_1`, `readers_4`, `tracks_2`, `leader_asperity`, `ta_window_1`, `ta_window_2`, `acq_050_borrow` (rate 0.5, an asperity over window 2 of the earliest reader, the other reader 64 bits later) and `fe_restart_frozen` (a frozen all-ones sector, then an adapting one) decode without a wrong bit. `low_snr` (four sectors at 19 dB with jitter, skew and offset) has 23, 24 and 24 wrong bits against its model-derived limit of 63. The rate-0.94 sweeps of 16 start phases per offset lose no sector and misalign no track: `acq_094_sweep_plus` and `_minus` (30 dB) have no wrong bit, and at 19 dB `_low_plus` has 42, 34 and 51 (limit 101), `_low_minus` 72, 52 and 57 (limit 86), and `acq_094_missing`, which the former RTL delivered one bit off, 50, 34 and 52 (limit 86). Inside the flagged span the hit reader's track has 111 (`asperity`), 135 (`asperity_hangover`), 111 (`asperity_weak`), 28 (`stat_missing`), 10 (`ta_sync_offset`), 25 (`ta_sync_lead`), 19 (`ta_sync_reset`) and 22 (`ta_sync_skew`) wrong decisions, each within the limit derived from the span rule |
| `make test-throughput` | six back-to-back full sectors on three tracks at 1.5 Gb/s, two passes, no cut or overrun: worst latency 14,813 clocks (1.51 sector times) with the sink ready 90%, 14,304 (1.46) always ready, 19,005 (1.93) with a 4,915-clock stall per sector, against 2 sector times, and 14,813 at 28 dB within the case's bit-error limit; with three passes in every round a 7,750-clock stall in a 15,501-clock sector period cuts nothing (worst latency 21,841 clocks, 1.41 periods); back to back, with the first sector's rounds forced to three passes, exactly sectors 0 to 3 are cut, as the pressure rule gives |
| `make unit-itr` (the timing target) | met: acquisition within 100 bit times in all 64 runs, at the first bit of block J (bit 72 at rate 0.5, bit 57 at 0.94), with the worst phase error from block J to bit 100 at 0.030 bit (0.5) and 0.038 bit (0.94); worst RMS phase error from bit 400 on 0.0105 bit at 0.5 and 0.0171 bit at 0.94, under the 0.02-bit limit; no tentative decision from bit 128 on is wrong outside the 24 bits after an upset |
| `make acq-budget` | the double-precision acquisition budget: 128 of 128 runs per rate and offset within 0.05 bit from block J to bit 100 |
| `make itr-seeds ITR_SEEDS_ARGS=--seeds 256` | not met over other stimulus seeds: 26 of 16,640 runs miss a timing target, 7 at 0.94 on the RMS limit (worst 0.0228 bit, six with a trellis upset and one a restart) and 24 on acquisition by bit 100 (15 of 7,680 runs without an upset at 0.94 and 1 at 0.5, each with a frequency preset 8% or more off, and 8 with an upset), a known issue |
| `make placement` | 512 sectors per SNR of the rate-0.94 sweep channel in the bit-exact model: no track placed off its bits at 19 dB or 18.5 dB; one track lost per SNR, where a reader misses its mark in the first sector after reset (a listed limitation) |
| `make accuracy` | met on revision 1a075ec: on a channel with 0.05-bit jitter, reader skews over the deskew range and rate offsets within 0.5%, 2,101,248 bits per model at each of 19, 20 and 21 dB with no lost sector and no misaligned track; the fixed-point chain reaches BER 1e-3 at 19.68 dB and the double-precision chain at 19.54 dB, a gap of 0.14 dB against 0.3 dB, and the simulator matched the first sector of each point (see `doc/performance.rst`) |
| `make accuracy ACCURACY_ARGS=--layouts` | the reader layout of every (READERS, TRACKS) pair at ideal timing and 30 dB, 10,240 bits per track in one pass, on revision 7e409ee: all 8 layouts decode without a wrong bit |
| `make mutants` | all 31 mutants run (30 drawn and one written for the asperity hold's quiet release): 22 killed, 8 proved equivalent, m18 waived as equivalent without a kept proof; the sol_itr mutants run its unit testbench with the 100-bit acquisition bound (see `dv/mutants/README.rst`) |
| `make formal` | 30 proofs pass, the longest in 433 s: slot ownership, pass budget and buffer ownership proved unbounded by k-induction; for every two sectors the younger never leaves before the older and no sector leaves twice, and the one-beat queue never overflows, proved by induction with two watched tags on the condition of one undecided goal (every one-beat entry ends at or before the sector at the writer); every sector leaves within the specified bound of 33 clocks, proved by bmc at depth 41 from the states reachable 6 clocks after reset; the harness passes in both simulators (see `dv/formal/README.rst`) |
| `make coverage` | 99.4% of lines and 98.4% of branches over every build of the top-level suite, and all 28 cover points hit (see `dv/coverage/README.rst`) |
| `make synth` | default build on 39178e6: 1,946,946 cells and 338,257 registers, 0.94 mm2, 39 ps of setup slack at 2.5 ns at the slow corner after the repair estimate; not met: 11 endpoint groups remain worse than -150 ps before repair (worst -226 ps in a row lane's combine, see `syn/README.rst`) |
| `make pnr` | reduced build (TRACKS 2, READERS 2, ISI_MEM 2, WINDOWS 2) on dac0d0d, whose last slew repair works on the routed wires: every net routed, no router DRC or antenna violation, setup and hold met at both corners (slow +112.2 and +9.4 ps, fast +684.8 and +7.7 ps), no pin over the 320 ps slew limit (worst 232.1 ps slow, 223.5 ps fast) or the capacitance limit at either corner (`make pnr-slack PNR_STAGE=6_final`, and `6_finish.rpt`) |
| `make equiv` | the routed netlist of dac0d0d proved equal to its RTL in 334 s, all 44,801 compare points (`EQ_BUDGET_S=2400`) |
| `make gate-sim` | the synthesized reduced build of dac0d0d passes `single` from x, 5 checks and no bit error, with every control output known out of reset |

## Known issues

The failing tests stay in the suites and are listed, with their reasons, in
`dv/known_issues.txt`, which the runners read. The block is not ready for
release: two top-level tests fail, and the synthesis and proof items
below are not met.

Failing tests:

- Front-end loops with fast shifts (`fe_loops`, `fe_loops_slow`). The
  timing recovery's look-ahead delays the loop errors by 20 more clocks, so
  they return 33 to 39 blocks after their block. A `baseline_shift` of 6 is
  then unstable and 7 rings (see the front-end specification, Loop latency).
  `fe_loops` (gain shift 4, baseline shift 6, a 3 dB gain step and baseline
  wander) had 75, 49 and 95 wrong bits in the integration run (`make
  test-top`), and `fe_loops_slow`, the same stimulus at baseline shift 7, had
  4, 0 and 0. The counts change with the random start state of each run.
  Baseline shifts of 8 and above do not follow the wander in the model.
  Compensating the loops for the updates still in flight would be needed.
- Timing targets over stimulus seeds (`itr-seeds`). The unit test of the
  timing recovery meets its targets on its own seed, but over 256 seeds
  (`make itr-seeds ITR_SEEDS_ARGS=--seeds 256`) 26 of 16,640 runs miss one.
  Without an upset, 15 of 7,680 runs at 0.94 and 1 at 0.5 leave 0.05 bit
  after bit 100 and are acquired again by bit 265, each with a frequency
  preset 8% or more off the true offset. Seven runs at 0.94 reach the
  0.02-bit RMS limit, six of them with a trellis upset.

Not met:

- Synthesis. The default build meets 2.5 ns after the repair estimate, but 11
  endpoint groups are worse than -150 ps before repair after two rounds of
  register stages: a row lane's combine (-226 ps), which lost a stage to keep
  the row latency when the lane inputs were registered, the reference choice
  of `sol_sync` (-210 ps), the single-cycle trellis of `sol_itr` (-202 ps),
  its loop filter and angle function, and the row lanes' forward branch
  metrics (`syn/README.rst`).
- Proofs. The order of every two sectors and the one-beat queue's freedom
  from overflow rest on one goal that no solver decided in 27 minutes: every
  one-beat entry ends at or before the sector at the writer. It holds in
  every harness simulation. The progress bound is proved only from the
  states reachable 6 clocks after reset, and its induction from any quiet
  start fails on states that the handoff never reaches. Slot release has no
  proved bound and is checked in simulation only.

Limitations:

- A reader that misses its mark in the first sector after reset has no
  stored skew yet. It is placed at the reference reader's position, so its
  track is lost and the sector is flagged as missing that reader.
  `make placement` finds this in 1 sector of 512 at 19 dB and 1 at 18.5 dB,
  and no track placed off its bits otherwise. Before the timing look-ahead
  and the missing reader's phase window before its predicted start, the same
  study placed a track one bit off in 1 sector at 19 dB and 2 at 18.5 dB
  (`acq_094_missing` replays one).
- A missing reader whose phase window before its predicted start holds two
  or more flagged bits falls back on its first 8 decisions, which at rate
  0.94 lie inside acquisition.
- The double-precision front end does not drop the loop errors of blocks
  before a restart, as the fixed-point one does, so the accuracy comparison
  differs there between the models.
- The reset tests run in the default build only, one reset per test. The
  top-level tests run under Verilator only through `make vtest-top`, not in
  CI, because each build takes several minutes.
