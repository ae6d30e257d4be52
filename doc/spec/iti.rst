ITI canceller (sol_iti)
=======================

Each track with at least one neighbour has its own ``sol_iti``. It sits between
the row port of the sector buffer and the row lanes. For every lane entry it
estimates the intertrack interference that the neighbour tracks put into the
sample, subtracts it, and forms the a-priori LLR for the row detector. The
estimate is built from the neighbours' LLRs of the previous pass, so the first
pass of a sector subtracts nothing. With TRACKS 1 the unit is replaced by
``sol_pass1d``.

Ports
-----

All ports are synchronous to ``clk``. Arrays are unpacked. The struct types are
type parameters whose defaults are the ``sol_pkg`` types named below. The
packed type ``iti_taps_t`` is ``logic [NEIGHBORS][ITI_TAPS][ITI_COEF_W]``, the
same layout as ``sol_iti_set_t.taps``.

====================  =========  ========================================  =======  ==================================
Port                  Direction  Type                                      Default  Meaning
====================  =========  ========================================  =======  ==================================
``clk``               in         ``logic``                                          clock
``rst_n``             in         ``logic``                                          asynchronous reset, active low
``rd``                in         ``sol_lane_rd_t [NWINDOWS]``                       early lane streams of this track
``nbr_rd``            in         ``sol_lane_rd_t [NEIGHBORS][NWINDOWS]``            early lane streams of the neighbours
``nbr_present``       in         ``logic [NEIGHBORS]``                              neighbour exists
``taps``              in         ``sol_iti_set_t``                                  ITI settings of the sector
``target``            in         ``logic [ISI_MEM][GPR_COEF_W]``           0        GPR target of the sector
``start``             in         ``logic [ISI_MEM]``                       0        start state of the sector
``desc_taps``         in         ``iti_taps_t``                            0        taps from the slot descriptor
``desc_select``       in         ``logic``                                 0        start from ``desc_taps``
``row_in``            out        ``sol_row_in_t [NWINDOWS]``                        entries for the row lanes
``taps_used``         out        ``sol_iti_set_t``                                  taps of the current pass
``taps_next``         out        ``iti_taps_t``                                     taps after the last pass
``taps_next_valid``   out        ``logic``                                          ``taps_next`` written, one clock
====================  =========  ========================================  =======  ==================================

Neighbour index 0 is track ``t - 1`` and index 1 is track ``t + 1``. At an
outer track you tie the missing neighbour's ``nbr_present`` low, and its
``nbr_rd`` is then ignored.

The ports with a default can be left unconnected. The unit then adapts from its
own running taps with a zero GPR target, which is only useful in a test. In the
block you connect ``target`` to the sector's target, ``start`` to its start
state, ``desc_taps`` to the
slot's ITI taps, ``taps_next`` and ``taps_next_valid`` to the scheduler, and
``taps_used`` to the column stage.

Timing
------

The entry of lane ``w`` that is on ``rd[w]`` in clock ``c`` leaves on
``row_in[w]`` in clock ``c + ITI_LAT`` (4). The delay is the same for every
entry, including entries with ``valid`` clear, so the output stream is the
input stream shifted by four clocks. The unit never stalls.

A pass starts in the clock where lane 0 shows a stream start (defined below).
In that clock the unit samples ``taps``, ``target``, ``start``, ``desc_taps``,
``desc_select`` and ``rd[0].first_pass``, so these inputs need to be valid only
then. Every lane of the track must start its stream in the same clock, and
every lane stream must end with at least 32 tail entries.

Soft symbols
------------

A neighbour's previous-pass LLR is ``lam = sat(l_out + le_dec, APRI_W)``, taken
from its ``nbr_rd`` entry. Its soft symbol ``s`` is a signed integer in
``[-16, 16]``, in units of 1/16 of a symbol, read from a constant table.

The table assumes the nominal LLR scale of ``2^(LLR_W - 4)`` LSBs per natural
log unit, which you set through ``det.llr_scale``. The index ``i`` is the
magnitude of ``lam`` in quarters of a log unit, clamped to 63.

=========  =========================================
LLR_W      Index ``i``
=========  =========================================
5          ``min(2 * |lam|, 63)``
6          ``min(|lam|, 63)``
7          ``min(rnd(|lam|, 1), 63)``
=========  =========================================

The table entry is ``T[i] = floor(16 * tanh(i / 8) + 1/2)``, and the soft
symbol is ``s = T[i]`` for ``lam >= 0`` and ``s = -T[i]`` for ``lam < 0``. The
entries for ``i`` = 0 to 16 are listed below, and every entry from 17 on is 16.

=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
i      0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15  16
T[i]   0   2   4   6   7   9   10  11  12  13  14  14  14  15  15  15  15
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

The table is written out in the RTL. The script ``dv/unit/col/model.py``
prints it (``python3 dv/unit/col/model.py table``), and you rerun it only if
the formula changes.

The soft symbol is zero when the neighbour is absent, when its entry has
``valid`` clear or ``void_pos`` set, and when the entry lies outside the lane
stream of the entry being estimated (see below). The one exception is the pair
of void head entries of lane 0 at positions -2 and -1, which hold the last
bits of the sync mark on every track. A present neighbour's symbol there is 16
if bit ``-q - 1`` of ``start`` is set for position ``q``, and -16 otherwise.
``start`` is the slot's start state, the last ``ISI_MEM`` bits of the sync
mark with bit 0 the last one.

Estimate and subtraction
------------------------

The taps ``c[n][k]`` are the pass taps (see Tap sets below), signed
``ITI_COEF_W`` (8) bits with two fractional bits, so a tap of 4 stands for one
sample LSB per unit symbol. Tap
``k`` (0 to 4) multiplies the neighbour's soft symbol at stream offset
``o = k - 2`` from the entry, so ``k = 2`` is the centre tap.

For the entry at stream position ``p`` of lane ``w``, with ``s[n][q]`` the soft
symbol of neighbour ``n`` at position ``q`` of the same lane, the unit forms

::

   S   = sum over n = 0..1 and k = 0..4 of c[n][k] * s[n][p + k - 2]
   est = rnd(S, 6)
   r   = z - est
   z'  = sat(r, EQ_W)

``S`` is exact (it fits 16 bits), and ``est`` and the residual ``r`` are in
sample LSBs. When the
entry's ``first_pass`` is set, ``z' = z`` and nothing is subtracted.

Two entries of a lane belong to the same lane stream unless a stream start lies
between them. An entry is a stream start when it has ``valid`` and ``head`` set
and the entry one clock earlier on the same lane did not have both set. The
terms of ``S`` whose position ``p + k - 2`` lies in another stream than ``p``
(across a start, or before the first or after the last entry) count as zero.
This matters only for the first two head entries and the last two tail entries
of a pass. Streams are in lockstep on every track, and the stream starts are
taken from this track's own ``rd``.

Output entry
------------

================  ===============================================================
Field             Value
================  ===============================================================
``valid``         ``rd.valid``
``head``          ``rd.head``
``tail``          ``rd.tail``
``void_pos``      ``rd.void_pos``
``erase``         ``rd.erase``
``z``             ``z'``, or 0 when ``valid`` is clear or ``void_pos`` is set
``apriori``       ``sat(le_col + le_dec, APRI_W)``, or 0 when ``valid`` is clear
                  or ``void_pos`` is set
================  ===============================================================

``le_col`` and ``le_dec`` read as zero in a sector's first pass, so the
a-priori value is zero there without a special case.

Tap sets
--------

The unit keeps a running tap set, which reset clears to zero. At every pass
start it loads the pass taps ``c`` from one of three sources.

=================================================  ==========================
Pass start                                         Pass taps ``c``
=================================================  ==========================
``first_pass`` set and ``taps.load`` set           ``taps.taps``
``first_pass`` set and ``taps.load`` clear         running taps
``first_pass`` clear and ``desc_select`` set       ``desc_taps``
``first_pass`` clear and ``desc_select`` clear     running taps
=================================================  ==========================

The pass keeps ``c``, ``taps.shift`` and ``taps.freeze`` from its start until
the next pass start. ``taps_used`` shows them (``taps_used.taps = c``, ``shift``
and ``freeze`` as sampled, ``load`` zero) from the clock after the start until
the clock of the next start, so the column stage can use them for the whole
pass. The scheduler drives ``desc_select`` for retry rounds, so a retry round
resumes from its own sector's taps, and it may drive it for every pass after
the first.

At the end of every pass the unit writes the updated taps ``c'`` into the
running set and onto ``taps_next``, and it asserts ``taps_next_valid`` for one
clock. ``taps_next`` holds its value until the next update. A pass whose
``first_pass`` or ``freeze`` is set has ``c' = c``, so even a first pass writes
its taps back. A first pass with ``load`` set therefore makes the loaded taps
the running set.

Tap adaptation
--------------

The taps adapt by LMS, with the error taken against the track's previous-pass
decisions. The decision of an entry is ``d = +1`` when its ``l_out > 0`` and
``d = -1`` otherwise. For the entry at stream position ``p`` of lane ``w``, with
``g[k] = target[k-1]`` for ``k`` = 1 to ``ISI_MEM`` (signed ``GPR_COEF_W``
bits) and the monic main tap ``G0`` = 32, the unit forms

::

   ref = G0 * d[p] + sum over k = 1..ISI_MEM of g[k] * d[p - k]
   e   = sat(r - ref, 10)

where ``r`` is the residual of the estimate above, formed with the pass taps
even in a first pass. The entry takes part (``use = 1``) when all of the
following hold, and otherwise ``e`` counts as zero.

* ``valid`` is set and ``head``, ``tail``, ``void_pos``, ``erase`` and
  ``first_pass`` are clear.
* The ``ISI_MEM`` entries before it on the lane are valid and not void.

The second rule keeps out the first ``ISI_MEM`` positions of lane 0, whose
decision history would reach into the void head.

Over every segment entry of every lane of the pass, the unit sums

::

   A[n][k] = sum over lanes and positions p of e * s[n][p + k - 2]

with the soft symbols of the estimate. ``A`` is exact (it fits 31 bits for any
sector up to ``MAX_SECTOR_BITS``). At the end of the pass the taps become

::

   c'[n][k] = sat(c[n][k] + rnd(A[n][k], 8 + taps.shift), ITI_COEF_W)

unless the pass is a first pass or ``freeze`` is set, in which case
``c' = c``. A missing neighbour's symbols are zero, so its taps keep their
value.

The step needs to fit the sector. With ``U`` entries taking part and
neighbour symbols of full strength on random data, one update removes the
fraction ``U / 2^(6 + shift)`` of each tap's error, so the least-squares step
is ``2^(6 + shift) = U``. The update is stable while this fraction is below 2
(``U < 2^(7 + shift)``) and does not overshoot while ``U <= 2^(6 + shift)``.
``U`` is at most the sector length ``N``, so every shift above
``log2(N) - 7`` is stable on a sector of ``N`` bits. The reset shift of 10
removes 0.56 of the error per update on a full 36,864-bit sector and is stable
up to 131,071 entries. It converges slowly on short sectors, where you can
lower the shift, and weaker LLRs give smaller soft symbols and a smaller step.

Set ``freeze`` for sectors whose neighbour data is constant or periodic over
long runs (all ones, 2T or ``111000``, for example). On constant data the five
taps of a neighbour see the same symbol, so only their sum is observable, and
the update moves all five together by the same step. The top-level test
``freeze_periodic`` (``make test-top``) measured a move of 2 LSB in one pass
on all-ones data at the reset shift of 10, and at most 1 LSB on periodic
``111000`` data.

Update timing
-------------

Let ``c_t`` be the clock in which lane 0 shows the first tail entry of the
pass. The running set and ``taps_next`` take ``c'`` at the clock edge that
ends clock ``c_t + ADAPT_LAT - 1``, so ``taps_next_valid`` is high in clock
``c_t + ADAPT_LAT`` and the new running set is visible from that clock on.

=========  =============================
WINDOWS    ``ADAPT_LAT`` (clocks)
=========  =============================
2          10
3 to 4     11
5 to 8     12
=========  =============================

``ADAPT_LAT`` is ``9 + ceil(log2(WINDOWS))``. Because the tail is 32 entries
long, a pass that follows without a gap still starts from the updated taps.

Reset
-----

Reset clears the entry pipeline. ``row_in`` shows every field zero while
``rst_n`` is low and for the first four clocks after it rises, and then follows
``rd`` as described above. Entries that were in flight when reset was asserted
are lost, so you start a pass only after reset has ended.

Reset also clears the running taps, the pass taps, ``taps_used`` and
``taps_next`` to zero and holds ``taps_next_valid`` low. A pass that reset
interrupts writes no update.

Assertions
----------

The unit checks that every lane stream is contiguous and in lockstep with its
neighbours. A valid entry that is not a stream start must follow a valid entry,
the last valid entry before a gap must be a tail entry, and a present
neighbour's entry must agree with this track's entry in ``valid`` and
``head``. It also checks that every lane starts its stream in the clock of
lane 0, and that no pass starts while the update of the previous pass is
still pending.

Verification
------------

The column unit testbench (``make unit-col``, ``make vunit-col``) checks the
canceller with adaptation on. Its reference models every ``row_in`` entry with
the pass taps of each pass and every ``taps_next`` value and clock. The runs
cover these cases:

==========  ===============================================================
Run         Case
==========  ===============================================================
0           moderate taps loaded in the first pass, adaptation on
1           first pass from the running taps left by run 0, random shift
2           taps loaded, adaptation frozen
3           later passes from ``desc_taps`` (``desc_select`` set)
4           convergence from zero taps over eight passes
==========  ===============================================================

Runs 0 to 3 use random samples and LLRs over their full ranges. Run 4 is
built from a channel with known ITI taps (up to 24, in the tap format), a GPR
target, uniform noise of up to 2 LSBs and strong, correct LLRs. Its taps start
at zero, and the run passes when every tap of a present neighbour ends within
2 of its true value. The shift of run 4 is chosen from the number of entries
that take part, so that the step is about 0.6 of the least-squares step.

With ``+dump=FILE`` the testbench writes its settings, stimulus and outputs,
and ``python3 dv/unit/col/model.py check FILE`` recomputes them with the Python
model, adaptation included.
