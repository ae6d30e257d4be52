Performance
===========

Three of the requirements' targets concern the performance of the default
build at 400 MHz: throughput, latency and accuracy. The throughput and latency
tests run in the top-level testbench as part of ``make test``. The accuracy run takes
about half an hour and runs outside CI with ``make accuracy``. Every figure
below names the make target that measured it.

Throughput and latency
----------------------

The throughput group (``make test-throughput``, run by ``make test``) drives
six back-to-back 36,864-bit sectors on three tracks at a rate ratio of 0.9375,
which is 1.5 Gb/s at 1.6 GS/s. The sectors are separated by the formatter's
shortest gap that the pulse rule of the specification allows at this rate (a
216-bit preamble and an 80-bit postamble), so one sector period is 9,914
clocks, of which the sector itself takes T = 9,830 clocks. Figures measured
before this gap was set ran with a 208-bit preamble and a 9,912-clock period.
In the first four tests every sector gets two passes on the fly, and the ITI
canceller adapts from zero taps. Two more tests run three
passes a round (see below). The group also holds ``iti_reset_shift`` and
``iti_reset_tracks_2``, which check the canceller's tap adaptation at its
reset shift over full sectors and are described in the test plan.

A test passes when every message matches the bit-exact model and leaves once
and in order, when no message carries the ``cut``, ``overrun``, ``aborted`` or
``sync_fail`` flag, when each track's hard decisions have no more bit errors
than the case allows, and when every sector's latency is at most 2T
(19,660 clocks). The latency of a sector is counted from the clock whose ADC
samples hold its last data bit at the latest reader to the clock in which the
last beat of its round-0 message is accepted on the last track. The latency
target and its figures are for the 36,864-bit sector, and a shorter sector can
take longer than two of its own sector times, because the fixed delay of the
pipeline is then a larger part of a sector time.
``dv/tb/sol_tb_latency.sv`` measures it and prints the worst and the mean.

The stall test stalls the sink for half a sector time (4,915 clocks) once in
every sector period and keeps it ready in every other cycle. At two passes
the absorbed-stall rules of the scheduler specification (``doc/spec/itc.rst``,
sink stalls at full rate) allow a stall of up to 5,304 clocks per period, the
first rule binding. The pass deadline holds there with about 270 clocks to
spare.

====================  ==================================  ======  ===================  ===================
Test                  Sink                                Result  Worst latency        Mean latency
====================  ==================================  ======  ===================  ===================
``throughput``        ready on a random 90% of cycles     pass    14,782 (1.504 T)     14,766 (1.502 T)
``throughput_ready``  always ready                        pass    14,276 (1.452 T)     14,276 (1.452 T)
``throughput_stall``  stalled 4,915 of every 9,912        pass    19,005 (1.933 T)     19,001 (1.933 T)
                      clocks, otherwise ready
``throughput_snr28``  as ``throughput``, at 28 dB         pass    14,782 (1.504 T)     14,766 (1.502 T)
====================  ==================================  ======  ===================  ===================

Latencies are in clocks, measured by ``make test-throughput`` on revision
b4d1026. The first three tests run at an SNR of 34 dB, where no track had a
bit error over the six sectors, against the case limit of 10. In every test every sector met the latency limit, and no message
carried a cut or overrun flag. The stall test comes within 0.07 T of the
limit. A trial with a stall of 6,500 clocks per period instead made the first
three sectors miss the limit (worst 35,985 clocks, 3.66 T) and the fourth
overrun, so the test fails when the stall is not absorbed.

``throughput_snr28`` delivers every sector, matches the model and has no bit
error on revision d9bc41a. Before the equalizer's updates were rounded, track 2
had 11 bit errors over the six sectors, one above the case limit. On earlier
revisions of timing recovery the loops lost lock at 28 dB in the second and
later sectors, which then aborted.

Three passes take about 14,460 clocks, more than the sector period of 9,912
clocks, so back-to-back sectors miss the pass deadline of the absorbed-stall
rules and some of them are cut, however short the stall. Two tests run three
passes a round on either side of that rule, and each sector loads the
canceller taps.

* ``throughput_stall_3pass`` adds 20,960 bits of postamble to each sector, for
  a period of 15,501 clocks, and stalls the sink for 7,750 of them, within the
  10,893 clocks that the rules allow there. Each sector loads wrong canceller
  taps (-52 at the centre), so that its second pass changes decisions and its
  round runs all three passes. The case checks the passes of every sector in
  the model and in the statistics records (``passes_check``), with a latency
  limit of two periods (31,002 clocks). Taps of -48 leave sector 0 at two
  passes in the model and -56 costs 30 wrong bits, so the setting is narrow,
  and the passes check fails if the premise drifts.
* ``throughput_3pass_cut`` runs the sectors back to back with a stall of 400
  clocks per period. Sector 0 loads canceller taps of -56 at the centre, so
  its round runs three passes, and the later sectors load zero taps. The
  pressure rule, applied with the budgets of the scheduler specification,
  cuts sector 0 in its third pass when sector 2 fills, and sectors 1, 2 and 3
  in their second passes when sectors 3, 4 and 5 fill; sectors 4 and 5 run in
  full. The case file gives the derivation. The test passes when exactly
  those four messages and statistics records carry the ``cut`` flag, when the
  cut interrupt is raised, and when nothing overruns.

In the integration run of revision f35cff6 (``make test-throughput``) every
test passed. The worst latencies were 14,789 clocks (1.50 T) with the sink
ready 90%, 14,284 (1.45 T) always ready, 19,005 (1.93 T) with the
4,915-clock stall, and 14,789 at 28 dB, with no bit error in any of these.
In ``throughput_stall_3pass`` every sector ran three passes, and every
sector's last beat left at most 21,841 clocks after its last sample (1.41 of
its longer period), with 0, 4 and 0 wrong bits on the three tracks against
the limit of 10. ``throughput_3pass_cut`` cut exactly sectors 0 to 3, with 4
wrong bits on track 1 from the wrong taps of sector 0 against its limit of
10.

Accuracy
--------

The accuracy target compares the hard-decision BER after two passes of the
fixed-point detector with that of a double-precision model of the same
algorithm, at BER 1e-3. ``make accuracy`` runs ``dv/run_accuracy.py``.

The double-precision model is ``dv/model/float_path.py`` for the sample path
and ``dv/model/float_detect.py`` for detection. It runs the same units in the
same order with the same loops and delays: the front end's gain and baseline
loops, timing recovery with the Lagrange cubic interpolator, the
Mueller-Muller detector, the second-order loop and preamble acquisition, the
sync and deskew model, the two-dimensional equalizer with sign-data LMS and
target adaptation, and in each pass the ITI canceller with its tap adaptation,
the row max-log-MAP lanes with the same segments, warm-ups and start penalty,
and the column trellis, under the same pass budget and early stop. It leaves
out every quantization, rounding and saturation of the fixed-point units.
The soft-symbol table is replaced by the tanh that it samples, the angle
function of acquisition by ``atan2``, and the canceller's taps, LLRs, a-priori
values and path metrics are unbounded. The loop limits that are part of the
algorithm (gain, baseline, kick, frequency and equalizer tap ranges) are kept.
Both models take the same 6-bit ADC samples, so the ADC is not part of the
comparison.

Each SNR point runs 19 full sectors of 36,864 bits on three tracks
(2,101,248 bits), each with its own channel seed. The channel has the default
pulse (PW50 of 2 bits), three readers, two outer interfering tracks, white
noise, 0.05 bit of position jitter, reader skews drawn over the 64-bit deskew
range and a rate offset within 0.5% of the ratio 0.9375. Each measured sector
follows an uncounted 2,048-bit sector on the same track, so it finds valid
stored skews. The SNR is the pulse amplitude over the noise deviation.

The fixed-point side is the bit-exact model, and the simulator replays the
first sector of each point and must match it message for message. A sector
that aborts or fails sync in a model counts as lost, and a track whose errors
are smallest at a shift other than zero counts as misaligned. The run fails on
either, and a point counts toward the gap only if each model delivered at
least two million bits there. The gap is interpolated on log10 BER between
the two points around 1e-3.

The run below is ``make accuracy`` on revision 1a075ec, whose RTL is that of
39178e6, with the acquisition look-ahead of the timing recovery and the loop
shifts that the channel model matches to the rate (``kp_shift`` and
``ki_shift`` 5, ``kp_pre_shift`` 5 and ``ki_pre_shift`` 4 at 0.9375). The
models took 5.2 minutes on three processes, and the three replays matched.

=======  ===================================  ===================================
SNR dB   Fixed-point BER (errors, lost, mis)  Double-precision BER (same)
=======  ===================================  ===================================
19.0     1.935e-03 (4,065, 0, 0)              1.774e-03 (3,727, 0, 0)
20.0     7.305e-04 (1,535, 0, 0)              6.077e-04 (1,277, 0, 0)
21.0     2.589e-04 (544, 0, 0)                1.965e-04 (413, 0, 0)
=======  ===================================  ===================================

No sector was lost and no track misaligned. The fixed-point chain reaches
BER 1e-3 at 19.68 dB and the double-precision chain at 19.54 dB, a gap of
0.14 dB, within the target of 0.3 dB. On revision 8addd8d, with the former
tracking shifts of 5 and 4, the same run gave 19.73 and 19.59 dB, and on
40c7299, before the look-ahead, 19.74 and 19.59 dB. In these runs the
double-precision front end did not yet drop the loop errors of blocks before a
restart, and neither chain moved the baseline of the samples in the timing
recovery's delay line. Both chains now do. The double-precision model has no
kick from window 1 for a reader whose window 2 is lost, because the accuracy
channel has no asperity.

With the rebase, ``make accuracy ACCURACY_ARGS="--jobs 2"`` on the models of
3cd8035, with the front-end and timing-recovery RTL of 31c4bb8, gave the
table below. The models took 6.2 minutes on two processes, no sector was lost
and no track misaligned, and the three replays matched the model's messages.

=======  ===================================  ===================================
SNR dB   Fixed-point BER (errors, lost, mis)  Double-precision BER (same)
=======  ===================================  ===================================
19.0     1.924e-03 (4,042, 0, 0)              1.745e-03 (3,666, 0, 0)
20.0     7.405e-04 (1,556, 0, 0)              6.101e-04 (1,282, 0, 0)
21.0     2.646e-04 (556, 0, 0)                2.023e-04 (425, 0, 0)
=======  ===================================  ===================================

The fixed-point chain reaches BER 1e-3 at 19.69 dB and the double-precision
chain at 19.53 dB, a gap of 0.16 dB, within the target of 0.3 dB.
``make accuracy`` on revision 42fcb07, which adds the drift limit of the
acquisition, the nine phase windows of the sync unit and the phase rule of a
reader corrected for distance, gave the same table, errors and gap to the
digit, in 4.4 minutes of the models on three processes, and the three replays
matched.

``make accuracy`` on revision a502f28, which adds the column stage's start
state, the canceller's reset shift and the front end's baseline after a
flagged span, gave the table below in 13.1 minutes of the models on three
processes. No sector was lost, no track misaligned, and the three replays
matched the model's messages.

=======  ===================================  ===================================
SNR dB   Fixed-point BER (errors, lost, mis)  Double-precision BER (same)
=======  ===================================  ===================================
19.0     1.923e-03 (4,041, 0, 0)              1.746e-03 (3,668, 0, 0)
20.0     7.405e-04 (1,556, 0, 0)              6.101e-04 (1,282, 0, 0)
21.0     2.646e-04 (556, 0, 0)                2.023e-04 (425, 0, 0)
=======  ===================================  ===================================

The fixed-point chain reaches BER 1e-3 at 19.69 dB and the double-precision
chain at 19.53 dB, a gap of 0.16 dB. The accuracy channel has no asperity, so
the baseline estimate after a span never acts in it.

Equalizer adaptation
~~~~~~~~~~~~~~~~~~~~

Up to revision 7cf863e the fixed-point chain needed more than 2 dB above the
double-precision chain. ``make stages`` (``dv/run_stages.py``, revision 2264fcc) runs the
sample path with each stage taken from either model and detects with either
detector. The table below was measured with it on the models of revision
7cf863e, over four sectors at each point with loop gains of 6 and 7, and gives
the BER over the tracks that kept lock. One sector at 20.5 dB aborted in every
run. A second run of the rows none and equalizer on two sectors gave the same
bit errors on every track.

=====================================  ==========  ==========
Stage in double precision              20.5 dB     22 dB
=====================================  ==========  ==========
none                                   1.74e-03    6.99e-04
front end                              1.66e-03    6.44e-04
timing recovery                        1.99e-03    6.08e-04
exact Lagrange interpolator only       1.74e-03    6.99e-04
equalizer                              1.45e-04    5.20e-05
detector                               1.68e-03    6.10e-04
every stage                            1.05e-04    3.62e-05
=====================================  ==========  ==========

The loss lay in the equalizer. Its tap and target updates shifted the gradient
right without rounding. The gradient of one word is mostly far below
``2^8``, so every small negative gradient became -1 and the accumulators
drifted by half an LSB per word. Over a full sector every target coefficient
fell by 3 or 4 LSBs, from (48, 24, 0, 0) to (45, 21, -3, -4), on every track
and sector. Revision e5255e1 rounds the updates and loads the accumulators at
half an LSB (equalizer specification, section Adaptation). On the same
sectors the bit-exact chain then made the bit errors of the chain with the
double-precision equalizer on every track but one (4 errors instead of 3).

``make accuracy`` on revision e5255e1, still with the loop gains of 6 and 7,
gave the following BER over the tracks that kept lock. Both chains were
below 1e-3 at every point and within 40% of each other, but 3 to 6 sectors per
point aborted at 19 and 20.5 dB and 4 to 7 delivered tracks per point lost
lock in each model.

=======  ================================  ================================
SNR dB   Fixed-point BER (bits)            Double-precision BER (bits)
=======  ================================  ================================
19.0     7.33e-04 (1,290,240)              6.58e-04 (1,179,648)
20.5     7.70e-05 (1,585,152)              5.68e-05 (1,548,288)
22.0     1.57e-05 (1,916,928)              1.43e-05 (1,953,792)
=======  ================================  ================================

Timing lock
~~~~~~~~~~~

The lost tracks come from the timing loop's gains and from the bit alignment
of a reader at the sync mark, and both models show them alike. The figures
below come from ``make lock`` (``dv/run_lock.py``) on revision aec3a41, which runs the sample
path of both models on the sectors of ``make accuracy`` with other loop gains
and finds the bit offset of every lost track against the written data.

With ``kp_shift`` 6 and ``ki_shift`` 7 the loop slips bits after
acquisition. Of the sectors 2, 4, 8, 9, 10, 13 and 15 at 20.5 dB, the
bit-exact model lost 4 tracks and did not deliver 3 sectors, and the
double-precision model lost 5 tracks and did not deliver 2. Every lost track
moved by 1 to 6 bits against the data within its first 1,000 to 4,000 bits
and then held its offset with fewer than 1% of its bits wrong. With 5 and 4 all
seven sectors were delivered with every track locked in both models.

With 4 and 3 no track was lost in sectors 0 to 3 at 20.5 dB, but the
equalizer's slicer made more errors than with 5 and 4 (5.61e-03 against
4.26e-03 in the bit-exact model, 5.24e-03 against 4.10e-03 in the
double-precision model).

With 5 and 4 the tracks that are still lost are late by a fixed number of
bits from data bit 0 to the end of the sector, with no slip in the data. Of
the six tracks that ``make accuracy`` lost at 18 and 19 dB, five are one bit
late and one (sector 13 at 18 dB, bit-exact model) three bits. In sector 2 at
19 dB the double-precision model set reader 1's start one bit earlier than the
bit-exact model did (skews 0, 0, 1 against 0, 1, 1), and its track 1 came out
one bit late. The cause, a slip between the mark and the data or a mark
found one bit off, was not found. The sync pattern differs from its one-bit
shifts in at least 7 of its 16 bits, so a mark found one bit off needs 5 or
more wrong decisions.
