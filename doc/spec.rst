Solingen-TDMR specification
===========================

Solingen-TDMR detects up to three adjacent tracks read by a head with two to
four readers. Each reader's samples are corrected, retimed to the bit rate and
aligned with the other readers. A two-dimensional equalizer per track combines
the readers into equalized samples, which are written into a sector buffer. A
pass engine then detects the buffered sector, iterating between a row detector
per track and a column stage across tracks, and the LLRs leave on one
AXI4-Stream per track in sector order.

This document binds the RTL, the reference models and the tests. The shared
rules are given here. The arithmetic of each unit is given in its own section
under ``doc/spec/``, exactly enough that a bit-exact model can be written from
the text alone. The ports, stream formats and registers seen from outside are
in ``doc/interface.rst``.

.. toctree::

   spec/fe
   spec/itr
   spec/itr_trellis
   spec/sync
   spec/eq2d
   spec/sbuf
   spec/row
   spec/iti
   spec/col
   spec/itc
   spec/llr
   spec/regs

Block structure
---------------

::

   per reader (READERS)                                   per track (TRACKS)
   ADC x4 -> sol_fe -> sol_itr -> sol_sync -----------> sol_eq2d -> sol_sbuf write port
               ^ loop error |     (mark, skew, deskew)               | row port
               +------------+                                         v
                                       sol_iti -> sol_row lanes -> sol_col -> write-back
                                                output port -> sol_llr (LLR out, verdict in)
   sol_itc  slots, passes, send queue, cuts, aborts     sol_regs  APB4, banks, IRQ, statistics

The block has one clock (400 MHz) and one active-low asynchronous reset
(``rst_n``). Every port is synchronous to the clock, so there is no clock
domain crossing inside the block. The sample path from the ADC ports to the
sector buffer never stalls. Everything behind the sector buffer can stall, and
only ``sol_itc`` decides how much detection work a sector gets.

Build configuration
-------------------

One configuration struct, ``sol_cfg_t`` in ``rtl/sol_pkg.sv``, carries the build
parameters. A build is selected with the ``SOL_*`` macros, which the Makefile
sets from its ``CFG`` variable.

=================  =========  =======  ==========================================
Field              Range      Default  Meaning
=================  =========  =======  ==========================================
READERS            2 to 4     3        reader sample streams
TRACKS             1 to 3     3        detected tracks (1 removes sol_iti, sol_col)
ISI_MEM            2 to 4     4        GPR target memory, 2^ISI_MEM trellis states
WINDOWS            2 to 8     8        parallel lanes per track in a pass
LLR_W              5 to 7     6        LLR width on the streams and in the buffer
MAX_SECTOR_BITS    fixed      36864    largest sector, in data bits
=================  =========  =======  ==========================================

A build must have at least as many readers as tracks. ``sol_top`` refuses a
build with TRACKS above READERS at elaboration, with a message that gives this
rule. ``make lint`` checks that Verilator, slang and the synthesis elaboration
refuse READERS 2 with TRACKS 3 and print the rule.

The rule exists because this design can't decode two readers over three
tracks. After any READERS-input equalizer the middle track's interference is
larger than its signal, and the row-column iteration does not converge on it,
in both models and with every setting. In that build ``make test-top`` gave
572, 846 and 249 wrong bits in 2,048 on tracks 0 to 2, and ``make accuracy
ACCURACY_ARGS=--layouts`` gave 976, 4,190 and 923 in 10,240 at 30 dB with
ideal timing. A column stage that keeps the middle track out of the first pass
was tried in the double-precision chain at 30 dB and ideal timing, and it
still left 137 wrong bits in 10,240 on that track after eight passes. That
study has no make target and is not kept. A joint detector over the three
tracks and both readers would be needed, and it is not part of this design.

Every value of every parameter is still built, linted and tested. The READERS 2
build of ``make lint`` and ``make elab`` has TRACKS 2, and the top-level suite
runs READERS 2 with TRACKS 2 (``readers_2``) and with TRACKS 1
(``readers_2_tracks_1``).

Number conventions
------------------

Every value is a two's complement integer unless it is called unsigned. The
following operators are used in every unit section.

``x >> s``
   Arithmetic shift right, which rounds toward minus infinity.

``rnd(x, s)``
   ``(x + 2^(s-1)) >> s`` for ``s > 0`` and ``x`` for ``s = 0``, so halves round
   up.

``sat(x, W)``
   ``x`` clamped to ``[-2^(W-1), 2^(W-1) - 1]``.

``satl(x, W)``
   ``x`` clamped to ``[-(2^(W-1) - 1), 2^(W-1) - 1]``. Every LLR is saturated
   this way, so its negation always fits.

Bits and symbols
   A data bit ``b`` is 0 or 1 and its symbol is ``a = 2b - 1``. An LLR is
   ``ln P(b=1) / P(b=0)`` in the scale of its unit, so a positive LLR favours
   1. The hard decision of an LLR ``L`` is 1 when ``L > 0`` and 0 otherwise.

Sector format and formatter timing
----------------------------------

On the medium a sector holds a 2T preamble (``1100`` repeated), a sync mark of
``SYNC_W`` = 16 bits sent most significant bit first, ``N`` data bits and a 2T
postamble. The tracks of a head are written with aligned sectors. Reader ``r``
sees each bit ``skew_r`` bit times after the earliest reader, and the spread
of the skews (latest minus earliest) is at most 64 bits.

The formatter drives one read gate and one sector pulse for the whole block.
Because readers lag each other by up to 64 bits, the formatter times both for
the whole head, as follows.

* The sector pulse is a single clock. It is asserted when the latest reader is
  inside the preamble, at least 208 preamble bits before that reader's sync
  mark. The earliest reader is then at most 64 bits further on, so its mark
  comes at least 144 bits after the pulse, which is after acquisition and after
  the sync search opens (128 bits by default). The default preamble is 256
  bits. Because the pulse is a whole clock, the preamble must be long enough
  that a clock falls inside it at least 208 bits before the mark. At a rate
  ratio up to 0.94 a 216-bit preamble always leaves one.
* The read gate rises before or with the sector pulse. It must not fall before
  the latest reader has passed the last data bit by 16 bits, so the postamble
  is at least 80 bits when measured at the earliest reader.
* The next sector pulse follows the same rule, so back-to-back sectors keep the
  gate high and are separated by a postamble and a preamble.

The sector length ``N`` is a register (``det.sector_bits``). It must be a
multiple of 32 and lie between ``32 * ((WINDOWS - 1)^2 + 1)`` and
``MAX_SECTOR_BITS``. Other values are undefined.

Reader layout
-------------

The head is built for the block's reader count, and the readers sit across
the tracks as the table below gives. Positions are in track pitches, with
track ``t`` centred at ``t``. A reader's cross-track sensitivity is a Gaussian
of the width ``sigma`` given, so a reader at distance ``d`` from a track's
centre sees that track with the weight ``exp(-d^2 / (2 sigma^2))``. A reader
carries a track when that weight is at least 0.1, and every detected track is
carried with a weight of at least 0.3 by one reader. The channel generator
places its readers this way, and the reset values of ``EQ_TAP``,
``EQ_READERS`` and ``ITR_SOURCE`` follow from it.

=======  ======  ==========================  =====  ===================  ========================
Readers  Tracks  Positions                   sigma  Tracks carried       Timing source
=======  ======  ==========================  =====  ===================  ========================
2        1       -0.15, 0.15                 0.35   0 by every reader    own loops
3        1       -0.15, 0, 0.15              0.35   0 by every reader    own loops
4        1       -0.15, -0.05, 0.05, 0.15    0.35   0 by every reader    own loops
2        2       0, 1                        0.35   0; 1                 own loops
3        2       0, 0.5, 1                   0.35   0; 0, 1; 1           reader 1 follows 0
4        2       0, 1/3, 2/3, 1              0.35   0; 0, 1; 0, 1; 1     1 follows 0, 2 follows 3
3        3       0, 1, 2                     0.35   0; 1; 2              own loops
4        3       0, 2/3, 4/3, 2              0.35   0; 0, 1; 1, 2; 2     1 follows 0, 2 follows 3
=======  ======  ==========================  =====  ===================  ========================

A reader between two tracks sees both, so its tentative decisions can't be
trusted to steer its own timing loop. All readers ride on one slider and share
its frequency and phase drift, so such a reader follows a lead reader that sits
over a track: it takes the leader's loop corrections on its own NCO from its
own acquired phase (see the timing recovery). The timing source of every reader
is a per-sector setting, so firmware can change the layout's defaults.

Markers and setting banks
-------------------------

The sector pulse and a falling read gate act at the ADC ports while up to about
150 bits of the previous sector are still in the pipeline. Both therefore enter
the sample stream as markers that travel with the samples (``sol_marker_t``):
``start`` for the pulse and ``fall`` for the gate. A pulse counts only while
the read gate is high, so a pulse in the clock in which the gate falls is
ignored and only the fall marker is made.

The per-sector settings (``sol_set_t``) are double-banked. ``sol_regs`` copies
an armed shadow set into the next bank at the sector pulse and tags the start
marker with that bank's index. Each stage switches to the tagged bank when the
start marker passes its input. A sector pulse with no armed shadow set tags the
marker with the current bank. The writer captures the detection settings, the
canceller settings and each track's adapted target into the slot descriptor at
the sector's last bit, because the sector is detected while later ones are
being read. Every pass of a sector, retry rounds included, uses these captured
settings and never reads a bank.

A falling read gate aborts a sector only if its marker reaches ``sol_sync``
before every reader has delivered the sector's ``N`` data bits. Otherwise the
tail drains and the sector completes normally.

Sector buffer and segments
--------------------------

Each track has three slots, and each slot holds one sector in three planes:
sample (equalized sample and erasure flag), working (``Le_col`` and ``L_out``)
and decoder (``Le_dec``). A slot belongs to exactly one stage at a time.

A pass cuts the sector into ``WINDOWS`` segments. With ``Nsb = N / 32`` and
``S = ceil(Nsb / WINDOWS)``, segment ``w`` starts at position ``32 * S * w``.
Every segment is ``32 * S`` positions long except the last, which takes the
remainder ``N - 32 * S * (WINDOWS - 1)``. Hardware finds ``S`` by counting, not
by division.

Lane streams
------------

Lane ``w`` of every track receives one entry per clock on the row port, in
lockstep with every other lane of every track. A pass stream is
``32 * (S + 2)`` entries long and has three parts.

==========  ==========================  =========================================
Part        Entries                     Positions
==========  ==========================  =========================================
head        32                          the 32 positions before the segment
segment     32 * S                      the segment, then void entries past a
                                        short last segment
tail        32                          the 32 positions after the segment
==========  ==========================  =========================================

An entry whose position lies outside the sector (the head of lane 0, the tail
of the last lane and the padding of a short last segment) is void. A void entry
carries zeros and takes no part in any recursion or estimate. Every track is
written with the same sync mark directly before its data, so the last
``ISI_MEM`` head positions of lane 0 hold the mark's last bits, which the slot
keeps as its start state. The row lanes start from it, and the column stage and
the canceller take these positions as known symbols (see their sections on soft
symbols).

Working-plane and decoder-plane values on the row port are always those of the
previous pass, including the head and tail entries, and they read as zero in a
sector's first pass. This is the segment boundary rule. Inside its segment a
lane reads each position before it writes it, and outside its segment the
sector buffer supplies values that the neighbour lanes have not yet replaced
(the head) or that it fetched at pass start (the tail). The decoder plane reads
as zero while its valid bit is clear.

The column stage needs the decisions before each segment position to remove
the downtrack ISI, and in a first pass the head's previous-pass values are
zero. The row lanes therefore also return ``Le_row`` for the head, and the
column stage takes the head's LLRs from this pass's row output, as it does for
the segment. Only the tail is taken from the previous pass.

The lane pipeline has fixed delays, given in ``rtl/sol_pkg.sv``.

==============  =======  ======================================================
Constant        Clocks   Meaning
==============  =======  ======================================================
``ITI_LAT``     4        row port entry to the canceller's output for it
``ROW_LAT``     132      row lane input entry to its ``Le_row`` output
``COL_LOOK``    2        positions the column stage waits for look-ahead
``LATE_DELAY``  138      row port entry to its late copy
==============  =======  ======================================================

The row port supplies every lane stream twice. The early copy (``rd``) feeds
the canceller. The late copy (``rd_late``) carries the same entries exactly
``LATE_DELAY`` clocks later and feeds the column stage, which then has the row
output of the entry and of the two entries after it. The column stage writes
``Le_col`` and ``L_out`` back in segment order (``sol_wb_t``), and the sector
buffer writes each valid write-back to the next segment position.

Aligned stream
--------------

``sol_sync`` pops four bits of every reader per clock. For each sector it pops
the 8 bits before the first data bit, the ``N`` data bits and the 8 bits after
them, so ``(N + 16) / 4`` clocks in all, always four bits at a time. ``first``
marks the sector's first clock, ``data`` marks every clock whose four bits are
data bits, and ``last`` marks the clock that holds data bit ``N - 1``. The bits
before and after the data let the equalizer see its look-back and look-ahead
at the sector's edges.

Pass, round and message order
-----------------------------

There is one pass engine. It serves the oldest slot that needs a pass. A
sector's on-the-fly round runs up to ``det.otf_passes`` passes (1 to 8). From
the second pass on, a pass that changed no hard decision on any track ends the
round. Finished rounds join one send queue in completion order, so round 0 of
every sector leaves in tag order. The rules for retry rounds, cuts, aborts and
one-beat messages are in the ``sol_itc`` section. On back-to-back sectors the
budget and the sink stalls must also meet the three rules of its section on
sink stalls at full rate, which include a pass deadline. Otherwise sectors are
cut or overrun.

Unit boundaries
---------------

The units exchange the structs of ``rtl/sol_pkg.sv``. The instance names below
are fixed, so that a testbench can observe a unit boundary by hierarchical
reference.

===============================  ==============================================
Instance in ``sol_top``          Unit
===============================  ==============================================
``g_reader[r].u_fe``             front end of reader ``r``
``g_reader[r].u_itr``            timing recovery of reader ``r``
``u_sync``                       sync and deskew
``g_track[t].u_eq2d``            equalizer of track ``t``
``g_track[t].u_sbuf``            sector buffer of track ``t``
``g_track[t].g_2d.u_iti``        ITI canceller of track ``t`` (TRACKS > 1)
``g_track[t].g_1d.u_pass1d``     lane glue of track ``t`` (TRACKS = 1)
``g_track[t].u_row``             row detector of track ``t``
``g_2d.u_col``                   column stage (TRACKS > 1)
``u_itc``                        scheduler
``g_track[t].u_llr``             streams of track ``t``
``u_regs``                       registers
===============================  ==============================================
