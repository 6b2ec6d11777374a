..
   ==========================================================================
   acquisition.rst : assisted acquisition engine rules
   ==========================================================================

=================================
Dwarka-GNSS Acquisition Engine
=================================

1. Design
=========

The acquisition engine is not yet built. Its register block (0x02000)
answers PSLVERR until it is. This page fixes the rules that its design and its
reference model must follow, so that they can be written apart.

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

2. Rules
========

2.1 Sign Changes Inside the Snapshot
------------------------------------

A snapshot of a 4 ms code contains one code period boundary, and the
secondary code or data can change sign there. Each correlator therefore keeps
two partial sums: the replica's code wrap, as it passes the correlator, closes
the first sum and starts the second. The power of a hypothesis is the larger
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
