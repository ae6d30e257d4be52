Two-dimensional equalizer (sol_eq2d)
====================================

Each track has one ``sol_eq2d``. It sums one 10-tap FIR per reader over the
aligned stream, slices the result against the track's monic GPR target with
decision feedback, and adapts both the FIR taps (sign-data LMS) and the target
(LMS). It writes four equalized samples per data word to the sector buffer and
reports the adapted target and the error and signal energies at the end of
each sector.

Ports
-----

=================  =====  ===================  ====================================
Port               Dir    Type                 Meaning
=================  =====  ===================  ====================================
``clk``            in     logic
``rst_n``          in     logic                asynchronous reset, active low
``in``             in     ``sol_aligned_t``    aligned stream from ``sol_sync``
``set_bank[2]``    in     ``sol_eq_set_t``     this track's settings in banks 0, 1
``out``            out    ``sol_wr_req_t``     equalized samples, registered
``desc``           out    ``sol_eq_desc_t``    sector results, registered
=================  =====  ===================  ====================================

Number formats
--------------

=============================  ========  =========  ===========================
Quantity                       Bits      Format     Meaning of one LSB
=============================  ========  =========  ===========================
FIR tap ``c[r][k]``            10        Q1.8       1/256
FIR tap accumulator            35        Q1.33      2^-33
target tap ``g_i``             8         Q2.5       1/32
target accumulator             33        Q2.30      2^-30
sample ``x`` (``in.y``)        8         integer
equalized sample ``z``         8         integer
target output ``T``, error     12        integer    one LSB of ``z``
=============================  ========  =========  ===========================

``set.taps[r][k]`` is tap ``k`` of reader ``r``. ``set.target[i-1]`` is
``g_i`` for ``i = 1 .. ISI_MEM``. The leading target tap ``g_0`` is 1.0 (32 in
Q2.5) and is not stored or adapted, so the target stays monic.

Positions
---------

A sector arrives as ``W = (N + 16) / 4`` words. Word ``v`` holds positions
``n = 4v - 8 + i`` (lane ``i``), so data bit 0 is position 0 and the stream
covers positions -8 to ``N + 7``. In the formulas below ``x_r[n]`` is reader
``r``'s sample at position ``n`` and is zero for ``n < -8``. The equalizer
computes positions -8 to ``N - 1`` (words 0 to ``N / 4 + 1``). The last two
words only supply look-ahead.

Equalizer
---------

Tap 4 is the centre tap, so the FIR looks 4 samples ahead and 5 back::

   acc[n] = sum over r, k = 0..9 of c[r][k] * x_r[n + 4 - k]
   z[n]   = sat(rnd(acc[n], 8), 8)

The sum is exact (24 bits).

Erasures
--------

The setting ``readers`` (one bit per reader) names the readers that carry the
track. The erasure flag of position ``n`` is set if ``erase`` is set for any
reader ``r`` with ``readers[r]`` set at any position from ``n - 5`` to
``n + 4``, the samples under the FIR's taps::

   E[n] = OR over r with readers[r] = 1, m = n-5..n+4 of erase_r[m]

Positions before -8 read as not erased. ``readers`` is read from the bank of
the sector (``in.bank`` of its first word). The flags of a reader that does
not carry the track are ignored. Its flagged samples arrive as zero from the
front end, so they only remove that reader's small term from this track.

``erase_r`` already carries the front end's span through the interpolator
(``sol_itr`` flags a bit when any of the four samples of its interpolation is
flagged),
so the flagged span of a track is the asperity plus the front end's hangover
plus the tap span. A reader flag that covers bits ``a`` to ``b`` flags
positions ``a - 4`` to ``b + 5`` of every track that the reader carries, 9
more than the reader's span. ``E[n]`` is the flag that ``out`` carries, that
masks the adaptation and that ``erasures`` counts.

Slicer
------

The slicer decides ``b[n]`` (0 or 1, symbol ``a[n] = 2b[n] - 1``) from the
previous ``ISI_MEM`` decisions. With ``c = sum over i = 1..ISI_MEM of
b[n-i] << (i-1)``::

   ISI[c] = sum over i = 1..ISI_MEM of g_i * a[n-i]
   b[n]   = 1 if z[n] >= ISI[c], else 0
   T[n]   = 32 * a[n] + ISI[c]
   e[n]   = z[n] - T[n]

The target output is in units of ``z``, so a lone symbol on the leading tap
gives ``z = 32``, the scale of the row detector. Decisions before position -8
are taken as ``b = 0``. The slicer's own decisions on positions -8 to -1 (the
end of the sync mark) are the history of data bit 0. Nothing here saturates.

The slicer is not free of error propagation. When a target tap after the
leading one is as large as the leading tap, as in the nominal targets, one
wrong decision makes the next decision wrong whenever the data change sign.
On 1T or 2T data the slicer can therefore hold a state one bit off for as long
as the pattern lasts, and it can enter that state at the start of a sector.
Random data end such a state within a few bits. Because the decisions steer
the adaptation, a held state would drive the taps toward a solution one bit
off, so a word whose decisions repeat those of the word before it does not
adapt (see below). A held state on 1T or 2T data gives exactly such words.

Adaptation
----------

Only data positions (0 to ``N - 1``) without an erasure adapt, and only in a
word whose four decisions differ from those of the word before it. With
``mask[n] = 1`` for a data position without an erasure and 0 otherwise, and
``fresh[v] = 1`` unless ``b[4v - 8 + i] = b[4v - 12 + i]`` for every lane
``i``, word ``v`` contributes, summed over its four positions::

   U[r][k] = sum of fresh[v] * mask[n] * e[n] * s(x_r[n + 4 - k])
   G[i]    = sum of fresh[v] * mask[n] * e[n] * a[n - i]

where ``s(x) = +1`` for ``x >= 0`` and -1 otherwise. On random data one word
in 16 repeats the word before it and skips its update. ``fresh`` does not
affect the energies or the erasure count, so a sector in which the slicer held
a wrong state still reports its large error energy. After word ``v`` the
accumulators are updated, unless the freeze bit of the current bank is set::

   A[r][k] = sat(A[r][k] - U[r][k] * 2^(15 - tap_shift), 35)
   B[i]    = sat(B[i]    + G[i] * 2^(15 - target_shift), 33)

The taps in use are ``c[r][k] = A[r][k] >> 25`` and ``g_i = B[i] >> 25``.
Because the accumulators are loaded with a fraction of one half (see Banks
and sector start), these are the adapted values rounded to the nearest LSB,
with ties rounded up.

The update itself is exact. The 25 fraction bits hold the gradient of every
word at every shift from 0 to 15, so a small but steady gradient adds up over
the sector instead of being lost. A gradient rounded in the update is dropped
when it is below half an accumulator step (128 at a shift of 8), which leaves
a small mismatch between target and channel in place for good, and a gradient
floored by a plain shift moves every coefficient by half a step per word even
when the mean gradient is zero. One unit of gradient moves a tap or target
coefficient by ``2^-(10 + shift)`` of its LSB, so at the reset shift of 8 the
target follows a mismatch of ``d`` LSBs by about ``d * 2^-16`` LSBs per word
on random data. You should lower ``target_shift`` where the target must adapt
within one sector.

The unit test ``make unit-eq2d`` loads a target of (47, 24) on noise-free
random data whose channel is (48, 24), with the FIR taps frozen and
``target_shift`` 4. Each fresh word then has ``G[1] = 4`` and moves ``B[1]``
by ``2^-12`` LSB, so the reported target reaches 48 after 2,048 fresh words,
in the ninth sector of 256 data words without a reload, and stays there.

Freeze the target on periodic data, because such data do not excite every
coefficient. In the model of the top-level test ``freeze_periodic``, whose
messages the design matches (``make test-top``), 2,048 bits of
``111000``-periodic data at 30 dB left a target of (48, 24, 0, 0) unchanged,
and so did the all-ones sector after them. The FIR taps are not visible at
the ports, so their drift was not measured.

Because the updates are pipelined, word ``v`` is equalized with the FIR taps
after the updates of words up to ``v - 8`` and sliced with the target after
the updates of words up to ``v - 6``. These delays count words of the
sector, not clocks, and do not depend on gaps in the aligned stream.

Banks and sector start
----------------------

The equalizer follows the bank of the aligned stream (``in.bank`` on the word
with ``first``). When a sector's first word arrives with a bank different
from the current one, or for the first sector after reset, the accumulators
are loaded from that bank's ``taps`` and ``target`` with the fraction set to
one half (``2^24``), so that ``c`` and ``g`` are the accumulators rounded to
the nearest LSB.
Otherwise they continue from the previous sector, including every update of
that sector, even if it was aborted. ``tap_shift``, ``target_shift`` and the
freeze bits are always read from the current bank.

The loaded values are where the adaptation starts, so you should load taps
solved for the channel toward the loaded target, as the top-level tests do
with a least-squares fit. A lone centre tap, like the reset value, can leave
the leading target coefficient far from what the channel gives, and the sector
then decodes with many wrong bits while the taps adapt.

The fit must include a noise term for every reader. Without one, two readers
that see the same tracks can be set against each other with taps far beyond
the 10-bit range. This happens to the readers at 2/3 and 4/3 track pitches of
the four-reader, three-track layout, and the clipped taps then leave tracks 0
and 2 with about 300 wrong bits in 2,048 while track 1 decodes (``readers_4``
in ``make test-top``). The tests take the ADC's rounding noise, one twelfth of
a step squared at the ADC, and then no start tap of any top-level test has a
magnitude above 274. The
channel noise can be added too, but at a low SNR the smaller taps that it
gives cost wrong bits at the start of a sector until the adaptation has moved
them.

Output and sector results
-------------------------

``out`` carries one entry per data word, in order, with ``z`` and ``erase``
of its four positions in lanes 0 to 3. ``first`` is set on the first data word
(positions 0 to 3) and ``last`` on the last (positions ``N - 4`` to
``N - 1``). If the aligned stream shows ``aborted``, ``out`` shows one clock
with ``aborted`` set and ``valid`` clear after the sector's last entry, and no
``desc`` is issued. This clock is shown only if the sector's ``first`` entry
went out, so the writer never sees an abort without a start. Because the last
data word is launched only by the sector's final word, ``aborted`` never
follows ``last``.

``desc`` is valid for one clock after the sector's last data word.

====================  ====================================================
Field                 Value
====================  ====================================================
``target``            ``g_i`` after the updates of every word of the sector
``err_energy``        sum of ``mask[n] * e[n]^2``, unsigned, saturating at
                      ``2^32 - 1``
``sig_energy``        sum of ``mask[n] * T[n]^2``, saturating likewise
``erasures``          number of data positions with ``E[n]`` set
====================  ====================================================

The energies are in LSBs of ``z`` squared and are counted even while
adaptation is frozen.

Pipeline
--------

The pipeline advances only in steps. A step is a clock in which ``in.valid``
or ``in.aborted`` is set, or one of the 12 drain clocks that follow the final
word of a sector (word ``W - 1``) or an abort. Word ``v`` is launched in the
step in which word ``v + 2`` arrives, and moves one stage per step.

======  ==============================================================
Step    Stage
======  ==============================================================
a       word ``v + 2`` arrives and launches word ``v``
a + 1   products ``c * x`` with the taps of this step
a + 2   sum of the 10 products of each reader
a + 3   sum over readers, rounding and saturation to ``z``
a + 4   compare ``z`` with every ``ISI`` entry, ``out`` is loaded
a + 5   decision chain over the four positions
a + 6   ``T`` and ``e``
a + 7   gradients ``U`` and ``G``, squares
a + 8   accumulator update, sums of the squares
a + 9   energy accumulation
a + 10  ``desc`` is loaded for the last data word
======  ==============================================================

``out`` and ``desc`` are visible in the clock after the step that loads them.
``sol_sync`` leaves at least 16 clocks between sectors, so every update of a
sector lands before the next sector's first word. The decision chain is the
one single-cycle loop of the unit.

Reset
-----

Reset clears the pipeline valid bits, the current bank and the loaded flag.
``out`` and ``desc`` are zero during reset. The accumulators are loaded by the
first sector after reset.
