..
   ==========================================================================
   acquisition.rst : assisted acquisition engine rules
   ==========================================================================

=================================
Dwarka-GNSS Acquisition Engine
=================================

1. Design
=========

Software pushes job descriptors into a queue of four. A job names the band,
the code (Gold parameters, or a memory code base and length), a BPSK or
BOC(1,1) replica, the Doppler window (start, step and number of bins), the
hypothesis window (first half-chip hypothesis and count), the detection
threshold and whether to reuse the last snapshot. A job captures a 4 ms
snapshot of 16,368 samples at 4.092 Msps from the decimator, whose outputs
each sum seven full input samples and half of the shared boundary sample, and
records its start sample count ``T0``. The code is written into a replica
buffer of 16,384 chips. For each Doppler bin and each pass of 256 hypotheses
the snapshot streams through the bin's carrier wipe-off into 256 correlators,
where correlator ``k`` sees the replica delayed by ``k`` half-chips. A pass
costs at most 16,668 cycles, so the 8,184 hypotheses of a 4,092-chip code take
at most 533,376 cycles per bin.

For a BOC(1,1) job the power unit also forms, from the sums of two adjacent
correlators, the cell a quarter chip after each hypothesis, and keeps the
larger of the two cells. A job is detected when its main peak stands far
enough above the mean power of the rest of its bin. The second peak is
reported beside it.

The registers, queues and commands are specified in the interface
specification (Section 6). This page gives the arithmetic of the search
exactly, so that a reference model computes the same result registers bit for
bit. All arithmetic below is exact integer arithmetic unless a width is
stated, and ``floor`` rounds towards minus infinity.

2. Rules
========

2.1 Sign Changes Inside the Snapshot
------------------------------------

A snapshot of a 4 ms code contains one code period boundary, and the
secondary code or data can change sign there. Each correlator therefore keeps
two partial sums: the replica's code wrap, as it passes the correlator, closes
the first sum and starts the second. The power of a cell is the larger
of the powers of the sum and of the difference of the two partial sums (for a
BOC(1,1) job, of both replica phases). The pass length does not change.

2.2 Peak Distance
-----------------

Code phase is periodic, so the distance between two hypotheses ``h1`` and
``h2`` of a code of ``L`` chips is ``min(|h1 - h2|, 2L - |h1 - h2|)`` half
chips. The second peak is the largest power in the main peak's bin at a
distance of more than two half chips from it. The hypothesis count of a job is
at most ``2L``, and a job asking for more is refused with PSLVERR.

2.3 Snapshot Reuse
------------------

A snapshot-valid bit with the snapshot's band and ``T0`` is cleared by reset
and by an aborted capture. A job that asks to reuse the snapshot captures a
new one unless a valid snapshot of its own band is held.

2.4 Decimator
-------------

The decimator in ``dwk_fe`` runs continuously on the band and with the SHIFT
that the running job selects, and on band 0 with SHIFT 0 while no job runs.
Input sample ``t`` of the band has the level ``x(t) = 2c + 1``. Pair ``m``
covers the input samples ``15m`` to ``15m + 14`` and gives two outputs:

- ``A = 2 * (x(15m) + ... + x(15m + 6)) + x(15m + 7)``;
- ``B = x(15m + 7) + 2 * (x(15m + 8) + ... + x(15m + 14))``.

Each output ``v`` is requantized to the code
``c' = min(max(floor(v / 2^(SHIFT + 1)), -8), 7)``, which stands for the level
``2c' + 1``. With ``T0 = 15 * m0``, snapshot sample ``2j`` is output A of pair
``m0 + j`` and snapshot sample ``2j + 1`` is output B of that pair.

3. Snapshot and Replica
=======================

3.1 Capture
-----------

A job starts in the cycle in which the engine takes it from the job queue,
which is the cycle after the PUSH completes when the engine is idle. Let
``ts`` be the sample count of the latest tick at or before that cycle (0
before the first tick). The capture takes the first decimator pair whose
first input sample ``15 * m0`` is greater than ``ts``, so ``T0 = 15 * m0``,
and the 16,368 outputs that follow without a gap. The snapshot samples
``n = 0 .. 16,367`` are written as ``sI(n) = 2 * cI'(n) + 1`` and
``sQ(n) = 2 * cQ'(n) + 1``. The decimator's band and SHIFT are those of the
job from its start until its result is written or dropped.

A capture overwrites the held snapshot, so SNAP_VALID is cleared when a
capture starts and set with the job's band and ``T0`` when it completes.
SNAP_BAND, like ACQ_SNAP_T0_LO and ACQ_SNAP_T0_HI, reads zero while
SNAP_VALID is clear.
A job searches the held snapshot without a capture when REUSE is set and
SNAP_VALID is set with SNAP_BAND equal to the job's band. The result carries
the ``T0`` of the snapshot that was searched.

3.2 Replica Code
----------------

The replica code has ``L = LENGTH`` chips ``c(i)``, ``i = 0 .. L - 1``. For a
Gold job ``c(i)`` is chip ``i`` of the generator of the datapath
specification (Section 2.1) with the job's STAGES, TAPS and INIT. For a memory
job ``c(i)`` is bit ``i mod 64`` of word ``BASE + floor(i / 64)`` of the
band's code SRAM as corrected by its SECDED check, read while the job runs.
A chip bit of 0 stands for the value ``+1`` and a chip bit of 1 for ``-1``,
so ``v(i) = 1 - 2 * c(i)``.

3.3 Hypotheses and Replica Phases
---------------------------------

The replica advances by one quarter chip per snapshot sample, and a
hypothesis is a half chip. Hypothesis ``h`` (0 to ``2L - 1``) is the code
phase of ``h / 2`` chips at snapshot sample 0. At snapshot sample ``n`` it
uses the half chip ``j(h, n) = (h + floor(n / 2)) mod 2L``, that is chip
``i = floor(j / 2)`` and half ``e = j mod 2`` of that chip, in its quarter
``u = n mod 2``. The replica values are listed below.

==========================  ================================================
Replica                     Value at sample ``n``
==========================  ================================================
BPSK                        ``rS(h, n) = v(i)``
BOC(1,1), sine phase        ``rS(h, n) = v(i) * (1 - 2e)``
BOC(1,1), cosine phase      ``rC(h, n) = v(i) * (1 - 2e) * (1 - 2u)``
==========================  ================================================

Over one chip the sine phase is (+, +, -, -) and the cosine phase
(+, -, -, +) times ``v(i)``. A BPSK job has no cosine phase.

4. Carrier Wipe-off
===================

Bin ``b`` (0 to BINS - 1) has the frequency word
``F(b) = (DOPPLER + b * STEP) mod 2^32``. The carrier phase of snapshot
sample ``n`` in bin ``b`` is

``theta(b, n) = (n * F(b)) mod 2^32``,

a 32-bit accumulator that restarts from 0 at sample 0 of every pass. The
table index is ``k = floor(theta / 2^26)`` and the table is that of the
channels (datapath specification, Section 5.1):

``COS[k] = floor(6 * cos(2 * pi * (k + 0.5) / 64) + 0.5)``,
``SIN[k] = floor(6 * sin(2 * pi * (k + 0.5) / 64) + 0.5)``.

The wiped-off sample is

``xI(n) = sI(n) * COS[k] + sQ(n) * SIN[k]``,
``xQ(n) = sQ(n) * COS[k] - sI(n) * SIN[k]``,

so a bin whose word equals the signal's carrier frequency in cycles per
snapshot sample times 2^32 removes that carrier, as the channel NCO does with
the same word. ``|xI|`` and ``|xQ|`` are at most 135, and
``xI^2 + xQ^2`` at most 18,450.

5. Correlation and Power
========================

5.1 Partial Sums
----------------

The code wrap passes hypothesis ``h`` at the sample

``w(h) = 2 * (2L - h)`` for ``h > 0`` and ``w(0) = 4L``,

the first even sample after sample 0 at which ``j(h, n)`` is 0. When
``w(h)`` is 16,368 or more the second sum is empty. For each replica ``r``
(``rS``, and ``rC`` for BOC(1,1)) the partial sums are

``I1 = sum(xI(n) * r(h, n))`` and ``Q1 = sum(xQ(n) * r(h, n))`` over
``0 <= n < min(w(h), 16,368)``,

``I2`` and ``Q2`` the same sums over ``w(h) <= n < 16,368``.

Every sum is exact and below 2^22 in magnitude, so 23 bits signed hold it.
A code shorter than 4,092 chips wraps more than once in the snapshot, and
only the first wrap splits the sums.

5.2 Quarter-Chip Cells
----------------------

The sine and cosine replicas of hypotheses ``h`` and ``h + 1`` together span
both replicas one snapshot sample (a quarter chip) later. A BOC(1,1) job
therefore forms, for each hypothesis ``h(i)`` of Section 6.1 with
``i < COUNT - 1`` and its neighbour ``g = h(i + 1)``, the quarter cell sums

``S'1 = (S1(h) + S1(g) + C1(h) - C1(g)) / 2``,
``C'1 = (S1(g) - S1(h) - C1(h) - C1(g)) / 2``,

and the same for the second partial sums and for the Q sums, where ``S`` are
the sums of ``rS`` and ``C`` those of ``rC``. Every numerator is even, so the
division is exact. ``S'`` and ``C'`` equal the sums of the sine and cosine
replicas of the quarter chip ``2h + 1``, split at sample ``w(h) - 1``, the
quarter replica's own wrap. The exception is ``g = 0``, whose sums are not
split, and there the quarter cell is formed from the whole sums
(``S'1 = S'``, ``C'1 = C'`` and the second sums 0). Every quarter cell sum,
and the sum and the difference of its two partial sums, weighs each
``xI(n)`` or ``xQ(n)`` by +1 or -1, so the bounds of Section 5.1 hold for
them. The last hypothesis of the window (``i = COUNT - 1``) has no quarter
cell, even when the window covers the whole code, so software that needs the
quarter chip after its last hypothesis extends the window by one.

5.3 Power
---------

With the sums of a cell,

``P+ = 2 * ((IS1 + IS2)^2 + (QS1 + QS2)^2) + (IC1 + IC2)^2 + (QC1 + QC2)^2``,
``P- = 2 * ((IS1 - IS2)^2 + (QS1 - QS2)^2) + (IC1 - IC2)^2 + (QC1 - QC2)^2``,

where ``IS`` and ``QS`` are the sums of the sine phase and ``IC`` and ``QC``
those of the cosine phase, and the cell power is ``max(P+, P-)``. A BPSK job
has no cosine terms and no quarter cells. The cosine phase has half the weight
of the sine phase because it carries little of the signal at the cell's own
code phase and adds its noise. The power of hypothesis ``h`` in bin ``b`` is
``P = max(PG, PQ)`` with ``PG`` the power of the hypothesis' own cell and
``PQ`` that of its quarter cell (0 where there is none). Because the two
replicas are orthogonal, ``P`` is below ``2 * 16,368^2 * 18,450 < 2^44``. The
engine keeps the 32-bit power

``R(b, h) = floor(P / 2^12)``

with the flag ``U(b, h) = 1`` when ``PQ > PG`` and 0 otherwise, and every
compare of the peak search and the detection is made on ``R``.

6. Peak Search and Detection
============================

6.1 Processing Order
--------------------

The engine searches the bins in the order ``b = 0 .. BINS - 1``. In each bin
it searches the hypotheses ``h(i) = (FIRST + i) mod 2L`` for
``i = 0 .. COUNT - 1``, in passes of 256: pass ``p`` holds
``i = 256p`` to ``min(256p + 255, COUNT - 1)``. The processing order is bin
first, then ``i``, so hypothesis ``h(i)`` of bin ``b`` comes before
``h(i')`` of bin ``b'`` when ``b < b'``, or ``b = b'`` and ``i < i'``.

6.2 Main and Second Peak
------------------------

The main peak is the hypothesis ``h1`` and bin ``b1`` of the largest ``R``
of the job, the first in processing order among equal values. The second
peak is the hypothesis ``h2`` of the largest ``R`` of bin ``b1`` among the
hypotheses of the job at a distance of more than 2 from ``h1`` (Section
2.2), the first in processing order among equal values. When no hypothesis of
bin ``b1`` is that far from ``h1``, the second peak power and hypothesis are
zero.

6.3 Detection
-------------

The noise floor ``F`` is the sum of ``R(b1, h)`` over the hypotheses of the
main peak's bin other than ``h1``. The job is detected when
``R(b1, h1) > 0`` and

``256 * (COUNT - 1) * R(b1, h1) >= THRESHOLD * F``,

compared as unsigned integers without rounding (the left side is below 2^55
and the right below 2^63). THRESHOLD is therefore the ratio of the main peak
to the mean power of the rest of its bin, in units of 2^-8. A job of one
hypothesis has ``F = 0`` and is detected whenever its power is not zero. The
second peak does not take part in the decision.

The main peak's neighbours stay in ``F``. For BOC(1,1) they hold about 0.7
of the main peak, so the ratio cannot pass about ``(COUNT - 1) / 0.7``
however strong the signal, and a window of a few hypotheses needs a low
THRESHOLD. The noise-only ratio grows with COUNT and BINS, so the THRESHOLD
for a given false-alarm rate is set for the job's window. On the model
(Section 9), the noise-only ratio has its 99th percentile at 5.7 for 256
hypotheses and five bins, and at 7.4 for 8,184 hypotheses and five bins.

6.4 Result
----------

The result registers of a completed job hold the values listed below.

==================  ========================================================
Register            Value
==================  ========================================================
ACQ_RES_STATUS      VALID 1, DETECTED as Section 6.3, ABORTED 0, the job's
                    BAND, BOC and TAG
ACQ_RES_MAIN        ``R(b1, h1)``
ACQ_RES_SECOND      ``R2``
ACQ_RES_HYP         ``h1``, ``b1`` and QUARTER ``U(b1, h1)``
ACQ_RES_SECOND_HYP  ``h2``, or 0 when there is no second peak
ACQ_RES_T0_LO/HI    ``T0`` of the snapshot searched
==================  ========================================================

An ABORTED result has VALID 1, DETECTED 0, ABORTED 1, the job's BAND, BOC and
TAG, and every other field zero.

7. Sequence and Timing
======================

7.1 Job Sequence
----------------

A job runs in three steps:

1. The capture (unless the snapshot is reused) and the replica fill start
   together. A Gold fill takes one cycle per chip. A memory fill reads
   ``ceil(L / 64)`` words through the band's code SRAM arbiter, below the
   channel generators and APB.
2. When both are done, the bins are searched in processing order.
3. The result is written to the result queue, or waits there while the
   queue is full. ACQ_STATUS.BUSY is set from the start of the job until its
   result is written or dropped, and the next job starts in the cycle after.

A capture lasts about 368,280 cycles (4 ms of input), so a Gold fill always
ends first.

7.2 Passes
----------

Each pass loads the 256 half chips of its hypotheses into the replica delay
line in 256 cycles, while the correlators of the previous pass are drained
one per cycle into the power unit and the peak search. It then streams the
16,368 samples at one per cycle. Before the load, five cycles place the
replica buffer's read position at the pass's first half chip. After the last
pass, a final drain takes one cycle for each hypothesis of that pass, and the
result follows the last drained correlator through the power unit and the
peak search. The power unit holds each drained correlator until its
neighbour is drained, which may be a pass later, and passes the last
hypothesis of a bin on in the cycle after it arrives. A pass therefore takes
16,629 cycles, and a bin of 32 passes 532,128 cycles (``make
test-acq_throughput``), within the budget of
16,668 cycles per pass and 533,376 per bin.

The final drain has ended before the result is written, so the search of the
next job starts as soon as its own capture and fill are done, however short
the last pass and the fill.

7.3 Abort
---------

ABORT ends a running job at once in any step. It discards the correlator
that the power unit holds for its neighbour and everything in the power and
peak pipelines, so nothing of the aborted job reaches the next one. An ABORT
during the capture
leaves SNAP_VALID clear, and one during the fill or the search keeps the
snapshot. ABORT does not change the result of a job that has completed its
search and waits for room in the result queue. That result is written when a
POP makes room. Code SRAM reads of an aborted memory fill that
were already granted are received and discarded before the next job's fill
starts.

8. Structure
============

The engine is built from the units listed below. The snapshot RAM
(2,048 x 64, eight 8-bit samples per word with I in the low nibble) and the
replica buffer (256 x 64, chip ``i`` in bit ``i mod 64`` of word
``floor(i / 64)``) sit behind the single-port RAM wrapper.

===================  ==========================================================
Unit                 Function
===================  ==========================================================
``dwk_acq``          Registers, commands, job and result queues, job sequence
``dwk_acq_capture``  Decimator sink and snapshot writes
``dwk_acq_fill``     Replica fill from the Gold generator or the code SRAM
``dwk_acq_feed``     Replica half chips for the delay line, with prefetch
``dwk_acq_seq``      Pass sequence, snapshot stream, carrier NCO, wipe-off and
                     pair sums
``dwk_acq_array``    ``NUM_CORRELATORS`` correlators in groups of eight, each
                     group with its own copy of the broadcast registers
``dwk_acq_power``    Hypothesis and quarter cell of one drained correlator per
                     cycle, the better cell kept, 16 stages
``dwk_acq_peak``     Sorted list of six per bin, bin power sum, main and
                     second peak, threshold compare
===================  ==========================================================

The number of correlators is the parameter ``NUM_CORRELATORS`` of
``dwk_acq`` and ``dwk_top``, 256 in the product. It must be a multiple of
eight from 8 to 256, which is checked at elaboration. A smaller engine sweeps
each bin in more passes of ``NUM_CORRELATORS`` hypotheses, in the same
processing order, and writes the same result registers for the same job. It
is used by the layout runs of reduced size (``syn/README.rst``), and the
tests ``acq_directed_c16`` and ``acq_sequence_c16`` run it at 16 correlators
against the model's results.

The stream reaches the correlators as one operation per cycle. Two
consecutive samples are combined into their sum, which the sine phase takes,
and their difference, which the cosine phase takes, so each correlator has one
adder for I and one for Q that the two phases share. Each sum is held in a
12-bit low and an 11-bit high half, and the carry into the high half is added
at the next update, which keeps every carry chain of the array at 12 bits.

9. Detection Study
==================

The rules of Sections 5.2, 5.3 and 6.3 were chosen with the bit-true model
(``dv/model/acq_study.py``). Every trial is one of the detection test's
signal or noise-only trials (L1-B BOC(1,1), a random symbol per code period,
code phase and Doppler uniform over a window of 256 hypotheses and five bins
of 125 Hz, the front end and decimator of Section 2.4), drawn from seeds apart
from the test's own. Each decision has its threshold set to the 99th
percentile of its statistic on the noise-only trials, so every variant is
compared at a false-alarm rate of 1 %. A detection counts only with the main
peak within one half chip and one bin of the truth.

The ranking run (``make acq-study``, 300 noise-only trials and 120 signal
trials at each level) gave the figures below for the decision on the peak
ratio, against the engine before the change.

=============================================  ===========  ============
Variant                                        40.0 dB-Hz   38.5 dB-Hz
=============================================  ===========  ============
Half-chip cells, cosine weight 1 (before)      103 of 120   78 of 120
Snapshot SHIFT 1 instead of 2                  99 of 120    69 of 120
Snapshot SHIFT 3 instead of 2                  99 of 120    72 of 120
Four-sample boxcar instead of 7.5 samples      49 of 120    25 of 120
Half-chip cells, cosine weight 1/2             76 of 120    48 of 120
Half-chip cells, sine phase alone              52 of 120    32 of 120
Quarter-chip cells, cosine weight 1            107 of 120   81 of 120
Quarter-chip cells, cosine weight 1/2          109 of 120   83 of 120
Quarter-chip cells, sine phase alone           111 of 120   82 of 120
=============================================  ===========  ============

The shorter boxcar keeps the BOC(1,1) lobes but lets twice the noise
bandwidth alias into the snapshot, and a flatter filter of the same noise
bandwidth needs a longer, overlapping filter in the decimator. The requantization
is at its best at SHIFT 2. Between half-chip hypotheses the cosine phase
carries most of the signal, so it cannot be dropped there, while on a
quarter-chip grid the sine phase carries most of it everywhere.

The finalists were then run on 1,000 noise-only trials and 200 signal trials
at each level (``make acq-study-final``), with the two decisions on the peak
ratio and on the mean power of the main peak's bin.

=============================================  ========  ===========  ============
Variant                                        Decision  40.0 dB-Hz   38.5 dB-Hz
=============================================  ========  ===========  ============
Half-chip cells, cosine weight 1 (before),     ratio     168 of 200   111 of 200
threshold 2.0 (0.5 % false alarms)
Half-chip cells, cosine weight 1               ratio     172 of 200   120 of 200
Half-chip cells, cosine weight 1               mean      183 of 200   139 of 200
Quarter-chip cells, cosine weight 1            mean      189 of 200   156 of 200
Quarter-chip cells, sine phase alone           ratio     186 of 200   153 of 200
Quarter-chip cells, sine phase alone           mean      189 of 200   165 of 200
Quarter-chip cells, cosine weight 1/2          ratio     187 of 200   155 of 200
Quarter-chip cells, cosine weight 1/2          mean      192 of 200   171 of 200
=============================================  ========  ===========  ============

Neither change alone reaches 95 % at 40 dB-Hz. Together, the quarter-chip
cells with the cosine phase at half weight and the decision on the bin's mean
power detect about as many at 38.5 dB-Hz (171 of 200) as the engine before
the change did at 40 dB-Hz at the same false-alarm rate (172 of 200), a gain
of about 1.5 dB. The quarter cells double the squares of the power unit but
leave the array, the pass and the snapshot unchanged.

The engine as built leaves the main peak out of the floor (Section 6.3). The
same run gives it a noise-only 99th percentile of 5.64, so the detection test
uses a THRESHOLD of 1,472 (5.75). At that threshold the model detects 10 of
the 1,000 noise-only trials, 192 of 200 signal trials at 40 dB-Hz and 172 of
200 at 38.5 dB-Hz, all in the right cell. On the detection test's own 40
seeds it detects 39 at 40 dB-Hz, and none of the noise-only test's 40.

Over every hypothesis of the code (8,184, five bins, ``make acq-window``,
200 noise-only trials and 40 signal trials at 40 dB-Hz), the noise-only ratio
has its 99th percentile at 7.38. The main peak is in the right cell in 39 of
the 40 signal trials, and 33 of them pass a threshold of 7.38.

Synthesized alone at the slow corner (``make synth-acq``), the engine grew
from 311,519 cells and 5,905,339 um2 to 337,416 cells and 6,334,118 um2, of
which 621,073 um2 are SRAM macros before and after. The change adds 25,897
cells, 4,695 of them registers, and 428,779 um2 (7.3 %), both builds made
for the clock. Built for speed, as ``make synth-acq`` now builds it, the
engine has 346,414 cells and 6,414,832 um2, and its power unit and peak
search meet 10.861 ns with 1.86 ns and 2.57 ns to spare. In the full design
of build D (``make synth``), the worst path ending in the engine meets the
clock with 1.46 ns to spare.
