..
   ==========================================================================
   design_review.rst : review findings and the tests that cover them
   ==========================================================================

=========================
Dwarka-GNSS Design Review
=========================

1. Findings
===========

The architecture was reviewed against the requirements by working concrete
cases through it. Every finding below was fixed in the architecture before the
RTL was written. The last column names the test or run that covers it, or
says plainly that it is not yet tested. Test names are those of
``dv/tests.list`` and are run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-1
     - high
     - A memory code with L mod 64 = 1 at 10.23 Mcps. At the wrap all 24
       generators ask for word B with 9 cycles of slack against a 26-cycle
       round robin, and most underrun.
     - Each generator keeps a copy of its first word, loaded while ARMED, and
       takes it at the wrap while prefetching B + 1.
     - ``code_wrap``: 24 generators started on one sample with memory
       codes of L mod 64 = 1, 2 and 3 at 10.23 Mcps, chips and replicas
       exact and no CODE_UNDERRUN. ``top_memory_wrap`` and
       ``top_memory_wrap_d``: the same at the top level, dumps bit-exact.
   * - DR-2
     - high
     - K counted in epochs only. A 1,023-chip code at 10.23 Mcps with K = 1
       overruns the loops and a replaced request loses its commit, and a 4 ms
       code with K = 20 overflows 20 ms accumulators.
     - The commit check bounds the nominal integration to 1 to 20 ms by
       multiply and compare, and the base rate below 7/8 chip per sample. An
       overrun keeps the commit and takes the newer dump.
     - ``top_commits`` and ``regs_d`` (limits), ``trk_d`` (an overrun with a
       commit queued, a torn read), ``make formal`` (queue order of the
       loops). The per-update cycle bound is asserted in every simulation,
       not proved.
   * - DR-3
     - high
     - A commit with a late start is rejected but never ends, so the band's
       staging stays locked.
     - Every commit ends with COMMIT_DONE and a result code, and commits to
       ARMED channels apply at once.
     - ``top_commits``, ``corr``, ``regs_d``
   * - DR-4
     - high
     - After reset a channel starts with a zero code rate and never dumps,
       and a retask runs its first integration on the old Doppler.
     - At the start the staged initial carrier word, code rate and aiding
       load straight into the active words.
     - ``top_single_channel``, ``top_commits`` (retask from -30 kHz to
       +40 kHz)
   * - DR-5
     - high
     - PPS with f > 2/3 gives c = 3, a cycle phase that never occurs, so there
       is no edge and no flag.
     - The edge is c clock cycles after the tick of S, counted in cycles.
     - ``top_pps``, ``tm``
   * - DR-6
     - medium
     - A software carrier word written after the loops computed the aiding
       leaves the code rate with stale aiding.
     - The aiding term is recomputed whenever the pending carrier word
       changes, and the pending set is taken whole.
     - ``top_override``, ``nco_directed``, ``nco_random``
   * - DR-7
     - medium
     - A carrier loop left open for 2 s on a ramp is closed with a stale
       state, and the NCO steps.
     - While a loop is open, each update loads its frequency state from the
       word in use and clears its rate state.
     - ``top_override`` (100 ms of ramp, not 2 s)
   * - DR-8
     - medium
     - A reuse job after reset correlates uninitialized snapshot RAM.
     - Snapshot-valid bit with band and T0.
     - ``acq_reuse`` (reuse after reset, after an aborted capture and across
       bands, a fresh capture and T0 each time), ``acq_abort``
   * - DR-9
     - high
     - BOC(1,1) on half-chip hypotheses loses 12 dB halfway between
       hypotheses, so detection falls near 40 %.
     - Sine- and cosine-phased replicas per correlator, powers summed.
     - ``acq_detect`` (40 trials at 40 dB-Hz, L1-B BOC(1,1), random code
       phase and Doppler): 34 detected, below the 95 % target, listed as a
       known issue. ``acq_directed``, ``top_acq_boc_s``
   * - DR-10
     - medium
     - A single-port measurement FIFO breaks either the 200-cycle collection
       or the APB bound.
     - Two-port RAM, one write and one read port.
     - ``top_epoch_fifo_s`` and ``top_epoch_fifo_d`` (pops at full rate
       during collection at the 128-sample period), ``tm``
   * - DR-11
     - medium
     - A serial reload of the replica delay line gives 540,672 cycles per
       bin.
     - The delay line loads in parallel during the drain.
     - ``acq_throughput`` (532,128 cycles per bin of 8,184 hypotheses),
       ``acq_smoke``

2. Findings of the Second Review
================================

A second reading of the plan found the cases below. Each held for the plan and
was settled in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - SR-1
     - high
     - An override word that makes the code rate zero stops the code, so no
       boundary comes, a STOP never ends and the band's staging stays locked.
     - The summed code rate is clamped to within BASE_RATE / 128 of the
       checked base rate, so every running channel reaches its next boundary.
     - ``nco_directed`` (clamp at both ends), ``top_override_zero``
   * - SR-2
     - high
     - A sign change of the secondary code inside the 4 ms snapshot cancels
       the acquisition peak.
     - Two partial sums per correlator, split at the code wrap, with the
       larger power of their sum and difference.
     - ``acq_directed`` (sign changes at 25, 50 and 75 % of the snapshot),
       ``acq_detect`` (random data symbols)
   * - SR-3
     - high
     - A slew held as a pending word repeats every integration, or is cut
       short by the next boundary.
     - The slew is a one-shot command with a remainder carried across
       boundaries, and a new slew waits for the current one.
     - ``nco_directed`` (advance, retard, carried remainder, held second
       command), ``top_side_peak``
   * - SR-4
     - medium
     - No base rate passes both the 1 ms and the 20 ms check, so K cannot be
       changed without a restart.
     - The integration check has a tolerance of 32 samples at both limits,
       and the accumulators are sized for 613,832 samples.
     - ``top_commits``, ``regs_d``
   * - SR-5
     - high
     - A new epoch command latches again while the previous epoch is being
       collected, corrupting its records.
     - The late margin of an epoch command is 128 samples, the minimum
       period.
     - ``top_epoch_fifo_s``, ``top_epochs_on_tick``, ``tm``
   * - SR-6
     - medium
     - The second-peak search ignores the code wrap, so a signal between the
       last and the first hypothesis is never detected.
     - Peak distance is taken modulo 2L half chips and the hypothesis count
       is at most 2L.
     - ``acq_directed`` (a signal halfway between hypotheses 2L - 1 and 0,
       BOC and BPSK), ``acq_queue`` (a count above 2L refused)

3. Findings on the Quarter-Chip Search
======================================

The quarter-chip cells and the detection on the bin's floor (acquisition
specification, Sections 5.2, 5.3 and 6.3) were reviewed before their RTL. The
findings and their settlement are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - QR-1
     - medium
     - A narrow window around a strong BOC(1,1) signal. The floor holds the
       main peak and its lobes, so the main-to-mean ratio has a ceiling
       (about 4.6 for 8 hypotheses) and a threshold set for 256 hypotheses
       never detects it.
     - The main peak leaves the floor, which raises the ceiling to about
       (COUNT - 1) / 0.7. The lobes stay, because leaving them out needs
       the powers on both sides of every new maximum. The specification
       states that the threshold is set for the job's window.
     - ``acq_limits`` (8 hypotheses around a 48 dB-Hz signal, threshold 2.5,
       detected)
   * - QR-2
     - medium
     - ABORT while the power unit holds a correlator for its neighbour. The
       next job's first hypothesis pairs with the stale one, and its result
       gets a stale candidate.
     - ABORT discards the held correlator and the power and peak pipelines
       (Section 7.3).
     - ``acq_abort`` (ABORT in the stream of a pass whose previous
       correlator is held, then BOC jobs bit-exact against the model)
   * - QR-3
     - medium
     - The study's 96 % at 40 dB-Hz is within one standard error of 95 %, so
       the fixed-seed test may still fail.
     - The test's own 40 seeds were run through the model with the
       test's threshold before the RTL (39 of 40). No further gain was
       sought.
     - ``acq_detect``
   * - QR-4
     - low
     - The study compares the new engine at 1 % false alarms with the old one
       at 0.5 %.
     - Section 9 compares both at 1 %.
     - ``make acq-study-final``
   * - QR-5
     - low
     - The quarter cell before hypothesis 0 mixes the splits of 2L - 1 and
       0, and its difference sum is no split of the quarter replica.
     - That cell is formed from the whole sums.
     - Model check of every cell against sample-by-sample sums at
       ``FIRST = 2L - 3`` (``dv/model/test_acq_model.py``), then
       ``acq_directed`` (a signal halfway between 2L - 1 and 0)
   * - QR-6
     - low
     - The last hypothesis of a window has no quarter cell, so a signal a
       quarter chip after it is found 4.6 dB weaker.
     - None in the engine, because its neighbour is not drained. The
       specification tells software to extend the window by one.
     - Not tested
   * - QR-7
     - low
     - A dead front end gives every power 0, and 0 >= 0 sets DETECTED.
     - DETECTED also needs a main peak above zero.
     - Model check of an all-zero table (``dv/model/test_acq_model.py``).
       No directed test with a constant input.
