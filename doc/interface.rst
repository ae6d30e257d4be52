Solingen-TDMR interface
=======================

``sol_top`` has one clock, one active-low asynchronous reset, the ADC and
formatter inputs of the sample path, one LLR stream and one verdict stream per
track, and an APB4 slave for control and status. Every input is sampled and
every output changes on the rising edge of ``clk``. The widths below are the
``sol_pkg`` localparams of the build.

Ports
-----

=================  =====  ==========================================  ================================================
Port               Dir    Width                                       Meaning
=================  =====  ==========================================  ================================================
``clk``            in     1                                           400 MHz clock
``rst_n``          in     1                                           asynchronous reset, active low
``adc_data``       in     ``[NREADERS][LANES][ADC_W]``                signed ADC samples, four per reader per clock
``read_gate``      in     1                                           formatter read gate
``sector_pulse``   in     1                                           formatter sector pulse, one clock
``llr_tvalid``     out    ``[NTRACKS]``                               LLR stream valid
``llr_tready``     in     ``[NTRACKS]``                               LLR stream ready
``llr_tdata``      out    ``[NTRACKS][BEAT_W]``                       eight LLRs
``llr_tuser``      out    ``[NTRACKS][LLR_USER_W]``                   ``sol_llr_user_t``
``llr_tlast``      out    ``[NTRACKS]``                               last beat of a message
``ext_tvalid``     in     ``[NTRACKS]``                               verdict stream valid
``ext_tready``     out    ``[NTRACKS]``                               verdict stream ready
``ext_tdata``      in     ``[NTRACKS][BEAT_W]``                       eight ``Le_dec`` values
``ext_tuser``      in     ``[NTRACKS][EXT_USER_W]``                   ``sol_ext_user_t``
``ext_tlast``      in     ``[NTRACKS]``                               last beat of a verdict
``psel``           in     1                                           APB select
``penable``        in     1                                           APB enable
``pwrite``         in     1                                           APB write
``paddr``          in     ``APB_ADDR_W`` (12)                         byte address
``pprot``          in     3                                           ignored
``pwdata``         in     ``APB_DATA_W`` (32)                         write data
``pstrb``          in     4                                           write byte strobes
``prdata``         out    32                                          read data
``pready``         out    1                                           APB ready, 1 except around reset
``pslverr``        out    1                                           error response
``irq``            out    1                                           level interrupt, active high
=================  =====  ==========================================  ================================================

Packed arrays put index 0 in the lowest bits. In ``adc_data`` lane 0 is the
earliest sample of the clock. Reader ``r`` and track ``t`` occupy slice ``r``
and slice ``t`` of their arrays.

Formatter inputs
----------------

``read_gate``, ``sector_pulse`` and ``adc_data`` are registered once at the
top, so the gate and the pulse enter the sample stream as markers together
with the ADC samples of the clock in which they were sampled. Their timing
rules are those of the specification (sector format and formatter timing). A
sector pulse starts a sector and, at the same time, selects the setting bank
for it (see `Setting banks`_).

A sector pulse starts a sector only when ``read_gate`` is high in the same
clock, which the formatter rules ensure. A pulse sampled while the gate is low
is ignored everywhere: it gets no tag, makes no start marker and switches no
setting bank. A read-gate fall and a sector pulse sampled in the same clock
therefore produce only the fall marker, which belongs to the sector before
the pulse.

LLR stream
----------

Each track has an AXI4-Stream master that carries one message per sector and
round. TDATA holds eight LLRs of ``LLR_W`` bits, two's complement, saturated
to ``±(2^(LLR_W-1) - 1)``. Position ``8 * b + i`` of the sector is in bits
``[LLR_W * i + LLR_W - 1 : LLR_W * i]`` of beat ``b``. A data message has
``N / 8`` beats, where ``N`` is the sector's ``SECTOR_BITS``, and TLAST is set
on its last beat only. TUSER is the same on every beat of a message.

=============  ======  ==============  ==============================================
Field          Width   Bits            Meaning
=============  ======  ==============  ==============================================
``tag``        8       ``[7:0]``       sector tag
``round``      3       ``[10:8]``      0 on the fly, 1 and up for retry rounds
``cut``        1       ``[11]``        the sector's iteration budget was cut
``aborted``    1       ``[12]``        one-beat abort message
``sync_fail``  1       ``[13]``        one-beat sync-fail message
``overrun``    1       ``[14]``        one-beat overrun message
``missing``    1       ``[15]``        a reader missed its sync mark
``count``      8       ``[23:16]``     sectors accounted for by this message
=============  ======  ==============  ==============================================

``count`` is 1 for every data message and for a one-beat message that stands
for a single sector.

The master holds TVALID, TDATA, TUSER and TLAST stable from the clock in which
it raises TVALID until TREADY is sampled high. A beat is transferred in every
clock in which TVALID and TREADY are both high, so with TREADY held high a
message leaves at one beat per clock once it has started.

One-beat messages
~~~~~~~~~~~~~~~~~

A sector that is aborted by a read-gate fall, fails sync or arrives when no
slot is free (overrun) produces no LLRs. It leaves as a single beat with TDATA
all zeros, TLAST set, round 0 and its own flag (``aborted``, ``sync_fail`` or
``overrun``) set. One-beat messages wait in a short queue of their own. When
that queue is full, further one-beat sectors merge into its youngest entry as
long as their tags follow it. A merged message carries the tag of its first
sector, ``count`` set to the number of sectors it stands for (at most 255) and
the OR of their flags.

Tags and order
~~~~~~~~~~~~~~

The first sector after reset gets tag 0, and each further sector pulse with the
read gate high takes the next tag modulo 256. On every track the messages of round 0, together with
the one-beat messages, cover the tags in increasing order, each tag exactly
once. A retry round ``r + 1`` of a sector leaves after its round ``r`` and may
come between any later messages. Every track carries the same messages in the
same order, with the same TUSER, but the tracks run independently under their
own TREADY.

Verdict stream
--------------

Each track has an AXI4-Stream slave for the decoder's verdicts. TDATA holds
eight ``Le_dec`` values in the LLR layout above. TUSER is laid out as follows.

==========  ======  ============  ==========================================
Field       Width   Bits          Meaning
==========  ======  ============  ==========================================
``tag``     8       ``[7:0]``     tag of the message being answered
``round``   3       ``[10:8]``    round of the message being answered
``pass``    1       ``[11]``      the decoder's syndrome check passed
==========  ======  ============  ==========================================

A pass verdict can be one beat long. A fail verdict must carry the whole
sector, ``N / 8`` beats, because its values become a-priori input for the next
round. TUSER must be the same on every beat of a verdict. The block takes tag
and round from the first beat and ``pass`` from the beat with TLAST.

With ``RETRY_ENABLE`` set, the decoder must return one verdict per data message
and track, in the order the messages were sent on that track, and it may send
a verdict as soon as the last beat of the message has been accepted. A verdict
whose tag and round match a sector that is being sent or waits for its
verdicts is taken. Any other verdict, including one for a sector that was cut
and released or one for a sector released from WAIT under pressure (see the
scheduler specification, Pressure and cut), is consumed, counted in
``VERDICTS`` and raises ``MISMATCH``.
With ``RETRY_ENABLE`` clear, verdicts are optional, and any that arrive are
consumed and counted without raising ``MISMATCH``. One-beat messages get no
verdict.

The verdict stream and the LLR stream of a track run independently. A verdict
can arrive while a later message is still being sent on the same track, or
while other tracks are still sending the message it answers, and in both cases
it is taken at once and its values are written for the next round. A verdict
that arrives before the last beat of its own message has been accepted on that
track breaks the rule above. Its values are then not written, although the
scheduler may still count it as the verdict of that message.

When every verdict of a sector's round has arrived and one of them failed, the
sector runs a retry round and is sent again with ``round`` increased by one,
unless its retry budget (``RETRY_PASSES``) is spent. The scheduler section
gives the budget of each round.

TREADY rises at the first clock edge after reset and then stays high, so the
verdict stream never applies backpressure.

Reset
-----

While ``rst_n`` is low, ``llr_tvalid``, ``ext_tready``, ``pready``,
``pslverr`` and ``irq`` are low. No port accepts a transfer in reset. Reset is
asynchronous at assertion and must be released synchronously to ``clk``.

A reset clears every control state of the block: the sample path pipelines,
the sector queue, every slot, every message in flight (a partly sent message
is not resumed), the statistics queue, the counters and the interrupt status.
The LLR and verdict streams share ``rst_n`` with the decoder, as AXI4-Stream
has one reset for both ends of a stream. A reset therefore also ends a message
that the decoder has partly received and drops every verdict that it still
owes.
Every register returns to its reset value, both setting banks hold the reset
values of the shadow set and bank 0 is active. The sector buffer contents are
not cleared, but they are not read before they are written again. The first
clock edge at which ``rst_n`` is high is the first clock of operation, and a
sector pulse sampled there is taken. ``pready`` and ``ext_tready`` rise at
that edge, so an APB access in its access phase at that edge is extended by
one wait state, and the first verdict beat can be taken at the following edge.
An APB access that starts in reset is held the same way and completes after
reset as an ordinary access, so a write issued during reset takes effect once
reset ends. So is an access whose setup phase began before reset, whether
reset is asserted in its setup or its access phase. For every held access the
first clock edge at which ``rst_n`` is high ends the setup phase. A write in it
therefore takes effect once reset ends, and a read in it returns the value
that the register holds at that edge, which is its reset value (0 for a
counter, a statistics word or the interrupt status). The value from before
reset is never returned, and a held read of ``STAT_SIG`` pops nothing, because
the statistics queue is empty.

The ADC input register is cleared in reset like the formatter inputs, so no
ADC block is taken while the block is in reset. The first ADC block that
enters the front end is the one sampled at the first clock edge at which
``rst_n`` is high, and the block before it reads as zero.

APB4
----

The offsets and fields below are also given for software in ``sw/sol_regs.h``.
Out of reset the APB slave has no wait states, and ``pready`` stays 1.
``pprot`` is ignored, and so are ``paddr[1:0]``. A write changes the register
at the end of its access phase (``psel``, ``penable`` and ``pwrite`` high).
Only the byte lanes whose ``pstrb`` bit is set are written. A read returns in
``prdata`` the value that the register held at the clock edge that ends the
setup phase, before any update made at that edge, and ``prdata`` is 0 outside an access phase. An access to an
address that is not in the map below, including a register of a reader or
track that the build does not have, completes with ``pslverr`` high. Such a
write changes nothing and such a read returns 0. A write to a read-only
register is ignored and does not set ``pslverr``. Reserved bits read as 0.

Status and control registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========  ===================  ======  ===========  =========================================
Offset       Register             Access  Reset        Fields
===========  ===================  ======  ===========  =========================================
``0x000``    ``ID``               RO      0x534F0100   ``[31:16]`` block code 0x534F, ``[15:8]``
                                                       major version 1, ``[7:0]`` minor version 0
``0x004``    ``CONFIG``           RO      build        ``[3:0]`` READERS, ``[7:4]`` TRACKS,
                                                       ``[11:8]`` ISI_MEM, ``[15:12]`` WINDOWS,
                                                       ``[19:16]`` LLR_W
``0x008``    ``SECTOR_MAX``       RO      build        ``[31:0]`` MAX_SECTOR_BITS
``0x010``    ``ARM``              RW      0            ``[0]`` ARM, ``[8]`` BANK (read only,
                                                       the bank of the latest sector pulse)
``0x020``    ``IRQ_STATUS``       W1C     0            interrupt status, see below
``0x024``    ``IRQ_ENABLE``       RW      0            one enable per status bit
``0x030``    ``SECTORS``          RO      0            sectors done
``0x034``    ``OVERRUNS``         RO      0            overrun sectors
``0x038``    ``VERDICTS``         RO      0            verdict messages consumed, all tracks
``0x03C``    ``STAT_DROPS``       RO      0            records lost to a full statistics queue
``0x040``    ``STAT_LEVEL``       RO      0            ``[2:0]`` records in the statistics queue
``0x044``    ``STAT_INFO``        RO      0            ``[7:0]`` tag, ``[15:8]`` flags,
                                                       ``[19:16]`` passes used
``0x048``    ``STAT_ERASURES``    RO      0            ``[15:0]`` erased positions
``0x04C``    ``STAT_SKEW``        RO      0            ``[8r+7:8r]`` skew of reader ``r``
``0x050``    ``STAT_ERR``         RO      0            ``[31:0]`` error energy
``0x054``    ``STAT_SIG``         RO      0            ``[31:0]`` signal energy, read pops
===========  ===================  ======  ===========  =========================================

The four counters are 32 bits wide and wrap. ``VERDICTS`` grows by the number
of tracks that consume a verdict in the clock, which can be more than one.

Interrupts
~~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS AND IRQ_ENABLE`` is set. It is
formed from the register outputs, so it follows them in the same clock.

=====  ==============  ======  ==================================================
Bit    Name            Kind    Set when
=====  ==============  ======  ==================================================
0      ``DONE``        W1C     a sector is done (its statistics record is pushed)
1      ``STAT``        level   the statistics queue is not empty
2      ``OVERRUN``     W1C     a sector arrives with no free slot
3      ``SYNC_FAIL``   W1C     no reader found a sector's sync mark
4      ``ABORT``       W1C     a read-gate fall aborts a sector
5      ``CUT``         W1C     a sector's iteration budget is cut
6      ``MISMATCH``    W1C     a verdict does not match the expected message
=====  ==============  ======  ==================================================

Writing 1 to a W1C bit clears it, and writing 0 leaves it. If the event that
sets a bit occurs in the same clock as a write that clears it, the bit stays
set. ``STAT`` follows the queue and ignores writes.

Statistics queue
~~~~~~~~~~~~~~~~

The scheduler pushes one record for every sector when it is done, whether it
was sent, aborted, failed sync or overran. The queue holds four records.
``STAT_INFO`` to ``STAT_SIG`` show the oldest record, and all of them read as 0
while the queue is empty. Reading ``STAT_SIG`` pops the oldest record at the
end of the read's access phase, unless the queue was empty at the end of the
setup phase, and a read of the other words pops nothing.
Read ``STAT_INFO``, ``STAT_ERASURES``, ``STAT_SKEW`` and ``STAT_ERR`` first, then
``STAT_SIG``.

A push into a queue that holds four records at the start of the clock is
dropped and counted in ``STAT_DROPS``, even when a pop happens in the same
clock. A push and a pop in the same clock on a queue that is not full both take
effect. Pushes are also counted in ``SECTORS`` and set ``DONE`` when they are
dropped.

=====  ===============  ========================================================
Bit    Flag             Meaning
=====  ===============  ========================================================
0      ``cut``          budget cut
1      ``aborted``      aborted by a read-gate fall
2      ``sync_fail``    no sync mark found
3      ``overrun``      no free slot
4      ``missing``      a reader was declared missing
5      ``skew_fix``     a reader was read from the reference position and its
                        stored skew, not from its own mark
6      ``no_estimate``  a reader's acquisition gave no frequency estimate
=====  ===============  ========================================================

Flag bit 7 reads as 0. Skews are signed, in bits, relative to reader 0,
and the bytes of readers the build does not have read as 0. Passes, erasures
and energies are those of the scheduler section, where the energies and
erasures are summed over the tracks. The energies
give the SNR estimate as ``10 log10(STAT_SIG / STAT_ERR)``.

Shadow set
~~~~~~~~~~

The shadow registers hold the settings for the next sector that is armed.
They are read back as written. Each field goes to the ``sol_set_t`` field of
the same name, whose meaning and scale are given in the section of the unit
that uses it. Set ``TA_HANGOVER`` and the timing loop's shifts for the rate of
the zone, from the table in the front end's section on erasure flags and from
the timing recovery's section on the timing error detector and loop filter.

===========  ===================  ===========  ===================================================
Offset       Register             Reset        Fields
===========  ===================  ===========  ===================================================
``0x100``    ``FE_GAIN``          0x00080400   ``[11:0]`` GAIN, ``[19:16]`` GAIN_SHIFT,
                                               ``[24]`` GAIN_FREEZE
``0x104``    ``FE_BASELINE``      0x00080000   ``[7:0]`` BASELINE, ``[19:16]`` BASELINE_SHIFT,
                                               ``[24]`` BASELINE_FREEZE
``0x108``    ``FE_ASYM``          0x00000000   ``[7:0]`` ASYM, ``[23:16]`` PREAMBLE_LEVEL
``0x10C``    ``FE_TA``            0x001000C8   ``[9:0]`` TA_THRESHOLD, ``[25:16]`` TA_HANGOVER,
                                               ``[31]`` TA_ENABLE
``0x120``    ``ITR_STEP``         0x00011111   ``[17:0]`` STEP
``0x124``    ``ITR_NOMINAL``      0x00102010   ``[7:0]`` NOMINAL0, ``[15:8]`` NOMINAL1,
                                               ``[23:16]`` NOMINAL2
``0x128``    ``ITR_LOOP``         0x01000505   ``[3:0]`` KP_SHIFT, ``[11:8]`` KI_SHIFT,
                                               ``[16]`` LOOP_FREEZE, ``[24]`` ACQ_ENABLE
``0x12C``    ``ITR_PREAMBLE``     0x00000405   ``[3:0]`` KP_PRE_SHIFT, ``[11:8]`` KI_PRE_SHIFT
``0x130``    ``ITR_SOURCE``       layout       ``[2r+1:2r]`` SOURCE of reader ``r``
``0x140``    ``SYNC_PATTERN``     0x0000069D   ``[15:0]`` PATTERN
``0x144``    ``SYNC_THRESHOLD``   0x00000002   ``[1:0]`` THRESHOLD
``0x148``    ``SYNC_WINDOW``      0x01000080   ``[9:0]`` OPEN, ``[25:16]`` WINDOW
``0x160``    ``DET_SECTOR``       0x00000800   ``[15:0]`` SECTOR_BITS
``0x164``    ``DET_LLR``          0x00000010   ``[7:0]`` LLR_SCALE
``0x168``    ``DET_PASSES``       0x00020802   ``[3:0]`` OTF_PASSES, ``[11:8]`` RETRY_PASSES,
                                               ``[19:16]`` RETRY_ROUND, ``[24]`` RETRY_ENABLE
===========  ===================  ===========  ===================================================

Each track ``t`` has a block of registers at ``T = 0x400 + 0x200 * t``. Reader
``r`` runs from 0 to READERS - 1, tap ``k`` of the equalizer from 0 to 9, target
coefficient ``m`` from 0 to ISI_MEM - 1 (``m = 0`` is ``g1``), neighbour ``n``
from 0 to 1 and ITI tap ``k`` from 0 to 4.

============================  ==================  ==========  =============================================
Offset                        Register            Reset       Fields
============================  ==================  ==========  =============================================
``T + 0x40 r + 4 k``          ``EQ_TAP(r, k)``    see below   ``[9:0]`` taps[r][k]
``T + 0x100 + 4 m``           ``EQ_TARGET(m)``    see below   ``[7:0]`` target[m]
``T + 0x120``                 ``EQ_CTRL``         0x00000808  ``[3:0]`` TAP_SHIFT, ``[11:8]`` TARGET_SHIFT,
                                                              ``[16]`` TAP_FREEZE, ``[17]`` TARGET_FREEZE
``T + 0x124``                 ``EQ_READERS``      layout      ``[r]`` reader ``r`` carries the track
``T + 0x140 + 0x20 n + 4 k``  ``ITI_TAP(n, k)``   0           ``[7:0]`` taps[n][k]
``T + 0x180``                 ``ITI_CTRL``        0x0000000A  ``[3:0]`` SHIFT, ``[16]`` FREEZE, ``[24]`` LOAD
============================  ==================  ==========  =============================================

``EQ_TAP(r, k)`` resets to 0 except the centre tap ``k = 4`` of the reader
nearest the track's centre in the build's reader layout (the lower one on a
tie), which resets to 0x100 (1.0). ``EQ_TARGET(0)``
resets to 0x20 (1.0), ``EQ_TARGET(1)`` to 0x10 (0.5) and the others to 0, so
the default target is ``1 + D + 0.5 D^2``.

The reset values marked "layout" come from the build's reader layout (see
the specification, Reader layout). ``SOURCE`` of reader ``r`` is ``r`` for a
reader that runs its own timing loop and the number of the lead reader for a
follower. Bit ``r`` of ``EQ_READERS`` lets the erasure flags of reader ``r``
mark the track.

Each track also has read-only registers that show the equalizer's result.

============================  =====================  ======  ==========================================
Offset                        Register               Reset   Fields
============================  =====================  ======  ==========================================
``T + 0x110 + 4 m``           ``EQ_TARGET_LAST(m)``  0       ``[7:0]`` target[m] of the last sector that
                                                             left the equalizer, as adapted
============================  =====================  ======  ==========================================

Stored skews
~~~~~~~~~~~~

The sync unit keeps one stored skew per reader, in bits relative to reader 0,
with a valid bit (see the specification of ``sol_sync``, Stored skews and the
reference). These registers are not part of the shadow set or the banks and
act at once.

===========  ===================  ======  =====  =============================================
Offset       Register             Access  Reset  Fields
===========  ===================  ======  =====  =============================================
``0x14C``    ``SYNC_SKEW_CLEAR``  WO      0      ``[0]`` write 1 to clear every valid bit,
                                                 reads as 0
``0x150``    ``SYNC_SKEW``        RW      0      ``[8r+7:8r]`` stored skew of reader ``r``,
                                                 signed
``0x154``    ``SYNC_SKEW_VALID``  RO      0      ``[r]`` valid bit of reader ``r``
===========  ===================  ======  =====  =============================================

Writing 1 to bit 0 of ``SYNC_SKEW_CLEAR`` clears the valid bits at the end of
the clock after the access. Do this after a seek or a zone change, so the next
sector measures the skews afresh.

A read of ``SYNC_SKEW`` returns the stored skews as they are, with 0 in byte 0
and in the bytes of readers the build does not have. A write of ``SYNC_SKEW``
sets the stored skew of every reader from 1 to READERS - 1 to its byte at the
end of the access and sets every valid bit, and byte 0 is ignored. If a sector
stores its skews at the same clock edge, the write wins. A byte whose
``pstrb`` bit is clear is written with the value that the register held at
the end of the setup phase. You can read ``SYNC_SKEW`` before a seek and write it back
after the seek to restore the skews of a zone, or write the head's known
skews after reset, so that a reader that misses its mark in the first sector
is still placed right.

Setting banks
~~~~~~~~~~~~~

The units run from two banks of settings, and the bank of each sector is
chosen at its sector pulse. Writing 1 to ``ARM`` arms the shadow set, and
writing 0 disarms it. The registered sector pulse copies an armed shadow set
into the bank that is not active, makes that bank active, tags the start marker
with it and clears ``ARM``, all in one clock. A pulse while ``ARM`` is clear
copies nothing and tags the marker with the active bank. Each unit switches
to the tagged bank when the start marker reaches it, and the detection
settings, canceller settings and adapted target of a sector are captured into
its slot at its last bit, so you can write the shadow set for the next sector
as soon as ``ARM`` reads 0.

The copy takes place at the clock edge after the one that samples
``sector_pulse`` high, and it uses the shadow registers and ``ARM`` as they
stand before that edge. When an APB write completes at that same edge, the
following holds.

* A write to a shadow register is not part of the copy. It lands in the shadow
  set and will go out with the next armed pulse.
* A write of 1 to ``ARM`` while it is clear arms the shadow set for the next
  pulse, and this pulse copies nothing.
* A write of 1 to ``ARM`` while it is set makes this pulse copy the shadow set
  and leaves ``ARM`` set, so the next pulse copies it again.
* A write of 0 to ``ARM`` while it is set does not stop this copy.

Every setting that a sector uses after its last bit is held in its slot, so
its on-the-fly and retry passes run from the bank it was filled from however
many later sectors you arm meanwhile.

Writing the shadow set while ``ARM`` is set is allowed, and the pulse copies
whatever the registers hold at that time. To change only some settings, you
write those registers and set ``ARM``, because the copy always takes the whole
shadow set.
