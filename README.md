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
  a preamble estimate of gain and baseline, a baseline measured again from the
  samples after every flagged span, and a thermal-asperity detector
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
  its preamble ends. The baseline changes that the front end makes while a
  block waits for the interpolator are applied to the block when it leaves
  the delay line, so the baseline loop does not carry that delay. A reader
  between two tracks follows a lead reader's loop corrections. A reader
  whose preamble gives no estimate takes another reader's frequency and
  flags the sector, and takes its phase from window 1 when only window 2 is
  lost.
- Sync-mark search that tolerates up to two bit errors with a 3-bit
  best-match window, per-reader skew measurement and deskew rings of 204
  bits. A mark candidate that covers an erased bit is refused. Stored skews
  carry valid bits, firmware can clear them, read them and load them, and
  each mark is judged against a reference reader, so a reader off its stored
  skew or missing is read from the reference and the sector is flagged.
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
| `make mutants` | all 35 mutants run (30 drawn and five written by hand, for the asperity hold's quiet release, the rebase of flagged samples and the baseline after a flagged span): 26 killed, 8 proved equivalent, m18 waived as equivalent without a kept proof; the sol_itr mutants run its unit testbench with the 100-bit acquisition bound, which alone kills m36, because no top-level output depends on the value of a flagged sample (see `dv/mutants/README.rst`) |
| `make formal` | proofs of the scheduler and sector-buffer handoff, and the same properties in simulation |
| `make coverage` | 99.5% of lines and 98.5% of branches over every build of the top-level suite, and all 28 cover points hit (see `dv/coverage/README.rst`) |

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
requirements' figures. The lint, test, proof, mutant and coverage figures are
those of the integration run (`.ci/run` on a clean clone with an empty HOME)
of revision 933ca7e, which passed in 71 minutes on a machine shared with the layout. The commits after it
change only documents. `make synth` ran on 959d115, and the layout,
equivalence and gate-level test on 8a81790, which carry the RTL of this
revision. `make accuracy` ran on a502f28, whose RTL differs from this
revision's only in the accumulator select of the canceller's adaptation and
the input register of the sync readers. Neither changes an output, and the
logs of `make unit-sync` and `make unit-col` match those of the revision
before them exactly.
The hangover of the rate does not act on its channel, whose asperity
detector is off. `syn/README.rst` gives them in full.

| Target | Result |
|---|---|
| `make lint` | 15 builds (the default, every parameter value alone, READERS 2 with TRACKS 2) clean in Verilator `-Wall` and slang, and READERS 2 with TRACKS 3 refused with the rule by Verilator, slang and the synthesis elaboration |
| `make elab` | 15 builds clean: no latch, loop, undriven or multiply driven net |
| `make test-units` | sync 59,074 checks (59,079 under Verilator), row 3,212, itc 968, col 189,071, regs 922, itr 628, fe 3,702, eq2d 202, trellis 16, all passing in the simulator and Verilator |
| `make test-model` | 15 detection and 127 sample-path model self-tests pass, among them the baseline after a flagged span, among them the sync mark's bits before data bit 0 in the column stage and the canceller, the rebase of the delay line, the drift limit and the phase of a reader corrected for distance, with the timing targets: 48 of 48 runs of the timing recovery acquired within 100 bits and under the 2% RMS limit |
| `make test-top` | 121 of 125 top-level tests pass, from a random start state, with every message matching the model and every track within its bit-error limit, and the asperity cases with no wrong decision outside the flagged span or on a track that the hit reader does not carry; `fe_loops` (baseline shift 6), `fe_loops_slow` (shift 7) and `fe_wander_050` (shift 6 at rate 0.5) decode without a wrong bit; `acq_094_place_lost` and `acq_094_place_late`, the two sectors of the large placement study that lost a track or placed one a bit late, pass with 53, 66 and 49 and 63, 48 and 49 wrong bits (limit 101); `start_pr121` and `start_two_pass` (clean PR(1,2,1) channels after a sync mark ending in 00, in the default, TRACKS 2, ISI_MEM 3 and ISI_MEM 2 builds) decide every bit right with a confident LLR; `fe_wander_asperity`, `fe_ta_wander`, `fe_ta_readers_4`, `fe_ta_wander_fast` and `wander_asperity` (an asperity in each of four sectors under a wander at each reader's own phase) decide every bit outside the flagged spans right, and so do `fe_span_one_sided`, whose samples after the span lack one outer level, and `fe_span_tail_050` and `tail_fade_050` (asperity tails fading under the data level at rate 0.5, at the hangover of the rate); `fe_wander_readers_4`, `wander_asperity_held`, `wander_span_drift` and `wander_span_drift_r4` fail as listed known issues, with every message matching the model; the 125 include fourteen drawn random cases (`dv/tests/make_random.py`) |
| `make test-top` (readers, acquisition and asperities) | `readers_2` (two readers over two tracks), `readers_2_tracks_1`, `readers_4`, `tracks_2`, `leader_asperity`, `ta_window_1`, `ta_window_2`, `acq_050_borrow` (rate 0.5, an asperity over window 2 of the earliest reader, the other reader 64 bits later, at a hangover of 16), `acq_050_borrow_rate` (the same at the rate's hangover, flagged `skew_fix`) and `fe_restart_frozen` (a frozen all-ones sector, then an adapting one) decode without a wrong bit. `low_snr` (four sectors at 19 dB with jitter, skew and offset) has 30, 30 and 24 wrong bits against its model-derived limit of 63. The rate-0.94 sweeps of 16 start phases per offset lose no sector and misalign no track: `acq_094_sweep_plus` and `_minus` (30 dB) have no wrong bit, and at 19 dB `_low_plus` has 50, 29 and 54 (limit 101), `_low_minus` 80, 57 and 62 (limit 86), and `acq_094_missing` (the `_low_minus` channel on seed 5003, with reader 1 missing its mark in sector 11 and reader 2 in sector 13) 69, 48 and 59 (limit 86). Inside the flagged span the hit reader's track has 111 (`asperity`), 135 (`asperity_hangover`), 111 (`asperity_weak`), 28 (`stat_missing`), 11 (`ta_sync_offset`), 25 (`ta_sync_lead`), 19 (`ta_sync_reset`) and 22 (`ta_sync_skew`) wrong decisions, each within the limit derived from the span rule |
| `make test-throughput` | six back-to-back full sectors on three tracks at 1.5 Gb/s, two passes, no cut or overrun: worst latency 14,813 clocks (1.51 sector times) with the sink ready 90%, 14,304 (1.46) always ready, 19,005 (1.93) with a 4,915-clock stall per sector, against 2 sector times (a target and figures for 36,864-bit sectors, since a shorter sector can take longer than two of its own sector times), and 14,813 at 28 dB within the case's bit-error limit; with three passes in every round a 7,750-clock stall in a 15,501-clock sector period cuts nothing (worst latency 21,841 clocks, 1.41 periods); back to back, with the first sector's rounds forced to three passes, exactly sectors 0 to 3 are cut, as the pressure rule gives; at the reset canceller shift, taps loaded 24 high in tap 1 converge over six full sectors without a wrong bit (`iti_reset_shift`, and `iti_reset_tracks_2` in a READERS 4, TRACKS 2, ISI_MEM 3, WINDOWS 4, LLR_W 7 build) |
| `make unit-itr` (the timing target) | met: acquisition within 100 bit times in all 64 runs, at the first bit of block J (bit 72 at rate 0.5, bit 57 at 0.94), with the worst phase error from block J to bit 100 at 0.030 bit (0.5) and 0.038 bit (0.94); worst RMS phase error from bit 400 on 0.0113 bit at 0.5 and 0.0178 bit at 0.94, under the 0.02-bit limit; no tentative decision from bit 128 on is wrong outside the 24 bits after an upset; a window 2 with a drift of 506/1024 bit (a 0.75% offset) is counted as lost, flags no estimate and borrows its peer's frequency |
| `make acq-budget` | the double-precision acquisition budget: 128 of 128 runs per rate and offset within 0.05 bit from block J to bit 100 |
| `make itr-seeds ITR_SEEDS_ARGS=--seeds 256` | not met over other stimulus seeds: 29 of 16,640 runs miss a timing target, a known issue. Without an upset, 15 of 7,680 runs at 0.94 and 2 at 0.5 are not acquired by bit 100 (16 of them with a frequency preset 8% or more off, and one at 0.5 with a preset 1.04 times the offset that peaks at 0.0511 bit); with a trellis upset at 0.94, 9 of 512 runs are late and 7 reach the 0.02-bit RMS limit (worst 0.0233 bit); one restart run reaches 0.0205 bit. Over the runs without an upset the preset error has a standard deviation of 3.98% of the offset at 0.94 and 4.02% at 0.5, and 427 and 488 runs are 8% or more off, where a Gaussian of that spread gives 458 and 475 |
| `make itr-seeds ITR_SEEDS_ARGS="--seeds 256 --replay"` | the 17 late runs without an upset replayed from the design's front-end samples and rebases: the bit-exact model matches the design's preset and acquisition bit in all 17, and the double-precision model is late in 8 of them |
| `make acq-budget ACQ_BUDGET_ARGS="--seeds 256 --bits 300 --estimates"` | the double-precision model over 8,192 runs per ratio: a phase error with a standard deviation of 8.65 and 8.98/1024 bit in windows 1 and 2 at 0.94 (8.65 and 9.48 at 0.5), 12.17/1024 bit in the drift (12.74) and 3.83% of the offset in the preset (3.90%), 14 presets 12% or more off at 0.94 where a Gaussian gives 14.0, and 9 runs late at 0.94 and none at 0.5 |
| `make acq-budget ACQ_BUDGET_ARGS="--seeds 256 --bits 300 --estimates --fixed"` | the bit-exact model on the same stimulus: 8.99 and 9.21/1024 bit (8.91 and 9.59), 12.73/1024 bit in the drift (13.18) and 3.97% in the preset (4.03%), 22 presets 12% or more off at 0.94 where a Gaussian gives 20.6, and 12 runs late at 0.94 and 1 at 0.5 |
| `make placement` | 512 sectors per SNR of the rate-0.94 sweep channel in the bit-exact model: no track placed off its bits at 19 dB or 18.5 dB; 1 track lost at 19 dB and 2 at 18.5 dB, each where a reader misses its mark in the first sector after reset (a listed limitation) |
| `make placement PLACEMENT_ARGS="--snr 19 --snr 18.5 --load"` | the same sweeps with the head's skews loaded into `SYNC_SKEW` after reset: no track lost or placed off its bits at either SNR, with a missing reader in 13 sectors at 19 dB and 15 at 18.5 dB |
| `make placement PLACEMENT_ARGS="--snr 19 --sweeps 128 --jobs 3"` | 4,096 sectors at 19 dB, with a reader missing its mark in 66 sectors: no track placed off its bits and no track lost after the first sector; 3 tracks lost, each in the first sector after reset where a reader misses its mark (a listed limitation). The drift between the preamble windows is +328.7 and -326.3/1024 bit at +0.5% and -0.5%, with standard deviations of 55.5 and 56.3; 7 drifts wrap past half a bit and 209 more exceed the limit of 448, and each counts as a lost window 2. Before the drift limit and the phase rule for a reader corrected for distance the same run lost 7 tracks after the first sector and placed 1 a bit late, and on revision 8f5d323, before the timing look-ahead, it placed 5 tracks off their bits and lost 12 |
| `make accuracy` | met on revision a502f28: on a channel with 0.05-bit jitter, reader skews over the deskew range and rate offsets within 0.5%, 2,101,248 bits per model at each of 19, 20 and 21 dB with no lost sector and no misaligned track; the fixed-point chain reaches BER 1e-3 at 19.69 dB and the double-precision chain at 19.53 dB, a gap of 0.16 dB against 0.3 dB, and the simulator matched the first sector of each point (see `doc/performance.rst`) |
| `make accuracy ACCURACY_ARGS=--layouts` | the reader layout of every (READERS, TRACKS) pair at ideal timing and 30 dB, 10,240 bits per track in one pass, on revision 7e409ee: all 8 layouts decode without a wrong bit |
| `make mutants` | all 35 mutants run (30 drawn and five written by hand): 26 killed, 8 proved equivalent, m18 waived as equivalent without a kept proof; the sol_itr mutants run its unit testbench with the 100-bit acquisition bound (see `dv/mutants/README.rst`), and m36 is killed by that testbench alone and survives the top-level asperity tests; m37 to m39, in the baseline after a flagged span, are killed by `unit-fe` |
| `make formal` | 30 proofs pass, the longest in 433 s: slot ownership, pass budget and buffer ownership proved unbounded by k-induction; for every two sectors the younger never leaves before the older and no sector leaves twice, and the one-beat queue never overflows, proved by induction with two watched tags on the condition of one undecided goal (every one-beat entry ends at or before the sector at the writer); every sector leaves within the specified bound of 33 clocks, proved by bmc at depth 41 from the states reachable 6 clocks after reset; the harness passes in both simulators (see `dv/formal/README.rst`) |
| `make coverage` | 99.5% of lines and 98.5% of branches over every build of the top-level suite, and all 28 cover points hit (see `dv/coverage/README.rst`) |
| `make synth` | default build on 959d115, whose RTL is that of this revision: 1,958,875 cells and 339,334 registers, 0.95 mm2, +59 ps of setup slack at 2.5 ns at the slow corner after the repair estimate (a path in the trellis of `sol_itr`); before repair the worst endpoint is at -283 ps, and all of the 200 worst endpoints are worse than -150 ps, which is not met (see `syn/README.rst`) |
| `make pnr` | reduced build (TRACKS 2, READERS 2, ISI_MEM 2, WINDOWS 2) on 8a81790, whose RTL is that of this revision: the detailed route ends with no violation, no antenna violation, setup and hold met at both corners (slow +156.4 and +73.4 ps, fast +708.5 and +29.9 ps), no pin over the 320 ps slew limit or the capacitance limit at either corner (`make pnr-slack PNR_STAGE=6_final`); the slew repair and the route of the router's last violations on the routed wires (`syn/routed_slew.tcl` and `syn/routed_drc.tcl`) are not in the flow, and they run at c4c48db |
| `make equiv` | the routed netlist of 8a81790 proved equal to its RTL with no difference in about 11 minutes on the shared machine (`EQ_BUDGET_S=2400`) |
| `make gate-sim` | the synthesized reduced build of 8a81790 passes `single` from x, 5 checks and no bit error, with every control output known out of reset |

## Known issues

The failing tests stay in the suites and are listed, with their reasons, in
`dv/known_issues.txt`, which the runners read. The block is not ready for
release: front-end cases fail (in-phase wander in the READERS 4 build, and
a baseline that the samples after a flagged span leave unsettled under a
wander), the timing targets are missed over other stimulus seeds, and the
synthesis and proof items below are not met.

Failing tests:

- Baseline after a flagged span under a wander (`wander_asperity_held`,
  `wander_span_drift`, `wander_span_drift_r4`). After every flagged span the
  front end takes the middle of the range of the 64 samples that follow it,
  but only when the range holds both outer levels. Otherwise it keeps the
  held baseline if the samples allow it, and under a wander that baseline is
  stale. On seed 27 of the `wander_asperity` channel the samples after one
  span allow -23 to 1 output units and the held baseline of -9 stays, and
  track 2 has 19 wrong decisions after the span. `wander_span_drift` (a
  wander of 2.41 ADC steps over 1,009 bits and one abrupt asperity) has 3
  wrong decisions right after the span, and its READERS 4, TRACKS 2 form 1,
  where the middle of the range is off the wander (`make test-top`, every
  message matching the model).

- In-phase baseline wander in the READERS 4 build (`fe_wander_readers_4`). A
  noise-free wander of 2 ADC steps over 1,500 bits on all four readers, at
  the reset baseline shift and with no asperity, gives 75 and 96 wrong
  decisions on track 1 in the two sectors (`make test-top`), with every
  message matching the model, while the default build decodes the same
  channel clean. Track 1 is carried by readers 1 and 2, which straddle two
  tracks each. The cause was not examined.
- Timing targets over stimulus seeds (`itr-seeds`). The unit test of the
  timing recovery meets its targets on its own seed, but over 256 seeds
  (`make itr-seeds ITR_SEEDS_ARGS=--seeds 256`) 29 of 16,640 runs miss one.
  Without an upset, 15 of 7,680 runs at 0.94 and 2 at 0.5 leave 0.05 bit after
  bit 100 and are acquired again by bit 265. All but one have a frequency
  preset 8% or more off the true offset, and the one at 0.5 with a good
  preset peaks at 0.0511 bit. These presets are the Gaussian tail of the
  noise in the two DFT windows, not a flaw of the arithmetic. Each window's
  phase has a standard deviation of about 9/1024 bit, so the drift over the 64
  bits between the windows is off by 12 to 13/1024 bit RMS, which is 3.8 to
  4.0% of the drift of a 0.5% offset, and the count of presets 8% or more off
  matches a Gaussian of that spread (`make acq-budget` with `--estimates`, and
  `make itr-seeds`). The double-precision model is late in 8 of the 17 runs on
  the design's own front-end samples (`--replay`). The bit-exact model is late
  in 12 of 8,192 runs at 0.94, which gives 11 for 7,680 runs. The fixed-point
  arithmetic widens the spread of the preset from 3.83% to 3.97% at 0.94,
  mostly through the angle function, which a study without a make target
  finds up to 6.4/1024 bit off the exact angle. In the same study an angle
  function within 2.7/1024 bit took the bit-exact model from 12 to 9 late
  runs of 8,192 at 0.94, and a proportional aided gain twice as large for the first eight loop updates
  after block J left it at 12. `make itr-seeds` on a copy of the design with
  the finer angle function, before the rebase, still had 15 late runs at
  0.94. Neither change cut
  the late runs clearly, so neither was kept. By calculation, a frequency
  estimate fitted over all 90 preamble bits would narrow the spread by only
  about 7%. Eight runs reach the 0.02-bit RMS limit, seven of them at 0.94
  with a trellis upset and one a restart.

Not met:

- Synthesis before repair. The default build meets 2.5 ns after the repair
  estimate, but every one of the 200 worst endpoints before repair is worse
  than -150 ps (worst -283 ps, in the trellis of `sol_itr`, `make synth`, see
  `syn/README.rst`). The estimate before repair moves by up to about 400 ps
  between revisions on logic that did not change. The reduced build meets
  both corners after layout.
- Proofs. The order of every two sectors and the one-beat queue's freedom
  from overflow rest on one goal that no solver decided in 27 minutes: every
  one-beat entry ends at or before the sector at the writer. It holds in
  every harness simulation. The progress bound is proved only from the
  states reachable 6 clocks after reset, and its induction from any quiet
  start fails on states that the handoff never reaches. Slot release has no
  proved bound and is checked in simulation only.

Limitations:

- The erasure check of the top-level tests allows a flagged run to end 14
  samples of hold after the asperity, as on a quiet background. Under a
  baseline wander, an asperity that ends abruptly while the wander lifts the
  data can be held longer, by the hold rule of the specification, and the
  check then reports the run as too long. The wander cases use seeds on
  which this does not happen. On all-ones or periodic data the hold runs to
  its 64-block limit after an asperity, with the same report and no wrong
  decision outside the flags.
- The asperity hangover of the rate (the front end's specification, Erasure
  flags and replaced samples) was set from a grid of 200-bit asperities with
  fading tails in the bit-exact model, which no make target repeats. It does
  not clear every run of that grid. At 0.6 the table's 112 samples left
  wrong decisions after the span in 3 of 112 runs, which needed 128 to 144.
  At 0.94 the reset 16 left them in 4 of 96 runs, which 32 cleared, and the
  table keeps 16 there because the limits of the rate-0.94 cases are derived
  from it. A longer hangover reaches the sync mark after an asperity on the
  preamble: `acq_050_borrow` and `leader_asperity` are flagged `skew_fix` at
  112 samples, and `acq_050_borrow_rate` checks this at rate 0.5. Some runs
  at 0.7 and 0.94 have wrong decisions that no hangover changes, where ADC
  clipping keeps the window sum of an asperity of 36 to 39 ADC steps under
  the threshold, so that it is flagged late or not at all. `tail_fade_050`
  and `fe_span_tail_050` check the table at rate 0.5 only.
- In the READERS 4, TRACKS 2 build under a baseline wander, an asperity on
  one reader can give wrong decisions during the asperity on the track that
  takes no flag from that reader, because that track loses the reader's
  term unflagged. The front end before the baseline estimate after a span
  gave the same decisions.

- A reader that misses its mark in the first sector after reset has no
  stored skew unless firmware has loaded the head's skews into `SYNC_SKEW`.
  Without the load it is placed at the reference reader's position, so its
  track is lost and the sector is flagged as missing that reader. `make
  placement` finds this in 1 sector of 512 at 19 dB and 2 at 18.5 dB, and no
  track placed off its bits otherwise. With the skews loaded after reset
  (`make placement PLACEMENT_ARGS="--snr 19 --snr 18.5 --load"`) no track is
  lost, and `skew_load_reset` checks the load in the simulator.
- A missing reader none of whose nine phase windows before its predicted
  start gives a phase (each holds two or more flagged bits, lies before bit
  128 of the sector or fits no 2T phase) is placed from the count offsets
  alone, which can leave it one bit off. A window next to an asperity's
  flags can also hold wrong decisions that happen to fit a wrong phase,
  because the tentative decisions look 14 bits ahead into the replaced
  samples. No test has shown this.
- A drift beyond 448/1024 bit between the two preamble windows counts as a
  lost window 2, so the reader drops its own frequency estimate, borrows one
  and flags the sector. At 19 dB and an offset of 0.5%, where the drift
  averages 327/1024 bit with a standard deviation of 56, this happens in 216
  of 12,288 acquisitions, 7 of them drifts that wrapped past half a bit
  (`make placement PLACEMENT_ARGS="--snr 19 --sweeps 128 --jobs 3"`). No
  track is lost or placed off its bits in those sectors.
- The reset tests run in the default build only, one reset per test. The
  top-level tests run under Verilator only through `make vtest-top`, not in
  CI, because each build takes several minutes.
