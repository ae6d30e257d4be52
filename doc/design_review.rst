Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
who worked concrete cases through it. A second review of the plan added five
cases, a third review of the changes to the timing recovery, front end,
scheduler, sync and reset rules added eight, and a fourth review of the
sample-path change added five. Each row gives the failing case, its severity, the fix now in the
specification and the test or run that covers it. Where the covering test does
not exist yet, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A gate fall or the next sector pulse right after a sector's last bit at
       the ADC aborts a good sector or equalizes its tail with the next
       sector's settings, because about 150 bits are still in the pipeline.
     - high
     - Pulse and gate fall travel as markers with the samples. Settings are
       double-banked and each stage switches as the start marker passes. A fall
       aborts only if it reaches the sync unit before every reader has
       delivered the sector's bits.
     - ``gate_after_last`` (completes), ``gate_mid`` (aborts) and ``settings_retry`` (detection and canceller settings change while an older sector runs retry rounds). ``settings_values``, ``settings_nominal`` and ``settings_eq`` change the values of the front-end, sync, nominal target and equalizer settings between back-to-back sectors. No test changes the NCO step between sectors.
   * - 2
     - A thermal asperity over one reader's sync mark leaves that reader with
       no start position, so the deskew rings overflow.
     - high
     - Rings are written from the opening of the search. A reader without a
       mark 65 bits after the earliest (the 64-bit spread plus one bit of
       measurement error) is read from the earliest mark plus its last skew.
       Stored skews reset to zero.
     - ``unit-sync``, and at the top level ``ta_sync_reset`` (after reset), ``ta_sync_skew`` (after a measured sector) and ``ta_sync_lead``.
   * - 3
     - Sending strictly in tag order deadlocks with retry rounds, and verdicts
       carried no round.
     - high
     - One send queue in completion order. TUSER carries the round on both
       streams.
     - ``unit-itc`` (older sector fails, younger passes), the ``sched_order`` proof and ``retry_verdicts``.
   * - 4
     - A retry round reads a decoder plane that holds a previous sector's or
       never-written values for a track whose verdict was a one-beat pass.
     - high
     - A decoder-plane valid bit per slot and track. Le_dec reads zero while it
       is clear.
     - ``unit-itc`` (track 0 fails in full, the others pass in one beat) and ``retry_verdicts``, which starts from a random state.
   * - 5
     - Retry rounds of R passes overrun the budget (2 + 4 + 4 > 8).
     - medium
     - A round runs min(R, B_retry - passes used) passes, and an assertion
       checks the count at every pass start.
     - ``unit-itc`` (every verdict fails, R does not divide the budget), the scheduler's budget assertion, the budget properties of the ``sched_owner`` proof and ``retry_verdicts``.
   * - 6
     - A lane needs this pass's values outside its segment that do not exist
       yet or were already overwritten.
     - high
     - Outside its segment a lane uses the previous pass's values (zero in the
       first pass), fetched at pass start into a boundary buffer.
     - ``two_pass_w2``, ``two_pass_w7`` and ``two_pass_w8``, bit-exact against the model.
   * - 7
     - Adapted ITI taps never reach a pass on the fly.
     - medium
     - Running taps per track, written back at each pass boundary. The slot
       descriptor keeps each sector's own taps for retry rounds.
     - ``unit-col`` (taps converge from zero over eight passes), and the throughput tests, which start the canceller from zero taps and match the model over six sectors.
   * - 8
     - The timing loop's latency keeps it from acquiring within 100 bits.
     - high
     - Feed-forward acquisition from two DFT phase estimates on the preamble.
     - ``unit-itr`` at rates 0.5 and 0.94, offsets of ±0.5% and 16 start phases, and the four ``acq_*`` top-level tests. The 100-bit target is missed in 12 of 64 unit runs (``make unit-itr``, known issue).
   * - 9
     - The row lane's state-metric store and input line need more ports than
       one-port macros give.
     - high
     - Two ping-pong state-metric banks and an input line in flops.
     - ``make test-throughput`` (two passes on six back-to-back full sectors at 1.5 Gb/s) and ``make synth`` of the default build.
   * - 10
     - The LLR combine's spread exceeds the modulo range of the path metrics.
     - medium
     - Metrics are taken relative to state 0 before the combine, which adds in
       two more bits. A second assertion checks the combine's spread.
     - ``unit-row`` at ISI_MEM 4 and LLR_W 7 with the largest a-priori values, both spread assertions on.
   * - 11
     - One-beat messages pile up without bound while the sink stalls.
     - medium
     - A small queue, and consecutive one-beat sectors merge into one message
       with the first tag and a count when it is full.
     - ``merge_stall`` and ``unit-itc``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A reader that lags by 60 bits is still in the previous sector at a pulse
       timed to the leading reader, and a gate fall timed to the leading
       reader aborts a complete sector for the lagging one.
     - high
     - The formatter times the pulse and the gate fall for the whole head:
       the pulse comes while the latest reader is in the preamble, and the
       gate stays high 16 bits past the latest reader's last data bit.
     - ``skew_limit`` and ``gate_after_last``, with stimulus made to the formatter rule.
   * - S2
     - With retry on, a delivered sector holds its slot in WAIT while a new
       sector overruns, because only the oldest sector is cut.
     - high
     - Under pressure the oldest slot in WAIT is released at once, and no new
       retry round starts until a slot is free.
     - ``unit-itc``, ``wait_release`` and ``wait_pressure``.
   * - S3
     - One unmatched entry at the head of a verdict FIFO blocks every later
       verdict.
     - high
     - Verdicts are matched by tag and round against the slot descriptors. A
       verdict that matches none is consumed and counted.
     - ``unit-itc`` and ``retry_verdicts`` (a verdict that matches no slot).
   * - S4
     - Acquisition presets the frequency but leaves up to 0.45 bit of phase
       error until the slow loop removes it.
     - high
     - The second estimate also corrects the NCO phase, extrapolated to the
       clock in which the correction takes effect.
     - ``unit-itr``.
   * - S5
     - A leading reader that misses its mark is read from a ring position that
       was already overwritten.
     - medium
     - Each deskew ring holds 160 bit times. That covers a missing reader
       placed 66 bits before the earliest mark while the search runs 65 bits
       past it.
     - ``unit-sync`` (a leading reader that misses its mark).

Third review
------------

The third review read the requirements and the specification after the
timing recovery moved to delayed two-sample decisions with preamble-aided
tracking, the front end gained a preamble estimate of gain and baseline, the
slot descriptor took every setting of its sector, and the ADC input register
was cleared in reset. F1, F3, F4, F5 and F7 are fixed, F2 is fixed in part,
and F6 and F8 are fixed in the specification. None of them is among the
known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Target (16, 32, 16) on 110-periodic data. One wrong second history
       symbol moves the slicer's sum by ``2*h2``, which equals its margin
       ``h1``, so the decisions follow the data one bit late for as long as
       the pattern lasts.
     - medium
     - Fixed by the trellis that replaced the slicer (see the timing recovery
       and its trellis section). The text below records why the slicer could
       not be mended. The margin lost to a wrong second symbol is set by the channel's
       own response, so a limit of ``h1 > 2*|h2|`` on the nominal target
       leaves it at zero (or below) on a channel shaped like (16, 32, 16), and
       the specification now says so. Weighting the next sample more than the
       pending one (2 to 1 or 3 to 2) restores a margin, but with either
       weighting reader 1 of the -3 dB sector of ``fe_loops`` loses lock in
       the bit-exact model, also with the loop gains of 5 and 4. Over the
       default suite in the model, 2 to 1 aborts that sector, and both
       weightings abort the sector of ``readers_4`` and one more sector of
       ``random_02``, so neither was adopted.
     - ``unit trellis`` upsets the trellis on noisy 110 and 100-periodic data
       and checks that its decisions recover, and ``slicer_110`` passes.
       ``test_trellis_recovers_on_110_data`` in ``make test-model`` forces
       the model trellis's survivors one bit late on noisy 110-periodic data
       and allows at most 8 wrong decisions after the forced stretch. In runs of the model outside the suites,
       110 and 100-periodic sectors at 20 to 22 dB show bursts of wrong
       tentative decisions, but at 22 and 24 dB they decode without a bit
       error. ``slicer_110`` entered the one-bit-late state on a noise event at
       24 dB with the earlier loop gains (1,266 wrong bits on track 0) and
       decodes without error with the gains of 5 and 4. The errors of
       ``freeze_periodic`` had another cause, the loop gains, which the
       specification now rules on and ``test_path_periodic_data_keeps_lock``
       covers.
   * - F2
     - An asperity over preamble window 2 gives a constant window, so the
       phase estimate is arbitrary. The kick is half a bit, the frequency
       preset is 0.92% on a channel with no offset, and the aided symbols use
       a wrong preamble offset.
     - medium
     - Fixed in part. When a bit of either window carries an erasure flag,
       block J takes no kick and no bit is aided, in the RTL and both models,
       as the specification now states. The reader takes another reader's
       frequency (see R5 below) and the sector is flagged ``no_estimate``.
       With the trellis the loop no longer pulled in the phase of such a
       reader, so window 1 now stands in when window 2 alone is lost. Its
       groups of four bits before the first erased bit give the phase, block
       J + 2 takes the substitute frequency and block J + 4 the kick (timing
       recovery, Acquisition without an estimate, in the RTL and the
       bit-exact model). ``ta_window_2`` passes once the mark search
       refuses a flagged mark and the front end ends its hold on the
       preamble (T1 and T3 below).
     - ``test_acquisition_skips_an_erased_window``,
       ``test_acquisition_keeps_window_1_when_window_2_is_erased`` and
       ``test_acquisition_window_1_extrapolates_with_the_peer_frequency`` in
       ``make test-model``, the two asperity runs of ``unit-itr``, and
       ``ta_window_2``, which gave 996 wrong bits on track 1 before the
       first fix.
   * - F3
     - A start marker in block J of an acquisition, a start marker with
       acquisition disabled during one, and the frequency preset meeting the
       first loop update at the same edge each have two readings.
     - medium
     - Fixed. The specification now gives the rules (Acquisition). A start
       marker with acquisition enabled in block J restarts acquisition, and
       block J takes no kick, no preset and no aided bit. A marker with
       acquisition disabled only switches the bank, and the acquisition keeps
       the step and target of block c0's bank. In clock c0 + J the preset and
       the kick replace the loop update, whatever ``loop_freeze`` is. The RTL
       already followed these rules. The model took the target of the bank of
       bit 53's block and now takes that of block c0.
     - ``test_acquisition_restart_in_block_j``,
       ``test_acquisition_keeps_its_bank_across_a_plain_marker`` and
       ``test_acquisition_preset_replaces_the_loop_update`` in
       ``make test-model``, and the collision runs of ``unit-itr``.
   * - F4
     - A stored skew can be two bits off when the two sectors acquire on
       opposite sides of a bit, and the missing-reader correction of at most
       one bit moves it to the wrong side.
     - medium
     - The sync unit measures the acquisition's bit offset itself. It takes
       every reader's bit count in the clock of the sector's first mark,
       stores each skew net of the reader's count offset to reader 0, and
       shifts each reader's search limit by the same offset. The preamble
       phase removes the one bit that remains. The deskew rings keep their
       160 bits.
     - ``unit-sync`` (missing readers after sectors that dropped or repeated
       up to two preamble bits, which the earlier rule placed two or four
       bits off, and a reader at the full spread that counts two bits more),
       the sync model self-tests, ``random_70``, the drawn case in which the
       fault was seen, and ``ta_sync_offset``. In the model ``random_70``'s
       reader 2 measures raw skews of 62 to 65 bits over five sectors, and its
       stored skew stays at 64. ``ta_sync_offset`` adds an asperity over
       reader 2's mark in the third sector. The earlier rule placed the reader
       four bits early there and gave 1,873 bit errors on track 2. The fixed
       design placed it right and decoded it without error before the front
       end's asperity hold. With the hold it has 10 wrong decisions inside the
       flagged span, within its limit of 27 (``make test-top``).
       ``skew_two_bits`` gave 1,023 bit errors on track 2
       before the fix and is within its limit after it.
   * - F5
     - With the gain frozen and the baseline free, the preamble estimate
       computes the baseline at the estimated gain but applies it at the
       frozen gain.
     - medium
     - Fixed. The baseline estimate is taken at the gain that the next block
       uses, which is the bank's start gain when the gain is frozen.
     - ``unit-fe``, whose frozen-gain sectors fail without the fix, the
       model self-test ``test_fe_preamble_baseline_at_frozen_gain``, and
       ``fe_gain_frozen``, which lost two sectors before the fix and decodes
       both without error after it.
   * - F6
     - The absorbed-stall rules omit the pass deadline (every slot in SEND
       within 2T of its FILL start). With three passes a round, both stated
       rules hold and two sectors are cut.
     - medium
     - The scheduler specification (sink stalls at full rate) now has the
       pass deadline as its second rule. On a run of sectors it needs
       ``B * P <= T`` and ``F + B * P <= 2T``, and the stall does not enter
       it. The section gives the largest stall per sector for one, two and
       three passes. At two passes the deadline holds with about 270 clocks
       to spare, and three passes need a sector period of about 14,460
       clocks.
     - ``throughput_stall`` at two passes. ``throughput_stall_3pass`` runs
       three-pass rounds at a 15,501-clock period with a 7,750-clock stall
       and must cut nothing. ``throughput_3pass_cut`` runs them back to back
       with a 400-clock stall that meets the two old rules, and checks that
       exactly the sectors that the rules predict are cut and flagged.
   * - F7
     - The specification claimed that bit 128 lies 16 bits before the earliest
       sync mark. The bound is 14 bits, and nothing breaks.
     - low
     - The text now says 14 bits.
     - Reasoning only.
   * - F8
     - The value returned by an APB read whose setup is before reset and
       whose access phase ends after it is not stated.
     - low
     - The interface's reset section now states that the first clock edge
       after reset ends the setup phase of a held access, so the read returns
       the register's reset value and never the value from before reset.
       ``sol_regs`` already behaves so.
     - ``unit regs``, with reset asserted in the setup and in the access
       phase of reads of a setting, a counter and a statistics word.

Review of the sample-path change
--------------------------------

A fourth review read the requirements and the amended plan for the reader
layout, the lead and follower timing sources, the trellis for tentative
decisions, the per-reader asperity erasures and the stored-skew check. Its
five findings are fixed in the specification and the RTL. R2 is not yet met
in every run, and the known issue ``unit-itr`` gives what remains.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - After reset every stored skew is 0 and reader 2's true skew is +40.
       A check of each mark against the stored skews rejects the true skew
       and reads reader 2 40 bits early in every sector. At low SNR a late
       reference reader moves every other reader instead of itself.
     - high
     - Each stored skew has a valid bit, cleared at reset and by a write of
       ``SYNC_SKEW_CLEAR``. While it is clear the measured skew is used and
       stored. Valid readers are judged against a reference reader, the
       median of the readers' implied reader-0 marks, and a reader more than
       2 bits off its prediction, or off the reference's preamble phase, is
       read from the reference plus its stored skew and flags the sector
       (``skew_fix``).
     - ``skew_reset_40``, ``skew_late_mark`` (reader 0's mark one bit late at
       20 dB), ``skew_missing_lead``, ``skew_seek`` and ``unit sync``.
   * - R2
     - Rate 0.94 and offset -0.5 %. The first estimate sets the phase near
       bit 8 and the second only the frequency, so the phase is about 0.28
       bit off when the closed loop first corrects it, after bit 98.
     - high
     - The kick at block J comes from window 2's phase, so the second
       estimate sets phase and frequency. The detector runs on the known
       preamble symbols until the sync search opens, without the decision
       delay and with its own preamble gains (``ITR_PREAMBLE``). The timing
       recovery specification states the 100-bit budget as a sum of steps.
     - ``unit itr`` over 16 start phases at both rate ends and offsets. Not
       met in every run: see the known issue ``unit-itr``.
   * - R3
     - A 200-bit asperity on reader 1 with a mask of track 1. Tracks 0 and 2
       lose reader 1's term unflagged, and on track 1 the interpolator and
       the FIR put replaced samples into outputs before the flagged span.
     - high
     - The front end flags a sample when any window sum over the threshold
       covers it (a look-ahead of 15 samples) and replaces flagged samples
       by zero. A track's flag is the OR, over the interpolator's samples
       and the FIR's ten taps, of the flags of the readers that carry it
       (``EQ_READERS``, reset from the reader layout). The erasure statistic
       counts these flags.
     - The erasure check of ``asperity``, ``asperity_hangover``,
       ``asperity_weak``, ``stat_missing``, ``ta_sync_offset``,
       ``ta_sync_lead``, ``ta_sync_reset`` and ``ta_sync_skew`` (no wrong
       decision outside the flags, none on tracks the hit reader does not
       carry, the span within the rule, the statistic equal to the flags),
       ``unit fe`` and ``unit eq2d``.
   * - R4
     - Reader 2 at skew 64. Its best match is known only the window plus the
       search latency after its first acceptable position, but the
       missing-reader rule fires at 64 bits, and the rings have 2 bits of
       slack.
     - high
     - The best-match window is 3 bits, the missing-reader deadline is the
       found limit plus the window, and the rings hold 204 bits. An
       assertion checks that no ring write passes a mark or an unpopped bit.
     - ``skew_limit_window``, ``skew_limit`` and ``unit sync``, with the
       assertion on.
   * - R5
     - READERS 4 with reader 1 following reader 0, offset -0.5 %. An
       asperity in reader 0's second window gives a zero magnitude, so the
       frequency preset is garbage or the nominal one, and both readers slip.
     - high
     - A window with an erased bit or a magnitude below 32 gives no
       estimate. Such a reader takes the frequency of its leader, or of
       another reader with an estimate, or its last sector's, and flags the
       sector (``no_estimate``). A follower takes its leader's corrections
       only while the leader tracks with an estimate of its own, and
       otherwise runs its own loop.
     - ``leader_asperity`` and the follower and no-estimate runs of
       ``unit itr``.

Findings of the top-level tests
-------------------------------

These faults were found by working failing top-level tests back through the
bit-exact model after the fourth review. They are fixed in the specification,
and T1, T3, T4 and T5 also in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - An asperity over reader 1's preamble window 2 in the first sector after
       reset. The front end holds the flags through the rest of the preamble,
       so reader 1's own mark is replaced by zeros. With no stored skew valid,
       the mark search accepts a chance match 16 bits late, reader 1 is read
       16 bits off, track 1 has 1,005 wrong bits and the next sector aborts.
     - high
     - A mark candidate with a flagged bit among its 16 positions is never
       acceptable and never wins the best-match window, so such a reader is
       missing and is placed from the reference reader (sync, Mark search).
     - ``ta_window_2`` and ``ta_window_1`` (7 and 0 wrong bits in their two
       sectors after this fix alone, and none after T3), the intact mark
       with one flagged bit and the flagged erased mark of ``unit sync``.
   * - T2
     - READERS 4 over three tracks. The tests' least-squares equalizer start
       point, solved without noise, sets the straddling readers at 2/3 and
       4/3 track pitches against each other with taps beyond the 10-bit
       range, and the clipped taps leave tracks 0 and 2 with over 300 wrong
       bits in 2,048 while track 1 decodes.
     - medium
     - The fit takes a noise term for every reader (equalizer, Banks and
       sector start). The tests' settings generator refuses a fit whose
       taps leave the register range.
     - ``readers_4`` (no wrong bit).
   * - T3
     - An asperity over a reader's preamble. On the 2T preamble the front
       end's window sum changes sign every 2 or 3 samples, so the hold never
       lacks the asperity's polarity for 8 samples and runs on to the runs
       of the sync mark or to its 64-block bound. The flags cover the
       reader's own mark and the first data bits, so the mark search refuses
       the mark. ``make test-top`` then gave 7 wrong bits on track 1 in
       ``ta_window_1`` and ``ta_window_2`` and 6 on track 0 in
       ``leader_asperity``, whose lead reader 0 was read as missing.
     - high
     - The hold also ends when the magnitude of the window sum has stayed at
       or below a quarter of ``ta_threshold`` for 24 samples in a row, which
       the preamble reaches once the tail has decayed (front end,
       Thermal-asperity detector).
     - ``ta_window_1``, ``ta_window_2`` and ``leader_asperity`` (no wrong
       bit, flags end before the sync mark), the asperity cases (no wrong
       decision outside the flags), and the 2T preamble runs of
       ``unit fe``.
   * - T4
     - ``acq_094_sweep_low_plus``, at 19 dB with rate 0.94 and a +0.5 %
       offset. Reader 0's timing is about 0.45 bit off, so the reader skips a
       preamble bit about 30 bits before its mark and repeats one a few bits
       before it. Its mark is found in place at distance 0, but the 12
       decisions at ``f - 32`` to ``f - 21`` lie between the two slips and
       give a phase one off the reference's. The reader is moved one bit
       early and track 0 of tag 5 has 799 of 1,600 bits wrong, with
       ``skew_fix`` set.
     - high
     - A found reader reads its phase from the 8 decisions at ``f - 25`` to
       ``f - 18`` and accepts at most one disagreement (sync, Preamble
       phase). A candidate up to 2 bits late puts at most one mark bit into
       the window, so a late mark is still corrected. The specification, the
       bit-exact model and the RTL are changed.
     - ``acq_094_sweep_low_plus`` (no track misaligned, no ``skew_fix``),
       ``skew_late_mark`` (reader 0 still corrected), and the preamble slip
       and exact late mark of ``unit sync``.
   * - T5
     - A run of the bit-exact model at 18.5 dB. In the first sector after
       reset no stored skew is valid, so no reader is judged, and reader 0
       takes a false mark 39 bits late at distance 2. The skew measured from
       it is stored as valid. In each of the 15 later sectors reader 0's
       right mark (distance 0) is more than 2 bits off its prediction and is
       corrected. A corrected reader keeps its stored skew and valid bit, so
       track 0 is read from the wrong place for the rest of the run.
     - high
     - A judged reader corrected because ``|m_r - p_r| > 2`` clears its
       valid bit at the end of the resolution and keeps its stored skew. A
       reader corrected on the phase rule alone keeps its valid bit (sync,
       Stored skews and the reference). The next sector reads the reader at
       its own mark and stores its skew again. In a replay of 240 model runs
       with this rule only the failing run changed, from 16 misaligned
       sectors to 2. The specification, the bit-exact model and the RTL are
       changed.
     - The false mark stored after reset of ``unit sync``, whose reader is
       corrected once in the second sector and starts at its own mark
       without ``skew_fix`` from the third (this fails on the old rule).

Review of the acquisition look-ahead and the reader-count rule
--------------------------------------------------------------

A review of the acquisition timing against the 100-bit target and of the
reader-count rule found four faults, A1 to A4. A1 to A3 are fixed in the
specification, both models and the RTL. A4 is accepted. The front-end loop
case that failed after A3 (``fe_loops``) is A5, and the placement study of
the rate-0.94 sweep channel gave A6 to A8. All four are fixed in the same
way.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Rate 0.94 and offset -0.5 % or +0.5 %. Window 2 ends at bit 53 and
       its correction reaches the interpolator 12 clocks later, at block J
       near bit 98, so the aided loop's first correction comes after bit
       100. A frequency preset 10 % off then carries the phase more than
       0.05 bit off, and 12 of the 64 runs of ``make unit-itr`` acquire late
       (worst 149 bits).
     - high
     - The samples pass a delay line of 20 clocks before the NCO, and a
       look-ahead NCO with its own four interpolators at the nominal step
       measures the windows on the undelayed samples (bits 0 to 27 and 66 to
       89). Block J is ``b89 + 12 - 20``, between the two windows, and the
       kick interpolates the two phases to its first bit. The NCO starts
       every acquisition at phase 0, so its bits lie at the look-ahead's
       instants (timing recovery, Acquisition).
     - ``unit itr``: all 64 runs acquire at block J (bit 57 at 0.94, bit 72
       at 0.5) with the phase within 0.034 bit from there to bit 100, and
       each run checks block J's number and first bit. The restart and
       collision runs cover a restart on the look-ahead.
   * - A2
     - A reader whose preamble windows are both lost borrows its frequency
       in block J. Readers that acquire in the same clock offer their
       estimates only from the clock after their block J, so the reader
       takes the last sector's frequency, and the rule did not say whether
       it switches to an estimate offered later.
     - medium
     - Every reader without an estimate takes ``F = 0`` in block J and the
       substitute in block J + 2, in the order source, lowest-numbered
       reader, last sector, and keeps it. Its loop pulls in what is left.
     - The three no-estimate runs of ``unit itr`` (``F = 0`` in block J and
       each substitute in block J + 2), and a fourth in which another reader
       offers its estimate only from the clock after block J + 2, which the
       reader must not take. A copy of the RTL that loads the substitute again
       in block J + 3 or J + 4 fails it. ``acq_050_borrow`` (rate 0.5, an
       asperity over window 2 of the earliest reader, the other reader 64
       bits later) decodes with no wrong bit and matches the model.
   * - A3
     - Back-to-back sectors at 0.94, the first frozen by register on
       all-ones data and the second adapting. The loop errors now return 33
       to 39 blocks after their block, so the second sector's first updates
       would integrate the first sector's errors with its own gains.
     - medium
     - Each update reads its freeze and shift from the bank of the block
       its errors belong to (block ``m - 46``), and errors of blocks before
       the latest restart (a start marker, or the preamble preset) are
       dropped (front end, Loop latency). The latency of the baseline loop
       is taken up in A5.
     - ``unit fe`` (a frozen sector followed by an adapting one, and both
       loops closed with the new latency), which fails on the previous RTL,
       and ``fe_restart_frozen``, which matches the model with no wrong bit
       in the second sector.
   * - A4
     - READERS 2 with the other parameters at their defaults (TRACKS 3) no
       longer elaborates. The reviewer noted that this build could pass the
       bit-exact and relative checks with a bit-error limit taken from the
       double-precision model.
     - low
     - None. Such a limit would let the middle track out with tens of
       percent of its bits wrong, a sector that the decoder can't correct,
       so a passing test would hide a build that does not work. Every value
       of each parameter is still built, linted and tested (READERS 2 with
       TRACKS 2 and with TRACKS 1), and the refusal gives its reason at
       elaboration (Build configuration).
     - ``make lint`` and ``make elab`` over the build list, the top-level
       suite (``readers_2``, ``readers_2_tracks_1``), and the refusal check
       of ``make lint``.
   * - A5
     - ``fe_loops``: rate 0.94, ``gain_shift`` 4 and ``baseline_shift`` 6,
       a gain step of 3 dB each way and a baseline wander of 2 ADC steps
       over 1,500 bits. Through the delay line the baseline loop's errors
       return 33 blocks after their block, so shift 6 is unstable and 7
       rings, and the sector has 49 to 266 wrong bits per track.
     - medium
     - The front end sends with each block the change of its baseline over
       the last 19 blocks (``rebase``), and the timing recovery subtracts it
       from the unflagged samples of the block that enters the delay line's
       last stage. A block is then sampled with the baseline of the block
       that entered 19 clocks after it, so the baseline loop's latency
       falls to 14 blocks at 0.94 and 17 at 0.5, where shift 6 is stable
       (front end, Rebase and Loop latency; timing recovery, Delay line).
       The gain loop keeps its latency. A delay compensation of the loop
       alone was not used, because it keeps the full latency in the
       response to a wander.
     - ``unit fe`` (the rebase of every block, and shift 6 at the top
       level's error latency, which is unstable on the previous RTL),
       ``unit itr`` (the delay line's rebase, saturation and flagged
       samples), and ``fe_loops``, ``fe_loops_slow`` and ``fe_wander_050``
       with no wrong bit.
   * - A6
     - ``make placement PLACEMENT_ARGS="--snr 19 --sweeps 128"``, 4,096
       sectors at 19 dB. The drift between the two preamble windows averages
       327/1024 bit at a 0.5 % offset with a standard deviation of 56, and in
       7 acquisitions it wrapped past half a bit. The frequency preset then
       had the wrong sign and about 1.5 times the offset, the loop slipped a
       bit every 80 bits, and the track was lost (``acq_094_place_lost``).
     - high
     - A drift whose magnitude exceeds 448/1024 bit, 1.37 times the largest
       drift that a 0.5 % offset gives over the windows' spacing, counts as
       a lost window 2, so the reader borrows a frequency and flags the
       sector (timing recovery, Acquisition without an estimate).
     - ``unit itr`` (a drift of 506/1024 bit, which fails on the previous
       RTL), three model self-tests, ``acq_094_place_lost``, and the same
       placement run with no track lost after the first sector.
   * - A7
     - The same run, seed 5094, sector 14. Reader 0 misses its mark and takes
       a false one in its data, and the reference's stored skew is one bit
       high. Reader 0 is corrected for distance, but its preamble phase is
       read before its false mark, where no phase fits, so its track comes
       out one bit late (``acq_094_place_late``).
     - high
     - A reader corrected because ``|m_r - p_r| > 2`` reads its phase from
       the nine windows before its predicted start, as a missing reader
       does, counting only windows written before the marks are judged
       (sync, Preamble phase).
     - ``unit sync`` (a false mark in the data, which fails on the previous
       RTL), two model self-tests, ``acq_094_place_late``, and the same
       placement run with no track placed off its bits.
   * - A8
     - A missing reader whose 8 decisions before its predicted start held
       two or more flagged bits fell back on its first 8 decisions, which at
       rate 0.94 lie inside timing acquisition and can give a phase one bit
       off. An asperity that hides a mark usually flags the bits before it.
     - medium
     - The reader searches nine windows stepping back 4 bits at a time, each
       usable with at most one flagged bit and from bit 128 on, and takes
       the nearest that fits a phase. With none it has no phase. The rings
       hold 204 bits (sync, Preamble phase).
     - ``unit sync`` (which fails on the previous RTL) and the model
       self-tests. ``skew_window_back`` and ``skew_window_noisy`` run the
       rule at the top level, and the first of them also passes on the
       previous RTL.

Review of the baseline after a flagged span
-------------------------------------------

A review of the first form of the D3 fix, which took the middle of the range
alone, found five faults, S1 to S5, working cases through the specification and
running them in the bit-exact model. S1, S2, S4 and S5 are fixed in the
specification, both models and the RTL, and S3 by the detector's hangover
for each rate. S6 was found in the fixed form by a top-level case and is
open.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - All-ones data, then ``1110`` repeated, each sector with a 200-bit
       asperity on reader 1. The range of the samples after the span holds
       one level only, so its middle is the signal itself (70 and 37 output
       units against held baselines of 8 and 4), and 347 and 190 decisions
       after the span were wrong.
     - high
     - The front end keeps the outer level ``A`` of its tentative decisions
       since the start marker and takes the middle only when the range is at
       least ``2 * A``. Otherwise it moves the held baseline to the nearest
       value that every sample allows (front end, Baseline after a flagged
       span).
     - ``unit fe`` and the model self-tests.
   * - S2
     - The ``asperity`` case on seed 3. The 64 samples after the span lack
       the outer level of one polarity, so their middle lies 16 output units
       below a baseline without wander, and 48 decisions after the span were
       wrong. Random data at rate 0.5 and a straddling reader's samples lack
       an outer level more often.
     - high
     - As S1.
     - ``fe_span_one_sided``, which fails with the middle alone, ``unit
       fe`` and the model self-tests.
   * - S3
     - The ``asperity`` case at rate 0.5. The linear fall is still about 7
       ADC steps high when the hold ends, and the reset ``ta_hangover`` of
       16 samples covers 8 bits, so the rest of the tail lifts the samples
       of the window. The baseline follows the tail, and 44 decisions after
       the span are wrong once the tail has gone.
     - medium
     - None in the rule, which measures the baseline that the window shows.
       The detector's table gives ``ta_hangover`` for each rate, 112 samples
       from 0.5 to 0.65 (front end, Erasure flags and replaced samples), and
       the testbench programs it with the rate's loop shifts.
     - ``fe_span_tail_050`` and ``tail_fade_050`` (three tails with linear
       and exponential falls), which fail at the reset hangover.
   * - S4
     - ``baseline_freeze`` set with an adapting gain. The specification did
       not say whether a frozen baseline still begins the estimate's
       restart, which drops errors of the gain loop.
     - medium
     - A frozen baseline drops the estimate, and a dropped estimate begins
       no restart.
     - ``unit fe`` and the model self-tests.
   * - S5
     - Any span. The restart began at block ``f + 18``, so both loops
       dropped the errors of blocks ``f`` to ``f + 17``, which the timing
       recovery had measured at the new baseline through the rebase.
     - low
     - The restart begins at block ``f``.
     - ``unit fe`` and the model self-tests.
   * - S6
     - ``wander_asperity`` on seed 27. The 64 samples after one span lack
       the top outer level, so the samples allow baselines from -23 to 1
       output units. The held baseline of -9 lies among them and stays,
       although the wander has moved the baseline to about -3, and 19
       decisions after the span are wrong.
     - high
     - Open. Taking the bound nearer to the held baseline cleared this case
       but moved the baseline of straddling readers, whose range seldom
       reaches twice the outer level. The loop's baseline lags the wander by
       about 53 blocks and the failing spans lie near turning points of the
       wander, so the baseline's trend before the span does not predict it.
       The mean of the window pointed the wrong way on seed 23, whose data
       after the span are unbalanced, as they tend to be where an outer level
       is missing. In runs of the bit-exact model without a make target, a
       fit of the window's samples to the level spacing of 32 left no wrong
       decision after the spans on any of 40 seeds of the
       ``wander_asperity`` channel. It is neither specified nor built.
     - ``wander_asperity_held``, ``wander_span_drift`` and
       ``wander_span_drift_r4``, listed as known issues.

Data faults on legal input
--------------------------

Three faults gave wrong hard decisions on legal input. Each is fixed in the
specification, both models and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A clean PR(1,2,1) channel at rate 0.9375 with target (64, 32) and
       ``SYNC_PATTERN`` 0x069C. The column stage took the void head of lane
       0 as soft symbol 0, so its observation of data bits 0 to
       ``ISI_MEM - 1`` kept the downtrack ISI of the mark bits and
       ``le_col`` argued against the data. Bit 0 came out with an LLR of 0
       to 3 on every track. The canceller took the neighbours' positions -2
       and -1 as 0 in the same way.
     - high
     - Every track carries the same mark before its data, so the column
       stage takes the last ``ISI_MEM`` head positions of lane 0, and the
       canceller a neighbour's positions -2 and -1, as full-strength symbols
       from the slot's start state (Lane streams, and the Soft symbols of
       both units).
     - ``start_pr121`` and ``start_two_pass`` in four builds, which fail on
       the previous RTL, ``unit col``, and the model self-tests.
   * - D2
     - Full 36,864-bit sectors at the reset ``ITI_CTRL``. The tap update at
       shift 8 took 2.25 times the least-squares step, above the stability
       bound of 2, so the taps oscillated and grew by about 1.25 per update.
       With taps loaded 24 high in tap 1 on a noise-free channel, track 1
       lost bits from sector 2 on.
     - high
     - The reset shift is 10, which removes 0.56 of the tap error per update
       on a full sector. The canceller section gives the stable shifts for a
       sector of ``N`` bits (Tap adaptation).
     - ``iti_reset_shift`` and ``iti_reset_tracks_2`` in the throughput
       group, which fail on the previous RTL, and ``unit regs``.
   * - D3
     - A baseline wander of 2 to 3 ADC steps over 1,000 to 1,500 bits and a
       200-bit asperity on one reader. The loop drops the errors of flagged
       blocks, so the baseline stayed where it was over the span while the
       wander moved on, and 7 to 25 wrong decisions followed the span.
     - high
     - After every flagged span the front end measures the range of the 64
       samples that follow the span. It takes the middle of the range when
       the range holds both outer levels of the tentative decisions, and
       otherwise moves the held baseline only as far as the samples demand.
       The rebase carries the result back to the first block after the span
       (front end, Baseline after a flagged span).
     - ``fe_wander_asperity``, ``fe_ta_wander``, ``fe_ta_readers_4``,
       ``fe_ta_wander_fast`` and ``wander_asperity`` (every reader's
       baseline wandering at its own phase, with an asperity on one reader
       in each sector after the first), which fail on the previous RTL,
       ``fe_span_one_sided``, ``unit fe``, and the model self-tests.
