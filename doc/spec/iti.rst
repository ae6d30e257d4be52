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
type parameters whose defaults are the ``sol_pkg`` types named below.

================  =========  ========================================  ==================================
Port              Direction  Type                                      Meaning
================  =========  ========================================  ==================================
``clk``           in         ``logic``                                 clock
``rst_n``         in         ``logic``                                 asynchronous reset, active low
``rd``            in         ``sol_lane_rd_t [NWINDOWS]``              early lane streams of this track
``nbr_rd``        in         ``sol_lane_rd_t [NEIGHBORS][NWINDOWS]``   early lane streams of the neighbours
``nbr_present``   in         ``logic [NEIGHBORS]``                     neighbour exists
``taps``          in         ``sol_iti_set_t``                         ITI taps of this track
``row_in``        out        ``sol_row_in_t [NWINDOWS]``               entries for the row lanes
================  =========  ========================================  ==================================

Neighbour index 0 is track ``t - 1`` and index 1 is track ``t + 1``. At an
outer track you tie the missing neighbour's ``nbr_present`` low, and its
``nbr_rd`` is then ignored.

Timing
------

The entry of lane ``w`` that is on ``rd[w]`` in clock ``c`` leaves on
``row_in[w]`` in clock ``c + ITI_LAT`` (4). The delay is the same for every
entry, including entries with ``valid`` clear, so the output stream is the
input stream shifted by four clocks. The unit never stalls.

The taps must be held stable from the first entry of a pass stream until four
clocks after its last entry. A change inside a pass gives undefined estimates
for the entries in flight.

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
stream of the entry being estimated (see below).

Estimate and subtraction
------------------------

The taps are ``taps.taps[n][k]``, signed ``ITI_COEF_W`` (8) bits, with two
fractional bits, so a tap of 4 stands for one sample LSB per unit symbol. Tap
``k`` (0 to 4) multiplies the neighbour's soft symbol at stream offset
``o = k - 2`` from the entry, so ``k = 2`` is the centre tap.

For the entry at stream position ``p`` of lane ``w``, with ``s[n][q]`` the soft
symbol of neighbour ``n`` at position ``q`` of the same lane, the unit forms

::

   S   = sum over n = 0..1 and k = 0..4 of taps[n][k] * s[n][p + k - 2]
   est = rnd(S, 6)
   z'  = sat(z - est, EQ_W)

``S`` is exact (it fits 16 bits), and ``est`` is in sample LSBs. When the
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

Tap adaptation
--------------

LMS adaptation of the taps and the running tap set per track are not built
yet. The unit uses ``taps.taps`` as given, which is the sector's set from its
slot descriptor, and it ignores ``taps.load``, ``taps.shift`` and
``taps.freeze``. A sector's taps are therefore the ones that firmware wrote
into the shadow set that was armed for it (or the bank it inherited).

Reset
-----

Reset clears the entry pipeline. ``row_in`` shows every field zero while
``rst_n`` is low and for the first four clocks after it rises, and then follows
``rd`` as described above. Entries that were in flight when reset was asserted
are lost, so you start a pass only after reset has ended.

Assertions
----------

The unit checks that every lane stream is contiguous and in lockstep with its
neighbours. A valid entry that is not a stream start must follow a valid entry,
the last valid entry before a gap must be a tail entry, and a present
neighbour's entry must agree with this track's entry in ``valid`` and
``head``.
