Row detector
============

``sol_row`` is the row detector of one track. It holds ``WINDOWS`` lanes, and
lane ``w`` detects segment ``w`` of the sector in every pass. Each lane runs a
max-log-MAP detector over ``2^ISI_MEM`` states with single-cycle radix-2 ACS.
Its forward recursion runs across the whole segment, and its backward
recursion runs per 32-entry sub-block, started by a separate 32-entry warm-up
recursion over the following sub-block. The lane takes the canceller's sample
and the a-priori LLR of each position and returns the extrinsic LLR
``Le_row`` of every position of its head and segment at a fixed latency.

Ports
-----

=================  =====  ========================================  ==========================================
Port               Dir    Type                                      Meaning
=================  =====  ========================================  ==========================================
``clk``            in     ``logic``                                 clock
``rst_n``          in     ``logic``                                 asynchronous reset, active low
``in``             in     ``in_t [NWINDOWS]``                       one entry per lane per clock
``target``         in     ``[ISI_MEM][GPR_COEF_W]``                 GPR target ``g1`` (index 0) to ``g_ISI_MEM``
``llr_scale``      in     ``[7:0]``                                 channel metric scale, unsigned
``init_state``     in     ``[ISI_MEM-1:0]``                         start state of lane 0
``out``            out    ``out_t [NWINDOWS]``                      ``Le_row`` of each lane
=================  =====  ========================================  ==========================================

The module takes ``parameter sol_pkg::sol_cfg_t CFG`` and the type parameters
``in_t`` (default ``sol_row_in_t``) and ``out_t`` (default ``sol_row_out_t``).
The fields of ``in`` are used as follows: ``valid``, ``head``, ``tail``,
``void_pos``, ``z`` (signed, ``EQ_W`` bits), ``erase`` and ``apriori``
(signed, ``APRI_W`` bits, ``Le_col + Le_dec`` already saturated). On ``out``,
``valid`` is set for every head or segment entry that is not void, and
``le_row`` is then a signed ``LLR_W``-bit value. For every other entry
``valid`` and ``le_row`` are 0.

Timing
------

A pass stream is the ``32 * (S + 2)`` entries of the lane streams section of the
specification (head, segment, tail), given on consecutive clocks with
``valid`` set. Every lane receives its stream in lockstep, so the control of
all lanes is taken from lane 0. Passes can follow each other back to back or
with any number of idle clocks (``valid`` low) between them. You must not
leave a clock without a valid entry inside a pass, and the first valid entry
after reset must be the first head entry of a pass. Assertions check both
rules and that every lane has the same ``valid``, ``head`` and ``tail`` as
lane 0.

Sub-block ``k`` of a pass stream is entries ``32 k`` to ``32 k + 31``.
Sub-block 0 is the head, sub-blocks 1 to ``S`` are the segment and sub-block
``S + 1`` is the tail.

``target``, ``llr_scale`` and ``init_state`` are sampled in the clock of the
first head entry of each pass (``valid`` and ``head`` set while the previous
clock had no valid head entry). They apply to that pass alone, so you can
change them for the next pass as soon as its first head entry has been taken.

If entry ``j`` of a lane is on ``in`` in clock ``c``, its output is on ``out``
in clock ``c + ROW_LAT`` (132). Outputs therefore leave in stream order, and
the tail entries leave as clocks with ``valid`` low.
While ``rst_n`` is low, ``out`` is 0. The entries of a pass that is in flight
when the reset is asserted are lost, and their outputs never appear.

Trellis
-------

A bit ``b`` has the symbol ``a = 2 b - 1``. The state after entry ``j`` holds
the last ``ISI_MEM`` bits, with bit 0 of the state the bit of entry ``j`` and
bit ``i`` the bit of entry ``j - i``. A branch leaves state ``p`` with the
bit ``b`` of the next entry and enters state ``n(p, b) = ((p << 1) | b) mod
2^ISI_MEM``.

The ideal sample of branch ``(p, b)`` is an integer in the units of ``z``:

``y(p, b) = 32 * a + sum over i = 1 .. ISI_MEM of g_i * a_i``

where ``a_i`` is the symbol of bit ``i - 1`` of ``p`` and ``g_i`` is
``target[i-1]`` read as a signed ``GPR_COEF_W``-bit integer. The main tap of
the monic target is the constant 32 (``TARGET_ONE``), so a coefficient of 1.0
reads as 32 and a noiseless isolated ``+1`` symbol gives ``z = 32``. The
equalizer must deliver ``z`` and the target in this scale.

Branch metric
-------------

Branch metrics are costs, so a smaller metric is more likely. The metric of
branch ``(p, b)`` at an entry is ``lambda(p, b) = ch(p, b) + ap(b)``.

The channel term is computed from ``d = z - y(p, b)`` as

``ch(p, b) = min((d^2 * llr_scale + 2^11) >> 12, CH_MAX)``

with ``CH_MAX = 2^(LLR_W + 2) - 1``. Every intermediate value is exact (no
intermediate saturation). An erased entry (``erase`` set) has
``ch(p, b) = 0`` for every branch.

The a-priori term charges the magnitude of the a-priori LLR to the
hypothesis that it argues against:

==================  ===============  ===============
``apriori``         ``ap(0)``        ``ap(1)``
==================  ===============  ===============
greater than 0      ``apriori``      0
less than 0         0                ``-apriori``
0                   0                0
==================  ===============  ===============

This differs from the usual ``-a * apriori / 2`` only by ``|apriori| / 2``,
which is the same for every branch of an entry, so it changes no decision and
no LLR.

A void entry has ``lambda(p, b) = 0`` for every branch, whatever its other
fields hold.

The largest metric is ``BM_MAX = CH_MAX + 2^LLR_W``, because ``apriori`` can
reach ``-2^LLR_W``.

Forward recursion
-----------------

For a lane stream with entries ``j = 0 .. 32 (S + 2) - 1`` the forward metrics
are

* ``A_{-1}(s) = 0`` for every state ``s``,
* ``A_j(s) = min over x in {0, 1} of A_{j-1}(q) + lambda_j(q, b)``, with
  ``b`` bit 0 of ``s`` and ``q = (s >> 1) | (x << (ISI_MEM - 1))``.

The head (``j = 0 .. 31``) thus acts as a forward warm-up from equal metrics.
In lane 0 alone, ``A_31`` is then replaced by the start state:
``A_31(s) = 0`` for ``s = init_state`` and ``A_31(s) = PENALTY`` for every
other state, with ``PENALTY = ISI_MEM * BM_MAX``. Bit 0 of ``init_state`` is
the last bit of the sync mark before the first data bit, so ``init_state`` is
bits ``ISI_MEM-1:0`` of the sync pattern.

Backward recursion
------------------

The backward metrics of sub-block ``k`` (``k = 0 .. S``) start from a
warm-up over sub-block ``k + 1``:

* ``W_{32k+63}(s) = 0`` for every state,
* ``W_{j-1}(p) = min over b in {0, 1} of lambda_j(p, b) + W_j(n(p, b))`` for
  ``j = 32 k + 63`` down to ``32 k + 32``.

The backward recursion then takes ``B_{32k+31} = W_{32k+31}`` and applies the
same step, ``B_{j-1}(p) = min over b of lambda_j(p, b) + B_j(n(p, b))``, for
``j = 32 k + 31`` down to ``32 k + 1``, which gives ``B_j`` for every entry of
the sub-block. For the last segment sub-block the warm-up runs over the tail.
Where the tail is void (the last lane) the warm-up result is equal metrics,
because void entries add nothing.

Output
------

For every head or segment entry ``j`` that is not void,

``L_app = min over b = 0 branches - min over b = 1 branches``

of ``A_{j-1}(p) + lambda_j(p, b) + B_j(n(p, b))``, taken over all
``2^(ISI_MEM+1)`` branches, and

``Le_row = satl(L_app - apriori_j, LLR_W)``.

``L_app`` is in the units of the stream's LLRs, with a positive value
favouring 1.

A reference model can compute every metric with unbounded integers. The
hardware wraps them as described below, which gives exactly the same
``Le_row``. Ties in a minimum do not matter, because only minimum values
are used.

Path-metric width
-----------------

The state metrics wrap modulo ``2^PM_W``. Two wrapped metrics are compared
through their difference taken as a signed ``PM_W``-bit number, which is
exact while the true values differ by less than ``2^(PM_W-1)``.

Because every branch metric lies in ``[0, BM_MAX]`` and every state can be
reached from every state in ``ISI_MEM`` steps, the spread (largest minus
smallest metric) of a recursion started from equal metrics never exceeds
``ISI_MEM * BM_MAX``. The start state of lane 0 raises this to
``(2 ISI_MEM - 1) * BM_MAX`` during its first ``ISI_MEM - 1`` steps, and an ACS
adds one more branch metric to the values it compares. The width is therefore

``PM_W = clog2(2 * ISI_MEM * BM_MAX + 1) + 1``

which gives the following widths. The widest build (``ISI_MEM`` 4,
``LLR_W`` 7) needs 14 bits.

=========  ==========  ==========  ==========  ==========
``LLR_W``  ``BM_MAX``  ISI_MEM 2   ISI_MEM 3   ISI_MEM 4
=========  ==========  ==========  ==========  ==========
5          159         11          11          12
6          319         12          12          13
7          639         13          13          14
=========  ==========  ==========  ==========  ==========

For the output the hardware uses the equivalent state form of ``L_app``. Each
recursion's metrics are first taken relative to their state 0, which is exact
in ``PM_W`` bits. The sums ``F(s) + B(s)``, where ``F(s) = A_j(s) - A_j(0)``
plus ``apriori`` for the states whose bit 0 is 1 and ``B(s) = B_j(s) -
B_j(0)``, are formed in ``PM_W + 2`` bits. ``Le_row`` is the minimum over the
states with bit 0 equal to 0 minus the minimum over those with bit 0 equal to
1, saturated with ``satl``.

Two assertions guard the arithmetic. The first checks, in every clock that a
recursion works on entries of a pass, that every metric relative to state 0
lies within ``(2 ISI_MEM - 1) * BM_MAX`` (forward) or ``ISI_MEM * BM_MAX``
(warm-up and backward). The second checks that every combine sum lies within
``(3 ISI_MEM - 1) * BM_MAX + 2^LLR_W``.

Implementation
--------------

Each lane keeps its entries in a circular line of 128 flop entries
(``LINE_DEPTH``), and the oldest entry that is used is read 125 clocks after it
was written. The line takes one write and up to four reads per clock. Each
recursion has its own three-stage branch-metric pipeline, so no recursion
waits on another for its metrics. The backward recursion runs one sub-block
ahead of the forward recursion and writes its metrics into two banks of 32
entries of ``2^ISI_MEM`` metrics, which are used ping-pong per sub-block.
Each bank is a one-port RAM (``sol_ram_sp``, 32 words of ``2^ISI_MEM * PM_W``
bits), and it sees at most one access per clock, because the backward
recursion writes one bank while the combine reads the other. The metrics of a
sub-block's first entry are passed straight to the combine and never stored,
which keeps the handover clock free of a second access.

The backward recursion's start flag and line address are registered. They are
worked out a clock early from the entry that reaches the backward tap next,
which is already in the line, so the flag's line read and the data read fall
in different clocks. The recursion's clocks in the table below are unchanged.

The lanes take their entries and the pass flags from a register in the row
detector, one clock after ``in``. Without it the pass start and phase decode
of the port entry would run on into the warm-up window's sample select and
products in the same clock. The combine forms its sums in one stage and the
minimum of each hypothesis and the difference in the next, so ``ROW_LAT``
stays 132.

Let ``c0`` be the clock in which the last entry of sub-block ``k`` is on
``in``. The recursions that use that sub-block run as follows.

=========  ===========================  ==============================
Recursion  ACS clocks                   Entries, in order
=========  ===========================  ==============================
warm-up    ``c0 + 4`` to ``c0 + 35``    ``32 k + 31`` down to ``32 k``
backward   ``c0 + 68`` to ``c0 + 99``   ``32 k + 31`` down to ``32 k``
forward    ``c0 + 97`` to ``c0 + 128``  ``32 k`` up to ``32 k + 31``
combine    ``c0 + 99`` to ``c0 + 130``  two stages to ``out``
=========  ===========================  ==============================

The warm-up over sub-block ``k`` serves the backward recursion of sub-block
``k - 1``. The recursions run over every sub-block of a pass, and only the
outputs of head and segment entries are kept. Control state (phase counters,
window counters, the setup counter, settings bank selection, the flags of every
line entry and the valid pipeline) is reset. The samples in the line, the settings
banks, the metrics and the RAM contents are not, and none of them is used
before a pass has written it.

Branch-metric pipeline
~~~~~~~~~~~~~~~~~~~~~~

The pipelines need no squarer or scale multiplier per branch, because the
channel term is expanded exactly. With ``s = llr_scale`` and ``y = y(p, 1)``,

``d^2 * s + 2^11 = s * z^2 - 2 * z * s * y + (s * y^2 + 2^11)``

for branch ``(p, 1)``, and the complementary branch ``(p XOR (2^ISI_MEM - 1),
0)`` has the ideal sample ``-y``, so it uses the same terms with ``+ 2 * z * s
* y``. The taps are split into a leading group (the main tap and ``g_1`` to
``g_m``, ``m = ISI_MEM / 2`` rounded down) and a trailing group (the rest).
``s * z * y`` is then the sum of ``z`` times one scaled sum of the leading
group and ``z`` times one scaled sum of the trailing group, whose sign
follows the state bit of ``g_ISI_MEM``. The three stages are:

==========  =====================================================================
Stage       Work
==========  =====================================================================
1           ``z`` times each scaled leading sum and trailing sum, and ``z^2``
2           ``s * z^2``, and the cross term ``s * z * y`` of every state
3           the three-term sum of every branch, saturation, erasure, a-priori cost
==========  =====================================================================

Every sum is taken modulo ``2^TOTAL_W``, with ``TOTAL_W`` the width of the
largest ``d^2 * s + 2^11`` (27 bits for ``ISI_MEM`` 4), so the result is exact.
The channel term saturates when any bit of the sum above bit ``LLR_W + 13``
is set.

The per-pass constants (the scaled tap sums and ``s * y^2 + 2^11`` of every
state) are computed once for all lanes of the track in the settings bank of
the pass. The scaled sums are ready two clocks after the first head entry and
the state constants, one per clock, ``2^ISI_MEM + 3`` clocks after it, which
is long before the first lane reads them at the end of the head.
