Sync and deskew (sol_sync)
==========================

One ``sol_sync`` serves every reader. It finds the sync mark in each reader's
tentative bits, measures the downtrack skew of each reader, and writes each
reader's bits into a ring. Once the marks are known it pops four bits of every
reader per clock, starting 8 bits before the first data bit of each reader,
so that the equalizers see the same bit time from every reader. Once the
stored skews are valid, each reader's mark is also checked against the
others, and a reader whose mark disagrees is read from the position that the
others and its stored skew give.

Each reader has one ``sol_sync_reader``, which registers the reader's bits,
finds its markers, searches its mark and keeps its ring (``sol_sync_ring``)
with the ring's delivery pointer. The choice of the sector's bank, the
resolution, the stored skews, the delivery of words and the events stay in
``sol_sync``.

Ports
-----

====================  =====  =====================================  ================================
Port                  Dir    Type                                   Meaning
====================  =====  =====================================  ================================
``clk``               in     logic
``rst_n``             in     logic                                  asynchronous reset, active low
``bits[NREADERS]``    in     ``sol_bits_t``                         bits of each reader from timing
                                                                    recovery
``set_bank[2]``       in     ``sol_sync_set_t``                     sync settings of banks 0 and 1
``sector_bits_bank``  in     ``logic [POS_W-1:0]`` x 2              ``det.sector_bits`` of each bank
``skew_clear``        in     logic                                  one-clock pulse that clears the
                                                                    stored skews' valid bits
``skew_load``         in     logic                                  one-clock pulse that loads the
                                                                    stored skews
``skew_value``        in     ``logic [NREADERS-1:0][SKEW_W-1:0]``   skews to load, reader ``r`` in
                                                                    element ``r``
``skew_stored``       out    ``logic [NREADERS-1:0][SKEW_W-1:0]``   stored skews ``S_r``, registered
``skew_valid``        out    ``logic [NREADERS-1:0]``               valid bits ``V_r``, registered
``out``               out    ``sol_aligned_t``                      aligned stream, registered
``evt``               out    ``sol_sync_evt_t``                     sector outcome, registered
====================  =====  =====================================  ================================

Input bits
----------

In each clock reader ``r`` delivers ``bits[r].count`` bits (0 to 4) in lanes
``0`` to ``count - 1``, the earliest in lane 0. Lanes at or above ``count``
are ignored, including their marker flags. A bit carries ``y`` (the sample),
``dec`` (the tentative decision), ``erase``, and the marker flags ``start``
and ``fall``. ``bank`` is the bank of a start marker in the same clock.
``no_estimate`` is a one-clock flag of the whole word, not of a lane. Timing
recovery raises it during acquisition when the reader got no frequency
estimate.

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
and ``m`` is the position of the first data bit. The distance of candidate
``m`` is the Hamming distance between the decisions at positions
``m - 16 .. m - 1`` and ``pattern``. The decision at ``m - 16`` is compared
with ``pattern[15]``, so the mark is sent most significant bit first.
Candidate ``m`` is acceptable when ``16 <= m <= window``, no bit at positions
``m - 16 .. m - 1`` carries ``erase``, and its distance is at most the
threshold. A flagged bit's sample was replaced by zero, so its decision says
nothing about the mark, and a candidate over it can match by chance far from
the true mark. A reader whose mark lies under an asperity's flags is
therefore missing and is placed from the reference reader.

With a pattern that lies close to its own shifts, a noisy mark can make a
candidate one to three bits before the true mark acceptable. The search
therefore looks a little further. Let ``f`` be the reader's first acceptable
candidate. Its mark ``m`` is the candidate with the smallest distance among
``f`` to ``min(f + W, window)``, the earliest one on a tie, where ``W`` = 3
(``BEST_WINDOW``). A candidate with a flagged bit never takes part. Three bits cover every shift within one period of the 2T
preamble. The mark is known once the reader has received the bit at position
``min(f + W, window) - 1``, and the reader stops searching then. Its distance
``dist_r`` is kept for the reference rule below.

Note that the distances of two candidates 1 to 3 bits apart add up to at least
the pattern's distance to itself at that shift, so a later candidate can only
win when that self-distance is below twice the threshold. The default pattern
``0x069D`` differs from its shifts by 1, 2 and 3 bits in 7, 7 and 6 bits, so
with it the window never moves a mark and costs only the 3 bits of deadline
and ring.

Resolution
----------

Let ``m_min`` be the smallest mark position among the readers that have a mark,
and ``e`` the lowest-numbered reader with that position. The limit of reader
``r`` is ``L_r = clamp(m_min + 65 + a_r - a_e, 0, window)``, where ``a`` are
the count offsets described below, and its deadline is
``D_r = min(L_r + W, window)``. While no reader has a mark, both are
``window``. Reader ``r`` is found when its mark satisfies ``m_r <= L_r``.

The readers lie at most 64 bits apart, but positions of two readers can be one
bit off even after the count offsets (see below). The limit and the clamp of a
predicted start therefore allow 65 bits, so that a reader 64 bits behind the
earliest is still found. A mark at or before ``L_r`` is known by the time the
reader has written ``D_r`` bits, so the deadline lets the best-match window
finish for a reader at the limit.

The resolution condition holds once every reader has seen the start marker and
either has a mark or has written ``D_r`` or more bits. The sector is then
resolved as follows.

* If no reader has a mark, the sector fails sync.
* Otherwise the reference reader ``k`` is chosen and the found readers are
  judged against it, as described under stored skews below. Each found reader
  that is not corrected starts at ``m_r``.
* A reader that is not found is missing. Missing and corrected readers start
  at their derived start ``m_r = max(8, min(q_r, L_r))``, where ``q_r`` is the
  predicted start of the next paragraph.

The start of reader ``r`` is predicted from the reference reader as
``p_r = m_k + a_r - a_k + clamp(S_r - S_k, -65, 65)``, where ``S`` are the
stored skews, and then moved to the preamble phase of reader ``k``, which
gives ``q_r = p_r + d_r`` (see Preamble phase).

The skew of every reader is ``skew_r = sat(m_r - m_0, SKEW_W)``, using the
derived start where the reader has one, and it is the skew that ``evt``
reports. Note that a reader whose mark lies past its limit is missing even
though it found a mark.

Stored skews and the reference
------------------------------

Each reader has a stored skew ``S_r``, net of its count offset, and a valid bit
``V_r``. Reset sets every ``S_r`` to zero and clears every ``V_r``. A
``skew_clear`` pulse clears every ``V_r`` at the end of its clock and leaves
``S_r`` as it is. A valid bit that is clear means that the skew must be
measured again, after a seek or a zone change for example, so a reader without
one is used at its own mark. Only differences of stored skews are used, and
reader 0's stored skew is always zero.

Firmware can also load the stored skews. In a clock with ``skew_load`` high,
``S_r`` takes element ``r`` of ``skew_value`` at the end of the clock for every
reader from 1 to READERS - 1, ``S_0`` stays zero and every ``V_r`` is set. The
load wins over a sector that stores its skews in the same clock and over a
``skew_clear`` pulse in that clock. You can save the skews of a zone before a
seek and restore them after it, or load the head's known skews after reset,
so a reader that misses its mark in the first sector is still placed from a
known skew. ``skew_stored`` and ``skew_valid`` show ``S_r`` and ``V_r``
from their registers.

A sector reads ``S_r`` and ``V_r`` in the clock in which its resolution
condition holds, for the judged readers, ``h_r``, the reference and every
prediction ``p_r``. The update at the end of this section reads them in its
own clock, which is clock ``t + 3`` of Timing, so a load between the two
clocks reaches the update but not the prediction.

The judged readers of a sector are the found readers whose valid bit is set
in the clock in which the resolution condition holds. For each of them,
``h_r = m_r - a_r - S_r`` is the position of reader 0's mark that reader
``r``'s own mark implies. The reference reader ``k`` is chosen as follows.

=================  ============================================================
Judged readers     Reference reader ``k``
=================  ============================================================
none               ``e``, the earliest reader
one                the judged reader
two                the one with the smaller ``dist_r``, the lower-numbered one
                   on a tie
three or four      the candidates are ordered by ``h_r`` (on equal ``h_r`` the
                   smaller ``dist_r`` and then the lower number come first),
                   and ``k`` is the one at place ``(C - 1) / 2`` counted from
                   0 and rounded down, where ``C`` is their number
=================  ============================================================

The candidates are the judged readers that agree in phase with most of the
others. Among the judged readers that have a preamble phase (see Preamble
phase), a value of ``(m_r + P_r) mod 4`` that more than half of them share,
and at least two, selects the readers with that value as the candidates. If
no value does, every judged reader is a candidate.

With three candidates ``k`` is the median. With four it is the lower of the
two middle readers, and with two it is the first of the two. The reference
must be one reader's own mark, because that reader's preamble phase anchors
every prediction, so the mean of the two middle values is not used, and the
lower middle reader is taken so that the choice stays a plain selection. Two
judged readers have no median, and the cleaner mark decides.

The order by ``h_r`` alone cannot tell two one-bit errors apart. A mark one bit
late and a stored skew one bit off in the other direction (the count offsets
allow one bit) put the late reader in the middle, and every other reader
would then be corrected onto it. The preamble phase tells which marks agree to
the bit, so the median is taken among the readers that agree.

With two or more judged readers, judged reader ``r`` is corrected when
``|m_r - p_r| > 2``, or when reader ``r`` and reader ``k`` both have a
preamble phase and ``m_r + P_r - m_k - P_k`` is not a multiple of 4. The
count offsets leave up to one bit in the stored skew and one in this sector's
offsets, so two correct readers can lie 2 bits apart in ``p_r``, and only the
preamble phase tells a mark one bit off. ``p_k = m_k``, so the reference
reader is never corrected. A corrected reader starts at its derived
start and has its ``skew_fix`` bit set. With fewer than two judged readers no
reader is corrected.

At resolution the stored skews are updated in two steps, with
``h_k = m_k - a_k - S_k`` taken from the reference's stored skew before the
update.

1. Every found reader that is not corrected measures ``S'_r = m_r - a_r - h_k``,
   so the reference keeps its value and the new skews agree with the stored
   skews of the readers that are missing in this sector. Missing and corrected
   readers take ``S'_r = S_r`` as it stands in the clock of the update.
2. Every reader stores ``S_r = sat(S'_r - S'_0, SKEW_W)``, which brings
   reader 0 back to zero without changing a difference.

Found readers that are not corrected then set ``V_r``. Missing readers keep
``V_r``, and so does a reader corrected on the phase rule alone. A reader
corrected because ``|m_r - p_r| > 2`` clears ``V_r`` and keeps ``S_r``. Its
stored skew can come from a false mark, for example one taken in the first
sector after reset when no reader was judged, and it would otherwise be
corrected in every later sector. The next sector uses the reader at its own
mark and stores its skew again. A ``skew_clear`` pulse in the clock in which a
sector stores its skews leaves every valid bit clear.

When reader 0 is missing and its stored skew is not valid, its derived start
is a guess, but the skews stored in that sector are still right relative to
each other, and a later sector in which reader 0 is found moves them into
place in step 2.

A missing reader is never judged and is not counted among the judged readers.
It is placed from the reference reader in the same way as a corrected reader,
so a single early or late mark among the judged readers does not move it. Its
stored skew is used even when its valid bit is clear (zero after reset).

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
of a sector is the clock in which the first of its marks becomes known. At the
end of that clock, ``c_r`` is the number of bits of the sector that reader
``r`` has received, counting the bit with the start marker, or 0 if the reader
has not seen the start marker. The count offset of reader ``r`` is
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

The preamble removes the remaining error of one bit. A reader's phase ``P_r``
is the value in 0 to 3 for which the decision at position ``q`` is 1 exactly
when ``(q + P_r) mod 4 < 2``. Because the preamble ends in the same way before
every reader's mark, ``m_r + P_r`` has the same value modulo 4 in every reader
whose mark is right. The phase is read from the tentative decisions as
follows.

* A found reader reads it from the 8 decisions at positions ``f - 25`` to
  ``f - 18``, where ``f`` is its first acceptable candidate. They lie in the
  preamble and end 2 bits before the candidate's window. The reader has a
  phase when ``f >= 25`` and some value of ``P_r`` disagrees with at most 1
  of the 8 decisions. The 2T patterns of two phases differ in at least 4 of 8
  bits, so that value is unique.
* A missing reader, and a judged reader corrected because
  ``|m_r - p_r| > 2``, read it from one of nine windows of 8 decisions before
  the predicted start ``p_r`` (see Resolution). Window ``i``, for ``i`` from 0
  to 8, holds positions ``p_r - 24 - 4i`` to ``p_r - 17 - 4i``. Window 0 holds
  the last 8 preamble bits before the place where the reader's mark should
  begin, and each further window lies one preamble period earlier. A window is
  usable when at most one of its bits carries ``erase`` and its first position
  ``p_r - 24 - 4i`` is at least ``max(0, 128 - open)``, which is bit 128 of the
  reader's stream counted from the start marker. A flagged bit in a window is
  left out, and the window gives a phase when some value of ``P_r`` disagrees
  with at most 1 of its other decisions. The patterns of two phases still
  differ in at least 3 of 7 bits, so that value is unique. The reader takes
  the phase of the usable window with the smallest ``i`` that gives one.

Otherwise the reader has no phase. The windows lie just before the mark where
they can, because timing recovery has settled there.

A reader corrected because ``|m_r - p_r| > 2`` took a false mark, so the window
before its own mark can lie in the data, where no phase fits, or give a phase
that has nothing to do with where its data start. Its ``d_r`` is therefore
taken from the nine windows before ``p_r``, with the same usable-window and
phase rules as for a missing reader. For both kinds of reader a window
counts only if every bit in it was written into the ring before the clock in
which the marks are judged (clock ``t + 2`` of Timing), that is, only if
position ``p_r - 17 - 4i`` is below the number of sector positions that the
reader had written by the end of clock ``t + 1``. Resolution does not wait for a found
reader to write past its own mark, so a predicted start well after a false
mark can leave some of its windows unwritten, and those windows are passed
over like unusable ones. A missing reader has written every window that can
move its start (see Ring), so for it the condition never removes a window
that could change the outcome. The phase of the window before its own mark
still decides whether the reader is a candidate and whether it is
corrected. A reader corrected on the phase rule alone keeps the phase of its
own window for ``d_r`` too, because its mark is in the preamble.

A reader is most often missing because an asperity hides its mark, and the
asperity's flags then often cover the bits just before the mark too, because
the asperity detector raises its flag 15 samples ahead of the rising edge.
Those decisions come from replaced samples and say nothing about the phase, so
the search steps back until a window is clear of them. The decisions just
before the flags can be wrong too, although no flag covers them, because the
tentative decisions look 14 bits ahead into the replaced samples. A usable
window whose decisions fit no phase is therefore passed over, and the search
goes on to the next one. Window 8 ends 32 bits before window 0, which is far
enough for an asperity whose rising edge lies anywhere from the last bit of
the mark to 16 bits before its first bit. Steps of one period leave
``p_r - 24 - 4i`` with the same value modulo 4 in every window, so every
window compares its decisions with the same four patterns. One flagged bit is
allowed, because a prediction one bit late brings the first bit of a flagged
mark into window 0.

Bits before bit 128 are never used. Timing recovery aids them, so their
decisions are the preamble symbols that the acquisition chose and not
decisions on the samples, and a phase read from them would repeat any bit that
the acquisition kick dropped or repeated. At both ends of the rate range the
acquisition is complete well before bit 128: block ``J`` begins at bit 72 at
rate 0.5 and at bit 57 at rate 0.94, and the phase must stay within 0.05 bit
from bit 100 on (see the timing recovery specification, Acquisition budget).
With the default open region of 128 bits every position lies past bit 128, and
the bound acts only when you set a shorter open region.

A missing reader with no window that gives a phase is placed at ``p_r``
without a phase correction (``d_r = 0``). Its start then rests on the count
offsets, which are right to one bit, whereas a phase read from replaced
samples or from aided bits can be wrong by one bit in either direction.

The window of a found reader is kept as close to the mark as a late
candidate allows. At rate 0.94 and low SNR the timing loop can still skip a
preamble bit about 30 bits before the mark and repeat one a few bits before
it. The mark is then found in place, but a window further back would give a
phase one off and move a correct reader a bit early. A candidate one bit late
leaves the window clear of its mark, and one 2 bits late brings one mark bit
into it, which the one allowed disagreement absorbs.

If reader ``r`` and reader ``k`` both have a phase, ``d_r`` is the value in
-1, 0 and +1 for which ``p_r + d_r + P_r - m_k - P_k`` is a multiple of 4. If
no such value exists, or either reader has no phase, ``d_r`` is 0.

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

Delivery of a sector starts after resolution, once every reader has written
the bit before its start, but its first pop is never earlier than 18 clocks
after the previous sector's final pop or abort. A corrected start can lie
ahead of a reader's writes at resolution, and only then does the first
condition wait. Under
the formatter timing this wait never delays a sector. It gives the equalizer a
quiet gap of at least 16 clocks between sectors.

Ring
----

Each reader's ring holds 204 bit times (``RING_BITS``), each with its sample,
its ``erase`` flag and its tentative decision. A reader's bit is written into
the ring when its current sector is past the open region and still needs the
bit (position below ``m_r + N + 8``, or any position before resolution). Other
bits are dropped.

Before resolution a ring keeps the most recent 204 bits. After resolution,
while the sector waits for delivery, a start position that falls more than 204
bits behind a reader's write position aborts the sector. During delivery, a
bit that would overwrite a bit that has not been popped aborts the sector.
Neither case happens when the skews stay within 64 bits.

The depth follows from the deadline, the resolution latency and the phase
window of a missing reader. The search runs up to ``D_r``, which is 64 + ``W``
bits after the earliest mark plus one bit of count disagreement, and up to 23
bits past ``D_r`` arrive before the first pop (3 bits of the last search clock
and five clocks at four bits). The worst case is a missing or corrected reader
placed 66 bits before ``m_k + a_r - a_k`` (the clamp plus one bit of phase
correction), with the reference mark one bit of count disagreement before the
earliest mark. That reader's ring then holds the 8 bits before its start, 67
bits up to the earliest mark, 68 bits up to ``D_r`` and 23 bits past it, 166
bits in all at four bits per clock.

The phase windows of a missing or corrected reader are read from its ring in
the clock in which the marks are judged, when up to 11 bits past ``D_r`` have
arrived. In the same worst case ``p_r`` lies 66 bits before the earliest mark, so window 8
begins 122 bits before it, and the ring must hold 122 bits up to the earliest
mark, 68 bits up to ``D_r`` and 11 bits past it, 201 bits in all. Two more
bits cover the difference in bit count between readers at the same moment.
Because every limit falls at the same bit time, that difference is at most one
bit when the readers run at the same bit rate. The ring therefore needs 203
bits, and 204 leaves one to spare.

The windows can move the start only when ``p_r <= L_r + 1``, because a higher
start is limited to ``L_r``. The reader has then written every window, since
it has written ``D_r`` bits or found a mark past ``L_r``. An assertion in the
RTL checks that every window at or after position 0 is in the ring whenever
the windows can move the start.

A write must never pass the first bit still to be delivered from a ring (the
bit at ``m_r - 8`` of a known mark before delivery, the oldest unpopped bit
during delivery). The abort rules above catch it, and an assertion in the RTL
checks that it never happens.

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

==============  ==========================================  ========================
Outcome         Clock of ``evt.valid``                      Fields
==============  ==========================================  ========================
found           with word 4 of the sector on ``out``        ``missing``,
                                                            ``skew_fix``, ``skew``
sync failure    the clock after resolution                  ``sync_fail``
aborted         the clock after the abort, if word 4 has    ``aborted``, and
                not been popped                             ``missing``,
                                                            ``skew_fix`` and
                                                            ``skew`` if resolved
==============  ==========================================  ========================

``no_estimate`` is part of every event. Bit ``r`` is set when reader ``r``
raised ``no_estimate`` in a clock from the one with its start marker for this
sector up to the clock before the one in which the sector begins delivery,
fails or is aborted. A start marker for a newer sector ends the collection
for this one, and a flag in the clock of that marker counts for the newer
sector.

The found event waits for word 4 because that word lets the equalizer emit the
sector's first data word, so the event always reaches the scheduler before the
writer's ``first``. A sector that is aborted after word 4 has already reported
found, and its abort is seen only on ``out`` (and from there on the writer
stream). Fields that do not apply are zero. When an older sector and a newer one
have an event in the same clock, the newer one is delayed by one clock.

Timing
------

Bits presented on ``bits`` in clock ``c`` are registered at its end and
written into the ring at the end of ``c + 1``. A mark whose search window ends
among them is known at the end of ``c + 1``. The bit counts of the count
offsets include every bit presented in the clock that completes the sector's
first mark, and no later bit. The resolution condition is tested from the
registered state, so it can first hold in clock ``c + 2``. When it holds in
clock ``t``, the reference reader is chosen in ``t + 1``. In ``t + 2`` the
marks are judged and the phase windows before every reader's ``p_r`` are read
from the rings, and in ``t + 3`` the starts are derived and the outcome is
registered at the end of the clock, which is the moment of resolution. The first pop is
in ``t + 5`` at the earliest, and each popped word is on ``out`` one clock
after its pop. A fall that is handled in clock ``t + 3`` or earlier counts as
before resolution.

Reset
-----

Reset clears every sector in progress, the stored skews with their valid bits
and the rings' fill state. ``out`` and ``evt`` are zero during reset and in the
first clock after it. The ring contents are not reset and are never read before being written.
