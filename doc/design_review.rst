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
       loops, and ``service``, which proves a request served within 1,000
       cycles per channel at two channels).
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
     - ``trk_ramp_s`` (2 s of ramp, then 500 ms closed), ``top_override``
       (100 ms of ramp)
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

3. Findings on the Code SRAM Arbitration
========================================

A window read could wait behind the 24 generators and the two fetches of a
channel armed during its wait, 34 cycles in all against the 32-cycle APB
bound. The change that put APB into the generators' round robin was reviewed
before its RTL, and the findings below were settled in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - CA-1
     - high
     - A window read arrives with all 24 generators asking and a channel
       armed while it waits. Both generators of that channel fetch B and
       then B + 1 ahead of it, so the read completes 34 cycles after its
       setup cycle.
     - APB takes position 24 of the generators' round robin. Every other
       position is served at most once during a wait, so a grant comes
       within 27 cycles and a window read completes within 32. The
       generators' worst slack is 159 cycles.
     - ``code_sram_wait`` (every generator asking, the armed channel's
       second words and the window read at every offset and scrub phase,
       27 cycles reached, 29 with the former priority), ``top_code_wait``
       (bursts of all 24 generators under window reads and the scrubber at
       full pace, a channel armed again, 27 cycles and an APB access of 32
       reached, dumps bit-exact), ``make formal`` (``sram``, the window read
       bound at four generators), the wait assertions of the code SRAM
       checker in every simulation
   * - CA-2
     - medium
     - A generator request still waiting when its channel stops or is armed
       again is served afterwards, so a stopped channel reads and counts
       ECC errors, and the first word after a retask waits behind it.
     - A generator withdraws its request from the cycle after an arm or a
       stop, and a fetch after the arm is a new request.
     - ``top_code_wait`` (a channel armed again under full load),
       ``top_memory_rewrite``, the withdrawal assertion of the memory code
       checker. A flipped bit in the withdrawn word is not yet
       tested
   * - CA-3
     - low
     - A memory-code channel started during the clear after reset gets no
       word until the clear ends and underruns.
     - The commit checks refuse a start of a memory code while the band's
       READY is low, with result NOT_READY and COMMIT_ERR, so no generator
       is armed on a memory code during the clear.
     - ``top_memory_early`` (starts of an idle channel and of a running Gold
       channel refused during the clear, no underrun, the same start after
       READY bit-exact), ``regs_d``, ``regs_s`` and ``regs_random_init``
       (start, update and stop with READY low, INVALID ahead of NOT_READY,
       the start after READY)
   * - CA-4
     - low
     - A window write of word B of a running channel is expected at the next
       period, but word B is read only after an arm.
     - The ordering rule states that a change of word B, or of any word of a
       code of at most 64 chips, takes effect at the next start.
     - ``top_memory_rewrite`` (words 0, 1 and 50 rewritten)

4. Findings of the Datapath Review
==================================

The finer carrier table, the 38-bit accumulators and the correlator pipeline
of the datapath specification (Sections 5.1 to 5.4) were reviewed in the
same way before their RTL was written. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DP-1
     - medium
     - The pipeline leaves open where the replicas of steps 1 and 2 come
       from. Formed from live channel state after the tick of a boundary,
       they would use the weights of a commit applied there, and an update
       of data W0 from 1 to 7 would add 48,870 too much to DP_I.
     - The replicas of a sample are registered from its code state and the
       weights and spacing in force at its tick, and a commit first reaches
       the replicas of the boundary sample.
     - ``top_commits`` (an update at a boundary changes K, weights, DE and
       DV, every dump word against the bit-true model, ticks three cycles
       apart), ``corr``
   * - DP-2
     - medium
     - A copy in cycle 3 that reads live fields takes values after a commit
       at the boundary, such as K = 1 and REF_DATA for a 20 ms dump.
     - K, REF_DATA and LAST are taken in cycle 1, SLEW in cycle 2 and the
       boundary time in cycle 3, before the commit and the next tick.
       DUMP_CARRIER and DUMP_CODE are the active words.
     - ``corr`` (its model takes these fields at the stated cycles under
       random commits, override and slew writes), ``top_commits``
   * - DP-3
     - low
     - A saturating last add of sample b - 1 in the copy cycle could miss
       the SAT flag of the dump of b.
     - The copy waits for the last add and reads the accumulators and SAT in
       cycle 4, before they clear at the end of that cycle.
     - The checker of ``dwk_corr_chan`` asserts in every test that no add of
       the previous sample meets the copy. ``corr_saturation`` checks SAT in
       a dump whose accumulators saturate earlier in the integration.
   * - DP-4
     - low
     - At the lower rate clamp an integration at the commit limit lasts
       618,666 samples, not 613,832, and a proof bounded at 613,832 misses
       it.
     - The bound is stated at 618,666 samples (120,936,829,680, below
       2^37).
     - ``make formal`` (``formal/corr/acc_limit.sby`` at 618,666 samples)
   * - DP-5
     - low
     - The wipe-off was compared with a limit of 1/1024 cycle that no
       requirement sets.
     - 1/1024 cycle is stated as the share of the specification's 1/256
       cycle given to the wipe-off.
     - ``make wipe-study``

5. Findings on the Quarter-Chip Search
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
     - ``top_acq_quarter_s``: the hypothesis last in the window, last with
       the window extended by one, at a pass edge and last of the code
   * - QR-7
     - low
     - A dead front end gives every power 0, and 0 >= 0 sets DETECTED.
     - DETECTED also needs a main peak above zero.
     - Model check of an all-zero table (``dv/model/test_acq_model.py``),
       and ``top_acq_constant_s`` with every sample on one code, including
       zero. A constant input whose main power is 1 can still be detected,
       because the statistic is a ratio with no floor of its own

6. Findings on the Reset Distribution
=====================================

The registered reset distribution (interface specification, Section 2.4)
was reviewed before its RTL. The findings and their settlement are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - RR-1
     - medium
     - The code SRAM clear was given as READY from cycle ``r + 4,097`` and
       as 4,096 cycles after the first edge out of reset, which is
       ``r + 4,098``.
     - Only the cycle ``r + 4,097`` is given.
     - ``top_ready_start``, ``top_reset_edges`` and ``top_regmap_code_s``
       (CODE_STATUS read clear when set up in cycle ``r + 4,096`` and set in
       ``r + 4,097``)
   * - RR-2
     - medium
     - A master that holds its access phase through the reset has it decoded
       after the reset and completed, so a write written before the reset
       takes effect, against "never completed".
     - The outcome is stated for such a master, and every setup at edges
       ``f + 1`` to ``r + 1`` is decoded at edge ``r + 2``.
     - ``top_reset_edges`` (a setup at every edge from ``f - 1`` to
       ``r + 3``, local and forwarded, read and write, held and dropped) and
       ``top_code_clear_s`` (a write held through the reset)
   * - RR-3
     - medium
     - A tick at edge ``f + 1`` would raise ``epoch_out`` in cycle ``f + 2``,
       when the time unit is already in reset, and the outcome rows named no
       edge.
     - Activity at edges ``f`` and ``f + 1`` proceeds and loses every effect
       due at ``f + 2`` or later, and each row names its edge.
     - ``top_reset_edges`` (strobes at ``f``, ``f + 1``, ``f + 2``, ``r + 1``
       and ``r + 2``)
   * - RR-4
     - medium
     - Tests, the model and checkers built on the reset acting at once. Bound
       checkers also saw their unit's reset unknown in the first two cycles
       after power-up and checked unknown state.
     - The tests follow Section 2.4, and every checker starts one edge after
       its unit's first reset edge.
     - ``make test`` (every row), ``top_reset_edges_random_init`` and the
       other ``random-init`` rows with the tree started random
   * - RR-5
     - medium
     - The band's copy reaches about 37,000 reset pins in build D, which no
       layout run holds, so its one-cycle timing was claimed, not shown.
     - Full-size synthesis times every path from the tree with its buffer
       tree, and the README gives the figure.
     - ``make synth`` (report rows ``u_reset`` and ``reset``)
   * - RR-6
     - medium
     - An upset in one register of the tree resets one unit alone while the
       others run, so a forwarded read to it can hang the bus.
     - Each stage is held three times and voted.
     - ``common`` (an upset in one register of a stage every 40 cycles on
       average, copies checked at every edge)
   * - RR-7
     - low
     - The windows mixed cycles and edges, and a reset held in cycles
       cannot be compared with a sampled input.
     - Everything is stated by edges at which ``rst_n`` is sampled.
     - ``top_reset_edges``

   * - RR-8
     - medium
     - A master that is reset with the block drops its access phase at edge
       ``f`` while the register unit, still out of reset, completes the
       transfer, so PREADY is high in cycle ``f`` outside an access phase.
     - Allowed and stated in Section 2.4. The checker of the register unit
       accepts PREADY in the cycle after an access phase.
     - ``top_reset_acq_s`` (an ACQ_STATUS read waiting when the reset
       falls)
   * - RR-9
     - low
     - With a reset of one edge, an epoch in the cycle before the reset edge
       loses its capture to the reset, which the latch checker took for a
       missed capture.
     - The checker allows it. Nothing changes in the design.
     - ``top_reset_edges`` (a reset of one edge with the epoch tick at
       ``f + 1``)

The review also asked what happens to ``event_in`` around a reset. The
synchronizer is held high in reset, so a level that is already high when
the reset ends is no event (Section 5.3). ``top_reset_edges`` checks it.
