Sector buffer (sol_sbuf)
========================

Each track has one ``sol_sbuf``. It holds three slots, and each slot holds one
sector in three planes. Every plane of a slot is cut into ``WINDOWS`` banks,
one per lane segment, so that during a pass each lane reads and writes its own
bank and all lanes advance one position per clock. A bank word holds 16
consecutive positions of one plane. ``sol_itc`` decides which stage owns each
slot, and the buffer only serves the owner.

Planes and banks
----------------

=========  ======================================  =========================
Plane      Per position                            Word (16 positions)
=========  ======================================  =========================
sample     ``z`` (``EQ_W`` bits) and ``erase``     ``16 * (EQ_W + 1)`` bits
working    ``Le_col`` and ``L_out`` (``LLR_W``)    ``16 * 2 * LLR_W`` bits
decoder    ``Le_dec`` (``LLR_W``)                  ``16 * LLR_W`` bits
=========  ======================================  =========================

Position ``i`` of a word sits in bits ``[F*i + F - 1 : F*i]``, with ``F`` the
field width per position. In the sample plane ``z`` is the low ``EQ_W`` bits of
a field and ``erase`` the top bit. In the working plane ``L_out`` is the low
``LLR_W`` bits and ``Le_col`` the high ``LLR_W`` bits.

With ``S`` the segment size in sub-blocks (see the specification, sector buffer
and segments), bank ``w`` of a slot holds segment ``w``. Position ``p`` of
segment ``w`` is in bank ``w``, word ``(p - 32*S*w) / 16``, field
``p mod 16``. A bank is ``2 * Smax`` words deep, with
``Smax = ceil(MAX_SECTOR_BITS / 32 / WINDOWS)``. Every bank of every slot and
plane is its own ``sol_ram_sp``, so there are ``3 * 3 * WINDOWS`` RAMs per
track.

``sol_ram_sp`` keeps an array of up to 4,096 bits in flops. A larger array is
tiled from one ASAP7 fakeram shape, which is chosen when the design is
elaborated. The shape that needs the fewest instances is taken, and among
those the one with the fewest total bits. The candidates are, in order,
``fakeram7_2048x39``, ``fakeram7_256x256``, ``fakeram_256x128``,
``fakeram_256x64``, ``fakeram7_64x256``, ``fakeram7_128x64`` and
``fakeram7_256x32``, and a shape that ties on both counts loses to the earlier
one. The sector buffer banks map as follows.

=========  ======  ===========================  ===========================
Plane      Width   Default (288 words)          ``WINDOWS`` 2 (1,152 words)
=========  ======  ===========================  ===========================
sample     144     2 ``fakeram7_256x256``       4 ``fakeram7_2048x39``
working    192     2 ``fakeram7_256x256``       5 ``fakeram7_256x256``
decoder    96      2 ``fakeram_256x128``        3 ``fakeram7_2048x39``
=========  ======  ===========================  ===========================

Read data appears one clock after the read. The wrapper registers the whole
port of every column of macros (chip enables, write enable, address and write
word) on the falling edge of the clock, and the macros capture it at the next
rising edge. A request therefore reaches the macros at the same edge as it
would without the register, and reads and writes keep their latency. The
buffer's RAMs select this with the wrapper's ``PORT_STAGE`` parameter, and the
row lane's banks leave it clear. A bank that is kept in flops ignores it.

Your request logic has half a clock to reach the column registers, which lie
beside the macros, and every macro pin is driven by a register of its own
column. The copies carry the ``keep`` attribute, so that synthesis does not
join them into one register that drives every bank of the plane. The pass
reads are decided a clock ahead and registered in the stream sequencer, with
the word within its bank, so that only the choice of port and the row decode
stand between those registers and the column registers. The output port
likewise turns the requested beat into a bank and a word address in the clock
of the request and registers both with the read. The row of the last read,
which selects the read data, is registered once per column as well, so each
copy selects the data of one column only. A word is never read
and written in the same clock, and contents are undefined until written.

Ports
-----

================  =====  =========================  ===============================================
Port              Dir    Type                       Meaning
================  =====  =========================  ===============================================
``clk``           in     1                          clock
``rst_n``         in     1                          asynchronous reset, active low
``wr``            in     ``sol_wr_req_t``           equalizer output, four positions per clock
``fill``          in     ``sol_fill_t``             slot and ``S`` for the writer, from ``sol_itc``
``pass_cmd``      in     ``sol_pass_cmd_t``         pass start, from ``sol_itc``
``geom``          in     ``sol_geom_t [3]``         ``S`` and ``N`` of each slot, from ``sol_itc``
``slot_state``    in     ``sol_slot_state_e [3]``   owner of each slot, from ``sol_itc``
``rd``            out    ``sol_lane_rd_t [W]``      early copy of each lane stream
``rd_late``       out    ``sol_lane_rd_t [W]``      late copy, ``LATE_DELAY`` clocks after ``rd``
``wb``            in     ``sol_wb_t [W]``           column-stage write-back per lane
``pass_rsp``      out    ``sol_pass_rsp_t``         pass done and changed flag, to ``sol_itc``
``out_req``       in     ``sol_out_req_t``          LLR beat request, from ``sol_llr``
``out_rsp``       out    ``sol_out_rsp_t``          LLR beat, ``OUT_LAT`` = 2 clocks later
``ext_wr``        in     ``sol_ext_wr_t``           verdict beat, from ``sol_llr``
``dec_valid``     out    ``[3]``                    decoder-plane valid bit of each slot
================  =====  =========================  ===============================================

``W`` is ``WINDOWS``. The types of ``wr``, ``rd``, ``wb``, ``out_req``,
``out_rsp`` and ``ext_wr`` are type parameters with the ``sol_pkg`` structs as
defaults. ``sol_fill_t``, ``sol_pass_cmd_t``, ``sol_geom_t``,
``sol_pass_rsp_t`` and ``sol_slot_state_e`` are in ``sol_itc_pkg`` and are
described in the scheduler section.

Writer
------

The writer works on ``wr`` delayed by one register, so that the slot that
``sol_itc`` allocates at ``wr.first`` is known when the first positions are
stored. If ``fill.valid`` is set in the clock after ``wr.first``, the writer
takes ``fill.slot`` and stores the sector there until ``wr.last``. Each clock
with ``wr.valid`` carries four positions,
lane 0 first. ``wr.first`` marks the clock of positions 0 to 3, and the writer
starts at bank 0, word 0. Every fourth clock a full word is written. After word
``2*S - 1`` of a bank the writer moves to word 0 of the next bank, using the
``S`` that ``fill`` carries at that clock (it is final long before the first
bank is full). The last word is written in the clock after ``wr.last``. A
clock with ``wr.aborted`` ends the sector without a write, and data after it
is ignored until the next ``wr.first``. An overrun sector, for which
``fill.valid`` stays clear, writes nothing.

Pass streams
------------

A pass starts in the clock in which ``pass_cmd.start`` is high, which is clock
0 of the pass. ``pass_cmd`` gives the slot, ``S``, ``N`` and ``first_pass``.
Every lane of ``rd`` then carries ``32 * (S + 2)`` entries on consecutive
clocks, entry ``e`` in clock ``4 + e``. ``rd_late`` carries the same entries in
clock ``4 + LATE_DELAY + e``. No other clock has ``valid`` set.

===============  =====================================  =====================================
Entry ``e``      Position of lane ``w``                 Flags
===============  =====================================  =====================================
0 to 31          ``32*S*w - 32 + e``                    ``head``
32 to 32*S+31    ``32*S*w + e - 32``                    none
32*S+32 and up   ``32*S*(w+1) + e - 32*S - 32``         ``tail``
===============  =====================================  =====================================

An entry is void (``void_pos`` set) when its position is below 0, when it is a
tail entry of the last lane, or when it is a segment entry of the last lane
at or past ``N``. A void entry has ``z``, ``erase``, ``le_col``, ``l_out`` and
``le_dec`` equal to zero. Every entry carries ``first_pass`` from the command.

A non-void entry carries the sample plane's ``z`` and ``erase`` at its
position. ``le_col`` and ``l_out`` are the working-plane values that the
previous pass of this slot wrote at that position, and they are zero when
``first_pass`` is set. ``le_dec`` is the decoder-plane value at the position,
and it is zero when ``first_pass`` is set or the slot's decoder valid bit is
clear in the clock of ``pass_cmd.start``. Head entries read the neighbour's bank before the neighbour writes it.
The working-plane values of tail entries come from a boundary copy of words 0
and 1 of every bank, read in clocks 2 and 3 of the pass, before any
write-back of the pass can reach them. Note that this copy is the only reason
the tail shows previous-pass values, because the neighbour lane overwrites
those positions early in the pass.

Write-back
----------

The column stage returns exactly one ``wb`` entry with ``valid`` set for every
non-void segment entry of a lane, in segment order, at any time after the
matching ``rd_late`` entry. Head, tail and void entries get no write-back. The
buffer writes the ``k``-th valid entry of lane ``w`` to position
``32*S*w + k`` of the working plane. Entries are gathered into words, and each
full word is written within two clocks. The buffer ORs ``wb.changed`` over all
lanes of the pass.

``pass_rsp.done`` is high for one clock after the last word of every lane is
written and the last ``rd_late`` entry has left, and ``pass_rsp.changed`` is
valid in that clock. Early reads take the clocks ``1 + 16k`` of the pass and
late reads the clocks ``1 + LATE_DELAY + 16k``, and a write-back word waits
for the next clock that has neither. With ``M`` the number
of non-void segment entries of the last lane, the buffer expects ``32*S``
entries on every other lane and ``M`` on the last lane. A second
``pass_cmd.start`` must not come before ``done``.

Output port
-----------

``sol_llr`` reads the ``L_out`` values of the slot in ``SEND``. A request with
``out_req.valid`` set asks for beat ``b`` of slot ``out_req.slot``, which is
positions ``8*b`` to ``8*b + 7``. The response has ``out_rsp.valid`` set exactly
2 clocks later, and position ``8*b + i`` is in bits
``[LLR_W*i + LLR_W - 1 : LLR_W*i]`` of ``out_rsp.data``. One request can be made
in every clock, in any beat order. Requests for a slot that is not in ``SEND``
are an error.

Verdict port and decoder valid bit
----------------------------------

``ext_wr`` carries the beats of one verdict at a time for slot
``ext_wr.slot``, beat 0 first, in the layout of the output port. The buffer
counts the beats of a verdict and writes each pair of beats as one word, in
the bank and word that hold their positions. ``ext_wr.last`` ends the verdict.
Beats past beat ``N/8 - 1`` are dropped.

Each slot has one decoder valid bit. It is cleared when the slot enters
``FILL`` and when it enters ``SEND``. It is set by a beat with ``last`` that is
beat ``N/8 - 1`` of its verdict, so only a full-length verdict sets it. A beat
with ``last`` in clock ``c`` shows in ``dec_valid`` from clock ``c + 2``, and
its word is written in clock ``c + 1``. When the bit is set and cleared in the
same clock, clearing wins.

Beats are taken only while their slot is in ``SEND`` or ``WAIT``. A beat for a
slot in any other state still counts toward the beat number but writes
nothing and sets no valid bit, and a pending word is dropped when its slot has
left ``SEND`` and ``WAIT`` by the clock of its write. This keeps a late
verdict from writing into a slot that has been given to a new sector.

Reset
-----

Reset clears the stream counters, the writer and verdict counters, the
decoder valid bits and every output valid. The RAM contents are kept but are
never read before they are written again, because a slot's first pass reads
no working or decoder plane.

Assertions
----------

The unit checks the following in simulation.

* Each RAM sees at most one access in a clock.
* The writer writes only the slot in ``FILL``, a pass reads and writes only the
  slot in ``ITER``, the output port reads only a slot in ``SEND`` and the
  decoder plane is written only for a slot in ``SEND`` or ``WAIT``.
* A write-back never arrives outside a pass or past the expected count.
* ``pass_cmd.start`` never arrives while a pass is running.
