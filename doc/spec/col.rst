Column stage (sol_col)
======================

The column stage is one instance for all tracks. For every lane and bit time it
runs a max-log-MAP detector across the tracks. The coupling between tracks is
the centre tap of each track's ITI canceller, so the state after track ``t`` is
the bit of track ``t`` and the trellis is one-sided at the outer tracks. Its
a-priori input is the row detector's output plus the decoder's extrinsic value,
and it writes the column extrinsic ``Le_col`` and the detector output ``L_out``
back to the working plane.

Because there are at most three tracks, the trellis has at most eight paths.
The stage evaluates every path metric directly, which gives the same result as
a forward-backward recursion over the trellis.

Ports
-----

All ports are synchronous to ``clk``. Arrays are unpacked. The struct types are
type parameters whose defaults are the ``sol_pkg`` types named below.

=============  =========  ==============================================  ===============================================
Port           Direction  Type                                            Meaning
=============  =========  ==============================================  ===============================================
``clk``        in         ``logic``                                       clock
``rst_n``      in         ``logic``                                       asynchronous reset, active low
``row_out``    in         ``sol_row_out_t [NTRACKS][NWINDOWS]``           ``Le_row`` of every lane
``rd_late``    in         ``sol_lane_rd_t [NTRACKS][NWINDOWS]``           late copies of the lane streams
``target``     in         ``logic [ISI_MEM-1:0][GPR_COEF_W-1:0]``         GPR target of each track, per track
                          ``[NTRACKS]``
``taps``       in         ``sol_iti_set_t [NTRACKS]``                     ITI taps of each track
``llr_scale``  in         ``logic [7:0]``                                 channel metric scale, unsigned
``start``      in         ``logic [ISI_MEM-1:0]``                         start state of the pass
``wb``         out        ``sol_wb_t [NTRACKS][NWINDOWS]``                write-back, in segment order
=============  =========  ==============================================  ===============================================

``start`` is the slot's start state, the last ``ISI_MEM`` bits of the sync
mark with bit 0 the last one, as the row detector takes it. ``target``,
``taps``, ``start`` and ``llr_scale`` must be stable from eight clocks before
the first entry of a pass arrives on ``rd_late`` until its last write-back has
left.

Alignment
---------

The row output of a lane entry arrives ``ITI_LAT + ROW_LAT`` (136) clocks after
the entry was on the row port, and the late copy arrives after ``LATE_DELAY``
(138) clocks. The unit therefore takes ``Le_row`` of an entry from ``row_out``
two clocks before the entry's ``rd_late``. It reads ``row_out`` only for head
and segment entries, and ``row_out.valid`` must be set for every such entry that
is not void.

The stage works on segment entries that are not void. The write-back of such an
entry leaves on ``wb[t][w]`` exactly 14 clocks after the entry was
on ``rd_late[t][w]``, with ``valid`` set. In every other clock ``wb.valid`` is
clear. Write-backs therefore leave in segment order, one per clock, with gaps
only where void entries were.

Soft symbols
------------

The stage converts LLRs to soft symbols with the table of the ITI canceller
section, which also gives the index rule for each ``LLR_W``. The LLR ``lam`` at
stream position ``q`` of a lane of track ``t`` depends on the entry.

=================================================  =============================================
Entry at ``q``                                     ``lam``
=================================================  =============================================
head of lane 0, ``q`` = ``-ISI_MEM`` to -1         soft symbol 16 if bit ``-q - 1`` of ``start``
                                                   is set, and -16 otherwise
``valid`` clear, or ``void_pos`` set               soft symbol 0
head or segment entry                              ``sat(le_row + le_col + le_dec, APRI_W)``
tail entry                                         ``sat(l_out + le_dec, APRI_W)``
=================================================  =============================================

The first row that applies is taken. The head positions of lane 0 are void, and
the first row gives them the sync mark's bits at full strength, the same for
every track.

``l_out``, ``le_col`` and ``le_dec`` are the entry's ``rd_late`` fields, which
hold the previous pass's values, and ``le_row`` is the current pass's row
output for ``q``. Up to the end of the segment the stage therefore uses the row
detector's a-posteriori LLR of this pass, and in the tail the previous pass's
output, which is zero in a sector's first pass. The tail enters only through
the neighbours' taps ``k`` = 3 and 4 at the last two segment positions.

Observation
-----------

For a segment entry at position ``p`` of lane ``w`` and every track ``t``, the
stage removes the downtrack ISI and the off-centre ITI from the sample. Here
``s[t][q]`` is the soft symbol of track ``t`` at position ``q`` of lane ``w``,
``g[t][k] = target[t][k-1]`` for ``k`` = 1 to ``ISI_MEM``, and
``c[t][n][k] = taps[t].taps[n][k]`` in the format of the ITI canceller section.
Neighbour 0 of track ``t`` is track ``t - 1`` and neighbour 1 is track
``t + 1``, and a neighbour outside ``0`` to ``NTRACKS - 1`` is left out.

::

   F[t] = 64 * z[t]
          - 4 * sum over k = 1..ISI_MEM of g[t][k] * s[t][p - k]
          - sum over present n and k in {0, 1, 3, 4} of c[t][n][k] * s[nbr(t, n)][p + k - 2]
   y[t] = sat(rnd(F[t], 4), 11)

``y[t]`` is in quarters of a sample LSB. The positions ``p - 4`` to ``p + 2``
of a segment entry always lie in its own lane stream, so no boundary case
arises here.

The target word ``g`` is a signed integer in sample LSBs per unit symbol, and
the monic main tap is ``G0`` = 32 LSBs, the scale of the row detector section.

Path metrics
------------

A path ``h`` runs from 0 to ``2^NTRACKS - 1``. Bit ``t`` of ``h`` is the
hypothesis ``b[t]`` for track ``t``, and ``a[t] = 2 * b[t] - 1``. The expected
observation of track ``t`` on path ``h``, in quarter LSBs, is

::

   yhat[t](h) = 4 * G0 * a[t] + sum over present n of c[t][n][2] * a[nbr(t, n)]

The a-priori LLR of track ``t`` is ``A[t] = sat(le_row + le_dec, APRI_W)``,
with ``le_dec`` from the entry's ``rd_late``. The path metric is

::

   M(h) = sum over t with erase[t] clear of -llr_scale * (y[t] - yhat[t](h))^2
          + 2^16 * sum over t of b[t] * A[t]

An erased sample therefore adds no channel term. Every value above is an exact
integer, and the metric fits 36 bits.

Outputs
-------

For every track ``t``:

::

   Lam[t]    = max over h with b[t] = 1 of M(h) - max over h with b[t] = 0 of M(h)
   le_col[t] = satl(rnd(Lam[t] - 2^16 * A[t], 16), LLR_W)
   l_out[t]  = satl(le_row[t] + le_col[t], LLR_W)
   changed   = (l_out[t] > 0) != (l_out_prev > 0)

``l_out_prev`` is the entry's ``rd_late.l_out``, the previous pass's output.
It reads as zero in a sector's first pass, so there ``changed`` is set exactly
when the new ``l_out`` is positive.

Because ``y`` and ``yhat`` are in quarter LSBs, the channel scale is
``llr_scale / 2^12`` LLR LSBs per squared sample LSB of distance, the same as
in the row detector. For the soft-symbol table to be calibrated, you set it to
``2^(LLR_W - 4) * 2^12 / (2 * sigma^2)``, where ``sigma`` is the noise
standard deviation in sample LSBs. For ``LLR_W`` = 6 and ``sigma`` = 8 this is
128.

TRACKS 1 (sol_pass1d)
---------------------

A build with one track has no neighbours, so ``sol_pass1d`` replaces both the
ITI canceller and the column stage.

=============  =========  ==================================  ==============================
Port           Direction  Type                                Meaning
=============  =========  ==================================  ==============================
``clk``        in         ``logic``                           clock
``rst_n``      in         ``logic``                           asynchronous reset, active low
``rd``         in         ``sol_lane_rd_t [NWINDOWS]``        early lane streams
``rd_late``    in         ``sol_lane_rd_t [NWINDOWS]``        late lane streams
``row_in``     out        ``sol_row_in_t [NWINDOWS]``         entries for the row lanes
``row_out``    in         ``sol_row_out_t [NWINDOWS]``        ``Le_row`` of every lane
``wb``         out        ``sol_wb_t [NWINDOWS]``             write-back
=============  =========  ==================================  ==============================

``row_in`` is the ``rd`` entry delayed by ``ITI_LAT`` (4) clocks, with the
fields of the ITI canceller's output entry and nothing subtracted (``z`` passes
through). The write-back of a non-void segment entry leaves one clock after its
``rd_late`` entry with ``le_col = 0``, ``l_out = le_row`` and ``changed`` as
above.

Reset
-----

Reset clears the write-back valid pipeline of both units. ``wb.valid`` is
clear while ``rst_n`` is low and stays clear until the first segment entry that
follows reset has passed the stage. Write-backs that were in flight when reset
was asserted are lost. The other ``wb`` fields are undefined while
``wb.valid`` is clear.

Assertions
----------

The stage checks that ``row_out.valid`` is set for every non-void segment entry
at the clock it is read, and that the write-backs of all tracks stay in
lockstep.

Verification
------------

The unit testbench (``make unit-col`` in the simulator, ``make vunit-col`` in
Verilator) drives every track's canceller and the column stage, or
``sol_pass1d`` in a TRACKS 1 build, with lane streams of three passes in each
of four runs. The second and third passes follow each other without a gap, so
the stream-boundary rule is exercised. Run 0 uses moderate taps and targets,
and the other runs draw taps, targets, ``llr_scale`` and every LLR over their
full ranges. In the default build every saturation above is reached. The
testbench compares every ``row_in`` entry and every write-back, value and
clock, with its own reference of the rules above. Every pass has its own random
``start``, and the testbench fails unless each start bit with each of its
values reaches write-backs and, for bits 0 and 1, canceller outputs through a
nonzero target word or tap.

The testbench writes its settings, stimulus and outputs to a file when you
give it the plusarg ``+dump=FILE``. ``python3 dv/unit/col/model.py check FILE``
then recomputes every output with the Python model of this section and prints
the same ``N passed, N failed`` summary.
