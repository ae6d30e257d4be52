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
before this gap was set ran with a 208-bit preamble and a 9,912-clock period. In the first four tests every sector gets two passes on the
fly, and the ITI canceller adapts from zero taps. Two more tests run three
passes a round (see below).

A test passes when every message matches the bit-exact model and leaves once
and in order, when no message carries the ``cut``, ``overrun``, ``aborted`` or
``sync_fail`` flag, when each track's hard decisions have no more bit errors
than the case allows, and when every sector's latency is at most 2T
(19,660 clocks). The latency of a sector is counted from the clock whose ADC
samples hold its last data bit at the latest reader to the clock in which the
last beat of its round-0 message is accepted on the last track.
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
``throughput``        ready on a random 90% of cycles     pass    14,783 (1.504 T)     14,767 (1.502 T)
``throughput_ready``  always ready                        pass    14,276 (1.452 T)     14,276 (1.452 T)
``throughput_stall``  stalled 4,915 of every 9,912        pass    19,009 (1.934 T)     19,008 (1.934 T)
                      clocks, otherwise ready
``throughput_snr28``  as ``throughput``, at 28 dB         fail    14,783 (1.504 T)     14,767 (1.502 T)
====================  ==================================  ======  ===================  ===================

Latencies are in clocks. The first three tests run at an SNR of 34 dB, where
each track had at most 3 bit errors over the six sectors against the case
limit of 10. In every test every sector met the latency limit, and no message
carried a cut or overrun flag. The stall test comes within 0.07 T of the
limit. A trial with a stall of 6,500 clocks per period instead made the first
three sectors miss the limit (worst 35,985 clocks, 3.66 T) and the fourth
overrun, so the test fails when the stall is not absorbed.

``throughput_snr28`` delivers every sector and matches the model, but track 2
has 11 bit errors over the six sectors, one above the case limit, and it is
listed in ``dv/known_issues.txt``. On earlier revisions of timing recovery the
loops lost lock at 28 dB in the second and later sectors, which then aborted.

Three passes take about 14,460 clocks, more than the sector period of 9,912
clocks, so back-to-back sectors miss the pass deadline of the absorbed-stall
rules and some of them are cut, however short the stall. Two tests run three
passes a round on either side of that rule, and each sector loads the
canceller taps.

* ``throughput_stall_3pass`` adds 20,960 bits of postamble to each sector, for
  a period of 15,501 clocks, and stalls the sink for 7,750 of them, within the
  10,893 clocks that the rules allow there. Each sector loads wrong canceller
  taps (-34 at the centre), so that its second pass changes decisions and its
  round runs all three passes. The test passes on the conditions above, with
  a latency limit of two periods (31,002 clocks).
* ``throughput_3pass_cut`` runs the sectors at the minimum gap with a stall of
  400 clocks per period, which meets the two rules that the specification
  gave before the pass deadline was added. The rules, applied with the pass
  counts that the model's early stop leaves (2, 3, 2, 3, 3 and 2), cut
  sectors 1, 2 and 3 and no other. The test passes when exactly those three
  messages and statistics records carry the ``cut`` flag, after any number of
  passes, when the cut interrupt is raised, and when nothing overruns.

Both passed with the RTL of revision ea714da (``make test-throughput``). In
``throughput_stall_3pass`` every round ran three passes and every sector's
last beat left 21,842 or 21,843 clocks (2.22 T) after its last sample. That
is above the 2T of the two-pass tests because sending waits for the end of
each 7,750-clock stall. Track 1 had 9 bit errors over the six
sectors, caused by the wrong taps, and the other tracks none. In
``throughput_3pass_cut`` sector 1 was cut after three passes and sectors 2
and 3 after two, and no track had a bit error.

The group took 6.5 minutes for three tests on a lightly loaded machine. On the
machine of these runs, loaded well beyond its cores, each test took 2 to 5
minutes, most of it in the sample-path model. The two three-pass tests took
2 to 6 minutes each on that machine.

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

Each SNR point runs 19 single full sectors of 36,864 bits on three tracks
(2,101,248 bits) with their own channel seed. The channel has the default
pulse (PW50 of 2 bits), three readers, two outer interfering tracks and white
noise, at a rate ratio of 0.9375 with no rate offset, jitter or skew. The SNR
is the pulse amplitude over the noise deviation.

The fixed-point side is the bit-exact model, and the RTL is matched to it in
the simulator on a subset of the sectors. One full sector took 8.6 s in the
bit-exact model and about 15 s in the simulator on a lightly loaded machine
(``make test-long``), and a replay in the simulator needs the model's
messages as well. A replay therefore takes about 25 s per sector on a quiet
machine, or about 8 minutes on three processes for the 57 sectors of a
three-point run. On the
loaded machine of these runs a replay took about a minute and a half per
process. A replay passes
when every message matches the model.

A sector that aborts or fails sync in a model is counted as lost and left out
of that model's BER. A point counts toward the gap only if each model
delivered at least two million bits there, and the gap is interpolated on
log10 BER between the two points around 1e-3.

The run below (``make accuracy`` at 19, 20.5 and 22 dB) was made on the
current revision, with the two-sample slicer of timing recovery. The models
took 17 minutes on three processes.

=======  ================================  ================================
SNR dB   Fixed-point BER (lost sectors)    Double-precision BER (lost)
=======  ================================  ================================
19.0     8.69e-02 (5)                      8.97e-02 (6)
20.5     5.31e-02 (3)                      6.19e-02 (3)
22.0     4.41e-02 (0)                      3.49e-02 (0)
=======  ================================  ================================

The target is not met, and the gap cannot be measured as the target defines
it. At every point some sectors abort, and in others a track loses timing
lock part of the way through and about half of its later decisions are wrong.
These tracks set the BER in both models, so neither curve reaches 1e-3 and
no point below 22 dB has two million delivered bits.

Leaving out every track with more than 10% of its bits wrong, which is not
the target's measure, gives the following BER. The fixed-point curve reaches
1e-3 at 21.1 dB, and the double-precision curve is already below it at 19 dB,
so the gap there is more than 2 dB.

=======  ================================  ================================
SNR dB   Fixed-point BER (bits)            Double-precision BER (bits)
=======  ================================  ================================
19.0     5.64e-03 (1,290,240)              6.58e-04 (1,179,648)
20.5     1.46e-03 (1,585,152)              5.75e-05 (1,548,288)
22.0     5.53e-04 (1,916,928)              1.43e-05 (1,953,792)
=======  ================================  ================================

The loss appears to lie in the sample path rather than in detection. In a
separate trial of one sector at 20.5 dB, outside ``make accuracy``, the
fixed-point chain made 155 errors, the double-precision detector on the
fixed-point equalized samples 153, and the double-precision chain 18.

On earlier revisions of timing recovery the loops lost lock at every point
from 26 dB down, and the gap could not be measured at all (``make accuracy``
at 23 to 26 dB with 19 sectors each). On the revision before the
delayed-decision slicer the RTL matched the model on all 19 sectors at 23 dB
and on the first sector at 24, 25 and 26 dB. On the current revision the RTL
matched the model on the first sector at 19, 20.5 and 22 dB, including each
track's bit errors (for example 185, 91 and 189 at 19 dB). The other sectors
were not replayed.
