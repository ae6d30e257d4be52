Tentative decision trellis (sol_itr_trellis)
============================================

``sol_itr_trellis`` takes the tentative decisions of one reader's timing
recovery. It runs a four-state trellis over the 3-tap nominal target
``(h0, h1, h2)``, with the two previous symbols as the state, and sends every
bit a fixed ``DELAY`` bits after it entered, together with its decision, the
level that the decisions imply and the error of its sample against that level.
Up to four bits enter and leave per clock. An aided bit, whose symbol is known,
prunes the branches with the other symbol, so on the preamble every survivor
follows the known symbols and the trellis is in the right state when aiding
ends.

Ports and parameters
--------------------

=================  ===  ===============================  ==================================================
Port               Dir  Type                             Meaning
=================  ===  ===============================  ==================================================
``clk``            in   ``logic``                        clock
``rst_n``          in   ``logic``                        asynchronous reset, active low
``count``          in   ``[2:0]``                        bits in this clock (0 to 4), in lanes 0 to count-1
``y``              in   ``[LANES][Y_W]``                 interpolated sample of each bit, signed
``erase``          in   ``[LANES]``                      erasure flag of each bit
``aided``          in   ``[LANES]``                      the symbol of the bit is known
``known``          in   ``[LANES]``                      that symbol (1 for +1)
``side``           in   ``[LANES][SIDE_W]``              carried unchanged with the bit
``tracked``        in   ``logic``                        the loop error of this clock's bits counts
``nominal``        in   ``[NOM_TAPS][GPR_COEF_W]``       ``h0``, ``h1``, ``h2`` (index 0 is ``h0``), signed
``out_count``      out  ``[2:0]``                        bits in this clock
``out_y``          out  ``[LANES][Y_W]``                 ``y`` of each bit sent
``out_dec``        out  ``[LANES]``                      trellis decision (1 for +1)
``out_erase``      out  ``[LANES]``                      ``erase`` of each bit sent
``out_side``       out  ``[LANES][SIDE_W]``              ``side`` of each bit sent
``out_valid_err``  out  ``[LANES]``                      the loop error of the lane is valid
``out_err``        out  ``[LANES][ERR_W]``               loop error, signed
``out_level``      out  ``[LANES][Y_W]``                 level of the decided symbols, signed
=================  ===  ===============================  ==================================================

Every output is a register. Lanes at or above ``count`` are ignored on the
input and carry zeros on the output.

=============  =======  ========================================================
Parameter      Default  Meaning
=============  =======  ========================================================
``CFG``        build    build configuration, not used
``SIDE_W``     4        width of the side information of a bit
``DELAY``      14       decision delay in bits, 8 to 32
=============  =======  ========================================================

Bit stream and delay
--------------------

The bits form one stream, in lane order within a clock and clock after clock.
Let ``E`` be the number of bits that entered before clock ``c``. In clock
``c + 1`` the outputs carry the ``count`` of clock ``c``, and lane ``k`` carries
bit ``E - DELAY + k``. The delay in bits is therefore fixed, and the output rate
equals the input rate. A lane whose bit number is negative (before ``DELAY``
bits have entered after reset) carries zeros, with ``out_dec`` 0.

For a bit ``n`` that is sent, ``out_y``, ``out_erase`` and ``out_side`` are the
bit's own inputs, and ``out_valid_err`` is ``tracked`` of the clock in which
the bit entered, cleared when the bit is erased.

Target levels
-------------

Branches and levels are indexed by ``b = b0 + 2*b1 + 4*b2``, where ``b0`` is
the bit whose sample is compared, ``b1`` the bit before it and ``b2`` the bit
before that. With ``ai = 2*bi - 1``, the level of index ``b`` is

``L[b] = sat(h0*a0 + h1*a1 + h2*a2, Y_W)``

and its energy is ``Q[b] = L[b]^2`` (unsigned, 15 bits). The unit computes the
eight levels from ``nominal`` into a register and squares them in the next
clock, so in clock ``c`` it uses ``L`` and ``Q`` of the ``nominal`` of clock
``c - 2``, for the branch metrics and for the levels that it sends alike. After
reset both tables are 0 for two clocks.

Branch metrics
--------------

In the clock in which a bit enters, each of its eight branches gets the metric

===========  ====================================================================  ===========
Value        Definition                                                            Width
===========  ====================================================================  ===========
``t``        ``Q[b] - 2*y*L[b] + 16384``                                           0 to 65,280
``ch``       ``t >> 6``, or 0 when the bit is erased                               10, u
``bm[b]``    ``ch + 2048`` when the bit is aided and ``b0`` is not ``known``,      12, u
             ``ch`` otherwise
===========  ====================================================================  ===========

``t`` is ``(y - L[b])^2 - y^2 + 16384``. The term ``y^2`` is the same for all
eight branches of a bit, so before the shift the branch differences equal those
of the squared distance, and the decisions are those of a squared-distance
trellis up to the rounding of the shift. Dropping ``y^2`` lets the products
``y*L[b]`` and the constant ``Q[b]`` share one multiplier tree, and the offset
keeps ``t`` positive, because ``(y - L)^2 - y^2 >= -y^2 >= -16384``. The
metrics of the bit and ``count`` are registered, and the trellis uses them in
the next clock.

Add-compare-select
------------------

The state after bit ``n`` is ``s = b0 + 2*b1`` with ``b0`` the bit ``n`` and
``b1`` the bit ``n - 1``. Each state has a path metric ``M[s]`` (unsigned,
15 bits, modulo ``2^15``) and a register exchange ``P[s]`` of ``DELAY`` bits, in
which bit 0 is the newest decision. After reset every ``M`` and ``P`` is 0.

In each clock the unit applies the bits registered in the clock before, one
after the other in lane order. For one bit and every state ``s``:

1. The two predecessors are ``p(x) = (s >> 1) + 2*x`` for ``x`` 0 and 1, with
   branch index ``s + 4*x``.
2. ``C(x) = (M[p(x)] + bm[s + 4*x]) mod 2^15``.
3. ``d = (C(0) - C(1)) mod 2^15``. The unit takes ``x = 1`` when ``d`` is
   between 1 and ``2^14 - 1`` (``C(1)`` is smaller), and ``x = 0`` otherwise,
   also on a tie.
4. The new ``M[s]`` is ``C(x)``, and the new ``P[s]`` is ``P[p(x)]`` shifted up
   by one bit, with ``b0`` of ``s`` in bit 0 and the oldest bit dropped.

All four states are updated from the values before the bit. The four bits of a
clock form the single-cycle loop of the unit.

The metrics are never normalized. A branch metric is at most 3,068 and a
state can be reached from every state in two bits, so two metrics never differ
by more than 6,136, and the two candidates of a state by less than ``2^14``.
The wrapped difference therefore gives the right order. An assertion checks
the bound of 6,136 on every state against state 0 in every clock.

The penalty of 2,048 exceeds twice the largest channel metric of 1,020. A path
that takes the wrong symbol at an aided bit therefore loses against the right
path into the same state two bits later, and every survivor agrees with the
known symbols. Note that an aided bit with the wrong ``known`` symbol forces the
survivors to that symbol, which is how the unit test forces the trellis off
the data.

Decisions
---------

At the start of clock ``c`` the register exchange holds the bits that entered
up to clock ``c - 2``, because the branch metrics take one clock. The decisions
sent at the end of clock ``c`` come from the best state, which is the state with
the smallest ``M`` by wrapped difference, the lowest index on a tie. The best
state is found from the registered metrics, so it costs one compare and no
pipeline stage. The decision of lane ``k`` is

``dec = P[best]`` bit ``DELAY - 1 - k - count1``

where ``count1`` is the ``count`` of clock ``c - 1``. The depth in the trellis
of a sent bit thus lies between ``DELAY - 8`` and ``DELAY - 1``. At four bits
per clock it is ``DELAY - 5`` in lane 0 and ``DELAY - 8`` in lane 3, and the
loss of the shortest depth sets the choice of ``DELAY`` below.

Levels and loop error
---------------------

The unit keeps the last two decisions it sent, ``d1`` the latest and ``d2`` the
one before (0 after reset, and a lane that carries zeros before the fill counts
as a decision of 0). For each sent bit, in lane order,

* ``out_level = L[dec + 2*d1 + 4*d2]``, which is
  ``sat(h0*a[n] + h1*a[n-1] + h2*a[n-2], Y_W)`` over the sent decisions,
* ``out_err = sat(y - out_level, ERR_W)``,

and then ``d2`` becomes ``d1`` and ``d1`` becomes ``dec``. ``L`` is the table of the clock in which the
bit is sent.

Use in the timing recovery
--------------------------

Each ``sol_itr`` holds one instance, ``u_trellis``, with ``SIDE_W`` 3 and
``DELAY`` 14 (``DECISION_DELAY``). It takes the bits at the interpolator
output, and its outputs form ``out`` and ``loop_err``.

==============  ===========================================================================
Input           Driven with
==============  ===========================================================================
``count``       ``count`` of the block
``y``           interpolated sample of each bit
``erase``       erasure flag of each bit
``aided``       the bit is aided (see Acquisition in the timing recovery)
``known``       preamble symbol of the bit itself, ``P(n + o)``, for every bit
``side``        ``{aided, fall, start}`` of each bit, with bit 0 the start marker
``tracked``     the block is tracked
``nominal``     nominal target of the block's bank
==============  ===========================================================================

The trellis runs in every clock from reset on, with a ``count`` of 0 while
the interpolator pipeline fills. The bits of block ``c`` reach it in clock
``c + 6``, so even the bits of block 0 meet level tables loaded from the
nominal target of bank 0.

``out.count``, ``out.y``, ``out.dec``, ``out.erase`` and the three fields of
``loop_err`` are the unit's outputs. ``out.start`` and ``out.fall`` are bits 0
and 1 of ``out_side``. ``out.bank`` is the bank of the block, registered beside
the unit, so it stays with the clock and not with the bits.

In clock ``c + 7`` the outputs carry as many bits as block ``c`` produced,
and lane ``k`` holds bit ``E - 14 + k``, where ``E`` is the number of bits
before the first bit of block ``c``. The stream therefore runs 14 bits behind
the NCO, and the timing loop sees the error of every tracked bit that much
later.

A start or fall marker rides with the bit it was set on, which is the first
bit of its block, or of the next block that has a bit. It leaves the unit 14
bits later on the lane that this bit then takes, which need not be lane 0. The
bit that carries a start marker is thus the first bit of the marker's block.
Because the marker keeps its bit,
a fall marker keeps its distance to the last bits of the sector, and the bank
of a start marker's clock is already the new bank.

The Mueller-Muller detector counts the ``z`` of an output lane only if the bit
of that lane was not aided (bit 2 of ``out_side`` clear), in addition to the
other conditions of the detector. An aided bit has already given its ``z`` to
the aided detector when it entered the unit, so each bit counts once.

Decision delay
--------------

Each bit of ``DELAY`` adds to the latency of the timing loop, so ``DELAY`` is
the shortest delay whose loss against a long traceback is small at the SNR of a
bit error rate of 1e-3. The unit test measures it on one million random bits
through the target (16, 32, 16) with Gaussian noise of 9.3 LSB and 3 or 4 bits
per clock (4 in three clocks of four), the rate at 0.94 bits per sample. The
reference is a trellis with exact squared distances that decides from the best
state 48 bits back. Results of ``make unit-trellis``:

==================  ==============  ======================  =======================
Decisions           Wrong           Against the reference   Longest error event
==================  ==============  ======================  =======================
reference           831             1.00                    8 bits
``DELAY`` 8         11,959          14.4                    17 bits
``DELAY`` 10        2,590           3.12                    12 bits
``DELAY`` 12        1,324           1.59                    10 bits
``DELAY`` 13        1,066           1.28                    9 bits
``DELAY`` 14        937             1.13                    7 bits
``DELAY`` 16        867             1.04                    8 bits
slicer rule         11,493          13.8                    19 bits
==================  ==============  ======================  =======================

``DELAY`` 14 is the default. Its loss is within the test's limit of 1.25 times
the reference, while 13 is not. At two bits per clock (0.5 bits per sample) the
depth is at least ``DELAY - 4``, so the loss is smaller there.

Timing
------

The critical path is the chain of four add-compare-select steps, from a path
metric register through four 15-bit adds and wrapped compares to the register
exchange. The branch metric stage holds one multiplier tree, and the output
stage holds the best-state compare, the selection of the decision and level
and the 9-bit error subtraction. The unit alone meets 2.5 ns at the slow corner
in ``make synth-unit-itr_trellis``, with 1 ps of slack after repair (12,874
cells, 1,041 registers, 1,733 um2). Synthesis reports that a build for speed
would leave about 577 ps, so the chain can be brought forward if the margin is
needed in layout. With the trellis inside, ``sol_itr`` meets 2.5 ns in ``make
synth-unit-itr`` with 18 ps of slack after repair, and its latest path does
not pass through the trellis.

Verification
------------

``make unit-trellis`` (and ``make vunit-trellis`` under Verilator) drives one
stream through the unit and through copies with ``DELAY`` 8, 10, 12, 13, 14
and 16, with 0 to 4 bits per clock and a random ``tracked`` flag. Every
segment but the periodic ones begins with 64 aided preamble bits (``1100``
repeated). Every output lane of every clock is compared with the stream, the
bit number carried in ``side`` included, and ``out_level`` and ``out_err`` are
recomputed from the sent decisions. Every decision is also compared with an
arithmetic model of this section's rules that runs in the testbench. The segments and their limits are these.

=====================  ===========================================  ================================================
Segment                Stimulus                                     Limit
=====================  ===========================================  ================================================
other target           2,000 bits through (12, 36, 8), noise 1 LSB  no wrong decision
clean                  20,000 bits, noise 1 LSB                     no wrong decision
noisy                  1,000,000 bits, noise 9.3 LSB, 3 or 4 bits   BER at most 2e-3, at most 1.25 times the
                       per clock                                    reference, fewer wrong decisions than the
                                                                    slicer, error events at most 16 bits long
110 data, 100 data     8 bits aided one bit late, then 20,000       no run of more than 4 wrong decisions,
                       periodic bits, noise 9.3 LSB                 BER at most 2e-3
erasures               20,000 bits, noise 4 LSB, one erased span    no wrong decision outside the spans
                       of 1 to 40 bits every 500 bits
quiet 110, 100 data    8 bits aided one bit late, then 2,000        at most 8 wrong decisions
                       periodic bits, noise 0.5 LSB
=====================  ===========================================  ================================================

An error event is a group of wrong decisions in which each lies at most 4 bits
after the one before. Its length may reach the longest run of alternating
symbols in the data, because the target (16, 32, 16) has a null at half the bit
rate, so the limit of 16 bits allows for runs that one million random bits
contain. The slicer rule is that of the decision-feedback slicer that the trellis
replaced. At bit ``n`` it decides bit ``n - 1`` as ``+1`` when
``(y[n] - h2*s1) + (y[n-1] - h1*s1 - h2*s2) >= 0``, with ``s1`` and ``s2`` its
own two previous decisions, and it takes the known symbols while bit ``n`` is
aided. On the periodic data after the forced stretch at 9.3 LSB it makes 444
and 393 wrong decisions, against 7 and 16 of the trellis.
