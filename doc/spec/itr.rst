Timing recovery (sol_itr)
=========================

Each reader has one ``sol_itr``. It resamples the front end's output at the
bit rate with an NCO and four cubic Farrow interpolators, takes tentative
decisions from a four-state trellis over a 3-tap nominal target with a delay of
14 bits, and closes a second-order loop on a Mueller-Muller timing error
detector. At the start of a sector it acquires phase and frequency
feed-forward from two DFT estimates on the 2T preamble, so the closed loop only
has to track. The estimates are measured by a second NCO and interpolators on
the samples as they arrive, while the main NCO works on the same samples 20
clocks later, so the correction reaches the preamble early. Until the sync
mark can arrive, the decisions on the preamble are the known preamble symbols.

The delay line, the NCO, the interpolators and the loop filter are placed in
``sol_itr``. The look-ahead NCO and its interpolators are in
``sol_itr_lookahead``, the acquisition (DFT windows, angle pipeline, preset
and kick) in ``sol_itr_acq``, the timing error detectors in
``sol_itr_detector`` and the trellis with its level and loop error in
``sol_itr_trellis``.

Ports
-----

==================  ===  ====================================  ===========================================
Port                Dir  Type                                  Meaning
==================  ===  ====================================  ===========================================
``clk``             in   logic
``rst_n``           in   logic                                 asynchronous reset, active low
``in``              in   ``in_t`` (``sol_fe_out_t``)           four samples per clock from ``sol_fe``
``set_bank[2]``     in   ``set_t`` (``sol_itr_set_t``)         timing settings of banks 0 and 1
``peer[READERS]``   in   ``corr_t`` (``sol_itr_corr_t``)       every reader's ``corr``, one clock old
``corr``            out  ``corr_t`` (``sol_itr_corr_t``)       this reader's loop corrections
``out``             out  ``bits_t`` (``sol_bits_t``)           0 to 4 bits, registered
``loop_err``        out  ``err_t`` (``sol_loop_err_t``)        loop error and level per bit, registered
==================  ===  ====================================  ===========================================

The samples that leave the delay line in clock ``c`` are called block ``c``.
Sample ``j`` of block ``c`` (lane ``j``) lies at time ``4c + j`` in sample
units. The output
stream runs 14 bits behind the NCO. In clock ``c + 7``, ``out`` and
``loop_err`` carry as many bits as block ``c`` produced, and lane ``i`` holds
the bit 14 bits before bit ``i`` of block ``c``.

Settings
--------

================  ======  ==========================================================
Field             Format  Meaning
================  ======  ==========================================================
``step``          u18     samples per bit, Q2.16, from 69,730 (1.064) to 131,072 (2.0)
``nominal``       3 x s8  nominal target ``h0, h1, h2`` (``nominal[0]`` is ``h0``),
                          in ``y`` units, ``h0 > 0``
``kp_shift``      u4      proportional gain, larger is smaller
``ki_shift``      u4      integral gain, larger is smaller
``kp_pre_shift``  u4      proportional gain on the aided preamble
``ki_pre_shift``  u4      integral gain on the aided preamble
``loop_freeze``   1       holds the loop filter
``acq_enable``    1       runs acquisition at a start marker
================  ======  ==========================================================

The bank of block ``c`` is ``in.marker.bank`` of that block, and every setting
that acts on the block's bits is read from that bank. The ideal sample of bit
``i`` with symbols ``a`` is ``h0*a[i] + h1*a[i-1] + h2*a[i-2]``.

Delay line
----------

The unit delays the whole block on ``in`` (its four samples, erasure flags,
marker with bank and rebase) by ``D = 20`` clocks (``ITR_LOOKAHEAD``) before
the NCO and the interpolators. Stage ``k`` of the delay line (0 to ``D - 1``)
holds the block that was on ``in`` ``k + 1`` clocks ago, and stage ``D - 1``
is the delay line's output. The block on ``in`` in clock ``c`` therefore
leaves the delay line as block ``c + D``, with its flags and marker unchanged.
Every rule of the NCO, the interpolator, the trellis, the detector and the
loop filter, the erasure rules, the leader rules and the bank of a block count
blocks at the delay line's output. Only the look-ahead (see Acquisition) reads
``in`` without the delay. After reset the delay line holds ``D`` blocks of
zeros with bank 0, no marker and no flag, which leave it as blocks 0 to
``D - 1``.

On its way the block takes the baseline of a younger block. In every clock
the block that moves from stage ``D - 2`` to stage ``D - 1``, which was on
``in`` ``D - 1`` clocks earlier, is changed with the ``rebase`` of the block
on ``in`` in that clock. Each of its samples whose erasure flag is clear
becomes

``x = sat(x - in.rebase, FE_W)``

and a flagged sample stays as it is (0). Its flags, marker and bank are not
changed. Block ``c`` at the delay line's output therefore carries the front
end's baseline of the block that was on ``in`` in clock ``c - 1`` (see the
front-end specification, Rebase). A sample that the front end saturated is
saturated a second time, and the formula above is the definition. The
look-ahead reads stages 0 to 2 and ``in``, which the change does not reach.

``make unit-itr`` sends 2,000 random blocks straight into the delay line, with
a new ``rebase`` in every clock, and compares stage ``D - 1`` and the stage
after it with this rule in every clock. In that run 5,775 samples change,
1,268 of them saturate, and 1,881 flagged samples meet a ``rebase`` other than
0 and keep their value.

NCO
---

The NCO holds a phase ``p`` (unsigned Q3.16, in samples), which is the time of
the next bit relative to the start of the next block. For block ``c`` it uses
a step ``s`` (signed Q3.16) and a kick ``K`` (signed Q3.16), both defined
below, and computes:

1. ``q = p + K``, or ``q = 0`` in block ``c0`` of an acquisition (a block
   that carries a start marker whose bank has ``acq_enable`` set). If
   ``q < 0`` in the block that receives the acquisition kick (block ``J``
   below), ``q = q + s`` and the block is said to slip. If ``q < 0`` in any
   other block, ``q = 0``.
2. ``p_i = q + i * s`` for ``i = 0 .. 4``.
3. ``count`` is the number of ``i`` in ``0 .. 3`` with ``p_i < 4 * 2^16``.
4. The new ``p`` is ``p_j - 4 * 2^16`` with ``p_j`` the first ``p_i`` at or
   above ``4 * 2^16`` (a step below one sample parks ``p`` at 0).

Because the tracking kick is at most half a sample and the step at least 1.064
samples, the clamp to 0 keeps every instant after the previous one, so a
reader never loses or repeats a bit while it tracks. Only the acquisition kick
can move the instants by a whole bit, and that happens on the preamble.

Bit ``i < count`` of the block has base ``n_i = p_i >> 16`` (0 to 3) and
fraction ``mu_i = (p_i >> 8) & 255``. Its instant lies at time
``4c + p_i / 2^16``.

Block 0 is the first block that leaves the delay line after reset, and it
starts at ``p = 0``. The delay line's zero blocks and then the front end's
pipeline fill blocks (zeros with bank 0 and no marker) come first, and they
advance the NCO and the loops like any other block. In the top level
``D + 11`` blocks come before the first ADC block. ``D`` are the delay line's
reset value and ten are the front end's latency, and all of them read as
zeros. The last is the front end's result for the ADC input register's reset
value, a block of zeros.

The step of block ``c`` is ``s = step + (F >> 8)``, with ``step`` from the
block's bank and ``F`` the frequency integrator as it is in clock ``c``. If
block ``c`` carries a start marker and its bank has ``acq_enable`` set, ``s``
is ``step`` alone. Block ``J`` of an acquisition uses the preset ``F`` (see
Acquisition).

Interpolator
------------

The window of block ``c`` is the seven samples ``w[0] .. w[6]`` at times
``4c - 1`` to ``4c + 5`` (the last sample of block ``c - 1``, the block
itself and the first two samples of block ``c + 1``). Bit ``i`` uses
``x[-1] .. x[2] = w[n_i] .. w[n_i + 3]`` and computes:

=========  ======================================================  =======
Value      Definition                                              Width
=========  ======================================================  =======
``V3``     ``-x[-1] + 3*x[0] - 3*x[1] + x[2]``                     12, s
``V2``     ``3*x[-1] - 6*x[0] + 3*x[1]``                           12, s
``V1``     ``-2*x[-1] - 3*x[0] + 6*x[1] - x[2]``                   12, s
``mu6``    ``rnd(mu * 2731, 6)``                                   14, u
``t1``     ``V2 + rnd(V3 * mu, 8)``                                13, s
``t2``     ``V1 + rnd(t1 * mu, 8)``                                14, s
``y``      ``sat(x[0] + rnd(t2 * mu6, 16), Y_W)``                  8, s
=========  ======================================================  =======

This is the Lagrange cubic through the four samples in Farrow form, with the
factor 1/6 folded into ``mu6``. The bit's erasure flag is the OR of the flags
of ``x[-1]`` to ``x[2]``, so a bit that takes a replaced sample into its
interpolation is always flagged.

Tentative decisions and loop error
----------------------------------

The tentative decisions, their levels and the loop error come from
``sol_itr_trellis``, a four-state trellis over the nominal target of the
block's bank with a decision delay of 14 bits. Its rules, its inputs from this
unit and the timing of its outputs are given in the section "Tentative
decision trellis". The trellis takes the preamble symbol ``P(n + o)`` of every
bit on ``known`` and prunes the other symbol of every aided bit, so its
decisions on the aided preamble are the preamble symbols. ``sol_itr`` forms
``known`` with the newest offset ``o``, which the NCO sets in the clock of
block ``J``, five clocks before the bits of block ``J`` reach the trellis. The
bits just before block ``J`` therefore already carry the offset of block ``J``.

Timing error detector and loop filter
-------------------------------------

The detector works on the output stream, so it sees every bit with the
decision delay of the trellis. For each output lane ``i`` with previous output
lane ``i - 1`` (the last lane with a bit of an earlier clock for lane 0), with
``y`` and ``level`` as sent on ``out`` and ``loop_err``, it forms

``z = y[i-1] * level[i] - y[i] * level[i-1]``

which is positive when the bits are sampled late. ``z`` counts only if both
lanes are tracked, neither carries an erased bit and the bit of lane ``i`` was
not aided (the aided flag travels with the bit through the trellis). ``Z`` is the sum of the counted ``z``
of a block (19 bits, signed).

On the aided preamble the detector does not wait for the trellis. The
unit keeps, for every bit ``n`` at the trellis input, its ``y`` and the level
``L = sat(h0*P(n + o) + h1*P(n - 1 + o) + h2*P(n - 2 + o), Y_W)`` from the
preamble symbols (with ``h`` of the block's bank and the symbols the trellis
receives on ``known``), and forms the same ``z`` from bit ``n - 1`` and bit
``n``. This ``z`` counts only if both bits are aided and neither is erased.
Its sum ``Za`` over the block's bits reaches the loop filter one clock before
the output stream's sum would. In a clock whose input block holds an aided bit
no ``z`` of the output stream counts, and the output stream's ``z`` of an aided
bit never counts, so each pair of bits counts once. ``Z`` below is ``Za`` for
a block with an aided bit and the output stream's sum otherwise. The decision delay
therefore does not enter the loop while the samples are preamble.

The ``Z`` of block ``c`` is used in clock ``c + 9`` (``c + 8`` for ``Za``),
and at the end of that clock the loop filter updates the kick register and the
frequency integrator ``F`` (signed 24 bits, Q24, in samples per bit):

* ``K = clamp(-((Z * 16) >> kp), -L, L)``
* ``F = clamp(F - ((Z * 16) >> ki), -2^20, 2^20)``

The kick limit ``L`` is 2^15 (half a sample) when ``Z`` is ``Za`` and 2^10
(1/64 sample) otherwise. The small limit on the output stream keeps a burst of
wrong tentative decisions, such as an upset of the trellis state, from
throwing the phase out of its band, and the aided preamble keeps the large one
for the pull-in after block ``J``.

The shifts ``kp`` and ``ki`` are ``kp_pre_shift`` and ``ki_pre_shift`` when
``Z`` is ``Za`` and ``kp_shift`` and ``ki_shift`` otherwise, so the gain
shifts down when the aided bits end at bit 128, before the sync search opens.
The settings are those of the bank of the block in the clock of the update. The filter updates only
in the tracking state and when ``loop_freeze`` is clear; otherwise ``K``
becomes 0 and ``F`` holds. The kick from block ``c`` therefore acts on block
``c + 9`` and the frequency on block ``c + 10`` (loop latency 9 clocks).
After reset ``K`` and ``F`` are 0 and the unit tracks.

The gain of the detector depends on the data. With the (16, 32, 16) target and
a pulse of PW50 2 bits, data of period six (111000) gives the detector more
than twice the gain of random data, the most of any short periodic pattern.
You must choose ``kp_shift`` and ``ki_shift`` so that the loop stays stable at
that gain with its latency of nine clocks, and so that the phase wanders
little on random data. At a rate of 0.94 bits per sample this takes
``kp_shift`` 5 and ``ki_shift`` 5, the reset values. With ``kp_shift`` 4 and
``ki_shift`` 3 the phase on 111000 data swings with a growing amplitude until
the NCO slips bits, and every tentative decision from then on is unreliable.
A ``ki_shift`` of 4 holds 111000 data but is less damped, and on random data
its phase error reaches the RMS limit of the unit test in about one run in
60. A ``kp_shift`` of 6 follows the slow phase wander of random data too
weakly, whatever ``ki_shift`` is. At a rate of 0.5, ``kp_shift`` 4 with
``ki_shift`` 3 or 4 holds such data, and 4 wanders less. The figures are
given under Performance.

The aided preamble has a fixed pattern and one clock less latency, so it
could take larger gains than data. It does not need them, because the kick
places block ``J`` within 0.018 bit in the unit test and the preset is close
to the true frequency. A large integral gain only adds the detector's noise
to ``F``, and ``F`` is what the data loop inherits at bit 128. Use
``kp_pre_shift`` 5 with ``ki_pre_shift`` 4 at 0.94 (the reset values) and 3
with 2 at 0.5. With the former shifts, 4 and 3 at 0.94 and 3 and 1 at 0.5,
75 and 45 of 7,680 runs without an upset leave 0.05 bit after bit 100,
against 15 and 1 (see Spread over stimulus seeds).

Acquisition
-----------

When block ``c0`` carries a start marker and its bank has ``acq_enable``
set, acquisition starts. Block ``c0`` starts at ``p = 0`` (see NCO), so its
first bit lies at time ``4 * c0``. At the end of clock ``c0`` the unit clears
``F`` and ``K`` and enters the acquisition state, in which the loop filter
does not update and no bit is tracked. The NCO therefore runs at ``step``
alone until block ``J`` below, and the bits of blocks ``c0`` to ``J - 1`` are
sent with ``loop_err.valid`` clear. Bits are numbered from 0 at the first bit
of block ``c0``, and the number saturates at 255.

Look-ahead
~~~~~~~~~~

The estimate is measured ``D`` clocks ahead of the NCO, on the blocks on
``in`` before the delay line, so that its correction reaches the preamble
early. The look-ahead has an NCO and four interpolators of its own. Look-ahead
block ``c'`` is the block on ``in`` in clock ``c'``, which leaves the delay
line as block ``c' + D``. Its window is the seven samples at times ``4c' - 1``
to ``4c' + 5`` of the undelayed stream, and the look-ahead processes block
``c'`` in clock ``c'``, the clock in which the NCO processes block ``c'``.

The look-ahead NCO holds its own phase ``p'`` and runs steps 2 to 4 of the NCO
with ``q = p'`` and ``s = step`` of the block's bank, without a kick and
without ``F``. When look-ahead block ``c0'`` carries a start marker whose bank
has ``acq_enable`` set, it takes ``q = 0`` for that block. After reset ``p'``
is 0. Its bases, fractions, interpolator arithmetic and erasure flags are
those of the NCO and the interpolator above. Its bits are numbered from 0 at
the first bit of block ``c0'`` and the number saturates at 255.

Block ``c0 = c0' + D`` is the same block at the delay line's output. Because
the NCO also starts block ``c0`` at ``p = 0`` and runs at the step of every
block's bank until block ``J``, bit ``n`` of the NCO and bit ``n`` of the
look-ahead lie at the same time relative to the start of blocks ``c0`` and
``c0'``. The phases that the look-ahead measures therefore hold for the bits
of the NCO. This also holds across a start marker whose bank has
``acq_enable`` clear, which only switches the bank of both.

Phase and frequency estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The preamble ``1100`` repeated gives a pure tone at a quarter of the bit rate,
which the unit measures with a 4-point DFT over two windows of look-ahead
bits. Window 1 holds the 28 bits 0 to 27 and window 2 the 24 bits 66 to 89.
Their centres (bits 13.5 and 77.5) lie 64 bits apart. The sums are 13-bit
signed values. With ``r`` the look-ahead bit number modulo 4 and ``y`` the
look-ahead interpolator's output, each window sums

* ``I = sum(y, r = 0) - sum(y, r = 2)``
* ``Q = sum(y, r = 3) - sum(y, r = 1)``

Window 1 also keeps its sums over its whole groups of four bits (bits ``4g``
to ``4g + 3``) that come before its first erased bit, and the number ``G`` of
these groups (0 to 7). Without an erased bit these are the sums of the whole
window and ``G`` is 7. The phase of window 1 is taken from these kept sums.

The phase of each window, and of the target's own tone ``(h0 - h2, -h1)``,
comes from the angle function below. All phases are in units of 1/1024 bit,
modulo one bit, and are held as 10-bit two's complement values
(``wrap``). With ``thR`` the target's angle and ``th1``, ``th2`` the windows':

* ``m2 = wrap(th2 - thR + 512)``, the phase error of window 2, positive when
  late
* ``dm = wrap(th2 - th1)``, the phase drift over 64 bits

``step`` in these formulas and the target whose angle gives ``thR`` are those
of the bank of block ``c0'``.

Block J
~~~~~~~

With ``b89`` the look-ahead block that holds bit 89, counted from ``c0'``,
the correction acts on block ``J = b89 + 12 - D``, counted from ``c0``. Its
clock ``c0 + J`` is 12 clocks after the look-ahead's clock of block
``c0' + b89``. ``nJ`` is the number of the first bit of block ``J``, which is
the number of bits in blocks ``c0`` to ``J - 1``.

* ``F`` is set to ``clamp(-rnd(dm * step, 8), -2^20, 2^20)`` at the end of
  clock ``c0 + J``, and ``s`` of block ``J`` already uses this value in place
  of ``F``.
* ``C = rnd(m2 * step, 10) + rnd(dm * step * (2 * nJ - 155), 17)``, the phase
  error in Q16 samples carried from the centre of window 2 to bit ``nJ``. If
  ``C > step >> 1`` it is reduced by ``step`` (shift +1), and if
  ``C < -(step >> 1)`` it is increased by ``step`` (shift -1). ``C`` is then
  clamped to ``+-2^16`` and the kick of block ``J`` is ``K = -C``.
* The unit enters the tracking state with block ``J``, whose bits are the
  first tracked bits.

In clock ``c0 + J`` the preset and the acquisition kick take the place of the
loop filter's update, whatever ``loop_freeze`` is. The first update in the
tracking state is in clock ``c0 + J + 1``. It uses the ``Z`` of block
``J - 8`` (``Za`` of block ``J - 7``), which holds no tracked bit, so ``F``
keeps the preset until the ``Za`` of block ``J`` arrives in clock
``c0 + J + 8``.

The preamble is fixed as ``1100`` repeated (``P`` below), and the symbols
of the bits from block ``J`` on follow from the estimate. The angle function
also returns the quarter turn ``qt`` that its fold removed (0 for ``re >= 0``
in the first case, 2 for ``re < 0``, 1 for ``im > 0`` in the second case and 3
otherwise). With ``qt2`` and ``qtR`` those of window 2 and of the target,
``k = qt2 - qtR + u + shift`` modulo 4, where ``u`` is 1 when
``th2 - thR + 512 >= 512`` and 0 otherwise, and ``shift`` is that of ``C``.
The preamble offset is ``o = k + sl`` modulo 4, where ``sl`` is 1 if block
``J`` slipped, and the preamble symbol of bit ``n`` is ``P(n + o)``, with
``P(x)`` +1 for ``x mod 4`` of 0 or 1 and -1 otherwise. ``o`` is kept until
the next acquisition.

A bit ``n`` is aided when it belongs to block ``J`` or a later block of the
same acquisition, ``n < 128`` and the estimate was not dropped. The trellis
then keeps only the preamble symbols of these bits (see Tentative decisions and
loop error), so the loop tracks with an exact reference while the samples are
still preamble. Bit 128 lies at least 14 bits before the earliest reader's
sync mark under the formatter timing rules, even when the acquisition kick has
moved the instants by a bit. After reset, and in the blocks of an acquisition
before ``J``, no bit is aided.

Restart
~~~~~~~

A start marker whose bank has ``acq_enable`` set on look-ahead block ``c1'``
restarts the look-ahead at ``p' = 0`` and its windows. It drops the estimate
of the running acquisition unless that acquisition's block ``J`` came before
it, that is unless ``c1' > c0' + b89 + 12``. Its estimate is then never
applied, and the NCO stays in the acquisition state, running at ``step``
alone with no kick, no preset and no aided bit, until the marker leaves the
delay line as block ``c1 = c1' + D``. Block ``c1`` restarts the NCO at
``p = 0`` with ``F = K = 0`` and becomes block ``c0`` of the new
acquisition. A start marker in block ``J`` of the NCO is the case
``c1' = c0' + J`` and also drops the estimate.

A start marker whose bank has ``acq_enable`` clear only switches the bank,
also during an acquisition. The acquisition goes on with the step and target
of its own block ``c0'``, while the step of every block, in the look-ahead
and in the NCO with block ``J`` included, and the trellis take the new bank's
fields.

Acquisition without an estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An erased bit makes the phase of its window meaningless, and so does a
window without signal. A window is lost if any of its look-ahead bits carries
an erasure flag or if ``max(|I|, |Q|)`` of its sums is below 32 (for window
1, of its kept sums). Window 2 is also lost if ``|dm|`` exceeds 448, which is
1.37 times the largest drift that a 0.5 % frequency offset gives over the 64
bits between the window centres (328). A drift near half a bit can have
wrapped to the other sign, and a frequency preset taken from it would be about
1.5 times the offset with the wrong sign, so the loop would slip a bit every
80 bits or so. If either window is lost, the acquisition gives no estimate
of its own. Block ``J`` then takes ``K = 0`` and ``F = 0``, none of its bits is aided, and the
unit sets ``out.no_estimate`` in the clock after block ``J``'s clock, for one
clock. The sector's statistics record it.

Readers that acquire in the same clock offer their estimates only from the
clock after their block ``J``, and they reach ``peer`` one clock later, so a
reader without an estimate borrows a frequency two blocks after block ``J``.
The substitute frequency ``F2`` of block ``J + 2`` is the first of these that
applies, with ``peer`` as it is in the clock of that block:

1. ``peer[s].freq``, where ``s`` is this reader's ``source``, if ``s`` is
   another reader and ``peer[s].estimate`` is set.
2. ``peer[r].freq`` of the lowest-numbered other reader ``r`` with
   ``peer[r].estimate`` set.
3. The last sector's frequency, which is ``F`` as it was when this
   acquisition started (0 after reset).

The reader keeps ``F2`` and does not switch to an estimate that another
reader offers later. Its own loop pulls in what is left from block ``J + 4``
on, and a follower takes its leader's corrections from then on under the
rules of Leaders and followers.

If window 2 is lost, ``G`` is at least 4 and the kept sums of window 1 are not
below 32, the phase comes from the kept groups of window 1 alone, even when
later bits of window 1 are erased. An asperity that starts after window 1
often flags its last bits through the front end's look-ahead, which is why the
kept groups are used. The blocks run as follows.

============  ===============================================================
Block         Loop update
============  ===============================================================
``J``         ``K = 0``, ``F = 0``
``J + 1``     ``K = 0``, ``F`` holds
``J + 2``     ``K = 0``, ``F`` becomes the substitute frequency ``F2``, and
              ``s`` of block ``J + 2`` already uses it
``J + 3``     ``K = 0``, ``F`` holds
``J + 4``     ``K = -C1`` if window 1 is kept and ``K = 0`` otherwise, ``F``
              holds
============  ===============================================================

With ``n2`` the number of the first bit of block ``J + 2``,
``m1 = wrap(th1 - thR + 512)`` the phase error of the kept groups and
``(4G - 1) / 2`` the number of their centre bit,

``C1 = rnd(m1 * step, 10) - rnd((2 * n2 - (4G - 1)) * F2, 9)``

which is the phase error at the centre carried over the bits up to block
``J + 2``, because the NCO runs at ``step`` alone until then and at ``F2``
from then on. ``C1`` is folded into half a bit and clamped like ``C``, which
gives its shift, and its quarter turn is ``k = qt1 - qtR + u1 + shift``, with
``qt1`` that of window 1 and ``u1`` 1 when ``th1 - thR + 512 >= 512``. Block
``J + 4`` with window 1 kept then takes the place of block ``J`` of an
acquisition with an estimate. Only its kick may slip a bit, it sets the
preamble offset, and its bits and the later ones up to bit 127 are aided.
Without window 1 no bit of the acquisition is aided. The updates of blocks
``J`` to ``J + 4`` replace those of the loop filter and of a leader, whatever
``loop_freeze`` is. ``corr.kick`` is 0 in the clock after block ``J + 4``, and
``corr.estimate`` stays clear. A start marker whose bank has ``acq_enable``
set in blocks ``J + 1`` to ``J + 4`` wins and drops the rest of these
updates. ``m1``, ``G``, ``qt1`` and ``step`` are those of the acquisition of
block ``J``, even when a start marker restarts the look-ahead in blocks
``J + 1`` to ``J + 4``.

Leaders and followers
~~~~~~~~~~~~~~~~~~~~~

A reader whose ``source`` (the field of its own index in ``source`` of the
bank of the block on ``in``) is its own index leads, and runs its own loop as
above. Any other value names its leader. A follower runs its own acquisition
with its own windows, kick, preset and aided bits. In the tracking state (from
the clock after block ``J`` on, and after reset), and in every clock in which
``peer[s].tracking`` and ``peer[s].estimate`` are both set, it does not update
its loop filter from its own ``Z``. It loads ``K = peer[s].kick`` and
``F = peer[s].freq`` instead, or ``K = 0`` with ``F`` held while
``loop_freeze`` is set.

A leader's kick and frequency therefore act on the follower's NCO two clocks
after they act on the leader's own (one clock in the top-level register that
forms ``peer`` and one in the follower's kick and frequency registers). While
the leader's bits are erased its loop holds, so the follower holds its
frequency too. While the leader is still acquiring, or has no estimate of its
own in this sector, the follower runs its own loop like a leader, because the
leader's kicks then pull in the leader's own acquisition error. Its own
detector runs in every case, and its loop error always goes to the front
end.

Every reader offers its loop on ``corr``:

============  ======  ============================================================
Field         Format  Meaning
============  ======  ============================================================
``estimate``  1       this sector's acquisition gave an estimate of its own, set
                      from the clock after block ``J`` to the next acquisition
``tracking``  1       the unit is in the tracking state
``kick``      s17     ``K`` in Q16 samples, 0 in the clock after block ``J``, in
                      which ``K`` holds the acquisition kick
``freq``      s24     ``F``
============  ======  ============================================================

Acquisition budget
~~~~~~~~~~~~~~~~~~

A run is acquired when the phase error stays within 0.05 bit, and this must
happen by bit 100. With the look-ahead the preset and the kick act on a block
between the two windows, so the kick places block ``J`` by interpolating the
two phases rather than extrapolating them. The NCO must then hold the phase
within 0.05 bit from block ``J`` on with the preset frequency alone until the
aided loop's first correction, and the loop pulls in what is left before bit
100. The bits below follow from ``D = 20``, a step exactly ``1 / ratio`` and
the 12-clock path from bit 89 to block ``J``.

===============================================  =============  =============
Step                                             Ratio 0.5      Ratio 0.94
===============================================  =============  =============
Windows on the look-ahead                        bits 0 to 89   bits 0 to 89
Block of bit 89 (``b89``)                        44             23
Presets and kick, first bit of block ``J``       bit 72         bit 57
Closed loop's first correction, ``Za`` of ``J``  bit 88         bit 87
Pull-in before bit 100                           12 bits        13 bits
===============================================  =============  =============

The path from bit 89 to block ``J`` is the interpolator (five clocks), the
window sum (one clock), the angle function (four clocks), the products of
the correction and the kick register (one clock each), less the ``D`` clocks
that the look-ahead runs ahead. The closed loop's first correction comes
eight clocks after block ``J``, when ``Za`` of block ``J`` reaches the loop
filter.

Angle function
--------------

``ang(re, im)`` takes two 13-bit signed values and returns the angle of
``re + j*im`` in units of 1/1024 bit, modulo one bit (a quarter turn), in the
range -512 to 512.

1. Fold: if ``|re| >= |im|``, ``(a, b) = (re, im)`` for ``re >= 0`` and
   ``(-re, -im)`` otherwise. If ``|re| < |im|``, ``(a, b) = (im, -re)`` for
   ``im > 0`` and ``(-im, re)`` otherwise. Now ``|b| <= a``.
2. If ``a = 0`` the result is 0. Otherwise shift ``a`` and ``|b|`` left by the
   same amount so that ``A = a << L`` lies in ``[4096, 8191]``, and take
   ``idx = (A >> 5) - 128`` and ``bn = (|b| << L) >> 5``.
3. ``t = min(rnd(bn * RECIP[idx], 8), 1024)``, with
   ``RECIP[i] = (2^18 + (128 + i) / 2) / (128 + i)`` in integer division,
   so ``t`` is ``|b| / a`` in Q0.10.
4. ``w = rnd(t * (1024 - t), 10)``.
5. ``th = rnd(512 * t + 178 * w, 10)``, negated when ``b < 0``.

Step 5 is the approximation ``atan(t) / (pi/2) = t/2 + 0.1738 * t * (1 - t)``,
which is within 0.003 bit of the exact angle.

Markers and output
------------------

``out.count`` is the ``count`` of the block, and lanes at or above ``count``
carry zeros. Lane ``i`` carries ``y``, ``dec`` and the erasure flag of the bit
14 bits before bit ``i`` of the block (see Tentative decisions and loop error).
A start or fall marker of block ``c`` is set on the first bit of block ``c``,
or, if that block has no bit, on the first bit of the next block that has one.
The marker travels with that bit through the trellis, so it leaves the unit 14
bits later on whatever lane the bit then takes, and the bit that carries a
start marker is the first bit of the marker's block.
``out.bank`` is the bank of the block. ``out.no_estimate`` is set for one
clock when an acquisition gives no estimate of its own (see Acquisition),
whatever ``out.count`` is in that clock.

Performance
-----------

The unit test drives ``sol_fe`` and ``sol_itr`` with a 2T preamble followed by
random data through a raised-cosine partial-response pulse, at rate ratios of
0.5 and 0.94, offsets of -0.5 % and +0.5 %, and 16 start phases. Every symbol
is displaced by Gaussian jitter of 0.02 bit RMS, and the ADC adds Gaussian
noise of 0.4 LSB RMS to a signal whose preamble swings about 8 LSB each way.
The preamble runs until 144 bits after the sector pulse, the earliest sync
mark that the formatter timing rules allow. The phase error of a bit is the
time of its instant minus the nearest true bit centre, in bits. A run is
acquired at the first bit, counted from bit 0 of the acquisition, after which
every phase error stays within 0.05 bit, and this must happen within 100 bits
(``+acq_limit``). The test prints each run's figures and the worst phase error
over the runs at every bit from the earliest block ``J`` to bit 100. It
counts the look-ahead's and the NCO's blocks itself and requires the kick in
block ``J = b89 + 12 - D``, whose first bit must be ``nJ``. The RMS
phase error from bit 400 on must stay under 0.02 bit. Every decision on
``out`` from bit 128 on must equal the symbol of the nearest true bit.

In one run of every ratio and offset the test upsets the trellis once, after
about bit 600 of the acquisition, by forcing the path metric of the state
opposite the best one 1,024 below the best metric for one clock. The
decisions must be correct again within 24 bits of the last bit sent before the
upset and stay correct, and the phase error must stay within 0.05 bit.

A last run at 0.94 and +0.5 % acquires first on a bank with another target
and restarts on a second sector pulse timed so that the new start marker
reaches the look-ahead in the clock in which window 1 of the first
acquisition completes. The restarted acquisition must use the new bank's target, and its
RMS phase error and decisions must meet the limits above.

The test ends with seven short runs at 0.94 and +0.5 % that check the rules at
the end of acquisition. A reference run finds block ``J`` and requires the
preset and the kick in its clock, the preset unchanged for the eight clocks
after it (nine when the ``Za`` of block ``J``, which must arrive in the
eighth, is zero), ``corr.estimate`` set and ``corr.kick`` 0 in the clock
after it.
A second sector pulse then brings a start marker into the look-ahead in the
clock of block ``J``, which must drop the estimate, leave ``F`` and ``K`` at
0 until the marker leaves the delay line and restart acquisition there. A
marker one clock later must leave block ``J`` its preset and kick. A pulse that
selects a bank with another target and acquisition disabled, ten clocks after
the first, must leave the target angle as it was. A pulse that brings a bank
with ``loop_freeze`` set into block ``J`` must still load the preset and the
kick. A run then drives the ADC to full scale for eight samples over window 2,
with a threshold that flags them, while ``peer[1]`` offers the reference run's
preset. Block ``J`` must take no kick and ``F = 0``, block ``J + 2`` the
peer's frequency and block ``J + 4`` the kick from window 1, whose first bit
must then lie within 0.1 bit of a true bit centre, and no bit before block
``J + 4`` may be aided. The same samples over the start of window 1 must leave
no kick, no preset and no aided bit, and block ``J + 4`` no kick.

The test then runs the unit as reader 0 with ``source`` 1 and drives
``peer[1]`` itself as a leader, with a random kick and a frequency that walks
in every clock, and with ten clocks in which the leader acquires. Block ``J``
must take the unit's own preset and kick. In every later clock ``K`` and ``F``
must equal the leader's of the clock before, or be 0 and held while the
bank's ``loop_freeze`` is set, and in the ten clocks the unit runs its own
loop. Three runs with window 1 flagged then check the substitute frequency of
block ``J + 2``: the lowest-numbered reader's, the source's over a lower-numbered
reader's, and the next reader's when reader 1 has no estimate. Each must
raise ``out.no_estimate`` once and leave ``corr.estimate`` clear. A fourth
such run, with the unit as its own leader, has reader 2 offer an estimate
throughout and reader 1 only from the clock after block ``J + 2``. Block
``J + 2`` must take reader 2's frequency, ``F`` must not change again up to
block ``J + 4``, and in the 16 clocks after block ``J + 2`` the unit's own
loop must keep ``F`` within a quarter of the distance to reader 1's
frequency, which lies 0.012 sample per bit away.

Before these runs the test drives zero samples from power-up, with a reset
pulse that spans no clock edge and a sector pulse 40 clocks later. For 1,500
clocks the NCO phase must stay known and below ``4 * 2^16``, and every output
and loop state must stay known. The windows of this run are below the floor,
so ``out.no_estimate`` must be raised once.

The test uses ``kp_shift`` 4 with ``ki_shift`` 4 at a ratio of 0.5, and
``kp_shift`` 5 with ``ki_shift`` 5 at 0.94, with a nominal target of
(16, 32, 16). On the aided preamble it uses ``kp_pre_shift`` 3 with
``ki_pre_shift`` 2 at 0.5, and ``kp_pre_shift`` 5 with ``ki_pre_shift`` 4 at
0.94, the reset values. At 0.94 a ``ki_shift`` of 3 rings for several
hundred bits after a disturbance, and a ``kp_shift`` of 3 is unstable with the
loop latency of nine clocks.

The results of ``make unit-itr`` over the 16 start phases are given below.
The error at block ``J`` is the worst over the runs of the phase error of
the first bit of block ``J``, and the next column is the worst phase error
over the runs at any bit from block ``J`` to bit 100.

=====  =======  ========  ===========  ==============  ==============  ==========
Ratio  Offset   Acquired  Worst        Error at ``J``  ``J`` to 100    Worst RMS
                          acquisition
=====  =======  ========  ===========  ==============  ==============  ==========
0.5    -0.5 %   16 of 16  72 bits      0.0177 bit      0.0304 bit      0.0100 bit
0.5    +0.5 %   16 of 16  72 bits      0.0158 bit      0.0256 bit      0.0113 bit
0.94   -0.5 %   16 of 16  57 bits      0.0168 bit      0.0375 bit      0.0131 bit
0.94   +0.5 %   16 of 16  57 bits      0.0105 bit      0.0258 bit      0.0178 bit
=====  =======  ========  ===========  ==============  ==============  ==========

Every run is acquired at the first bit of block ``J`` (bit 72 at 0.5 and bit
57 at 0.94) or earlier. The frequency preset lies between 0.88 and 1.11 times
the true offset. No decision from bit 128 on is wrong outside the 24 bits
after the upset. The RMS phase error from bit 400 on spreads from 0.0030 to
0.0113 bit at 0.5 and from 0.0052 to 0.0178 bit at 0.94. The restart is
acquired at bit 57 with an RMS phase error of 0.0105 bit.

Spread over stimulus seeds
~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit test draws its data, jitter and noise from one fixed seed.
``make itr-seeds`` runs its Verilator build once for every seed of a range
(``+stimulus_seed``), each time with the 64 runs and the restart above, and
fails when any run misses a target. It can set the tracking shifts
(``--high`` and ``--low``), the aided shifts (``--pre-high`` and
``--pre-low``) and send 111000 data after the preamble (``--period-six``),
and ``--list`` prints every run that misses a target. ``--replay`` writes the
front end's blocks of the late runs without an upset (``+dump_fe``) and
replays them in the bit-exact and the double-precision model. Over 256 seeds
there are 8,448 runs at 0.94 (7,680 without an upset, 512 with one and 256
restarts) and 8,192 at 0.5 (7,680 and 512). A run is late below when its
phase error is not within 0.05 bit for good by bit 100.

The aided shifts were chosen with the tracking shifts of the unit test. The
table below comes from ``make itr-seeds ITR_SEEDS_ARGS="--seeds 256
--pre-high 4,3 --pre-high 4,4 --pre-high 5,3 --pre-high 5,4 --pre-high 5,5
--pre-high 6,3"`` and gives the runs at 0.94. The last column counts the runs
that miss any target.

==============  ==========  ==========  =========  ==============  ============  ==========
Aided shifts    Late, no    Late, with  Late       Latest, no      RMS of 0.02   Missed
at 0.94         upset       an upset    restarts   upset           bit or more
==============  ==========  ==========  =========  ==============  ============  ==========
4 and 3         75          12          2          bit 263         9             93
4 and 4         31          11          1          bit 382         9             47
5 and 3         24          10          0          bit 306         6             36
5 and 4         15          9           0          bit 265         8             27
5 and 5         20          12          0          bit 303         10            35
6 and 3         53          7           1          bit 386         7             63
==============  ==========  ==========  =========  ==============  ============  ==========

The tables of this section were measured with the rebase in the delay line
(see Delay line). The figures of the next paragraph come from the RTL before
the rebase, except where it says otherwise.

A first pass over 64 seeds (``--seeds 64`` with ``kp_pre_shift`` 3 to 7 and
``ki_pre_shift`` 1 to 8) found nothing better. At 0.94 an integral shift of 1
or 2 leaves 10 to 57 % of the runs without an upset late, and a proportional
shift of 3 leaves at least a quarter of them late. At 0.5, from
``--pre-low``, the former shifts 3 and 1 leave 45 runs without an upset and 4
with one late (latest bit 327 and 671). With 3 and 2 one run is late, at bit
109 (two with the rebase, at bit 109 and 163), and so it is with 4 and 2,
while 3 and 3 and 5 and 2 give two late runs and 6 and 2 give seven. No run
at 0.5 reaches 0.02 bit RMS with any of these.

The runs that remain late have a poor frequency preset rather than a noisy
aided loop. ``make itr-seeds`` also counts the runs whose preset is 8 % or
more off the true offset (427 of the 7,680 runs at 0.94 without an upset,
with the rebase).
With the former shifts 50 of the 75 late runs at 0.94 without an upset had a
good preset, and with 5 and 4 none has. All 15 have a preset from 0.84 to
0.90 or 1.08 to 1.14 times the offset (shown by ``--list``), and their phase
leaves 0.05 bit around the end of the aided bits and is back within it for
good by bit 265. At 0.5 the one late run has a poor preset too, and with the
rebase a second one (seed 253, a preset of 1.04 times the offset) peaks at
0.0511 bit between bits 157 and 162. Seven of the eight late runs at 0.94
with an upset are late because of the upset, after bit 600 (nine late runs
with the rebase).

The poor presets are the Gaussian tail of the noise in the two windows. The
table below gives the spread of the estimates over 8,192 runs per ratio from
``make acq-budget ACQ_BUDGET_ARGS="--seeds 256 --bits 300 --estimates"``, with
``--fixed`` for the bit-exact model. The window phases and the drift are in
1/1024 bit and the preset error in percent of the offset, all as standard
deviations. The last column counts the runs that are not within 0.05 bit for
good by bit 100.

=================  =====  ==========  ==========  =====  ======  ====
Model              Ratio  Window 1    Window 2    Drift  Preset  Late
=================  =====  ==========  ==========  =====  ======  ====
Double precision   0.5    8.65        9.48        12.74  3.90    0
Double precision   0.94   8.65        8.98        12.17  3.83    9
Bit-exact          0.5    8.91        9.59        13.18  4.03    1
Bit-exact          0.94   8.99        9.21        12.73  3.97    12
=================  =====  ==========  ==========  =====  ======  ====

A drift of 0.5 % over the 64 bits between the window centres is 326/1024
bit, so the drift error gives the preset's spread, and the count of presets 8,
10 and 12 % off follows a Gaussian of that spread in every row. In the design
the preset error over the 7,680 runs at 0.94 without an upset has a standard
deviation of 3.98 % (4.02 % at 0.5), and 427 runs are 8 % or more off where
the Gaussian gives 458 (488 and 475 at 0.5), all with the rebase. Replayed
from the design's front-end samples and rebases, the 17 late runs match the
bit-exact model exactly, and the double-precision model is late in 8 of them
(``--replay``). The two tables of the models were measured before the rebase,
which leaves the look-ahead's samples as they are. The fixed-point arithmetic adds little,
mostly through the angle function. In a study without a make target, an
angle function within 2.7/1024 bit of the exact angle took the bit-exact
model from 12 to 9 late runs at 0.94, and a proportional aided gain twice as
large for the first eight loop updates after block ``J`` left it at 12.
``make itr-seeds`` on a copy of the design with that angle function, before
the rebase, still had 15 late runs at 0.94. Neither change cuts the late runs clearly, so
neither is used.

The table below comes from ``make itr-seeds ITR_SEEDS_ARGS="--seeds 256
--high 5,4 --high 5,5 --high 5,6 --high 6,5 --high 6,6"``, with 4 and 4 at
0.5 and the aided shifts of the unit test. It gives the RMS phase error from
bit 400 on of the runs at 0.94 and the late runs. The figures at 0.5 with 4
and 3 come from ``--low 4,3``, and those on 111000 data from ``--seeds 16
--period-six``.

==============  ==============  =============  =============  ============  ============
Shifts at 0.94  99th            Worst RMS,     Worst RMS,     RMS of 0.02   Late
                percentile,     no upset       all runs       bit or more
                no upset
==============  ==============  =============  =============  ============  ============
5 and 4         0.0192 bit      0.0259 bit     0.0340 bit     130           73
5 and 5         0.0140 bit      0.0196 bit     0.0233 bit     8             24
5 and 6         0.0146 bit      0.0203 bit     0.0213 bit     6             24
6 and 5         0.0172 bit      0.0247 bit     0.0293 bit     46            35
6 and 6         0.0175 bit      0.0271 bit     0.0271 bit     32            61
==============  ==============  =============  =============  ============  ============

The shifts 5 and 5 and 5 and 6 are alike within the spread of the seeds, and
the test takes 5 and 5, whose integral path follows a frequency error twice
as fast. At 0.5 the shifts 4 and 4 keep every one of the 8,192 runs under
0.02 bit (worst 0.0179 bit, in a run with an upset), where 4 and 3 reach
0.02 bit in 10 runs with an upset (worst 0.0244 bit). No setting at 0.94
meets the RMS target in every run. Of the eight runs with 5 and 5 at 0.02
bit or more, seven have an upset, and in five of these the upset also carries
the phase more than 0.05 bit off. The eighth is a restart (0.0205 bit).

On 111000 data (16 seeds) no run with 5 and 5 decides a bit wrong, and the
worst RMS is 0.037 bit, against 0.054 bit with 5 and 4 and 0.030 bit with
5 and 6. With 4 and 3 at 0.94 (``--high 4,3``) 502 of the 528 runs decide
bits wrong.
