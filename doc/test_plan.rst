..
   ==========================================================================
   test_plan.rst : verification plan and its tests
   ==========================================================================

=========================
Dwarka-GNSS Test Plan
=========================

1. Approach
===========

Every test is self-checking and runs in the simulator with the bound checkers
of every unit. Expected values come from the bit-true NumPy model
(``dv/model/chan_model.py``), from the floating-point signal generator and
loop theory, from the code generators built with galois, or from reference
arithmetic that a unit testbench writes from the specification. No expected
value is taken from the RTL. Each testbench has a cycle watchdog, and a run
passes only when the simulator exits cleanly and prints ``TEST PASSED``.
Tests are listed in ``dv/tests.list`` and run by ``make test``. Random tests
use fixed seeds, and the ``random-init`` variants start every register of the
named modules from a random value.

Tests that flip code SRAM bits write the simulation model's array of band
``b`` directly, at ``dwk_top.g_band[b].u_band.u_code.u_sram.u_array.g_flops.memory[w]``
for word ``w`` (72 bits, check bits in bits 71:64, Section 2.4 of the datapath
specification).

2. Tests by Feature
===================

The features and the tests that cover them are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - Tests
   * - Gold generators, GIOVE-B Tables I to VI, 10 stages, L = 1 and 16,383
     - ``code_gen``, ``code_gen_random_init``, ``make formal`` (``gen_10``,
       ``gen_14``)
   * - Secondary codes, window, replicas and weights
     - ``code``, ``top_replicas``, ``top_secondary_k20``
   * - Memory codes, word prefetch and the first-word copy at the wrap,
       24 generators started on one sample with L mod 64 = 1, 2 and 3 at
       10.23 Mcps (DR-1)
     - ``code_memory``, ``code_wrap``, ``code_wrap_scrub``,
       ``top_memory_wrap``, ``top_memory_wrap_d``, ``top_memory_wrap_one``,
       ``top_memory_wrap_scrub``, ``top_memory_wrap_short``
   * - A channel tracking 10,230-chip memory codes, short codes, retask,
       words rewritten under a running generator
     - ``top_memory_track``, ``top_memory_short``, ``top_memory_rewrite``
   * - Code SRAM: clear, window, registers, single and double flips on every
       bit, scrub write-back, window write against a scrub write-back, scrub
       read against a generator read of the same word, acquisition port,
       count saturation, underrun flags, reset in traffic
     - ``code_sram``, ``code_sram_seed2``, ``code_sram_random_init``,
       ``code_sram_underrun``, ``code_memory_scrub``,
       ``code_memory_random_init``, ``make formal`` (``sram``),
       ``top_code_upset``, ``top_code_upset_d``, ``top_code_collide``,
       ``top_code_scrub_read``, ``top_code_clear_s``, ``top_code_clear_d``
   * - Front end: tick, strobe fault and skew, 64-bit count
     - ``fe``, ``top_errors_reset``, ``make formal`` (``fe_count``)
   * - Decimator and magnitude histograms: windows, restarts, stops, writes
       against a window end, reset in mid-window
     - ``fe``, ``top_hist_s``, ``top_hist_d``, ``top_hist_random_init_d``
   * - Acquisition: throughput (DR-11), detection and noise-only trials
       (DR-9), sign changes in the snapshot (SR-2), peak at the code wrap
       (SR-6), reuse (DR-8), queues, ABORT, reset, limits, back-to-back jobs
     - ``acq_throughput``, ``acq_detect``, ``acq_noise``, ``acq_directed``,
       ``acq_directed_gaps``, ``acq_reuse``, ``acq_queue``, ``acq_queue_s``,
       ``acq_results``, ``acq_race``, ``acq_queued``, ``acq_traffic``,
       ``acq_traffic_s``, ``acq_abort``, ``acq_reset``,
       ``acq_reset_random_init``, ``acq_limits``, ``acq_sequence``,
       ``acq_smoke``
   * - Acquisition through APB at the top level, T0 at every pair phase, and
       a channel started from the result
     - ``top_acq_handover_s``, ``top_acq_boc_s``, ``top_handover_s``,
       ``top_acq_t0_sweep_s``, ``top_acq_t0_race_s``,
       ``top_acq_random_init_s``
   * - NCOs, pending sets, aiding, clamp, one-shot slew
     - ``nco_directed``, ``nco_random``, ``top_override``,
       ``top_override_zero``, ``top_doppler_zero``
   * - Correlators, integration, commits, dumps, latches
     - ``corr``, ``corr_saturation``, ``top_commits``, ``top_all_channels_s``,
       ``top_all_channels_d``, ``make formal`` (``acc_limit``,
       ``latch_atomic``)
   * - Loops, lock detectors, bump-jump, overrun
     - ``trk_d``, ``trk_s``, ``trk_d_long``, ``top_single_channel``,
       ``top_side_peak``, ``top_lock``, ``top_leo_pos``, ``top_leo_neg``,
       ``make formal`` (``queue``, ``service``)
   * - Loop filter scale at the corners of the bandwidth range, BPSK pull-in
       with a 10 Hz DLL
     - ``trk_corners_d``, ``trk_corners_s``, ``top_bpsk_pull_in``
   * - Registers, staging, commit checks, interrupts
     - ``regs_d``, ``regs_s``, ``top_commits``, ``top_errors_reset``
   * - Every register of every block through the offsets and fields of the C
       header, builds S and D
     - ``top_regmap_s``, ``top_regmap_d``, ``top_regmap_hist_s``,
       ``top_regmap_hist_d``, ``top_regmap_acq_s``, ``top_regmap_acq_d``,
       ``top_regmap_code_s``, ``top_regmap_code_d``
   * - Epochs, observables, collection FIFO
     - ``tm``, ``top_epochs_s``, ``top_epochs_d``, ``top_epoch_fifo_s``,
       ``top_epoch_fifo_d``, ``top_epochs_on_tick``
   * - Observables against the band-limited signal model, 12 and 24
       channels, a channel crossing zero Doppler, an epoch on a code epoch
     - ``top_observables_s``, ``top_observables_d`` (known issues, carrier
       phase)
   * - PPS and event tags
     - ``tm``, ``top_pps``, ``top_pps_on_tick``, ``top_events``
   * - Retasking
     - ``top_retask``, ``top_retask_base``
   * - Reset under traffic, access after reset, random initial state
     - ``top_errors_reset``, ``top_errors_reset_random_init``, and every unit
       testbench

3. Coverage
===========

Line and branch coverage is measured in Verilator, because the simulator of
the test suite counts neither. ``make coverage`` builds the testbench top of
every row named in ``dv/coverage.mk`` from the file lists of
``dv/tests.list``, with assertions and cover properties enabled. It runs each
row after its generator, with the same plusargs and seed, and merges the data
with ``verilator_coverage``. A row passes as it does in ``make test``. A
failed build or run, a missing tool or a coverage record that cannot be read
fails the target.

The figures count the line points (a block of statements) and the branch
points (each arm of an ``if``, a ``case`` or a conditional operator) that
Verilator places in the files under ``rtl/``. A point is covered when any
instance of its module reaches it in either build. The target is 90 % of the
line points and 90 % of the branch points, in total, and every cover property
of the checkers must be reached. The test plan has no other cover points.
Annotated sources are written to ``build/coverage/annotate``.

The code left out of the figures is listed in ``dv/coverage/exclusions.txt``,
one reason for each entry, and summarized in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Code
     - Reason
   * - Checkers and binds (``rtl/checkers.f``)
     - Assertions and cover properties, not design
   * - Tiling functions of ``dwk_ram_1p``, ``row_shift`` of ``dwk_regs_scale``
     - Constant functions, evaluated during elaboration only

Generate branches that neither build elaborates, such as the SRAM macro
tiling of the RAM wrappers in simulation, carry no points and need no
exclusion. Note that Verilator never counts the line point of a case item
that returns from a function (the angle table of ``dwk_trk_cordic``), so
those points stay uncovered in the figures.

The register map testbench is not run, because Verilator refuses timing
controls inside DPI-exported tasks. The acquisition hand-over testbench is not
run to keep the target near a quarter of an hour, because its passing row
takes 23 million cycles. The histogram rows and the ``random-init`` variants
are not run either, the first to keep the run time and the second because the
random start state is an option of the simulator.

A testbench task that can write one input twice in a time step writes a copy
instead, and a process of its own passes the copy on. Verilator keeps the
first of two non-blocking writes from a task in one time step, where the
language makes the last one take effect.

4. Gate-level Tests
===================

The synthesized netlist of the reduced top level (build S at one channel,
``make pnr-synth-top``) runs the tests of ``dv/gls/gls.list``, outside CI,
with the cell models of the PDK and the project's own macro models. They are
described in ``syn/README.rst`` (section 4.5) and listed below.

==================  =================  =========================================
Test                Make target        Expected values
==================  =================  =========================================
gls_reset           make gls-reset     Every register that the RTL resets is
                                       known at the end of reset, and the
                                       control outputs stay known afterwards
gls_single_channel  make gls-track     Dumps of ``top_single_channel`` from the
                                       bit-true model, bit-exact
==================  =================  =========================================
