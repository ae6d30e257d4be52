Front end (sol_fe)
==================

Each reader has one ``sol_fe``. It takes the reader's four ADC samples per
clock, corrects the quadratic MR asymmetry, applies a digital gain and
subtracts a baseline estimate. The gain and the baseline are adapted by two
decision-directed loops that integrate the loop error returned by the reader's
``sol_itr``, and are set from measurements of the samples on the preamble and
after every flagged span. A thermal-asperity detector flags erasures and runs four blocks
ahead of the samples, so a flag can reach back over the asperity's rising
edge. Flagged samples leave as zero. The sector pulse and a falling read gate
enter the sample stream as markers. Flags and markers leave with the samples
they belong to. Each block also carries the change of the baseline since the
block ``D - 1`` earlier, which ``sol_itr`` applies to the samples in its delay
line, so the baseline loop does not wait for that delay line.

Ports
-----

=================  ===  ===================================  ===========================================
Port               Dir  Type                                 Meaning
=================  ===  ===================================  ===========================================
``clk``            in   logic
``rst_n``          in   logic                                asynchronous reset, active low
``adc``            in   ``logic [LANES-1:0][ADC_W-1:0]``     signed samples, lane 0 earliest
``read_gate``      in   logic                                formatter read gate
``sector_pulse``   in   logic                                formatter sector pulse, one clock
``start_bank``     in   logic                                bank of the sector, valid with the pulse
``set_bank[2]``    in   ``set_t`` (``sol_fe_set_t``)         front-end settings of banks 0 and 1
``loop_err``       in   ``sol_loop_err_t``                   slicer errors and levels from ``sol_itr``
``out``            out  ``sol_fe_out_t``                     corrected samples, flags, markers and rebase
=================  ===  ===================================  ===========================================

``out`` (``sol_fe_out_t``) carries one block per clock in these fields.

==========  ===================================  ==============================================
Field       Type                                 Meaning
==========  ===================================  ==============================================
``x``       ``logic [LANES-1:0][FE_W-1:0]``      signed samples, lane 0 earliest
``erase``   ``logic [LANES-1:0]``                erasure flag of each sample
``marker``  ``sol_marker_t``                     start, fall and bank of the block
``rebase``  ``logic signed [REBASE_W-1:0]``      baseline change over ``D - 1`` blocks (9 bits)
==========  ===================================  ==============================================

``REBASE_W`` is ``FE_W + 1`` and ``D`` is ``ITR_LOOKAHEAD`` (20), the length
of the delay line of ``sol_itr``.

Timing and markers
------------------

The samples that arrive on ``adc`` in clock ``n`` are called block ``n``.
Block ``n`` leaves on ``out`` in clock ``n + 10`` (``FE_LAT = 10``), with its
erasure flags, its marker and its rebase. ``out`` is registered.

The marker of block ``n`` is formed in the clock the block arrives:

* ``start`` is ``sector_pulse``.
* ``fall`` is set when ``read_gate`` is low and was high in clock ``n - 1``.
  After reset the previous gate reads as low.
* ``bank`` is ``start_bank`` when ``sector_pulse`` is set. Otherwise it is the
  active bank, which is the ``start_bank`` of the last pulse (0 after reset).

``bank`` is therefore valid in every block, and every setting that acts on a
block is read from ``set_bank[bank]`` of that block. A new bank takes effect
exactly with the block that carries the start marker.

Sample path
-----------

For every lane ``k`` of a block, with ``a`` the signed ADC sample, the unit
computes the following values. The shorthands ``>>``, ``rnd`` and ``sat`` are
those of the number conventions in the main specification.

==========  ====================================  ======  ================
Value       Definition                            Width   Clock of block n
==========  ====================================  ======  ================
``sq``      ``a * a``                             11, u   n + 5
``q``       ``asym * sq``                         19, s   n + 6
``u``       ``4 * a + rnd(q, 10)``                10, s   n + 7
``p``       ``u * g``                             22, s   n + 8
``x``       ``sat(rnd(p, 10) - bl, FE_W)``        8, s    n + 9
==========  ====================================  ======  ================

The last column is the clock in which the value is computed, and ``x`` is
registered into ``out`` at the end of clock ``n + 9``, or 0 in its place if
the sample's erasure flag is set (see Erasure flags and replaced samples).
``g`` and ``bl`` are the gain and baseline in use in that clock, as defined
below. The samples wait in clocks ``n + 1`` to ``n + 4`` while the detector
looks at the samples that follow them.

The output unit is a quarter of an ADC step, so a gain of 1.0 maps the ADC
range to about ``+-124``.

Settings
--------

=====================  ======  =====================================================
Field                  Format  Meaning
=====================  ======  =====================================================
``asym``               s8      asymmetry coefficient, ``a + asym * a^2 / 4096`` in
                               ADC steps
``gain``               u12     start gain, Q2.10 (1024 is 1.0)
``gain_shift``         u4      gain loop step, larger is slower
``gain_freeze``        1       holds the gain loop
``baseline``           s8      start baseline, in output units
``baseline_shift``     u4      baseline loop step, larger is slower
``baseline_freeze``    1       holds the baseline loop
``ta_threshold``       u10     thermal-asperity threshold on the window sum
``ta_hangover``        u10     samples the erasure flag is held after the tail hold,
                               set for the rate (see Erasure flags and replaced samples)
``ta_enable``          1       enables the detector
``preamble_level``     u8      mean magnitude of the preamble after acquisition, in
                               output units, 0 turns acquisition off
=====================  ======  =====================================================

Gain and baseline loops
-----------------------

The gain loop holds ``G``, an unsigned 20-bit value in Q2.18, and the gain in
use is ``g = G >> 8``. The baseline loop holds ``B``, a signed 16-bit value
in Q8.8, and the baseline in use is ``bl = B >> 8``.

In each clock ``m`` the unit sums the lanes of ``loop_err`` whose ``valid``
bit is set, with ``e`` the error and ``l`` the level:

* ``Sg = sum(sign(l) * e)``, where ``sign(0)`` is 0
* ``Sb = sum(e)``
* ``Lm = max(|l|)``, 0 if no lane is valid

All three are registered and used in clock ``m + 1``, in which block
``m - 7`` has its ``p`` computed and block ``m - 8`` its ``x``. The errors of
clock ``m`` belong to block ``a = m - 46`` (see Loop latency). At the end of
clock ``m + 1`` the loops are updated as follows.

* If block ``m - 7`` carries a start marker, the gain used for it is ``gain``
  of its bank, and ``G`` becomes ``gain * 256``.
* Otherwise, if the errors of clock ``m`` are used and ``gain_freeze`` is
  clear, ``G`` becomes ``clamp(G - ((Sg * 256) >> gain_shift), 0, 2^20 - 1)``.
* If block ``m - 8`` carries a start marker, the baseline used for it is
  ``baseline`` of its bank, and ``B`` becomes ``baseline * 256``.
* Otherwise, if the errors of clock ``m`` are used and ``baseline_freeze`` is
  clear, ``B`` becomes ``sat(B + ((Sb * 256) >> baseline_shift), 16)``.

The estimates of the preamble and of the blocks after a flagged span take the
place of these updates (see Preamble acquisition and Baseline after a flagged
span).

The errors of clock ``m`` therefore first affect the gain of block ``m - 6``
and the baseline of block ``m - 7``.

``gain_freeze``, ``gain_shift``, ``baseline_freeze``
and ``baseline_shift`` are read from the bank of block ``a``. The errors of
clock ``m`` are used only if both of the following hold:

* No block from ``a + 1`` to ``m - 7`` is the first block of a restart. A
  restart begins at every block that carries a start marker, at block
  ``s + 32`` when the preamble estimates of the sector are used, and at block
  ``f`` when the baseline estimate after a flagged span is used.
* No sample of block ``a`` carries an erasure flag.

Every error that was measured at a gain or baseline from before the latest
restart is therefore dropped. A start marker is the only place where the bank
changes, so a block ``a`` whose errors are used has the bank of blocks
``m - 8`` and ``m - 7``. After reset ``G`` is ``2^18`` (gain 1.0) and ``B``
is 0. The blocks before block 0 carry no marker and no flag, so the errors are
used from the first clock after reset. ``sol_itr`` clears ``valid`` while it
acquires, so the loops do not move on the preamble before timing is locked.

``make unit-fe`` runs a frozen sector of all-ones data into an adapting sector
and checks that the adapting sector keeps its start gain and baseline. It also
returns an error on every block of a preset sector and checks that block
``s + 71`` is the first to change after the preset, which is the first block
that the errors of block ``s + 32`` reach.

Rebase
~~~~~~

With ``bl(n)`` the baseline used for the ``x`` of block ``n`` (the one in use
in clock ``n + 9``, which is ``baseline`` of the bank for a block with a start
marker), block ``n`` leaves with

``rebase = bl(n) - bl(n - 19)``

The difference is exact in 9 bits and is registered into ``out`` with the
block's ``x``. 19 is ``D - 1``. The first clock after reset is clock 0, so
blocks -9 to -1 are the pipeline's fill blocks, whose ``x`` is computed in
clocks 0 to 8 (see Reset). Their ``bl`` is the baseline in use in that clock,
which is 0 unless ``B`` has moved since reset. Blocks before block -9 take
``bl = 0``. ``rebase`` does not depend on the erasure flags, and a flagged
sample still leaves as 0.

``sol_itr`` subtracts the ``rebase`` of the block on its input from the
unflagged samples of the block that entered its delay line 19 clocks earlier,
as that block moves to the delay line's last stage (timing recovery
specification, Delay line). The NCO therefore sees the samples of front-end
block ``n`` in effect with the baseline ``bl(n + 19)`` in place of ``bl(n)``.
Note that a baseline set at a start marker or by the preamble estimate reaches
the 19 blocks before it as well, because they are still in the delay line.

``make unit-fe`` checks the ``rebase`` of every block against this rule over
40 sectors, whose start markers, restarts, preamble estimates and estimates
after flagged spans move the baseline (1,140 blocks with a ``rebase`` other
than 0).

Loop latency
------------

``sol_itr`` delays its input by 20 blocks before its NCO and sends the loop
error of a bit in its output stream, which runs 14 bits behind the NCO. The
bits on ``loop_err`` in clock ``m`` therefore lie in blocks ``m - 46`` to
``m - 40``, near block ``m - 41`` at a ratio of 0.94 bits per sample and near
``m - 44`` at 0.5. Block ``m - 46`` is the earliest block that they can come
from, with the lowest rate, the largest frequency offset and the kicks of the
aided preamble. Because ``a`` is never later than the block that an error was
measured on, a restart drops every error of the blocks before it. The cost is
up to six blocks of errors after each restart, which ``sol_itr`` sends with
``valid`` clear in most cases anyway. If the delay line or the decision delay
of ``sol_itr`` changes, ``a`` must change with it.

An error of block ``a`` was measured with the gain of block ``a`` and, through
the rebase, with the baseline of block ``a + 19``. The errors of clock ``m``
therefore rest on the baselines of blocks ``m - 27`` to ``m - 21``, and a
restart after any of these blocks lies in the range that the rule checks, so
the rule still drops every error that was measured before the latest restart.

A block's errors reach the gain update 33 to 39 clocks after its ``p`` was
computed. With ``d`` the loop latency in blocks, the update that first changes
the gain or the baseline of block ``j + 1`` holds errors that were measured
with the gain or the baseline of block ``j - d``. The baseline that
``sol_itr`` sees is 19 blocks younger than the block's own, so the baseline
loop's ``d`` is 19 blocks shorter than the delay of its errors.

=========  ==========  ========
Loop       Ratio 0.94  Ratio 0.5
=========  ==========  ========
Gain       34          37
Baseline   14          17
=========  ==========  ========

Each loop integrates its error once per block, so it is stable if its gain
``k`` per block, the fraction of an error that one update removes, is below
``2 sin(pi / (4d + 2))``. This bound is 0.108 at ``d = 14``, 0.090 at
``d = 17``, 0.045 at ``d = 34`` and 0.042 at ``d = 37``. For the gain loop
``k = Sl / (2^gain_shift * g)``, where ``Sl`` is the sum of ``|l|`` over a
block's bits and ``g`` the gain that the loop settles at. For the baseline
loop ``k = N / 2^baseline_shift``, where ``N`` is the number of bits per
block (3.75 at 0.94 and 2 at 0.5). Random data on the nominal target
(16, 32, 16) give a mean ``|l|`` of 32, which yields the following values at
the reset shifts of 8 and ``g = 1024``:

=========  ==========  ==========  =============
Loop       Ratio 0.94  Ratio 0.5   Bound at 0.94
=========  ==========  ==========  =============
Gain       0.00046     0.00024     0.045
Baseline   0.0147      0.0078      0.108
=========  ==========  ==========  =============

Both loops are stable at the reset shifts, which stay as they are. The
baseline loop keeps a phase margin of about 78 degrees there at 0.94. A
``baseline_shift`` of 6 gives ``k = 3.75 / 64 = 0.059`` at 0.94, about half
the bound, with a phase margin of about 41 degrees, and ``k = 0.031`` at 0.5
against 0.090. A ``baseline_shift`` of 5 gives ``k = 0.117`` at 0.94 and is
unstable there. The gain loop is stable at 0.94 for a ``gain_shift`` of 2 or
more at ``g = 1024``, and each halving of ``g`` needs one more.

``make unit-fe`` closes both loops through the rebase, as ``sol_itr``
applies it, on samples that need a gain of 1365.33 and a baseline of
``12 * g / 1024``. Both loops start from a gain of 1024 and a baseline of
-16. At the reset shifts the errors of a block return 40 and 46 clocks after
it arrived, one per sample (``d`` of 33 and 39 for the gain and 13 and 19 for
the baseline). At ``gain_shift`` 4 and ``baseline_shift`` 6 they return as at
the top level, 41 clocks after the block for 15 of every 16 samples (ratio
0.94) and 44 clocks after it for two samples of each block (ratio 0.5).

At the reset shifts the baseline overshoots its goal by 0.78 at both lags and
stays within 1 of it from block 221 and 194. The gain rises from 1024 to 1357
without overshoot and is within 1% of its goal from block 7217 and 7198. It
stops short of the goal because every error rounds to 0 there. At
``baseline_shift`` 6 the baseline starts 28 below its goal, overshoots it by
9.20 at 0.94 and 2.13 at 0.5, and stays within 1 of it from block 127 and 111.
It leaves that band on the other side twice at 0.94 and once at 0.5. The test
requires an overshoot below 12, no more than two such swings and the band from
block 300 on. A front end without the rebase fails it, because at this shift
its baseline loop is unstable at 0.94 and rings at 0.5.

Preamble acquisition
--------------------

The loops alone cannot remove a large gain or baseline error within the
preamble. Their error comes back through ``sol_itr`` 32 to 38 clocks after
its block has passed the gain stage (see Loop latency), so no step of the
gain loop makes the error fall faster than about e-fold in 35 clocks, and no
step of the baseline loop, whose latency is 14 to 17 blocks, faster than
about e-fold in 15 to 18 blocks. The errors of the first tracked bits return
only that long after timing is locked, and a gain error of 3 dB would be
almost unchanged at the sync mark. The unit therefore measures the preamble
itself and sets ``G`` and ``B`` once per sector from that measurement. The
loops then continue from there.

The measurement takes the 16 blocks that begin with the block carrying the
start marker (block ``s`` to ``s + 15``, 64 samples) and forms, over the ``u``
of their samples:

* ``S = sum(u)``, signed
* ``M = sum(|u|)``, unsigned
* whether any of the samples carries an erasure flag

With ``L`` the ``preamble_level`` of the bank of block ``s``, the gain and
baseline estimates are

* ``q = 4095`` if ``M <= 16 * L``, otherwise ``q = floor(L * 2^16 / M)``
* ``b = sat(rnd(S * c, 16), 8)``, where ``c`` is ``gain`` of the bank when
  ``gain_freeze`` is set and ``q`` otherwise

``q`` is the gain (Q2.10) that gives the window a mean magnitude of ``L`` in
output units, and ``b`` is the window's mean in output units at ``c``, the gain
that block ``s + 32`` uses. A frozen gain loop keeps its start gain, which is
why ``c`` is then ``gain``. The estimates are used only if ``L`` is not 0, no
sample of the window is erased and no further start marker arrives in blocks
``s + 1`` to ``s + 31``. Blocks ``s`` to ``s + 31`` then share one bank, whose
settings do not change during the sector. The estimates act as follows, and
block ``s + 32`` is the first block that uses both.

* At the update in which block ``s + 31`` has its ``p`` computed, ``G``
  becomes ``q * 256`` in place of the loop update, unless ``gain_freeze`` of
  that block is set.
* At the update in which block ``s + 31`` has its ``x`` computed, ``B``
  becomes ``b * 256`` in place of the loop update, unless ``baseline_freeze``
  of that block is set.

For a 2T preamble through a target with the response ``H`` at a quarter of
the bit rate, the mean magnitude of the samples is about ``0.90 * |H|``, so
the nominal target (16, 32, 16) asks for ``L = 29``. You must set ``L`` from
the target that ``sol_itr`` uses for the zone. The estimate of ``M`` varies by
about 2% with the sampling phase and the rate, and a baseline offset of a
third of the amplitude raises it by about 6%. The gain loop removes what
remains. Block ``s + 32`` comes about 120 bits after the start marker at a
ratio of 0.94, which is before the earliest reader's sync mark.

Baseline after a flagged span
-----------------------------

The baseline loop drops the errors of flagged blocks, so ``B`` stays where it
was over a flagged span while the reader's baseline moves on. Under a wander of
3 ADC steps over 1,000 bits and a 200-bit asperity, the held baseline can be
off by nearly half the level spacing of 32 at the first bits after the span. The loop cannot take up such an offset in time: the
errors of the first blocks after the span reach the baseline only 14 to 17
blocks later (see Loop latency), and at such an offset many tentative
decisions are wrong, so their errors point the wrong way. The unit therefore
measures the baseline of the first blocks after the span from the samples
themselves and sets ``B`` from that measurement, which the rebase carries back
to the blocks still in the delay line of ``sol_itr``.

A block is flagged if any of its samples carries an erasure flag. A block
``f`` begins a measurement if block ``f - 1`` is flagged and block ``f`` is
neither flagged nor carries a start marker. Over the 16 blocks ``f`` to
``f + 15`` (64 samples) the unit keeps the largest value ``hi`` and the
smallest value ``lo`` of ``r = rnd(p, 10)``, the sample at the gain in use and
before the baseline is subtracted (see Sample path).

The unit also keeps ``A``, the outer level (0 after reset). At every update
``A`` becomes 0 if the block whose ``x`` is computed carries a start marker,
and ``max(A, Lm)`` if the errors of the clock are used by the baseline loop
(see Gain and baseline loops). The errors that a restart drops therefore never
enter ``A``, so a span that ends before the loop uses errors of the sector
again, on the preamble or early in the data, keeps its held baseline.

At the update in which block ``f + 16`` has its ``x`` computed, the unit takes
``A`` as it was before that update and forms two bounds:

* If ``hi - lo >= 2 * A``, both are ``(hi + lo) >> 1``.
* Otherwise the low bound is ``hi - A`` and the high bound is ``lo + A``.

Both bounds are saturated to 8 bits. At the update in which block ``f + 17``
has its ``x`` computed, with ``bl`` the baseline that block uses, ``B``
becomes ``c * 256`` in place of the loop update, where

``c = min(max(bl, low bound), high bound)``

The estimate is dropped if ``A`` was 0, if ``baseline_freeze`` of block
``f + 17`` is set, or if any block from ``f + 1`` to ``f + 17`` is flagged or
carries a start marker. A flagged block begins a new span, whose end begins a
new measurement. A start marker or a preamble estimate never falls on the same
update, because a start marker in blocks ``f`` to ``f + 17`` drops the estimate
and a preamble estimate is used only if blocks ``s`` to ``s + 15`` are
unflagged. Only the detector flags blocks, so no measurement begins while
``ta_enable`` is clear.

Block ``f + 18`` is the first block that uses ``c``, and it leaves with
``rebase = c - bl(f - 1)``, so ``sol_itr`` sees block ``f - 1`` and every
later block with the baseline ``c`` or its later updates (see Rebase). The
measurement therefore acts on the first block after the span, although it ends
16 blocks later. When the estimate is used, block ``f`` is the first block of a
restart from that update on. The loops then drop the errors of the blocks before ``f``, which were
measured at the held baseline, and keep those of blocks ``f`` to ``f + 17``,
which were measured at ``c``.

``A`` is the largest level of the tentative decisions that the loop used since
the start marker, which is the sample that the outer level of the target
gives. The response is linear in the data bits, so no sample lies farther
than ``A`` from the baseline, apart from noise and the difference between the channel and the
target. When the window holds the outer level of both polarities, its range is
``2 * A`` and ``c`` is its middle, which rests on no decision. When the window
lacks one of them, the middle can be half a level spacing off. Random data do
so in some windows, more often at low rates, where 64 samples span fewer bits,
and all-ones or periodic data always. The samples then allow the baselines
from ``hi - A`` to ``lo + A``, and ``c`` is the point of that range nearest
to the held baseline. A held baseline that was right stays, and one that the
samples rule out moves only as far as they demand. A straddling reader, whose
samples sum two tracks, seldom reaches its outer level at both ends, and its
estimate mostly takes this branch. Under a wander a held baseline that the
samples still allow stays where it was, so this branch removes only the part
of the offset that the samples rule out.

The estimate measures the baseline over the window. An asperity tail that
outlasts the hold and ``ta_hangover`` lifts the samples of the window, and the
baseline then follows the tail, which is wrong once the tail has gone, until
the loop takes the offset up. The ``ta_hangover`` that the detector's table
gives for the rate covers the tail that the hold leaves (see Erasure flags and
replaced samples).

``make unit-fe`` checks a span end whose samples need a baseline away from
``B``: block ``f + 18`` is the first to change, to the middle of the range or
to the nearest bound, and its rebase carries the change back to block
``f - 1``. The top-level cases ``fe_wander_asperity``, ``fe_ta_wander``,
``fe_ta_readers_4``, ``fe_ta_wander_fast`` and ``wander_asperity`` (each
reader's baseline wandering at its own phase, with an asperity on one reader
in each sector after the first) decide every bit outside the flagged span
right, and ``fe_span_one_sided`` does so on data whose window lacks one outer
level.

Thermal-asperity detector
-------------------------

For every sample the unit forms the sum ``s`` of the raw ADC samples over a
window of eight samples that ends with the sample itself. For lane ``k`` of
block ``n`` the window holds lanes ``0 .. k`` of block ``n``, all four lanes of
block ``n - 1`` and lanes ``k + 1 .. 3`` of block ``n - 2``. After reset the
earlier blocks read as zeros. The raw flag of a sample is
``r = ta_enable and |s| > ta_threshold``.

A thermal asperity rises within a few samples and then decays slowly. Its tail
keeps swamping the signal after the window sum has fallen below the threshold.
The unit therefore holds the flag through the tail until the window sum has
lacked the polarity of the last window over the threshold for eight samples in
a row, and starts the hangover only then. Under a weak tail, ordinary data
still pulls the sum across 0 for a sample or two, which is why one crossing
does not end the hold. Once the tail has gone, ordinary data keep the sum on
the other side for a whole window within a few tens of samples. A tail that
has fallen well below the data level can still end the hold while it lasts,
and a longer ``ta_hangover`` covers the rest of it.

On a 2T preamble the polarity rule alone seldom ends the hold. The preamble's
period is 4 to 8 samples, so at most rates the window does not span whole
periods, and the sum swings about 0 with the preamble and changes sign every 2
or 3 samples. The flags would then run on over the preamble and the sync mark.
Once the tail has decayed, though, the preamble is symmetric and its window
sums stay small, well below a quarter of a threshold that lies above ordinary
data. The hold therefore also ends when the magnitude of the window sum has
stayed at or below ``ta_threshold / 4`` for 24 samples in a row. Data rarely
keep the sum that small for three windows, so on data the polarity rule still ends the
hold first, and a tail whose offset alone lifts the sum past a quarter of the
threshold is held on the preamble as well.

The hold is kept although flagged samples are replaced. An unflagged tail
would carry its offset into ``sol_itr`` and the equalizer and would pull the
baseline loop, and a fixed hangover long enough for the longest tail would
erase good bits after every short asperity. With the hold, the span follows
the tail that is actually there.

The detector keeps a hold bit ``t``, a polarity ``v``, a count ``o`` of
samples without that polarity (4 bits), a count ``m`` of quiet samples
(5 bits), a block count ``c`` (7 bits) and a hangover count ``h`` (10 bits),
all 0 after reset. The lanes are taken in order. With ``t``, ``v``, ``o``,
``m`` and ``h`` the values before the lane, and ``e`` set when an earlier lane
of the same block has its raw flag set:

* ``v`` becomes 1 if ``s > 0`` and 0 if ``s < 0`` when ``r`` is set
* ``o`` becomes 0 if ``r`` is set or ``s`` has the polarity ``v`` (``s > 0``
  for 1, ``s < 0`` for 0), and otherwise ``o + 1`` up to 8
* ``m`` becomes 0 if ``r`` is set or ``|s| > floor(ta_threshold / 4)``, and
  otherwise ``m + 1`` up to 24
* the sample is held if ``r`` is set, or if ``t`` is set, ``o < 8``,
  ``m < 24`` (with ``o`` and ``m`` as just updated) and ``e`` is set or
  ``c < 64``
* ``t`` becomes 1 if the sample is held and 0 otherwise
* the sample's detector flag ``d`` is set if the sample is held or ``h > 0``
* ``h`` becomes ``ta_hangover`` if the sample is held, ``h - 1`` if ``h > 0``,
  and 0 otherwise

``t``, ``v``, ``o``, ``m`` and ``h`` after lane 3 carry into the next block.
After the block, ``c`` becomes 0 if any lane of the block has its raw flag
set, and otherwise ``c + 1`` up to 64. When ``ta_enable`` is clear, ``r`` and
``d`` are clear and ``t``, ``o``, ``m`` and ``h`` become 0. The settings of a
block's bank are used for its window sums, ``r`` and ``d``.

Erasure flags and replaced samples
----------------------------------

Number the samples from reset, so that lane ``k`` of block ``n`` is sample
``4n + k``. The erasure flag of sample ``p`` is set if ``d[p]`` is set or if
``r[q]`` is set for any ``q`` from ``p + 1`` to ``p + 15``. The first seven of
these samples are the rest of a window that ends at ``q``, so every sample of
a window over the threshold is flagged. The other eight reach one window
further back, because data of the other polarity under a rising asperity can
hold the window sum below the threshold until the window lies wholly on the
asperity. The flag of block ``n`` therefore needs the raw flags of blocks
``n + 1`` to ``n + 4``, which is why the samples wait four blocks before the
square stage.

A sample whose erasure flag is set leaves on ``out`` as ``x = 0``, the mean of
ordinary data once the baseline is removed, and carries its flag. The spike
therefore does not reach the interpolator of ``sol_itr`` or the equalizer taps
of any track. The gain and baseline loops drop the errors that belong to a
block with a flagged sample, the preamble estimate is dropped if its window holds a flagged
sample, the baseline is measured again after the span (see the sections above),
and ``sol_itr`` returns no loop error for a bit that it marks as erased.

With ``q1`` the first sample whose raw flag is set and ``q3`` the last sample
that is held, the flagged span at the output is samples ``q1 - 15`` to
``q3 + ta_hangover``, which is ``q3 - q1 + 16 + ta_hangover`` samples. An
asperity that starts at sample ``P`` and first lifts the window sum over the
threshold ``j`` samples later (``q1 = P + j``) is flagged from ``15 - j``
samples before it. A rise that takes more than 15 samples to lift the window
sum over the threshold leaves its first samples unflagged. A burst on a quiet
background is held until the window has passed it and the sum has then been 0
for eight samples, up to 14 samples after its last sample. On a 2T preamble
the hold ends 23 samples after the first of 24 window sums in a row whose
magnitude is at most ``ta_threshold / 4``, which is shortly after the tail
has decayed. The hold ends at the latest with the 64th block (256 samples)
after the block of the last raw flag, which bounds the span when a constant
offset of the same polarity, with a window sum over a quarter of the
threshold, follows an asperity.

For example, a burst of 12 samples at +31 on zero input, with
``ta_threshold`` 100 and ``ta_hangover`` 4, has its first raw flag at ``P + 3``
and is held to ``P + 25``, so samples ``P - 12`` to ``P + 29`` are flagged
and leave as zero, 42 samples in all. ``make unit-fe`` checks this span, and
it checks that the hold ends on a 2T preamble once an asperity's tail has
decayed.

The ``ta_hangover`` samples after the hold cover the rest of the tail. At
low rates the window of eight samples spans only four to six bits, so a short
run of data fills it and the hold ends higher on a slowly fading tail, and a
tail of a given length in bits lasts more samples. A tail that outlasts the
hangover reaches the samples unflagged, and the baseline measured after the
span follows it (see Baseline after a flagged span). You must therefore set
``ta_hangover`` for the rate of the zone, as the timing loop's shifts are set:

================  ===============  ==============
Rate              ``ta_hangover``  Bits after hold
================  ===============  ==============
0.5 to 0.65       112              56 to 73
0.65 to 0.85      64               42 to 54
0.85 to 0.94      16 (reset)       14 to 15
================  ===============  ==============

With these values and the reset ``ta_threshold``, the tail of a 200-bit
asperity of 36 to 48 ADC steps that falls linearly to 0 or exponentially to
1 ADC step leaves no wrong decision after the span in ``tail_fade_050`` and
``fe_span_tail_050`` (rate 0.5). A larger ``ta_hangover`` erases more good
bits after every asperity, and an asperity on the preamble is flagged closer
to the data. Keep ``ta_threshold`` above the window sums of ordinary data
(eight samples of the largest data level), because a false raw flag is held
like an asperity.

Reset
-----

``rst_n`` clears the active bank, the previous read gate, the detector's state
and the loops' state as stated above, sets the baseline history of the rebase
to 0 and ends any preamble acquisition. The
loops then see no restart and no flag in the blocks before block 0.
``out`` carries zeros and no marker until the first block has passed the
pipeline.

This holds for a reset of any length, including a pulse that spans no clock
edge. Until a stage has been loaded after reset, ``p`` reads as 0 in the
computation of ``x`` and every window sum reads as 0, so ``x`` is
``sat(-bl, FE_W)`` in those clocks and no erasure is flagged. These are the
values that a reset of ten clocks or more leaves in the pipeline.
