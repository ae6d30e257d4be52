Test plan
=========

Solingen-TDMR is verified by unit testbenches for the hardest units and by one
top-level testbench that drives ``sol_top`` through bus-functional models of
the ADCs, the formatter, the LDPC decoder and APB. Expected values come from
the bit-exact NumPy model in ``dv/model`` or, in the unit testbenches, from an
independent implementation written from the unit's specification section. Every
test runs on a fixed seed in the simulator and under Verilator, prints its
progress and ends with a ``N passed, N failed`` line.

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

======================  ==============================  =============================================
Test                    Where                           What it drives
======================  ==============================  =============================================
``unit sync``           ``dv/unit/sync``                mark errors at every lane offset, skews,
                                                        missing readers, sync failures, resets
``unit itr``            ``dv/unit/itr``                 front end and timing recovery acquisition
                                                        at both rate ends, offsets and 16 phases
``unit row``            ``dv/unit/row``                 row lanes against the model's vectors, six
                                                        build corners, random initial state
``unit col``            ``dv/unit/col``                 canceller and column stage, tap adaptation
                                                        and convergence
``unit itc``            ``dv/unit/itc``                 scheduler and sector buffer handoff, cuts,
                                                        overruns, merging, retry rounds, resets
``unit regs``           ``dv/unit/regs``                reset values, strobes, errors, banks,
                                                        interrupts, statistics queue, reset
``single``              top, every build of the suite   one sector, one pass
``back_to_back``        top                             four sectors with their own settings, sink
                                                        ready 60%
``rate_050``            top                             rate ratio 0.5
``rate_094``            top                             rate ratio 0.94
``skew_limit``          top                             reader skews 0, 32 and 64 bits
``asperity``            top                             200-bit thermal asperity in mid-sector
``gate_after_last``     top                             gate falls 16 bits after the last data bit
``gate_mid``            top                             gate falls in mid-sector, next sector follows
``sync_fail``           top                             a sector whose mark no reader matches
``merge_stall``         top                             ten sync failures while the sink stalls
``reset_mid``           top                             reset in mid-traffic, pulse in the first
                                                        clock after it
``two_pass_w*``         top, WINDOWS 2, 7 and 8         two passes with ITI taps loaded
``retry_verdicts``      top                             retry on, the older sector fails until its
                                                        eight passes are spent, the younger passes,
                                                        one track fails alone, a stray verdict
``gate_retry``          top                             gate falls while the older sector runs a
                                                        retry round, next sector follows
``wait_release``        top                             every slot sent or waiting when a sector
                                                        arrives, late failing verdict
``wait_pressure``       top                             a waiting slot released by pressure while
                                                        the third sector fills
``pressure_cut``        top                             back-to-back sectors, budget 6, so rounds
                                                        are cut
``overrun_recover``     top                             sink stalls until two sectors overrun, then
                                                        a sector and a sync failure follow
``settings_retry``      top                             every setting group changes between sectors,
                                                        two sectors armed during a retry round
``settings_values``     top                             new values of the front-end, sync pattern and
                                                        detector settings in back-to-back sectors
``settings_nominal``    top                             the timing recovery's nominal target changes
                                                        between sectors
``settings_eq``         top                             new equalizer taps and target values loaded
                                                        for a sector
``freeze_periodic``     top                             periodic and all-ones data, adaptation
                                                        frozen and then on
``abort_after_three``   top                             gate falls in the fourth of five sectors
``stat_missing``        top                             asperity over one reader's mark, so the
                                                        record shows a missing reader and erasures
``reset_fill``          top                             reset while a sector fills, the next pulse
                                                        in reset
``reset_pass``          top                             reset during a pass between two fills
``reset_send``          top                             reset while a partly sent message waits on
                                                        a stalled sink
``reset_apb``           top                             reset in the access phase of a register write
``reset_pulse``         top                             sector pulse sampled in the last clock of
                                                        reset
``reset_short``         top                             reset that spans one clock edge
``eq_fast``             top                             fast equalizer and target adaptation at rate
                                                        0.5
``fe_loops``            top                             +3 and -3 dB gain error, baseline offset with
                                                        wander, 12% asymmetry, preamble estimate
``ta_sync_reset``       top                             asperity over one reader's mark after reset
``ta_sync_skew``        top                             asperity over one reader's mark after a
                                                        sector that measured the skew
``ta_sync_lead``        top                             the leading reader misses its mark at the
                                                        64-bit skew limit
``asperity_hangover``   top                             200-bit asperity with a hangover that covers
                                                        its tail
``acq_*``               top                             16 sectors at rate 0.5 and 0.94, offsets of
                                                        +-0.5%, four write phases each
``unit fe``             ``dv/unit/fe``                  preamble estimate, freezes, restarts,
                                                        erasure flags
``unit eq2d``           ``dv/unit/eq2d``                periodic data, wrong start phases, spikes,
                                                        gaps in the input stream
``make test-model``     ``dv/model``                    self-tests of the bit-exact and
                                                        double-precision models
``throughput*``         top, throughput group           six full sectors at 1.5 Gb/s, sink ready
                                                        90%, always, or stalled, latency per sector
``full_sector``         top, long suite                 one 36,864-bit sector, two passes
======================  ==============================  =============================================

The lifecycle tests, from ``retry_verdicts`` on, script the decoder model's
verdicts. A pass verdict is one beat long, and a fail verdict carries ``N / 8``
beats whose ``Le_dec`` values are the written bits at a fixed confidence. The
scoreboard takes round-0 and one-beat messages in tag order and each retry
round only after the round before it, and it matches every message bit-exactly
with the model. Each of these tests reads every statistics record over APB and
matches it with the model's record, checks the counters at the end, and raises
and clears the interrupts that its scenario sets. A monitor on the scheduler's
ports fails the test when its scenario is not reached: a waiting slot released
for a new sector or by pressure, a gate fall or a sector pulse during a retry
round, or a cut.

Every top-level test also compares the hard decisions of each track's data
messages with the written bits. It fails when a track's count exceeds the
case's ``bit_errors`` limit (0 when the case gives none), and when a sector
that the case means to deliver delivers no decisions.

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
Two-dimensional equalizer and LMS        ``unit eq2d``, top-level tests      COVER_EQ          partly
GPR target adaptation                    top-level tests                     COVER_GPR         partly
Triple-buffered sector store             ``unit itc``, top-level tests       COVER_SBUF        covered
Row max-log-MAP lanes, warm-up           ``unit row``, ``two_pass_w*``       COVER_ROW         covered
ITI canceller and tap adaptation         ``unit col``, ``two_pass_w*``       COVER_ITI         covered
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
and 8, so every value of every build parameter runs at the top level.

Corner cases and targets
------------------------

============================================  =====================================  ============  ==========
Case                                          Test                                   Cover point   Status
============================================  =====================================  ============  ==========
Skew at the deskew limit                      ``skew_limit``, ``ta_sync_lead``       COVER_S5      covered
Thermal asperity of 200 bits in mid-sector    ``asperity``, ``asperity_hangover``    COVER_TA      covered
Rate ratio 0.5 and 0.94                       ``rate_050``, ``rate_094``, ``acq_*``  COVER_RATE    covered
Periodic or all-ones data, LMS frozen         ``freeze_periodic``                    COVER_FREEZE  covered
Gate dropped mid-iteration, next sector in    ``gate_retry``, ``gate_mid``           COVER_1       covered
Path-metric spread in the modulo range        row assertions, ``unit row``           COVER_10      covered
Every sector leaves once, in order            top scoreboard, ``unit itc``           COVER_ORDER   covered
Passes never exceed the budget                itc assertion, ``unit itc``            COVER_5       covered
Throughput, three tracks at 1.5 Gb/s          ``throughput*``                        COVER_9       covered
Accuracy within 0.3 dB of the float model     ``make accuracy``                      COVER_BER     not met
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
             sector, a fall in mid-sector aborts it, and back-to-  ``gate_retry``, ``settings_retry``
             back sectors change every per-sector setting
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
COVER_S1     pulse and gate fall timed for a reader 64 bits late   ``skew_limit``, ``gate_after_last``  partly
COVER_S2     retry on, slot in WAIT released when a sector would   ``wait_release``, ``wait_pressure``  covered
             overrun
COVER_S3     a verdict that matches no slot is consumed, counted   ``unit itc``, ``retry_verdicts``,    covered
                                                                   ``wait_release``
COVER_S4     second preamble estimate corrects the NCO phase       ``unit itr``                         covered
COVER_S5     a leading reader misses its mark at the skew limit    ``unit sync``, ``ta_sync_lead``      covered
===========  ====================================================  ===================================  =======

Every scenario now runs in at least one top-level test. The gaps that remain
are these:

* COVER_1 changes every setting group between sectors in ``settings_retry``,
  and the values of the front-end, sync-pattern and detector settings in
  ``settings_values``. ``settings_nominal`` and ``settings_eq`` change the
  nominal target and the equalizer's taps and target and fail (known issues).
  No test changes the NCO step between sectors, because the channel generator
  keeps one rate for a whole case.
* The throughput tests and the latency monitor (COVER_9, COVER_LAT) are
  described with their results in ``doc/performance.rst``. The accuracy run
  (COVER_BER) misses its target, and the loss of timing lock at the SNRs where
  the BER reaches 1e-3 keeps it from measuring the gap as defined.
* A cut can end a round after any of its passes, so ``pressure_cut`` accepts
  the message of every shorter cut round and checks that at least one cut
  happened. It does not predict the pass at which each cut lands, and it does
  not tie the cut flag of a message to that of its statistics record.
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
  COVER_RATE, COVER_ORDER, COVER_LAT, COVER_BER and COVER_BUILD) describe a
  whole scenario, an assertion or a measurement. They are reached by running
  their test, whose checks must pass, and are not counted by the coverage run.

Code coverage
-------------

Line and branch coverage of the RTL is measured under Verilator by
``dv/coverage/run_coverage.py``, which ``make coverage`` runs. The run takes
every unit testbench and 14 top-level tests in the default and single-track
builds, chosen to reach every counted cover point. The other 13 builds of the
top-level suite are measured only on request (``--all-builds``), because the
run time of the whole set has not been measured yet. The target is 90% of the
lines and 90% of the branches over every RTL file, and every counted cover
point must be hit. Excluded lines are listed in ``dv/coverage/exclusions.txt``,
each with its reason. ``dv/coverage/README.rst`` describes the run and its
latest figures. In the latest run every counted cover point is hit.
