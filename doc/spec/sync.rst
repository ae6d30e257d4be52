Sync and deskew (sol_sync)
==========================

One ``sol_sync`` serves every reader. It finds the sync mark in each reader's
tentative bits, measures the downtrack skew of each reader, and writes each
reader's bits into a ring. Once the marks are known it pops four bits of every
reader per clock, starting 8 bits before the first data bit of each reader,
so that the equalizers see the same bit time from every reader.

Ports
-----

====================  =====  ==================================  ================================
Port                  Dir    Type                                Meaning
====================  =====  ==================================  ================================
``clk``               in     logic
``rst_n``             in     logic                               asynchronous reset, active low
``bits[NREADERS]``    in     ``sol_bits_t``                      bits of each reader from timing
                                                                 recovery
``set_bank[2]``       in     ``sol_sync_set_t``                  sync settings of banks 0 and 1
``sector_bits_bank``  in     ``logic [POS_W-1:0]`` x 2           ``det.sector_bits`` of each bank
``out``               out    ``sol_aligned_t``                   aligned stream, registered
``evt``               out    ``sol_sync_evt_t``                  sector outcome, registered
====================  =====  ==================================  ================================

Input bits
----------

In each clock reader ``r`` delivers ``bits[r].count`` bits (0 to 4) in lanes
``0`` to ``count - 1``, the earliest in lane 0. Lanes at or above ``count``
are ignored, including their marker flags. A bit carries ``y`` (the sample),
``dec`` (the tentative decision), ``erase``, and the marker flags ``start``
and ``fall``. ``bank`` is the bank of a start marker in the same clock.

The bits of each reader are handled one at a time in lane order, except for
the marker order given under the gate fall rules.

Sector stream of a reader
-------------------------

The bit that carries ``start`` is bit ``j = 0`` of reader ``r``'s stream for
the new sector. Bits ``j < open`` are skipped. Bit ``j = open + p`` is written
into the reader's ring at sector position ``p``, so position 0 is the first
bit after the open region. All positions below are sector positions, counted
per reader.

The settings of a sector are those of the bank carried by the first start
marker that arrives (the lowest-numbered reader if several arrive in one
clock). ``open``, ``window``, ``pattern`` and ``threshold`` are read from
``set_bank[bank]``, and ``N`` from ``sector_bits_bank[bank]``. A threshold of
3 acts as 2.

Mark search
-----------

A mark that ends at position ``m`` occupies positions ``m - 16`` to ``m - 1``,
and ``m`` is the position of the first data bit. Candidate ``m`` is accepted
when ``16 <= m <= window`` and the Hamming distance between the decisions at
positions ``m - 16 .. m - 1`` and ``pattern`` is at most the threshold. The
decision at ``m - 16`` is compared with ``pattern[15]``, so the mark is sent
most significant bit first. A reader's mark is its accepted candidate with the
smallest ``m``, and the reader stops searching once it has one.

Resolution
----------

Let ``m_min`` be the smallest mark position among the readers that have a mark,
and ``e`` the lowest-numbered reader with that position. The limit of reader
``r`` is ``L_r = clamp(m_min + 65 + a_r - a_e, 0, window)``, where ``a`` are
the count offsets described below, or ``L_r = window`` while no reader has a
mark. Reader ``r`` is found when its mark satisfies ``m_r <= L_r``.

The readers lie at most 64 bits apart, but positions of two readers can be one
bit off even after the count offsets (see below). The limit and the clamp of a
predicted start therefore allow 65 bits, so that a reader 64 bits behind the
earliest is still found.

The resolution condition holds once every reader has seen the start marker and
either has a mark or has written ``L_r`` or more bits. The sector is then
resolved as follows.

* If no reader has a mark, the sector fails sync.
* Otherwise each found reader starts at ``m_r``. A reader that is not found is
  missing. Its start is first predicted as
  ``p_r = m_min + a_r - a_e + clamp(S_r - S_e, -65, 65)``, where ``S`` are the
  stored skews, then corrected to the preamble phase as described below, and
  finally limited to ``m_r = max(8, min(p_r + d_r, L_r))``.

The skew of every reader is ``skew_r = sat(m_r - m_0, SKEW_W)``, using the
derived start for missing readers, and it is the skew that ``evt`` reports. At
resolution the stored skew of every found reader is set to
``S_r = sat(m_r - m_0 - a_r, SKEW_W)``, its skew net of the count offset.
Stored skews of missing readers keep their value. Reset sets every stored skew
to zero.

Note that a reader whose mark lies past its limit is missing even though it
found a mark, and that its stored skew then keeps its old value.

Count offsets
-------------

A position counts bits from the start marker, and where a reader's count
begins depends on its sampling phase before timing is acquired. The
acquisition kick can also drop or repeat a bit on the preamble. Two readers'
positions can therefore disagree by a few bits about the same moment, and the
disagreement changes from sector to sector. A skew stored as ``m_r - m_0``
would carry the disagreement of the sector that measured it, and in a later
sector a prediction from it could be two bits or more off.

The unit measures the disagreement from the bit counts. The first mark clock
of a sector is the clock in which the first of its marks is found. At the end
of that clock, ``c_r`` is the number of bits of the sector that reader ``r``
has received, counting the bit with the start marker, or 0 if the reader has
not seen the start marker. The count offset of reader ``r`` is
``a_r = sat(c_r - c_0, SKEW_W)``. Under the formatter timing the first mark
clock comes after every reader's acquisition, so the counts include any bit
that the kick dropped or repeated.

Every reader's bits reach the unit in the clock of their sampling instant, so
``m_r - c_r`` counts the bits between the end of the first mark clock and the
reader's mark, whatever bit its count began with. Skews net of the count
offsets therefore hold from one sector to the next, and limits shifted by them
fall at the same bit time in every reader. Only the bit nearest the clock edge
can fall on either side of it, which leaves an error of at most one bit.

Preamble phase
--------------

The preamble removes the remaining error of one bit. Each reader keeps the
decisions at positions 0 to 7, which lie in every reader's preamble under the
formatter timing. If they are the 2T pattern, the reader's phase ``P_r`` is
the value in 0 to 3 for which the decision at position ``q`` is 1 exactly
when ``(q + P_r) mod 4 < 2``. Otherwise the reader has no phase. Because the
preamble ends in the same way before every reader's mark, ``m_r + P_r`` has
the same value modulo 4 in every reader. If reader ``r`` and reader ``e`` both
have a phase, ``d_r`` is the value in -1, 0 and +1 for which
``p_r + d_r + P_r - m_min - P_e`` is a multiple of 4. If no such value exists,
or either reader has no phase, ``d_r`` is 0.

Aligned stream
--------------

Reader ``r`` delivers positions ``m_r - 8`` to ``m_r + N + 7`` of its stream,
which are ``(N + 16) / 4`` words of four bits. Word ``w`` holds, in lane ``i``,
the bit at position ``m_r - 8 + 4w + i`` of every reader ``r`` (``y`` and
``erase``). The words carry these flags.

=========  =================================================================
Field      Set on
=========  =================================================================
``valid``  every word
``first``  word 0
``data``   words 2 to ``N / 4 + 1``
``last``   word ``N / 4 + 1``, which holds data bit ``N - 1``
``bank``   every word, the sector's bank
=========  =================================================================

A word is popped in a clock when the sector is being delivered and every
reader's ring holds the next four bits of the sector. The word appears on
``out`` in the next clock. No word is popped in the clock in which the sector
is aborted, even if the ring holds it. A fall or start marker handled in clock
``t`` (it was presented in ``t - 1``) therefore leaves the words popped up to
clock ``t - 1`` as the sector's last. Gaps between words are therefore normal whenever
the bit rate is below four bits per clock.

Delivery of a sector starts after resolution, but its first pop is never
earlier than 18 clocks after the previous sector's final pop or abort. Under
the formatter timing this wait never delays a sector. It gives the equalizer a
quiet gap of at least 16 clocks between sectors.

Ring
----

Each reader's ring holds 160 bit times (``RING_BITS``). A reader's bit is
written into the ring when its current sector is past the open region and
still needs the bit (position below ``m_r + N + 8``, or any position before
resolution). Other bits are dropped.

Before resolution a ring keeps the most recent 160 bits. After resolution,
while the sector waits for delivery, a start position that falls more than 160
bits behind a reader's write position aborts the sector. During delivery, a
bit that would overwrite a bit that has not been popped aborts the sector.
Neither case happens when the skews stay within 64 bits.

The worst case is a missing reader placed 66 bits before ``m_min + a_r - a_e``
(the clamp plus one bit of phase correction) while the search runs 65 bits
past it, up to ``L_r``. That reader's ring then holds the 8 bits before its
start, the 131 bits from its start up to ``L_r`` and up to 19 bits past
``L_r`` that arrive before the first pop, 158 bits in all at four bits per
clock. The remaining 2 bits cover the difference in bit count between readers
at the same moment. Because every limit falls at the same bit time, that
difference is at most one bit when the readers run at the same bit rate.

Gate fall and new start markers
-------------------------------

A fall marker on reader ``r`` applies to the newest sector whose start marker
reader ``r`` has seen. Within one clock a reader's fall is handled before its
start marker, whatever lanes they ride on, and only the first start marker of
a reader in a clock counts.

* Before resolution, a fall aborts the sector.
* After resolution, a fall at position ``q`` aborts the sector when
  ``q < m_r + N + 8``, that is, when reader ``r`` has not yet delivered every
  bit that the sector needs. Otherwise the fall is ignored and the sector
  completes.
* With no sector in progress, a fall is ignored.

A start marker on reader ``r`` joins the sector that is searching if reader
``r`` has not yet seen that sector's start. Otherwise it begins a new sector,
and the sector that is still searching or waiting for delivery is aborted.
Either way, a sector that is being delivered is aborted only if reader ``r``
still owes it bits, using the same test as for a fall. Otherwise its remaining
words are popped while the new sector searches. The formatter timing keeps a
start marker from arriving while a reader still owes bits. Note that a sector
cannot resolve until every reader has seen its start marker.

When a sector is aborted during delivery, ``out`` shows one clock with
``aborted`` set, ``valid`` clear and the sector's ``bank``, after its last
popped word. A sector that is aborted before its first word shows nothing on
``out``.

Events
------

Every sector that reaches a start marker produces exactly one event on
``evt``, valid for one clock, in sector order.

==============  ==========================================  ===================
Outcome         Clock of ``evt.valid``                      Fields
==============  ==========================================  ===================
found           with word 4 of the sector on ``out``        ``missing``, ``skew``
sync failure    the clock after resolution                  ``sync_fail``
aborted         the clock after the abort, if word 4 has    ``aborted``, and
                not been popped                             ``missing`` and
                                                            ``skew`` if resolved
==============  ==========================================  ===================

The found event waits for word 4 because that word lets the equalizer emit the
sector's first data word, so the event always reaches the scheduler before the
writer's ``first``. A sector that is aborted after word 4 has already reported
found, and its abort is seen only on ``out`` (and from there on the writer
stream). Fields that do not apply are zero. When an older sector and a newer one
have an event in the same clock, the newer one is delayed by one clock.

Timing
------

Bits presented on ``bits`` in clock ``c`` are registered at its end and
written into the ring at the end of ``c + 1``. A mark found among them is
known at the end of ``c + 1``. The bit counts of the count offsets include
every bit presented in the clock that holds the sector's first mark, and no
later bit. The resolution condition is tested from the
registered state, so it can first hold in clock ``c + 2``. When it holds in
clock ``t``, the outcome is registered at the end of ``t + 2``, which is the
moment of resolution. The first pop is in ``t + 4`` at the earliest, and each
popped word is on ``out`` one clock after its pop. A fall that is handled in
clock ``t + 2`` or earlier counts as before resolution.

Reset
-----

Reset clears every sector in progress, the stored skews and the rings' fill
state. ``out`` and ``evt`` are zero during reset and in the first clock after
it. The ring contents are not reset and are never read before being written.
