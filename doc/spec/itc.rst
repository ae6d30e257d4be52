Scheduler (sol_itc)
===================

``sol_itc`` is the only unit that decides what happens to a sector after the
sample path. It gives every sector pulse a tag, gives every sector that reaches
the writer a slot, runs one pass engine over the slots, queues the finished
rounds for sending and accounts for every tag on the LLR streams. It holds the
slot descriptors and feeds the lane stages with the descriptor of the slot in
pass.

The parts in the table below are instances inside ``sol_itc``, which itself
keeps the slot state registers, the descriptor fields and the statistics
record that they read.

=====================  ===============  ==================================================  =========================
Module                 Instance         Contents                                            Section
=====================  ===============  ==================================================  =========================
``sol_itc_acq``        ``u_acq``        acquisition queue and tag counter                   Sector lifecycle
``sol_itc_sums``       ``u_sums``       sums of the equalizer descriptors over the tracks   Sector lifecycle
``sol_itc_pick``       ``u_pick``       slot classes, the slots to allocate and to pass     Pressure and cut
                                        next, and the pressure, cut and retry decisions
``sol_itc_engine``     ``u_engine``     pass engine, ``pass_cmd`` and ``pass_desc``         Pass engine
``sol_itc_msg``        ``u_msg``        one-beat queue, send queue and message ring         Messages
``sol_itc_verdict``    ``u_verdict``    verdict matching per slot                           Verdicts and retry rounds
=====================  ===============  ==================================================  =========================

Ports
-----

===================  =====  ===============================  ==============================================
Port                 Dir    Type                             Meaning
===================  =====  ===============================  ==============================================
``clk``, ``rst_n``   in     1                                clock, asynchronous reset active low
``sector_start``     in     1                                sector pulse while the read gate is high
``sync_evt``         in     ``sol_sync_evt_t``               sync outcome of the oldest sector
``wr``               in     ``sol_wr_req_t [T]``             writer stream of every track
``eq_desc``          in     ``sol_eq_desc_t [T]``            adapted target and energies, per track
``set``              in     ``sol_set_t``                    settings of the bank in force at the writer
``iti_taps``         in     ``[T]`` ITI taps                 taps after a pass, per track
``iti_taps_valid``   in     ``[T]``                          ``iti_taps`` valid
``fill``             out    ``sol_fill_t``                   writer slot and ``S``, to every buffer
``pass_cmd``         out    ``sol_pass_cmd_t``               pass start, to every buffer
``geom``             out    ``sol_geom_t [3]``               ``S`` and ``N`` per slot, to every buffer
``slot_state``       out    ``sol_slot_state_e [3]``         state per slot
``slot_tag``         out    ``[3][TAG_W]``                   tag per slot
``slot_round``       out    ``[3][ROUND_W]``                 round per slot
``pass_rsp``         in     ``sol_pass_rsp_t [T]``           pass done, per track buffer
``pass_desc``        out    ``sol_pass_desc_t``              descriptor of the slot in pass
``send``             out    ``sol_send_t [T]``               send command per track stream
``send_ready``       in     ``[T]``                          stream takes ``send``
``sent``             in     ``[T]``                          stream finished its oldest message
``verdict``          in     ``sol_verdict_t [T]``            verdict summary per track stream
``stat``             out    ``sol_stat_t``                   statistics record
``stat_valid``       out    1                                ``stat`` valid, one clock
``evt``              out    ``sol_itc_evt_t``                event pulses for interrupts
===================  =====  ===============================  ==============================================

``T`` is ``TRACKS``. The package ``sol_itc_pkg`` holds the new types.

=====================  =====================================================================
Type                   Fields
=====================  =====================================================================
``sol_slot_state_e``   ``FREE`` = 0, ``FILL`` = 1, ``READY`` = 2, ``ITER`` = 3, ``SEND`` = 4,
                       ``WAIT`` = 5
``sol_fill_t``         ``valid``, ``slot``, ``seg`` (``S``)
``sol_pass_cmd_t``     ``start``, ``slot``, ``first_pass``, ``seg`` (``S``), ``bits`` (``N``)
``sol_geom_t``         ``seg`` (``S``), ``bits`` (``N``)
``sol_pass_rsp_t``     ``done``, ``changed``
``sol_pass_desc_t``    ``active``, ``slot``, ``tag``, ``round``, ``pass_index``,
                       ``first_pass``, ``seg``, ``bits``, ``det``, ``start_state``,
                       ``target [T]``, ``iti_taps [T]``, ``iti_ctrl [T]``, ``iti_valid``
``sol_iti_ctrl_t``     ``load``, ``shift``, ``freeze``
``sol_itc_evt_t``      ``overrun``, ``sync_fail``, ``aborted``, ``cut``, ``mismatch``,
                       ``verdicts`` (tracks that consumed a verdict in the clock)
=====================  =====================================================================

``set`` must be the bank of the sector at the writer, from ``wr.first`` until
``wr.last``. Every track's ``wr`` must carry ``valid``, ``first``, ``last`` and
``aborted`` in the same clocks, every track's ``eq_desc.valid`` must be set in
the same clock, and the scheduler follows track 0.

Sector lifecycle
----------------

Tags come from an 8-bit counter that is 0 after reset. Each clock with
``sector_start`` high pushes the counter value into the acquisition queue (four
entries) and increments the counter. ``sol_top`` forms ``sector_start`` once,
from the registered sector pulse and read gate, and the front ends and
``sol_regs`` take the same signal, so a pulse that one of them ignores is
ignored by all.

``sol_sync`` reports exactly one ``sync_evt`` per sector, in sector order. It
applies to the oldest queue entry that has no outcome yet.

* With ``sync_fail`` set the sector becomes a one-beat ``sync_fail`` sector.
* With ``aborted`` set (the gate fell before the mark) it becomes a one-beat
  ``aborted`` sector.
* Otherwise the entry keeps ``missing`` (any bit set) and the skews, and waits
  for the writer.

A failed or aborted entry leaves the queue when it is the oldest entry and no
sector is at the writer (from ``wr.first`` to ``wr.last`` or ``wr.aborted``).
This keeps one-beat sectors in tag order, because the sector at the writer is
older and may still abort.

``wr.first`` takes the oldest entry with a good outcome. If a slot is
``FREE``, the lowest such slot goes to ``FILL`` with this tag, round 0,
passes 0 and no flags, and ``fill`` names it from the next clock until the
clock after ``wr.last``. If no slot is free but a slot is in ``WAIT``, the
oldest slot in ``WAIT`` is released and taken in the same way in that clock,
because a sector that has been delivered must never cause an overrun. If no
slot is ``FREE`` or in ``WAIT``, the sector becomes a one-beat ``overrun``
sector and ``fill.valid`` stays low.

A sector's ``wr.first`` must come at least 4 clocks after the previous
sector's ``wr.last``, so that the previous slot has left ``FILL``. The gap that
``sol_sync`` keeps between sectors guarantees this.

The segment size ``S = ceil(N / 32 / WINDOWS)`` is counted from
``N = set.det.sector_bits`` as follows. In the ``wr.first`` clock ``S`` is set
to 1 and an accumulator to ``WINDOWS``. In every later clock in which the
accumulator is below ``N / 32``, ``S`` grows by one and the accumulator by
``WINDOWS``. ``fill.seg`` shows the count as it grows.

``wr.last`` ends ``FILL``. In that clock the slot captures ``N``, ``S``,
``set.det``, the start state (``set.sync.pattern[ISI_MEM-1:0]``, the last
``ISI_MEM`` bits of the sync mark, with bit 0 the last one) and, for every
track ``t``, the canceller settings ``set.iti[t]`` (see slot settings below).
The slot becomes ``READY`` once every track's ``eq_desc.valid`` has been seen,
in the ``wr.last`` clock or later, and no earlier than four clocks after
``wr.last``, so that the buffer has written the last word while the slot is in
``FILL``. The slot keeps each track's ``target`` and the sums
over the tracks of ``err_energy``, ``sig_energy`` and ``erasures``, each
saturated to its width. ``eq_desc`` is ignored when no slot waits for it.

``wr.aborted`` in ``FILL`` frees the slot at once, and the sector becomes a
one-beat ``aborted`` sector.

Slot settings
-------------

Every setting that a sector uses after ``FILL`` is held in its slot, so every
pass of the sector, in round 0 and in every retry round, runs from the bank it
was filled from even after firmware has armed two later sectors. No pass reads
a setting bank. ``pass_desc`` carries the slot's settings to the lane stages
as follows.

==============================  ==============================================
``pass_desc`` field             Source, captured in ``FILL``
==============================  ==============================================
``det``                         ``set.det`` at ``wr.last`` (sector length,
                                LLR scale, budgets and retry enable)
``start_state``                 ``set.sync.pattern[ISI_MEM-1:0]`` at ``wr.last``
``target[t]``                   ``eq_desc[t].target``, the adapted target
``iti_ctrl[t]``                 ``load``, ``shift`` and ``freeze`` of
                                ``set.iti[t]`` at ``wr.last``
``iti_taps[t]``                 ``set.iti[t].taps`` at ``wr.last``, then the
                                taps after each pass
==============================  ==============================================

The slot keeps one tap field per track. It holds the bank's taps from
``wr.last`` until the first pass of the slot ends, and the canceller reads
them in that pass only when ``iti_ctrl[t].load`` is set. After every pass it
holds the pass's ``iti_taps`` and ``iti_valid`` is set, so the canceller
resumes from them. Sharing the field keeps the cost of the canceller settings
to the ``load``, ``shift`` and ``freeze`` bits.

The settings take ``37 + ISI_MEM + T * (8 * ISI_MEM + 86)`` flops per slot
with a 16-bit sector length, of which ``6 * T`` bits (18 in the default
build) serve the canceller settings alone. The default build holds 395 bits
per slot and 1,185 in all.

Pass engine
-----------

There is one pass engine. When it is idle, it starts a pass on the oldest slot
(in allocation order) that needs one. A slot needs a pass when it is
``READY``, or when it is ``ITER`` and its round is not finished. The pass
starts with ``pass_cmd.start`` high for one clock, and the slot becomes
``ITER``. ``pass_desc`` is valid (``active``) from that clock until the clock
after the last track's ``pass_rsp.done``, and it does not change meanwhile.
The next pass can start in the clock after the pass ends.

``pass_desc.first_pass`` is set when the slot has used no pass yet, and
``pass_desc.pass_index`` is the number of passes used before this one. Each
pass's ``iti_taps`` are captured into the slot when ``iti_taps_valid`` is set
during the pass, and ``pass_desc.iti_valid`` tells the canceller that the
slot holds taps of its own.

When a pass ends, the slot's passes-used and round-pass counts grow by one
and ``changed`` is the OR of every track's ``pass_rsp.changed``. The round
ends when one of these holds.

* The round has run its budget ``B``. Round 0 has ``B = det.otf_passes``,
  with 0 taken as 1 and values above 8 taken as 8. Retry rounds have the
  budget given under retry rounds below.
* The round has run two or more passes and ``changed`` is clear (early stop).
* The slot is cut.

A finished round puts the slot in ``SEND`` and at the back of the send queue.
An assertion checks at every pass start that the round's count is below its
budget, recomputed from the slot's settings, and that passes used is below 8.

Pressure and cut
----------------

There is pressure in every clock in which a slot is in ``FILL`` and no slot is
``FREE``. Under pressure the oldest slot in ``WAIT`` is released at once,
whatever its age. When no slot is in ``WAIT``, the oldest occupied slot is cut
if it is ``READY`` or ``ITER``, and nothing is cut if it is in ``SEND``. A cut
slot gets the ``cut`` flag and the ``cut`` event pulse once. A ``READY`` slot
that is cut still runs one pass. An ``ITER`` slot that is cut finishes the
pass it is in, or ends its round at once when no pass of it is running. A cut
slot never enters ``WAIT``.

Sink stalls at full rate
~~~~~~~~~~~~~~~~~~~~~~~~

On back-to-back sectors the three slots hold one sector in ``FILL``, one in
its passes and one being sent. In the rules below ``T`` is the sector period
in clocks (from one ``wr.first`` to the next), ``F`` the clocks from
``wr.first`` to ``READY``, ``P`` the clocks of one pass (about
``32 * (S + 2) + 150``), ``B`` the on-the-fly budget and ``D`` the clocks for
which the sink stalls while each sector is sent. Sector ``k + 2`` starts
``FILL`` ``2T`` after sector ``k``, and from then on every slot is occupied
and there is pressure. Sector ``k + 3`` needs the slot of sector ``k`` at
``3T``. No sector is cut or overruns as long as all three of the following
rules hold.

* Sending keeps up with the sectors: ``N / 8 + D <= T``.
* The pass deadline. Every round must end, with its slot in ``SEND``, within
  ``2T`` of its ``FILL`` start, because from then on pressure cuts it while
  it is ``READY`` or ``ITER``. The one pass engine serves one sector per
  period, so on a run of sectors ``B * P <= T`` and ``F + B * P <= 2T`` must
  both hold.
* The slot is free in time: ``F + B * P + N / 8 + D <= 3T``. Otherwise
  sector ``k + 3`` overruns.

The stall does not enter the pass deadline. A budget that misses it cuts
sectors even when the sink is always ready, and no stall is absorbed. When
the deadline holds, the largest stall per sector is
``D = min(T - N / 8, 3T - F - B * P - N / 8)``. A single stall, with the sink
ready in the other periods, is bounded by the last rule alone. Size ``D`` for
the full budget, because early stop cannot be relied on to shorten a round.

The table gives the rules at 1.5 Gb/s (3.75 bits per clock) for
``N`` = 36,864 and ``WINDOWS`` 8. With a gap of a 208-bit preamble, the
16-bit mark and an 80-bit postamble ``T`` is 9,912 clocks,
``F`` is about 9,835 and ``P`` about 4,820.

=====  =========  =========  ===============  ========================
``B``  ``B * P``  ``F+B*P``  Pass deadline    Largest stall per sector
=====  =========  =========  ===============  ========================
1      4,820      14,655     met              5,304 (0.54 T)
2      9,640      19,475     met, 272 spare   5,304 (0.54 T)
3      14,460     24,295     missed           none, sectors are cut
=====  =========  =========  ===============  ========================

At one and two passes the first rule binds. A single stall can be longer, up
to about 10,470 clocks at one pass and 5,650 at two. Three passes keep up only
when ``T`` is at least ``3P``, about 14,460 clocks, which at this rate takes
about 17,060 bits of gap beyond the minimum. At a period of 15,501 clocks the
largest stall per sector is then 10,893 clocks. These figures follow from the
rules of this section, and the throughput tests of ``doc/performance.rst`` run
the two- and three-pass cases. A stalled sink never cuts the oldest sector
while it is being sent, because pressure cuts only a slot in ``READY`` or
``ITER``.

Messages
--------

Every tag leaves on every track exactly once in round 0, as a data message or
as part of a one-beat message, in tag order. A next-tag counter (0 after reset)
holds the tag that must leave next.

One-beat sectors wait in their own queue. A new one-beat sector takes a new
entry with its tag, ``count`` 1 and its flag. When the queue holds four or more
entries and the new sector's tag is the youngest entry's tag plus its count,
the sector merges into the youngest entry instead, which adds 1 to ``count``
and ORs its flag. The queue has three entries beyond the four, because each
sector that cannot merge is preceded by a data sector that holds a slot. An
entry whose ``count`` reached 255 takes no more merges. A one-beat sector that
finds all seven entries in use is lost and fires an assertion.

The send queue holds the slots of finished rounds in completion order.

Messages are issued into a message ring of four entries, at most one per
clock, while the ring has room. The head of the send queue is issued when its
round is above 0 or its tag equals the next tag, and otherwise the head of the
one-beat queue is issued when its tag equals the next tag. Issuing a round-0
message adds its ``count`` to the next tag.

Tags are 8 bits wide and compared modulo 256, so fewer than 126 sectors may
lie between the next tag and the tag counter. The sink must therefore never
hold off the LLR stream while 126 sector pulses arrive. At the default sector
length that is several milliseconds of stall, far beyond the slot budget, and
every one of those sectors overruns.

Each track has its own pointer into the ring. ``send[t]`` shows the ring entry
at track ``t``'s pointer with ``valid`` set, and ``send_ready[t]`` moves the
pointer on. A pulse on ``sent[t]`` says that track ``t`` has finished the
oldest message it took and not yet reported, data or one-beat. A ring entry is
retired once every track has reported it. Retiring a data message puts its
slot in ``WAIT`` when the slot's ``det.retry_enable`` is set and the slot is
not cut, and releases it to ``FREE`` otherwise.

====================  ===========================  ===========================
``send`` field        Data message                 One-beat message
====================  ===========================  ===========================
``slot``              the slot                     0
``one_beat``          0                            1
``beats``             ``N / 8``                    1
``user.tag``          slot tag                     first tag
``user.round``        slot round                   0
``user.count``        1                            sectors merged
flags                 ``cut``, ``missing``         ``aborted``, ``sync_fail``,
                                                   ``overrun`` (ORed)
====================  ===========================  ===========================

Statistics and events
---------------------

One record is pushed on ``stat`` for every sector, with the flag bits of
``doc/interface.rst``. A one-beat sector's record is pushed when it becomes
one-beat, with its own tag, its flag, passes 0, and zero erasures, skews and
energies. A data sector's record is pushed when its round-0 message retires,
with the slot's flags, passes used, the skews from its ``sync_evt`` and the
summed erasures and energies. A retirement waits one clock when a one-beat
record is pushed in the same clock.

``evt`` pulses ``overrun``, ``sync_fail`` and ``aborted`` when a sector becomes
a one-beat sector of that kind, ``cut`` when a slot is cut and ``verdicts`` with
the number of ``verdict[t].valid`` bits in the clock.

Verdicts and retry rounds
-------------------------

``verdict[t]`` is registered for one clock and then matched by its tag and
round against the three slot descriptors, never against the head of a FIFO,
because one unmatched FIFO entry would block every later verdict. A verdict
matches slot ``s`` when the slot is in ``SEND`` or ``WAIT``, its tag and round
are equal, and the slot has no verdict of track ``t`` yet for this round. The
slot then records the track as seen and records a failure when ``pass`` is
clear. A slot forgets its verdicts when it is allocated and when a round of it
ends. A verdict that matches no slot is consumed, and it pulses ``mismatch``
one clock later when ``set.det.retry_enable`` is set. ``evt.verdicts`` counts
every verdict, matched or not, whatever the retry setting.

A slot in ``WAIT`` acts in the first clock in which every track has a matched
verdict.

* It is released when every verdict passed, or when its passes used have
  reached ``Bt = min(det.retry_passes, 8)``.
* Otherwise, if a slot is ``FREE``, it becomes ``READY`` with its round
  increased by one. That round has the budget
  ``B = min(R, Bt - passes used)``, with ``R = det.retry_round`` and an ``R``
  of 0 taken as 1. The round reads the decoder plane as extra a-priori input
  (see the sector buffer) and is sent again with the new round in TUSER.
* Otherwise it stays in ``WAIT``, because no new retry round starts while no
  slot is ``FREE``. A new sector would otherwise overrun while a delivered
  sector waits. When every slot is in ``WAIT``, the oldest slot with all of
  its verdicts is released so that the others can go on.

For example, with ``det.otf_passes`` 2, ``R`` 4 and ``Bt`` 7 and every verdict
failing, the rounds run 2, 4 and 1 passes and the slot is released after the
verdicts of round 2. Retry rounds push no statistics record, so ``passes`` in
the record counts round 0 only.

The assertion at every pass start of a retry round checks that the round's
count is below ``min(R, Bt - u)``, with ``u`` the passes used when the round
began, and that passes used is below ``Bt``.

Progress bound
--------------

Once sector pulses stop, every sector that the scheduler holds leaves it
within a bound set by the queues ahead of it. A sector leaves when its
round-0 message, data or one-beat, is taken by the stream. The bound counts
from the first clock in which the units around the scheduler answer at once,
as follows.

* No sector pulse arrives, and ``sol_sync`` reports every outstanding
  outcome at once.
* The writer starts the oldest good sector as soon as the 4-clock gap after
  the previous ``wr.last`` allows, and gives it ``F`` valid clocks in a row.
  ``eq_desc`` follows ``wr.last`` within 3 clocks.
* Every pass ends ``P`` clocks or less after ``pass_cmd.start``, and no retry
  round starts.
* The stream takes every command in the clock it is offered, and the ring has
  room when the sector's message is issued.

A sector waits for at most four others at the writer: the sector at the
writer and the three older entries of the four-entry acquisition queue. Each
of them holds the writer for ``W = F + 4`` clocks, ``F`` clocks of data and
the gap, and the one at the writer has at most ``F - 1`` valid clocks left
when the bound starts. The sector therefore gets ``wr.first`` at most
``4W - 1`` clocks after the start. It becomes ``READY`` ``F + 3`` clocks later. Each of
its ``B`` passes takes ``P + 2`` clocks, from the clock in which the engine
starts it to the clock after its last ``done``, so the slot reaches ``SEND``
and its message is issued ``B(P + 2)`` clocks after ``READY``. The stream
takes the message one clock later. A sector leaves therefore within

``L = 4W + F + B(P + 2) + 3``

clocks. This holds when ``B(P + 2) <= W``, so that the pass engine has
finished the older sectors when the sector becomes ``READY``. The bound also
holds for a sector that overruns, fails or aborts, because its one-beat
message is issued right after the older tags. With the proof build of the
handoff (``F`` 2, ``P`` 2, ``B`` 1) ``L`` is 33 clocks.

Reset
-----

Reset empties every queue and the ring, sets every slot to ``FREE``, and
clears the tag and next-tag counters, the engine and every output valid. A
sector that was in flight is forgotten, so the first sector pulse after reset
gets tag 0.

Assertions
----------

* Every slot is in exactly one state, and the writer, the pass and the send
  ring each use only a slot in their own state. No retry round starts while
  no slot is ``FREE``.
* A verdict matches at most one slot.
* The acquisition queue, the one-beat queue, the send queue and the ring never
  overflow.
* A pass never starts while one runs, and never exceeds its round budget.
* ``send[t]`` holds its contents while ``valid`` is high and ``send_ready[t]``
  is low.
