Test plan
=========

Solingen-TDMR is verified by unit testbenches for the hardest units and by one
top-level testbench that drives ``sol_top`` through bus-functional models of
the ADCs, the formatter, the LDPC decoder and APB. Expected values come from
the bit-exact NumPy model in ``dv/model`` or, in the unit testbenches, from an
independent implementation written from the unit's specification section. Every
test runs on a fixed seed, prints its progress and ends with a
``N passed, N failed`` line. The unit testbenches run in the simulator and
under Verilator in ``make test``. The top-level tests run in the simulator in
``make test``, and under Verilator only with ``make vtest-top``, outside CI.

This plan maps each feature, corner case and design review finding to the test
that exercises it and to a named cover point (``COVER_*``). The design review
table refers to these names. A cover point is reached when its test runs the
stated scenario and the test's own checks pass on it.

Tests
-----

You run the unit testbenches with ``make test-units`` (or ``make unit-NAME`` and
``make vunit-NAME`` for one of them) and the top-level suite with
``make test-top``. The row detector's build corners run with
``dv/unit/row/run.sh``.

========================  ==============================  =============================================
Test                      Where                           What it drives
========================  ==============================  =============================================
``unit sync``             ``dv/unit/sync``                mark errors at every lane offset, skews up
                                                          to 66 bits, missing readers, preamble bits
                                                          dropped or repeated in acquisition, flags
                                                          before a missing mark over some or all of
                                                          its phase windows, windows before bit 128,
                                                          skews loaded after reset, with a clear and
                                                          in the clock of a sector's store, sync
                                                          failures, resets
``unit itr``              ``dv/unit/itr``                 front end and timing recovery acquisition
                                                          at both rate ends, offsets and 16 phases,
                                                          trellis upsets, markers at the end of
                                                          acquisition, an asperity over preamble
                                                          window 2 or window 1, a follower and the
                                                          substitute frequencies
``unit row``              ``dv/unit/row``                 row lanes against the model's vectors, six
                                                          build corners, random initial state
``unit col``              ``dv/unit/col``                 canceller and column stage, tap adaptation
                                                          and convergence
``unit itc``              ``dv/unit/itc``                 scheduler and sector buffer handoff, cuts,
                                                          overruns, merging, retry rounds, resets
``unit regs``             ``dv/unit/regs``                reset values, strobes, errors, banks,
                                                          interrupts, statistics queue, reset,
                                                          reads held across reset, stored-skew
                                                          read-back and loads with byte strobes
``single``                top, every build of the suite   one sector, one pass
``back_to_back``          top                             four sectors with their own settings, sink
                                                          ready 60%
``rate_050``              top                             rate ratio 0.5
``rate_094``              top                             rate ratio 0.94
``skew_limit``            top                             reader skews 0, 32 and 64 bits
``asperity``              top                             200-bit thermal asperity in mid-sector
``gate_after_last``       top                             gate falls 16 bits after the last data bit
``gate_skew_limit``       top                             the same with reader skews 0, 32 and 64 bits
``gate_mid``              top                             gate falls in mid-sector, next sector follows
``sync_fail``             top                             a sector whose mark no reader matches
``merge_stall``           top                             ten sync failures while the sink stalls
``reset_mid``             top                             reset in mid-traffic, pulse in the first
                                                          clock after it
``two_pass_w*``           top, WINDOWS 2, 7 and 8         two passes with ITI taps loaded
``retry_verdicts``        top                             retry on, the older sector fails until its
                                                          eight passes are spent, the younger passes,
                                                          one track fails alone, a stray verdict
``gate_retry``            top                             gate falls while the older sector runs a
                                                          retry round, next sector follows
``wait_release``          top                             every slot sent or waiting when a sector
                                                          arrives, late failing verdict
``wait_pressure``         top                             a waiting slot released by pressure while
                                                          the third sector fills
``pressure_cut``          top                             back-to-back sectors, budget 6, so rounds
                                                          are cut
``overrun_recover``       top                             sink stalls until two sectors overrun, then
                                                          a sector and a sync failure follow
``settings_retry``        top                             every setting group changes between sectors,
                                                          two sectors armed during a retry round
``settings_values``       top                             new values of the front-end, sync pattern and
                                                          detector settings in back-to-back sectors
``settings_nominal``      top                             the timing recovery's nominal target changes
                                                          between sectors
``settings_eq``           top                             new equalizer taps and target values loaded
                                                          for a sector
``gpr_target``            top                             target (48, 24, 0, 0) loaded against frozen
                                                          taps solved for another target, target
                                                          read back from ``EQ_TARGET_LAST``
``freeze_periodic``       top                             periodic and all-ones data, adaptation
                                                          frozen and then on
``abort_after_three``     top                             gate falls in the fourth of five sectors
``stat_missing``          top                             asperity over one reader's mark, so the
                                                          record shows a missing reader and erasures
``reset_fill``            top                             reset while a sector fills, the next pulse
                                                          in reset
``reset_pass``            top                             reset during a pass between two fills
``reset_send``            top                             reset while a partly sent message waits on
                                                          a stalled sink
``reset_apb``             top                             reset in the access phase of a register write
``reset_pulse``           top                             sector pulse sampled in the last clock of
                                                          reset
``reset_short``           top                             reset that spans one clock edge
``eq_fast``               top                             fast equalizer and target adaptation at rate
                                                          0.5
``fe_loops``              top                             +3 and -3 dB gain error, baseline offset with
                                                          wander, 12% asymmetry, preamble estimate
``fe_loops_slow``         top                             the stimulus of ``fe_loops`` at baseline
                                                          shift 7
``fe_wander_050``         top                             the loops of ``fe_loops`` at rate 0.5, with
                                                          baseline shift 6 and the same wander
``fe_wander_asperity``    top                             the stimulus of ``fe_loops`` with a 200-bit
                                                          asperity in the -3 dB sector, no wrong
                                                          decision outside the flagged span
``fe_ta_wander``          top                             noise-free wander of 3 ADC steps over 1,000
                                                          bits at baseline shift 8 and a 200-bit
                                                          asperity on reader 0 that decays over 600
                                                          samples, no wrong decision outside track
                                                          0's flagged span
``fe_ta_readers_4``       top, READERS 4                  the asperity of ``fe_ta_wander`` under a
                                                          wander of 2 ADC steps at baseline shift 7,
                                                          readers 0 and 1 carrying track 0
``fe_ta_wander_fast``     top                             the asperity of ``fe_ta_wander`` at
                                                          baseline shift 6, under a wander of 3 ADC
                                                          steps that crosses zero in the middle of
                                                          the flagged span
``fe_wander_readers_4``   top, READERS 4                  noise-free wander of 2 ADC steps over 1,500
                                                          bits in phase on all four readers, at the
                                                          reset baseline shift and with no asperity,
                                                          no wrong bit on any track
``wander_asperity``       top                             wander of 3 ADC steps over 1,100 bits at
                                                          each reader's own phase, skewed readers,
                                                          two passes and an asperity on one reader
                                                          in each of four sectors, no wrong bit
                                                          outside the flagged spans
``wander_asperity_held``  top                             the channel of ``wander_asperity`` on a
                                                          seed whose window after one span lacks an
                                                          outer level, no wrong bit outside the
                                                          flagged spans
``wander_span_drift``     top                             wander of 2.41 ADC steps over 1,009 bits at
                                                          each reader's own phase, two passes and an
                                                          abrupt asperity on reader 0 in the second
                                                          sector, on a seed whose window after the
                                                          span lacks an outer level, no wrong bit
                                                          outside the flagged span
``wander_span_drift_r4``  top, READERS 4, TRACKS 2        the wander of ``wander_span_drift`` on
                                                          READERS 4, TRACKS 2, ISI_MEM 3, WINDOWS 4
                                                          and LLR_W 7, whose window after the span
                                                          gives a middle off the wander, no wrong bit
                                                          outside the flagged span
``fe_span_one_sided``     top                             the asperity case on data whose 64 samples
                                                          after the span lack one outer level, no
                                                          wrong decision outside the flagged span
``fe_span_tail_050``      top                             the asperity case at rate 0.5, whose tail
                                                          outlasts the hold, at the hangover of the
                                                          rate, no wrong decision outside the
                                                          flagged span
``tail_fade_050``         top                             three asperities at rate 0.5 whose linear
                                                          or exponential falls fade under the data
                                                          level, at the reset threshold and the
                                                          hangover of the rate, no wrong decision
                                                          outside the flagged spans
``ta_sync_reset``         top                             asperity over one reader's mark after reset
``ta_sync_skew``          top                             asperity over one reader's mark after a
                                                          sector that measured the skew
``ta_sync_lead``          top                             the leading reader misses its mark at the
                                                          64-bit skew limit
``ta_sync_offset``        top                             ``random_70`` with an asperity over reader
                                                          2's mark in a sector whose count offsets
                                                          differ from the measuring sector's
``skew_limit_slack``      top                             reader 0 trails by 64 bits at rate 0.83,
                                                          and the first sector measures 65
``asperity_hangover``     top                             200-bit asperity with a hangover of 80
                                                          samples after the tail hold
``asperity_weak``         top                             200-bit asperity of 30 ADC steps, whose
                                                          window sum falls below the threshold early
``acq_*``                 top                             16 sectors at rate 0.5 and 0.94, offsets of
                                                          +-0.5%, four write phases each
``acq_094_sweep_*``       top                             16 write phases per offset at rate 0.94,
                                                          at 30 dB and at 19 dB, with the earliest
                                                          mark the formatter allows
``acq_094_missing``       top                             the 19 dB sweep at -0.5% on seed 5003,
                                                          where reader 1 misses its mark in sector 11
                                                          and reader 2 in sector 13, and each must be
                                                          placed from the phase before its predicted
                                                          start
``acq_094_place_late``    top                             the 19 dB sweep at +0.5% on seed 5094,
                                                          where reader 0 takes a false mark in sector
                                                          14 and is corrected from a stored skew one
                                                          bit high, and track 0 must stay aligned
``acq_094_place_lost``    top                             the 19 dB sweep at +0.5% on seed 5040,
                                                          where reader 0's drift in sector 14 wraps
                                                          to -498, window 2 must count as lost, and
                                                          track 0 must stay aligned
``acq_050_borrow``        top                             asperity over preamble window 2 of the
                                                          earliest reader at rate 0.5, with another
                                                          reader 64 bits later, at a hangover of 16,
                                                          no wrong bit
``acq_050_borrow_rate``   top                             the same at the hangover of the rate, with
                                                          the sector flagged skew_fix, no wrong bit
``fe_restart_frozen``     top                             back-to-back sectors at rate 0.94, all ones
                                                          3 dB hot with every loop frozen, then an
                                                          adapting sector with no wrong bit
``slicer_110``            top                             110-periodic data at 24 dB through the
                                                          nominal target (16, 32, 16)
``ta_window_1``           top                             asperity that saturates preamble window 1 of
                                                          one reader's acquisition
``ta_window_2``           top                             asperity that saturates preamble window 2 of
                                                          one reader's acquisition
``skew_two_bits``         top                             asperity over one reader's mark in a sector
                                                          whose skew differs by two bits from the
                                                          stored one
``fe_gain_frozen``        top                             gain frozen, baseline free, preamble
                                                          estimate on, offset of 10 ADC steps
``skew_reset_40``         top                             reader 2 trails by 40 bits from the first
                                                          sector after reset
``skew_late_mark``        top                             reader 0 alone finds the mark of one sector
                                                          one bit late, at 20 dB
``skew_limit_window``     top                             reader 2 trails by 64 bits while the mark
                                                          search takes the best match in its window
``leader_asperity``       top, READERS 4                  asperity over preamble window 2 of lead
                                                          reader 0 at a rate offset of -0.5%
``low_snr``               top                             four sectors at 19 dB with jitter, reader
                                                          skew and a rate offset
``skew_missing_lead``     top                             reader 0 misses its mark in the first sector
                                                          after reset, reader 1 in the next
``skew_seek``             top                             stored skews cleared by firmware before the
                                                          sector from which two readers' skews change
``skew_load_reset``       top                             head's skews loaded by firmware after reset,
                                                          asperity over one reader's mark in the
                                                          first sector at rate 0.94
``skew_readback``         top                             stored skews and valid bits read back after
                                                          sectors, a clear and a load
``skew_window_back``      top                             asperity over a mark and the 15 bits before
                                                          it at rate 0.94, with the reader one bit
                                                          later than stored, placed from window 5
``skew_window_noisy``     top                             the 19 dB sweep with an asperity over one
                                                          reader's mark in every odd sector, where a
                                                          window clear of flags fits no phase
``start_pr121*``          top, default, TRACKS 2,         data bit 0 written 1 after a mark ending
                          ISI_MEM 3 and 2                 in 00 on a clean PR(1,2,1) channel, one
                                                          pass, equalizer loaded and frozen
``start_two_pass*``       top, default, TRACKS 2,         data 0 0 1 after the default mark on a
                          ISI_MEM 3 and 2                 clean PR(1,2,1) channel, two passes, rate
                                                          offset of 0.4%, equalizer adapting
``unit fe``               ``dv/unit/fe``                  preamble estimate, freezes, restarts,
                                                          erasure flags, tail holds and their limit,
                                                          the baseline after a flagged span
``unit eq2d``             ``dv/unit/eq2d``                periodic data, wrong start phases, spikes,
                                                          gaps in the input stream, no target drift
                                                          under zero-mean noise
``unit trellis``          ``dv/unit/trellis``             tentative decisions against an arithmetic
                                                          model and a long-traceback reference, two
                                                          targets, noisy, periodic and erased data,
                                                          survivors forced one bit late
``make test-model``       ``dv/model``                    self-tests of the bit-exact and
                                                          double-precision models
``make acq-budget``       ``dv/run_acq_budget.py``        phase error of the double-precision timing
                                                          recovery from block J to bit 100 at rates
                                                          0.5 and 0.94, offsets of ±0.5% and 16 start
                                                          phases with the unit test's noise and
                                                          jitter, outside CI
``throughput*``           top, throughput group           six full sectors at 1.5 Gb/s, sink ready
                                                          90%, always, or stalled, latency per sector,
                                                          three-pass rounds inside the absorbed-stall
                                                          rules and past the pass deadline
``iti_reset_shift``       top, throughput group           six full sectors at 1.5 Gb/s on a noise-free
                                                          channel with neighbour tracks at 0.1, taps
                                                          loaded 24 high in tap 1 and then adapted at
                                                          the reset shift, every tap write-back checked
``iti_reset_tracks_2``    top, throughput group           ``iti_reset_shift`` on READERS 4, TRACKS 2,
                                                          ISI_MEM 3, WINDOWS 4 and LLR_W 7, with a gap
                                                          that leaves room for both passes
``full_sector``           top, long suite                 one 36,864-bit sector, two passes
``random_*``              top                             cases drawn from a seed by
                                                          ``dv/tests/make_random.py`` (see below)
========================  ==============================  =============================================

The lifecycle tests, from ``retry_verdicts`` on, script the decoder model's
verdicts. A pass verdict is one beat long, and a fail verdict carries ``N / 8``
beats whose ``Le_dec`` values are the written bits at a fixed confidence. The
decoder model counts the beats that the verdict stream takes and fails the test
when fewer were taken than it offered. The scoreboard takes round-0 and
one-beat messages in tag order and each retry round only after the round before
it, and it matches every message bit-exactly with the model. Each of these
tests reads every statistics record over APB and matches it with the model's
record, checks the counters at the end, and raises and clears the interrupts
that its scenario sets. A monitor on the scheduler's
ports fails the test when its scenario is not reached: a waiting slot released
for a new sector or by pressure, a gate fall or a sector pulse during a retry
round, or a cut.

Every top-level test also compares the hard decisions of each track's data
messages with the written bits. It fails when a track's count exceeds the
case's ``bit_errors`` limit (0 when the case gives none), and when a sector
that the case means to deliver delivers no decisions.

The seed of ``acq_094_missing`` is taken from ``make placement``, which runs
the rate-0.94 sweep channel in the bit-exact model and reports, for every
sector, the readers that miss their marks and the tracks placed off their
bits. The case needs a mark missed after the first sector in a sweep that
places every track on its bits, and its ``stat_flags`` name the sectors with
the missing reader. Since the rebase of the delay line, seed 5005, which the
case used before, misses no mark. In
``make placement PLACEMENT_ARGS="--snr 19 --sweeps 128"`` (seeds 5000 to
5255, 4,096 sectors at 19 dB) a mark is missed after the first sector in 64
sectors, and 55 sweeps (34 at -0.5% and 21 at +0.5%) have such a sector and
place every track on its bits. Seed 5003 is one of them. The same target on
revision 8f5d323, before the timing look-ahead, placed track 2 of that
stimulus one bit early in sector 7, where reader 2 missed its mark. In the
simulator (``make test-top`` with ``--only acq_094_missing``) every message
and statistics record matches the model, tags 11 and 13 carry the missing
flag, and the tracks have 69, 48 and 59 wrong bits against the limit of 86.
If a later change removes these missed marks, you choose another seed from
the same study in this way.

``acq_094_place_late`` and ``acq_094_place_lost`` take seeds 5094 and 5040 of
the same study. In sector 14 of the first, reader 0 takes a false mark and
is corrected from a stored skew one bit high. Before the phase rule for a
reader corrected for distance it started one bit early and failed the
alignment check on track 0, and with the rule it reads its phase from the
windows before its predicted start and stays aligned. In sector 14 of
the second, reader 0 measures a drift of 526/1024 bit, which wraps to -498.
Without the drift limit its frequency preset had the wrong sign and its track
was lost, and with it window 2 counts as lost and the track stays aligned.

A case with ``erasure_check: true`` also runs the erasure check of
``dv/case_checks.py`` on every delivered round-0 sector. It takes each
track's final erasure flags from the bit-exact model, which the messages match,
and fails the test when one of these rules is broken:

* No decision is wrong outside a track's flagged positions.
* A track that no reader hit by the sector's asperity carries has no flag and
  no wrong decision. A reader carries a track when its cross-track weight in
  the channel generator is 0.1 or more.
* No track has a flag in a sector without an asperity, and a track has flags
  only from the readers that its ``EQ_READERS`` names.
* On a track that a hit reader carries, every flagged run starts no earlier
  than the front end's 15-sample look-ahead, one interpolator bit and 4
  equalizer positions before the asperity, and no later than its end plus the
  14 samples for which a burst can be held, the ``ta_hangover`` samples, one
  bit and 5 positions. A run is no longer than the asperity plus 30 samples of
  look-ahead and hold, the ``ta_hangover`` samples, 2 bits and the equalizer's
  9 further positions. The end is not bounded on its own, because data can
  keep the window sum's polarity, and so the hold, for a few samples after the
  asperity.
* The erasure count of the statistics record equals the number of flagged
  positions, summed over the tracks. A case without the ``lifecycle`` key
  reads every statistics record over APB for this.

``asperity``, ``asperity_hangover``, ``asperity_weak``, ``stat_missing``,
``ta_sync_offset``, ``ta_sync_lead``, ``ta_sync_reset`` and ``ta_sync_skew``
run the check. On revision 6b9aed6 it fails in all eight, because an
asperity on one reader flags every track, and in ``asperity``,
``asperity_hangover`` and ``asperity_weak`` 3 to 11 wrong decisions of the hit
reader's track lie outside its flags, on the rising edge and after the hold.
With the front end and equalizer that flag only the carrying readers' tracks
and the model that follows them (equalizer revision 39c7a08 and model
revision 583615a, run together in the simulator) the check holds in seven of
the eight.
``asperity_hangover``, ``ta_sync_reset``, ``ta_sync_skew`` and ``ta_sync_lead``
pass, and ``asperity``, ``stat_missing`` and ``ta_sync_offset`` fail only on
their bit-error limits, which count the guesses inside the flagged span. In
``asperity_weak`` 8 wrong decisions on track 1 follow its flags (bits 1057 to
1071), where the asperity's tail is still about 6 ADC steps. With the front end's
later rule, which looks 15 samples ahead and ends the hold only after eight
samples without the asperity's polarity (model revision 71b1d25, checked on
the model alone), the check holds in all eight. In the simulator on revision
4982f9b (``make test-top`` with ``--only``) all eight pass the check and their
limits.

The bit-error limits of ``asperity``, ``asperity_hangover``, ``stat_missing``
and ``ta_sync_offset`` were set for the earlier flags. They are now derived
from the front end's span rule, as each case's comment shows: about half of
the ``n`` positions that the rule lets the hit reader's track flag are guessed
wrong in one pass, and the limit is ``n / 2`` plus four standard deviations
(``2 sqrt(n)``). The limits are 160, 193, 36 and 27. With the model of
revision 71b1d25 the cases have 111, 135, 30 and 10 wrong decisions inside the
span, all on the hit reader's track, and in the simulator on revision 4982f9b
(``make test-top``) 111, 135, 28 and 10.

A case with ``target_check`` reads every track's ``EQ_TARGET_LAST`` over APB
once all its sectors are done and matches it with the adapted target of the
model's last sector. The check also fails the test when a track's target has
not closed the largest gap to the channel's target named in the case by
``least_move`` LSBs, or has moved a coefficient away from it. ``gpr_target``
runs it and passes in the simulator on revision 3855f6d with the target
ending at 38 or 39 from 48 (``make test-top TOP_ARGS="--only gpr_target"``).
Its adapted target differs from the loaded one on every track, and a coverage
run of this test alone (``dv/coverage/run_coverage.py --units --top
gpr_target``) hits COVER_GPR, and ``make coverage`` now includes it.

A case with ``taps_check`` has the testbench compare every tap write-back of
every canceller (``taps_next`` in the clock of ``taps_next_valid``) with the
model's, in order, and a missing or extra write-back fails the test.
``dv/case_checks.py`` then fits the channel's taps for each track and present
neighbour by least squares, from the model's equalized samples and the written
bits. The test fails when the largest tap error of a write-back exceeds both
the one before it and ``within``, or when the last write-back ends more than
``within`` from the fit. With ``byte_writes`` a register write strobes only the
byte lanes that change, so a field that the case never sets keeps the design's
reset value. ``iti_reset_shift`` sets LOAD this way and so runs every sector
at the reset value of ``ITI_CTRL``'s SHIFT, which the model takes from the
register map.

Both canceller cases equalize each track with its nearest reader alone toward
``1 + 2D + D^2``, so that the neighbour tracks stay in the samples. The fitted
channel taps are about (11, 21, 11, 0, 0), and ``within`` is 2. The
table gives the cases with the RTL of revision 18f6116, whose reset shift is
8, and with the reset shift of 10 (``make test-throughput`` with ``--only``).
The taps are tap 1 of track 1's neighbour 0 after each sector.

======================  =====  ==========  ============================  =======
Test                    Shift  Wrong bits  Tap 1 after sectors 0 to 5    Result
======================  =====  ==========  ============================  =======
``iti_reset_shift``     8      0, 1230, 0  -15, 67, -36, 93, -68, 127    fail
``iti_reset_shift``     10     0, 0, 0     34, 27, 24, 22, 22, 22        pass
``iti_reset_tracks_2``  8      0, 0        -14, 63, -29, 81, -51, 107    fail
``iti_reset_tracks_2``  10     0, 0        34, 27, 24, 22, 21, 21        pass
======================  =====  ==========  ============================  =======

At shift 8 the wrong bits of ``iti_reset_shift`` are 8, 2, 177 and 1043 in
sectors 2 to 5, the messages differ from the model's from sector 1 on, and
the tap check fails on every present neighbour. ``iti_reset_tracks_2`` loses
no bit in its six sectors, and it fails on the model match and the tap check.

Random cases
------------

``dv/tests/make_random.py`` draws top-level cases from a seed and writes them
as ``random_NN.yaml``, with seed ``100 + NN`` for case ``NN``. The cases
``random_01`` to ``random_10``, ``random_41``, ``random_52``, ``random_54``
and ``random_70`` are in the default suite. ``random_52`` is a pressure case at
28 dB in which the generator expects two rounds to be cut, and ``random_54``
runs retry rounds in two sectors with a sector aborted by the gate between
them. They come from the draw of ``random_42`` to ``random_61``, all 20 of
which pass in the simulator at revision ea714da (``make test-top`` with
``--case``). ``random_70`` was written by
``python3 dv/tests/make_random.py --first 70 --count 1 --out dv/tests/cases``.
You draw further cases into a folder of your own and run them with the ``--case``
option of the runner, which takes the seed from the case file::

   python3 dv/tests/make_random.py --first 11 --count 10 --out build/random
   make test-top TOP_ARGS="--case build/random/random_11.yaml"

Every draw stays inside the rules of the specification and the register map.

==================  ==============================================================
Item                Drawn values
==================  ==============================================================
Sectors             3 to 5, of 1,600 to 4,096 bits in steps of 32 (6,144 to
                    12,288 under pressure), with a new length only where the
                    sector is armed
Arming              the first sector always, each later one with probability 0.6,
                    otherwise the sector runs from the bank in force
Detection           LLR scale 6 to 20, on-the-fly budget 0 to 4 or 9, retry on
                    in three sectors of five, retry budget 0 to 11, round size
                    0 to 4
Canceller           taps loaded in every armed sector (centre 6 to 16, sides 0
                    to 4), shift 6 to 10, frozen in a quarter of the tracks
Equalizer           tap and target shifts of 7 to 9 in three armed sectors of ten
Sync mark           one of 0x069D, 0x0B3D and 0x1E2D, and at 30 dB and above at
                    most one sector with an unmatched mark (threshold 0)
Channel             SNR 26 to 32 dB, rate 0.5 to 0.94 with an offset within
                    0.25%, any write phase, reader skews spread over 0 to 64 bits
Formatter           preamble 216 to 320 bits, postamble 80 to 128 bits, gate
                    lead 0 to 48 clocks
Gate                after every sector but the last the gate stays high, falls
                    between sectors, falls 16 to 64 bits after the last data bit,
                    or aborts the sector in mid-data or before its mark
Sink                ready 40% to 100%, and in half of the relaxed cases a stall
                    of 50 to 1,200 clocks that repeats every 850 to 5,200 clocks
Decoder             gaps in 0% to 40% of the verdict beats, and in a retry
                    sector failing rounds among 0 to 2 on some or all tracks at
                    confidence 6 to 31, or in one sector of five at confidence
                    6 with every 7th, 9th or 13th value wrong where the LLR
                    scale is 8 or more
==================  ==============================================================

A case follows one of two profiles. A relaxed case stretches the gap before a
sector until the sector two places earlier has left its slot, retry rounds
included, estimated from the pass length, the sink's ready rate and stalls and
the verdict length with a margin of 30%, so that no slot is cut, released from
``WAIT`` or overrun. Its interrupts are raised and cleared as in the
lifecycle tests. A pressure case has retry off, on-the-fly budgets of 3 to 12,
a rate of 0.88 to 0.94, the sink ready 95% or more and one sector length for
all of its sectors. Its sectors are spaced so that a sector period covers one
pass and one message plus 80 clocks, so that a slot that is cut is free again
before the sector after next fills. The generator draws the length from 6,144
to 12,288 bits, up to 40 times, until a round of two passes outlasts the time from its sector's
last bit to the fill two sectors later. At other lengths a cut needs a round
of three or more passes, because the pass engine keeps up with the sectors at
two. The messages of a pressure case may carry any cut, as in
``pressure_cut``, and its interrupts are not checked.

Each case has the ``lifecycle`` key, so every message, statistics record and
counter is matched with the model. The bit-error limit follows from the SNR. It
is 0 at 30 dB and above. Below 30 dB it is one error per 4,096 decided bits of
a track, counting each sector's round 0 and every retry round that its
verdicts can cause, and at least 2. Wrong decoder values are kept at a low
confidence, because a retry round of one pass follows strong wrong values
against a weak channel, and the decisions they turn would count against a
limit meant for the channel. Every sector that is neither aborted nor
given an unmatched mark must deliver decisions.

The random cases run in the default build only. They draw no reset, overrun,
asperity, rate change between sectors or new front-end, timing or equalizer
tap values.

The generator places the sector pulse in the last clock that the latest reader
spends at least 208 bits before its mark, and it refuses a sector whose
preamble leaves that clock outside the preamble at the latest reader. A clock
spans almost four bits and the samples fall at any phase, so a preamble must
be longer than 208 bits by up to seven sample periods. A 208-bit preamble is
always refused, and 216 bits is the shortest preamble that the generator
draws.

Earlier draws took 208-bit preambles, whose pulse could come a clock or two
before the latest reader reached the preamble. That stimulus broke the
formatter rule of the specification (Sector format and formatter timing). In
``random_02`` the pulse of tag 2 came 3.6 to 6.1 bits before the preamble of
reader 1, the latest reader, so window 1 of its acquisition took samples of
the gap, whose 2T phase jumps at the preamble start, and the sector aborted.
The cases ``random_01``, ``random_02``, ``random_07``, ``random_09``,
``random_10``, ``random_41``, ``random_54`` and ``random_70`` were drawn
again from their seeds with the corrected generator. Each 208-bit preamble is
now 216 bits, and where the generator derives the gap before such a sector
from its preamble, that gap is 8 bits shorter, so the sector pitch is kept.
Sector lengths, settings, gates, sink and limits are unchanged. This does not
weaken the tests, because the block is specified only for a pulse inside the
preamble, and the pulse still comes with the least lead that the rule allows.
For the same reason ``ta_sync_offset`` and the ``throughput*`` cases have
216-bit preambles, so a back-to-back sector period is 9,914 clocks, and
``throughput_stall_3pass`` has 8 bits less gap to keep its period of 15,501
clocks.

The bit-exact model was run on every case of the default and throughput
suites before and after the change (revisions 7440cc6 and dbcbfb4). The
stimulus and every expected file are unchanged in all cases but the ones
named above. Of those, only ``random_02`` and the ``throughput*`` cases other
than ``throughput_3pass_cut`` changed outcome. Tag 2 of ``random_02`` is now
delivered, and the throughput cases keep every sector but have different bit
errors. In the simulator at revision dbcbfb4 (``make test-top`` and ``make
test-throughput`` with ``--only``) the eight random cases pass,
``ta_sync_offset`` fails as before with the same wrong decisions,
``throughput``, ``throughput_ready``, ``throughput_stall`` and
``throughput_snr28`` pass, and ``throughput_stall_3pass`` and
``throughput_3pass_cut`` failed as then listed in ``dv/known_issues.txt``. In
the integration run of revision f35cff6 (``make test-top`` and ``make
test-throughput``) all of these cases pass.

Since the rounded equalizer updates, early stop ends every sector of
``throughput_3pass_cut`` after two passes at 34 dB, so its rounds no longer ran
three passes. Its first sector now loads canceller taps of -56 at the centre,
which makes its second pass change decisions, so that round runs all three
passes. The sectors that follow load zero taps. The case expects sectors 0 to
3 to be cut, which the pressure rule and the budgets of the scheduler
specification give for a 9,914-clock period (the derivation is in the case
file). Sector 0 is cut in its third pass and each of sectors 1 to 3 in its
second. It passes in the simulator on revision 6b9aed6 (``make
test-throughput TOP_ARGS="--only throughput_3pass_cut"``), with 5 wrong
decisions on track 1 from the third pass of sector 0 against a limit of 10.

Every sector of ``throughput_stall_3pass`` loads canceller taps of -52 at
the centre. In the model the second and the third pass of every sector each
change 13 to 17 decisions on track 1, so no round stops early, and 3 wrong
decisions remain on track 1 over the six sectors against the case's limit of
10. Taps of -48 leave sector 0 at two passes, and taps of -56 leave 30 wrong
decisions. The case sets ``passes_check: 3``, so ``dv/case_checks.py`` reads
every statistics record after the last sector has been programmed, and the
test fails unless the model and ``STAT_INFO`` both give three passes for
every tag. The test passes in the simulator (``make test-throughput
TOP_ARGS="--only throughput_stall_3pass"``) with three passes in every
record, a worst latency of 21,841 clocks (1.41 periods) and 3 wrong decisions
on track 1. With the former taps of -34 the same run fails that check,
because every round stops after two passes.

``ta_window_1`` mirrors ``ta_window_2`` with an asperity over window 1 of
reader 1's acquisition. The asperity's tail keeps the detector's hold over
window 2 as well, and the hold ends on the small window sums of the preamble
well before the sync mark. The case therefore checks the rule for a reader
whose windows are both lost.
It expects ``no_estimate`` on tag 0 and no flag on tag 1, and no wrong
decision outside the flagged span.

Features
--------

=======================================  ==================================  ================  ===============
Feature                                  Test                                Cover point       Status
=======================================  ==================================  ================  ===============
ADC input, four samples per reader       every top-level test                COVER_ADC         covered
Asymmetry, gain and baseline loops       ``unit fe``, ``fe_loops``           COVER_FE          covered
Thermal asperity erasure                 ``asperity``                        COVER_TA          covered
Farrow interpolation, loop, pull-in      ``unit itr``                        COVER_8           covered
Sync mark with up to two bit errors      ``unit sync``                       COVER_SYNC        covered
Sync failure message                     ``sync_fail``, ``merge_stall``      COVER_SYNC_FAIL   covered
Skew measurement and deskew              ``unit sync``, ``skew_limit``       COVER_SKEW        covered
Two-dimensional equalizer and LMS        ``unit eq2d``, top-level tests      COVER_EQ          covered
GPR target adaptation                    ``gpr_target``                      COVER_GPR         covered
Triple-buffered sector store             ``unit itc``, top-level tests       COVER_SBUF        covered
Row max-log-MAP lanes, warm-up           ``unit row``, ``two_pass_w*``       COVER_ROW         covered
ITI canceller and tap adaptation         ``unit col``, ``two_pass_w*``,      COVER_ITI         covered
                                         ``iti_reset_shift``
Column trellis, one-sided boundaries     ``unit col``, ``two_pass_w*``       COVER_COL         covered
Two passes on the fly, early stop        ``unit itc``, ``two_pass_w*``       COVER_OTF         covered
Retry rounds from the buffer             ``unit itc``, ``retry_verdicts``    COVER_RETRY       covered
Syndrome-pass stop                       ``unit itc``, ``retry_verdicts``    COVER_PASS        covered
LLR stream, tags, backpressure           ``back_to_back``, ``reset_mid``     COVER_LLR         covered
Verdict stream at the top level          ``retry_verdicts``, ``gate_retry``  COVER_EXT         covered
APB registers and banks                  ``unit regs``                       COVER_REGS        covered
Interrupt line                           ``unit regs``, lifecycle tests      COVER_IRQ         covered
Statistics queue                         ``unit regs``, ``stat_missing``     COVER_STAT        covered
Budget cut of the oldest sector          ``unit itc``, ``pressure_cut``      COVER_CUT         covered
Overrun message                          ``unit itc``, ``overrun_recover``   COVER_OVERRUN     covered
Merged one-beat messages                 ``unit itc``, ``merge_stall``       COVER_11          covered
Reset in fill, pass, send, APB write     ``reset_*``, ``unit regs``          COVER_RESET       covered
Every build parameter value              top-level suite builds              COVER_BUILD       covered
=======================================  ==================================  ================  ===============

The status says whether a test drives the scenario. Whether that test passes
today is recorded in ``dv/known_issues.txt`` and in the coverage report.

The top-level suite runs ``single`` in every build that changes one parameter
from the default (``readers_2`` to ``llr_w_7``) and two passes at WINDOWS 2, 7
and 8, so every value of every build parameter runs at the top level. READERS 2
needs TRACKS 2 or 1 (see the specification, Build configuration), so
``readers_2`` runs two readers over two tracks and ``readers_2_tracks_1`` two
readers over one track.

The channel generator places the readers of every build as the specification's
reader layout gives them. ``dv/run_accuracy.py --layouts`` checks that each
layout can decode every track at 30 dB with ideal timing, with samples taken
at the bit centres, a least-squares equalizer and the double-precision
detector, and that the tracks each reader carries and the timing sources
agree with the reset values of ``EQ_READERS`` and ``ITR_SOURCE``. In the run of
revision 7e409ee (``make accuracy ACCURACY_ARGS=--layouts``) all 8 layouts of
the table decoded without error.

A case can ask for three checks beyond the bit-error limit. With
``check_alignment`` the testbench counts each message's wrong decisions with
the written bits moved by up to three bits either way, and fails a message
whose count at its own position is not the smallest, which catches a track
that slips by a bit within the limit. ``stat_flags`` gives the statistics
flags that the record of each listed sector must carry, exactly, and
``stat_flags_never`` the flags that no record may carry. The runner checks
both apart from the model. With ``least_confidence`` the testbench also fails
every right decision whose LLR magnitude is below that fraction of the
largest LLR, rounded up (16 of 31 for a fraction of 0.5 at LLR_W 6). For
every data message the testbench lists the first four wrong or unconfident
decisions with their positions and LLRs. The limit of a case below 30 dB is derived with
``dv/run_accuracy.py --limit CASE``. It runs the double-precision chain on the
case's channel 0.3 dB below its SNR over eight other seeds, leaves out (and
reports) tracks that lose lock, and allows the worst track's mean count over
the case's bits plus three standard deviations.

``start_pr121`` and ``start_two_pass`` check that the column stage and the
canceller take the last ``ISI_MEM`` bits of the sync mark as known symbols
before data bit 0. Their channel has the PR(1,2,1) response
(``response: pr121`` in the case's channel), no noise, and a lone centre tap
of 511 on the reader over each track (``eq_start``), so the equalized sample
is twice the read-back and fits the target (64, 32). Every data bit must be
right and carry at least half the largest LLR. ``start_pr121`` writes the
mark 0x069C, sets ``SYNC_PATTERN`` to it and writes data bit 0 as 1 on every
track (``first_bits``), with one pass at an LLR scale of 16. ``start_two_pass``
writes the default mark and data starting 0 0 1, with two passes at an LLR
scale of 255, a rate offset of +0.4% and the equalizer adapting from the same
start. Its sectors are 1,024 bits apart, so that no round is cut, and
``passes_check`` makes sure that every round ran both passes. Both cases have
six sectors, and the suite runs each in the default build, at TRACKS 2 and at
ISI_MEM 3 and 2.

Against the RTL of revision 18f6116, which still reads the lane-0 head as
void, every variant fails its bit check, and with the model of that revision
every message matched. In ``start_pr121`` bit 0 had an LLR of 0 on 16 of the
18 delivered tracks, and so a wrong decision, and an LLR of 1 on the other
two, while every other bit was right. At TRACKS 2 bit 0 was wrong on 11 of 12
tracks. In ``start_two_pass`` bit 2 was decided 0 with an LLR of 0 on four
tracks, after bit 1 had an LLR of 0 in the first pass, and 11 more decisions
of bits 0 to 2 fell below the floor. At TRACKS 2 bit 2 was wrong on three
tracks. The ISI_MEM 3 and 2 variants gave the same counts as the default
build. The canceller's part of the rule changes no LLR in these cases,
because the running taps stay within two LSBs of zero. It is checked by the
model's self-test ``test_canceller_takes_mark_bits``.

Corner cases and targets
------------------------

============================================  =====================================  ============  ==========
Case                                          Test                                   Cover point   Status
============================================  =====================================  ============  ==========
Skew at the deskew limit                      ``skew_limit``, ``ta_sync_lead``,      COVER_S5      covered
                                              ``skew_limit_slack``
Thermal asperity of 200 bits in mid-sector    ``asperity``, ``asperity_hangover``,   COVER_TA      covered
                                              ``asperity_weak``
Rate ratio 0.5 and 0.94                       ``rate_050``, ``rate_094``, ``acq_*``  COVER_RATE    covered
Periodic or all-ones data, LMS frozen         ``freeze_periodic``                    COVER_FREEZE  covered
Gate dropped mid-iteration, next sector in    ``gate_retry``, ``gate_mid``           COVER_1       covered
Path-metric spread in the modulo range        row assertions, ``unit row``           COVER_10      covered
Every sector leaves once, in order            top scoreboard, ``unit itc``           COVER_ORDER   covered
Passes never exceed the budget                itc assertion, ``unit itc``            COVER_5       covered
Throughput, three tracks at 1.5 Gb/s          ``throughput*``                        COVER_9       covered
Accuracy within 0.3 dB of the float model     ``make accuracy``                      COVER_BER     met
Acquisition within 100 bits, RMS phase error  ``unit itr``, ``acq_*``                COVER_8       partly met
Latency under two sector times                ``throughput*``                        COVER_LAT     covered
============================================  =====================================  ============  ==========

The gate test drops the gate while the sector is still in FILL and the previous
sector is in its passes. A fall while the aborted sector itself iterates
cannot happen, because a fall only aborts a sector that has not finished FILL.

Design review findings
----------------------

===========  ====================================================  ===================================  =======
Cover point  Scenario                                              Test                                 Status
===========  ====================================================  ===================================  =======
COVER_1      gate fall right after the last bit completes the      ``gate_after_last``, ``gate_mid``,   partly
             sector, a fall in mid-sector aborts it, and back-to-  ``gate_retry``, ``settings_retry``,
             back sectors change every per-sector setting          ``settings_values``,
                                                                   ``settings_nominal``,
                                                                   ``settings_eq``
COVER_2      one reader's mark erased, after reset and after a     ``unit sync``, ``ta_sync_reset``,    covered
             sector that measured the skew                         ``ta_sync_skew``
COVER_3      retry on, back-to-back, older sector fails and        ``unit itc``, ``retry_verdicts``     covered
             younger passes, order and verdict matching checked
COVER_4      track 0 fails in full, the others pass in one beat,   ``unit itc``, ``retry_verdicts``     covered
             matched bit-exactly from random RAM contents
COVER_5      every verdict fails, R does not divide the budget     ``unit itc``, ``retry_verdicts``     covered
COVER_6      bit-exact LLRs at WINDOWS 2, 7 and 8, two passes      ``two_pass_w2``, ``two_pass_w7``,    covered
                                                                   ``two_pass_w8``
COVER_7      ITI taps start at zero and converge over sectors      ``unit col``, ``throughput*``        covered
COVER_8      acquisition at rate 0.5 and 0.94, offsets of ±0.5%,   ``unit itr``, ``acq_*``              covered
             16 start phases
COVER_9      throughput on back-to-back sectors, sink ready 90%    ``throughput``                       covered
COVER_10     ISI_MEM 4, LLR_W 7, largest a-priori, assertions on   ``unit row`` (``run.sh``)            covered
COVER_11     sink stalls while several sectors fail in a row       ``merge_stall``, ``unit itc``        covered
COVER_S1     pulse and gate fall timed for a reader 64 bits late   ``skew_limit``,                      covered
                                                                   ``gate_skew_limit``
COVER_S2     retry on, slot in WAIT released when a sector would   ``wait_release``, ``wait_pressure``  covered
             overrun
COVER_S3     a verdict that matches no slot is consumed, counted   ``unit itc``, ``retry_verdicts``,    covered
                                                                   ``wait_release``
COVER_S4     second preamble estimate corrects the NCO phase       ``unit itr``                         covered
COVER_S5     a leading reader misses its mark at the skew limit    ``unit sync``, ``ta_sync_lead``      covered
COVER_F1     110 and 100-periodic data with the target (16, 32,    ``unit trellis``, ``slicer_110``     covered
             16), tentative decisions upset by one bit
COVER_F2     an erased, constant preamble window 2                 ``ta_window_2``, ``ta_window_1``     covered
COVER_F3     a start marker in block J, a plain marker during an   ``unit itr``, three model            covered
             acquisition, the preset at the first loop update      self-tests (``make test-model``)
COVER_F4     a missing reader whose stored skew is two bits off    ``skew_two_bits``                    covered
COVER_F5     gain frozen and baseline free with a preamble         ``fe_gain_frozen``                   covered
             estimate whose gain differs from the frozen one
COVER_F6     three-pass rounds on either side of the pass          ``throughput_stall_3pass``,          covered
             deadline                                              ``throughput_3pass_cut``
COVER_F8     an APB read held across reset returns the reset       ``unit regs``                        covered
             value
COVER_R1     a large skew in the first sector after reset, and     ``skew_reset_40``,                   covered
             one reader's mark one bit late against valid stored   ``skew_late_mark``,
             skews, and stored skews cleared before new ones       ``skew_missing_lead``,
                                                                   ``skew_seek``
COVER_R2     acquisition within 100 bits at rate 0.94 and -0.5 %   ``unit itr``                         covered
             from the window-2 kick and the aided preamble
COVER_R3     a 200-bit asperity on one reader flags only the       erasure-check cases, ``unit fe``,    covered
             tracks it carries, over the whole replaced span       ``unit eq2d``
COVER_R4     a reader 64 bits behind with the best-match window    ``skew_limit_window``                covered
COVER_R5     an asperity over the lead reader's preamble window    ``leader_asperity``                  covered
             while another reader follows its timing
COVER_T1     an asperity over preamble window 2 after reset        ``ta_window_2``, ``ta_window_1``,    covered
             flags the reader's own mark                           ``unit sync``
COVER_T2     four readers over three tracks from the tests'        ``readers_4``                        covered
             least-squares start taps
COVER_T3     the asperity hold on the 2T preamble ends before      ``ta_window_1``, ``ta_window_2``,    covered
             the sync mark                                         ``leader_asperity``, ``unit fe``
COVER_A1     the look-ahead's kick in block J at rates 0.5 and     ``unit itr``                         covered
             0.94, and a start marker on the look-ahead in block
             J's clock and one clock later
COVER_A2     a reader without an estimate takes ``F = 0`` in       ``unit itr``                         covered
             block J and the substitute in block J + 2, and keeps
             it when another reader offers an estimate later
===========  ====================================================  ===================================  =======

Every scenario now runs in at least one top-level test. The gaps that remain
are these:

* COVER_1 changes every setting group between sectors in ``settings_retry``,
  and the values of the front-end, sync-pattern and detector settings in
  ``settings_values``. ``settings_nominal`` changes the nominal target, with a
  window-2 angle more than half a bit below the new target's angle on one
  reader, and ``settings_eq`` loads new equalizer taps and targets solved for
  the channel.
  No test changes the NCO step between sectors, because the channel generator
  keeps one rate for a whole case.
* The throughput tests and the latency monitor (COVER_9, COVER_LAT) are
  described with their results in ``doc/performance.rst``. The accuracy run
  (COVER_BER) gives every sector its own reader skews over the deskew range,
  a rate offset within 0.5% and 0.05 bit of position jitter. Each measured
  sector follows a short sector on the same track that is not counted, so it
  finds valid stored skews. The run fails on every lost sector and every
  track delivered away from its own position. ``make accuracy`` on revisions
  6568468 and 40c7299 lost no sector and misaligned no track at 19, 20 and
  21 dB, and the gap was 0.16 dB against the target of 0.3 dB
  (``doc/performance.rst``).
* A cut can end a round after any of its passes, so ``pressure_cut`` accepts
  the message of every shorter cut round and checks that at least one cut
  happened. It does not predict the pass at which each cut lands, and it does
  not tie the cut flag of a message to that of its statistics record.
* The faults F1, F2, F4 and F5 of the third review each have a top-level
  case that failed on the written bits before its fix. ``ta_window_2``,
  ``skew_two_bits`` and ``fe_gain_frozen`` passed with the fixes. F1 is
  fixed by the trellis that replaced the slicer: ``unit trellis`` upsets its
  decisions on noisy 110 and 100-periodic data and checks that they recover,
  and ``slicer_110`` passes. ``test_trellis_recovers_on_110_data`` in
  ``make test-model`` forces the model trellis's survivors one bit late on
  noisy 110-periodic data and allows at most eight wrong decisions after the
  forced stretch in each of 20 runs. F3 is covered by the collision runs of ``unit itr``
  and three model self-tests, and F8 by ``unit regs``. F7 corrected a bound
  in the text and has no test.
* The reset tests run in the default build only, with one reset per test, and
  none resets during a verdict message or a retry round.
* ``freeze_periodic`` checks frozen adaptation through the LLRs and
  statistics, which match a model whose target and canceller taps do not move.
  The equalizer taps and front-end loop values are not visible at the ports,
  so their freeze is checked only through those LLRs.
* The cover points that a signal of ``sol_top`` can show are written as
  ``cover property`` statements in ``dv/coverage/sol_cover_top.sv``, which is
  bound into the top level in the coverage builds. They are COVER_1 to COVER_3,
  COVER_11, and COVER_ADC, COVER_FE, COVER_TA, COVER_SYNC, COVER_SKEW,
  COVER_EQ, COVER_GPR, COVER_SBUF, COVER_ROW, COVER_ITI, COVER_COL, COVER_OTF,
  COVER_RETRY, COVER_PASS, COVER_LLR, COVER_EXT, COVER_REGS, COVER_IRQ,
  COVER_STAT, COVER_CUT, COVER_OVERRUN, COVER_SYNC_FAIL, COVER_FREEZE and
  COVER_RESET. The others (COVER_4 to COVER_10, COVER_S1 to COVER_S5,
  COVER_RATE, COVER_ORDER, COVER_LAT, COVER_BER, COVER_BUILD and the COVER_F,
  COVER_R and COVER_T points of the review findings) describe a
  whole scenario, an assertion or a measurement. They are reached by running
  their test, whose checks must pass, and are not counted by the coverage run.

Code coverage
-------------

Line and branch coverage of the RTL is measured under Verilator by
``dv/coverage/run_coverage.py``, which ``make coverage`` runs. The run takes
the unit testbenches other than ``unit trellis`` and 18 top-level tests in the
default and single-track builds, chosen to reach every counted cover point.
``make coverage`` adds ``--all-builds``, which runs one test in each of the
other 13 builds of the top-level suite, so every build of the suite is
measured. The target is 90% of the lines and 90% of the branches over every
RTL file, and every counted cover point must be hit. Excluded lines are listed
in ``dv/coverage/exclusions.txt``, each with its reason.
``dv/coverage/README.rst`` describes the run and its latest figures. In the
integration run of revision f35cff6 (``make coverage``) the lines reached
99.4% and the branches 98.3%, and all 28 counted cover points were hit.
