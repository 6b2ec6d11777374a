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

The runners of ``make test``, ``make coverage`` and ``make mutants`` start the
longest rows first, by the seconds of a recorded run in ``dv/run_times.txt``,
so that no long row is left to run alone at the end of a step. A row that the
file does not list starts with the longest. With ``RECORD=1`` each of the
three targets rewrites its own rows of the file. The order changes only the
wall time, never which rows run or what they check.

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
       read against a generator read of the same word, window reads waiting
       behind generator fetches, acquisition port, count saturation, underrun
       flags, reset in traffic
     - ``code_sram``, ``code_sram_seed2``, ``code_sram_random_init``,
       ``code_sram_underrun``, ``code_memory_scrub``,
       ``code_memory_random_init``, ``make formal`` (``sram``),
       ``top_code_upset``, ``top_code_upset_d``, ``top_code_collide``,
       ``top_code_scrub_read``, ``top_code_clear_s``, ``top_code_clear_d``
   * - Code SRAM arbitration: window reads in the generators' round robin
       behind bursts of every generator, a channel armed at the wrap, the
       27-cycle wait and the 32-cycle APB bound (CA-1), a memory-code start
       before READY (CA-3)
     - ``code_sram_wait``, ``top_code_wait``, ``top_memory_early``,
       ``make formal`` (``sram``)
   * - Registered generator grant: a generator armed again from the cycle of
       its grant to after the word arrives, on its first and its second
       fetch, discards the old word and steps the new code through its wrap
     - ``code_mem_arm``
   * - Front end: tick, strobe fault and skew, 64-bit count
     - ``fe``, ``top_errors_reset``, ``make formal`` (``fe_count``)
   * - Decimator and magnitude histograms: windows, restarts, stops, writes
       against a window end, reset in mid-window
     - ``fe``, ``top_hist_s``, ``top_hist_d``, ``top_hist_random_init_d``
   * - Acquisition: throughput (DR-11), detection and noise-only trials
       (DR-9), sign changes in the snapshot (SR-2), peak at the code wrap
       (SR-6), reuse (DR-8), queues, ABORT, reset, limits, back-to-back jobs,
       quarter-chip cells and the held correlator (QR-1 to QR-7)
     - ``acq_throughput``, ``acq_detect``, ``acq_noise``, ``acq_directed``,
       ``acq_directed_gaps``, ``acq_reuse``, ``acq_queue``, ``acq_queue_s``,
       ``acq_results``, ``acq_race``, ``acq_queued``, ``acq_traffic``,
       ``acq_traffic_s``, ``acq_abort``, ``acq_reset``,
       ``acq_reset_random_init``, ``acq_limits``, ``acq_sequence``,
       ``acq_smoke``
   * - Acquisition at 16 correlators (``NUM_CORRELATORS``): every bin in
       passes of 16 hypotheses, with the result registers of the model
     - ``acq_directed_c16``, ``acq_sequence_c16``
   * - Acquisition through APB at the top level, T0 at every pair phase, and
       a channel started from the result
     - ``top_acq_handover_s``, ``top_acq_boc_s``, ``top_handover_s``,
       ``top_acq_t0_sweep_s``, ``top_acq_t0_race_s``,
       ``top_acq_random_init_s``
   * - Acquisition corners through APB at the top level (Section 2.2)
     - ``top_acq_quarter_s``, ``top_acq_constant_s``,
       ``top_acq_abort_phases_s``, ``top_acq_narrow_s``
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
       ``make formal`` (``queue``, ``latency``, ``service``)
   * - Carrier loop in override for 2 s on a 100 Hz/s ramp, then closed,
       with no step of the carrier word and no cycle slip (DR-7)
     - ``trk_ramp_s`` (2 s), ``top_override`` (100 ms)
   * - Loop filter scale at the corners of the bandwidth range, BPSK pull-in
       with a 10 Hz DLL
     - ``trk_corners_d``, ``trk_corners_s``, ``top_bpsk_pull_in``
   * - Registers, staging, commit checks, a memory-code start refused
       before READY, interrupts
     - ``regs_d``, ``regs_s``, ``top_commits``, ``top_errors_reset``,
       ``top_memory_early``
   * - Every register of every block through the offsets and fields of the C
       header, builds S and D
     - ``top_regmap_s``, ``top_regmap_d``, ``top_regmap_hist_s``,
       ``top_regmap_hist_d``, ``top_regmap_acq_s``, ``top_regmap_acq_d``,
       ``top_regmap_code_s``, ``top_regmap_code_d``
   * - Epochs, observables, collection FIFO
     - ``tm``, ``top_epochs_s``, ``top_epochs_d``, ``top_epoch_fifo_s``,
       ``top_epoch_fifo_d``, ``top_epochs_on_tick``
   * - Observables against the floating-point channel model, 12 and 24
       channels, a channel crossing zero Doppler, an epoch on a code epoch,
       one satellite per band, a channel held at zero Doppler (Section 6)
     - ``top_observables_s``, ``top_observables_d``,
       ``top_observables_single_d``, ``top_observables_doppler_zero``
   * - PPS and event tags
     - ``tm``, ``top_pps``, ``top_pps_on_tick``, ``top_events``
   * - Retasking
     - ``top_retask``, ``top_retask_base``
   * - Reset under traffic, access after reset, random initial state
     - ``top_reset_edges``, ``top_reset_edges_s``,
       ``top_reset_edges_random_init``, ``top_errors_reset``,
       ``top_errors_reset_random_init``, and every unit testbench
   * - Reset tree, delay and upsets
     - ``common``, ``common_seed7``, ``common_random_init``

2.1 Reset Cases
---------------

Each reset case of the interface specification (Section 2.4) is run at the
top level by the tests listed below. With ``f`` the first edge at which
``rst_n`` is sampled low and ``r`` the first at which it is sampled high
again, every top-level testbench checks PREADY, PSLVERR and PRDATA low in
cycles ``f + 1`` to ``r`` and ``irq``, ``pps_out`` and ``epoch_out`` low in
cycles ``f + 2`` to ``r + 1``, with outputs unknown at power-up only before
those cycles. The first tick after a reset is sampled at edge ``r + 2``, and
a strobe at edge ``r + 1`` must be ignored.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Tests and outcome checked
   * - Edges of the reset
     - ``top_reset_edges``, ``top_reset_edges_s`` and
       ``top_reset_edges_random_init`` (resets of one, two and six edges in
       mid-traffic). Every output window of Section 2.4 is checked in every
       cycle. Reads and writes are set up at each edge from ``f - 1`` to
       ``r + 3`` (ID, IRQ_ENABLE held through the reset and dropped, and
       TIME_LO, EPOCH_LO, CODE_STATUS, CODE_SCRUB and the code SRAM window at
       ``r``, ``r + 1`` and ``r + 2``). Strobes at ``f``, ``f + 1``,
       ``f + 2``, ``r + 1`` and ``r + 2`` are checked against the sample
       count and the strobe causes, ``event_in`` across the end of a reset
       against the event tags, and CODE_STATUS READY at ``r + 4,096`` and
       ``r + 4,097`` on every band
   * - APB transfer ended by a reset
     - ``top_errors_reset`` (a band dump read, a commit pending),
       ``top_code_clear_s`` and ``top_code_clear_d`` (a window read under
       scrub write-backs), ``top_reset_acq_s`` (a window read while the
       acquisition fill reads the code SRAM, and a forwarded ACQ_STATUS read).
       The commit is gone and no register keeps a value written before
   * - Sample inputs in mid-traffic
     - ``top_errors_reset`` and ``top_errors_reset_s`` (channels tracking on
       both bands, strobes during the reset). The dumps after the restart
       are bit-exact with the sample count started at 0, and no strobe cause
       is set
   * - Acquisition job
     - ``top_reset_acq_s`` (a reset during the replica fill and capture, and
       one during the search with the snapshot held). No result and no
       ACQ_DONE follow, both queues are empty, SNAP_VALID is clear, and a
       REUSE job after the reset captures a new snapshot
   * - Code SRAM clear
     - ``top_code_clear_s``, ``top_code_clear_d`` and
       ``top_code_clear_random_init`` (a reset 300 samples into the clear).
       READY rises in cycle ``r + 4,097`` of the second reset, not the first, and
       window accesses get PSLVERR until then
   * - Access in the first cycle after the reset
     - Every reset above ends with an APB read whose setup is sampled at edge
       ``r + 2``, the first edge out of reset: a channel status register
       (``top_errors_reset``), CODE_STATUS (``top_code_clear_s``) and
       ACQ_STATUS (``top_reset_acq_s``), each at its reset value. A register
       of the register unit completes at edge ``r + 3`` and a forwarded one
       within 32 cycles
   * - Transfer held through a reset, and a reset of one edge
     - ``top_code_clear_s``, ``top_code_clear_d`` and
       ``top_code_clear_random_init``. An IRQ_ENABLE write set up at edge
       ``r`` and held through the reset completes at edge ``r + 3`` and reads
       back. After a reset of one edge IRQ_ENABLE reads 0, window accesses
       are refused and READY rises again

2.2 Requests That Meet
----------------------

The meeting points of the interface specification (Section 9 and the
register sections) that the tests below drive at the top level, with the
collision placed on one cycle by the testbench, are listed below. The
testbench first measures the edge at which an interrupt bit is set from
``irq`` on a trigger with no clear near it, checks it against the setting
edge of the specification, and then places the clear on that edge and on the
edges around it. The outcome checked in every case is the one the
specification states.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Tests and outcome checked
   * - IRQ_STATUS bit cleared in the cycle it is set
     - ``top_irq_clear``. A W1C write of PPS_FIRED, EVENT or STROBE_FAULT
       completes three cycles before to two cycles after the setting edge,
       with the bit clear or already set before. A clear at or before the
       setting edge leaves the bit and ``irq`` set, a later one clears both
   * - Event FIFO pop against a tag write
     - ``top_event_pop``. EVENT_LO pops with their setup swept over 33
       cycles across the arrival of a tag, one older tag held. The pop returns
       the older tag, and the new tag stays with the sample count and phase of
       its edge
   * - TIME_LO read against a tick
     - ``top_time_read`` (build D). Reads set up at cycle phases 0 to 15
       and saturated, and on the tick of the first sample of a new low word
       (counts 2^32 and 2^33) and the samples around it. TIME_LO, TIME_HI and
       STATUS give the count and phase of the setup cycle
   * - ACQ_CMD against a full job or result queue
     - ``top_acq_queue_s``. A PUSH to a full job queue is refused with
       ACQ_QUEUE_FULL, ABORT with PUSH on the full queue aborts, empties and
       then pushes, PUSH with POP and no result is refused whole, and an
       ABORTED result that finds the result queue full is dropped with no
       ACQ_DONE
   * - PPS_CTRL.ARM after the tick of an armed sample
     - ``top_pps_overlap``. An ARM completed one to four cycles after the
       tick of the armed sample, before the rise, leaves that edge in place
       and gives a second edge at its own sample. A new sample that ticks
       while ``pps_out`` is high, with a later end, extends the pulse
   * - Requests at the tick edge of their sample, FIFO pops against writes
     - ``top_time_meets``. A PPS_CTRL.ARM completed at the tick edge of the
       armed sample replaces it, and a late one there leaves it. EPOCH_CTRL
       STOP and ARM at the tick edge of the epoch keep it from being latched,
       a STOP one edge later does not. A new sample inside a high pulse with
       an earlier end cuts the pulse, with no PPS_FIRED and the first
       residual kept. A tag meets EVENT_LO pops completing one edge before to
       two edges after its write into a full FIFO, and two to five edges
       after its sampling edge on an empty one. An epoch that needs one word
       meets a MEAS_DATA pop at its tick edge (kept) and one edge later
       (dropped). The setting edges of PPS_LATE, PPS_FIRED, EPOCH_LATE,
       EVENT_OVERFLOW, MEAS_OVERFLOW, MEAS_READY and ACQ_QUEUE_FULL are checked against
       Section 4.2 of
       the interface specification, and ``top_irq_clear`` checks those of
       PPS_FIRED, EVENT and STROBE_FAULT
   * - CODE_CLEAR against an error count
     - ``top_code_clear_meet``. A single-bit error placed by backdoor in the
       next word of the scrubber is counted at an edge measured once from
       ECC_SINGLE. A CODE_CLEAR of CODE_ECC_SINGLE then acts two edges before
       to two edges after it. The count reads 1 up to the meeting edge and 0
       after it
   * - COMMIT against a boundary of a running channel
     - ``top_commit_window``. A stop and an update (K from 1 to 2) complete
       8, 7 and 0 cycles before and 1 cycle after the tick of the first
       boundary, which the testbench computes from the start sample and the
       code rate. At 8 before the commit is applied there, with LAST or the
       new K in the dumps, and in the tick cycle or after it at the next
       boundary
   * - Override write against a boundary
     - ``top_override_window`` (OVR_CARRIER, aiding on) and
       ``top_code_window`` (OVR_CODE), both loops open. Writes complete 32
       and 31 cycles before and 0 and 1 cycle after the tick. DUMP_CARRIER or
       DUMP_CODE show the boundary that took the word, and CARRIER and
       CODE_RATE read after it match the set (Section 3.4 of the datapath
       specification). A write completed in the tick cycle goes to the next
       boundary
   * - Slew write against a boundary
     - ``top_slew_window``. A 20-chip slew completes at the same four
       cycles. The SLEW register and the sample of the next boundary show
       where it was moved. A slew completed in the tick cycle or after it is
       moved at the next boundary
   * - Memory-code start against the rise of READY
     - ``top_ready_start``. CODE_STATUS reads set up in cycles ``r + 4,090``
       to ``r + 4,096``, one reset each, must read READY clear, and those set
       up in ``r + 4,097`` to ``r + 4,102`` set, with ``r`` the first edge at
       which ``rst_n`` is sampled high. Starts complete 3 cycles before to 1
       cycle after the rise. A start completed in the cycle before the rise
       or later is applied, and an earlier one ends with NOT_READY
   * - DUMP_READY and LOCK_LOSS cleared against their event
     - ``top_dump_clear``. The setting cycle is measured from reads set up on
       even and on odd cycles after the tick, and W1C writes complete 2 cycles
       before to 1 cycle after it. A clear in the cycle before or earlier
       leaves the bit and its summary in IRQ_STATUS set
   * - Software slew against a bump-jump
     - ``top_slew_jump``. Jump count 1 on a noise input. The setup cycle of
       the first SLEW read that shows the jump pending is pinned with one read
       per reset, and after a reset each the same run gets a software slew
       completed 40 and 3 to 0 cycles before and 1 to 3 and 40 cycles after
       the first polled read that showed it. Exactly one command stays
       pending, the write gets PSLVERR exactly when a read set up in the
       cycle before it completed shows the jump, and the jump count is 1
       whichever won
   * - ABORT against the end of the running acquisition job
     - ``top_acq_abort_end``. Jobs on the held snapshot, aborted 400 and 6 to
       0 cycles before and 1, 2 and 40 cycles after the first ACQ_STATUS read
       that shows the result of an unaborted run. Every job leaves exactly one
       result with its tag, ABORTED or its own, ACQ_DONE and the snapshot.
       With ACQ_DONE enabled, the result is ABORTED exactly when the ABORT
       completed three cycles before the rise of ``irq`` of an unaborted run
       or earlier
   * - Epoch latch against override words taken at the same boundary
     - ``top_epoch_override``. Both loops open, OVR_CARRIER and OVR_CODE
       written 2,000 cycles before the tick of the first boundary, and an
       epoch on that boundary sample, after a reset each with and without the
       writes, and on the sample after it. The record of channel 0 is the
       same in both runs at the boundary, and at the next sample its carrier
       phase and code fraction have moved by the new words
   * - CODE_CLEAR against an ECC error
     - ``top_clear_ecc``. The scrub read of a word with one flipped bit is
       met by a clear completing on every cycle from 3 before the last read
       of a zero count to 2 after the first read of one plus the write
       latency. The count is one up to the zero read and zero after the write
       latency, and never above one

2.3 Acquisition Corners at the Top Level
----------------------------------------

The rows listed below run command scripts that ``dv/model/acq_model.py``
writes from a case file in ``dv/tests/cases`` through ``dv/tb/tb_acq_top.sv``,
which drives ``dwk_top`` of build S through APB and sees each result written
as ACQ_DONE on ``irq``. Every result register, T0 included, is compared
exactly with the bit-true model. Each job after the first searches the held
snapshot, so a row captures only a few times.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Row
     - Cases
   * - ``top_acq_quarter_s``
     - A BOC(1,1) signal a quarter chip after hypothesis 7,000, and one after
       hypothesis 8,183 (the last of the code). Windows with that hypothesis
       last, last with the window extended by one, first, at index 255 and
       256 of a window of 300, last of a window of 256 and of 257, and last
       of a window of the whole code. Where it is last, the result has no
       quarter cell, and the case file checks that the rule without that
       exception gives a different result
   * - ``top_acq_constant_s``
     - Every input sample the same code (0, -1, 7, -8, and 7 on I with -8 on
       Q), captured with SHIFT 2, 0, 2, 15 and 0. BOC and BPSK searches of
       three bins, one and two hypotheses at THRESHOLD 0, and the largest
       power, from an all-zero Gold code (both INIT words zero) at Doppler
       zero, at THRESHOLD 256 and 257. The same replica over all 32,766
       hypotheses of a 16,383-chip code on the full-scale input gives a main
       peak above 2^30 and a floor above 2^45. It is detected at THRESHOLD 256
       and not at 0xFFFF, where the right side of the compare is just below
       2^62 and would pass the left side if it were cut to 56 bits
   * - ``top_acq_abort_phases_s``
     - ABORT with a copy of the job queued behind it, in pass 0, in pass 1
       while the correlator of index 255 waits for its neighbour, at the
       load of bin 1 and in bin 1. The result is ABORTED, the queue is empty,
       the copy gives no result, and the next job, far from the signal,
       matches the model. ABORT is then swept, each time with a queued copy,
       over the last 330 cycles of a one-pass job (every cycle of the last
       40), over the last 64 cycles of a job of 257 hypotheses, whose last
       pass drains one correlator, and over 600 cycles around the end of bin
       0 of a two-bin job. Each run must end with the ABORTED result alone,
       the own result alone, or the own result and the ABORTED copy, and once
       an own result is seen no later ABORT may give the ABORTED one. The
       interface specification does not say whether an ABORT in the cycle in
       which the copy would leave the queue drops it or ends it, so both are
       accepted
   * - ``top_acq_narrow_s``
     - One hypothesis on the peak at THRESHOLD 0xFFFF, off the peak at 0 and
       on the last hypothesis of the code. Two hypotheses on, before and
       across the code wrap, three and four hypotheses, and the whole of a
       1,023-chip code at THRESHOLD 0xFFFF and 0. Windows refused with
       PSLVERR (COUNT 2L + 1, FIRST 2L, COUNT 0x7FFF and FIRST 0x7FFF at
       L = 16,383, BINS 0) and the widest window of L = 16,383 accepted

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

A row runs as soon as its build is done, and the builds start with the
longest chain of build and rows. The testbenches whose rows run for seconds
(``COVERAGE_UNOPTIMIZED`` in ``dv/coverage.mk``) are compiled at -O0 and the
others at -O1. In builds by hand outside the target, the fast path of
``tb_acq_smoke`` compiled in 29 CPU seconds at -O0 and 68 at -O1, the build
of ``tb_time`` for build D took 198 CPU seconds at -O0 and 508 at -O1,
and the rows ran about four times as long at -O0.
The optimization level changes neither the coverage points nor the checks.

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

Every top-level testbench but ``tb_acq_top`` has rows in the set. The rows of
``tb_acq_top`` (Section 2.2) were not run with coverage, so the figures below
do not count them. The register map checks of
``dv/tb/tb_regmap.c`` run in a thread of their own and post each transfer,
wait and message to a mailbox that a process of the testbench serves, because
Verilator refuses timing controls inside DPI-exported tasks. Transfers and
waits keep the order and cycles of a direct call.

The acquisition hand-over rows (``top_acq_handover_s``, ``top_handover_s``
and ``top_acq_boc_s``) run about 24 million cycles each, which took 37
minutes of processor time for ``top_acq_handover_s`` in Verilator with
coverage. ``top_acq_t0_race_s``, a job of the same testbench without the
hand-over, stands in for them. That run of ``top_acq_handover_s`` passed and
reached no line or branch point of the RTL that the rows of the set miss. The
points that it adds to the job (the start commit, tracking and dumps) are all
reached by the other rows. ``top_handover_s`` and ``top_acq_boc_s`` were not
run with coverage. The ``random-init`` variants are not run, because the
random start state is an option of the simulator.

The cover points are the cover properties of the checkers, listed below with
the rows of the set that reach them.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Cover property (``dwk_code_sram_chk``)
     - Event
     - Rows
   * - ``c_scrub_meets_generator``
     - A scrub read waits behind a generator read of its word
     - ``code_sram``
   * - ``c_writeback``
     - A scrub read writes a corrected word back
     - ``code_sram``, ``code_memory_scrub``
   * - ``c_host_waits_for_generator``
     - An APB window access waits behind a generator fetch
     - ``code_sram``

The results of ``make coverage`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Target
     - Measured
   * - Line points of the RTL
     - 90 %
     - 97.1 % (1,188 of 1,223)
   * - Branch points of the RTL
     - 90 %
     - 99.4 % (1,175 of 1,182)
   * - Cover points reached
     - every one
     - 3 of 3

With ``JOBS=8``, ``make coverage`` took 28 minutes of wall time on a
machine shared with other work (a load average near 25 on eight cores), of
which 22 minutes were the 19 Verilator builds. With two jobs the same build
and row times add up to about 86 minutes. Both figures were taken under that
load, at which a build took up to four times as long as at a low load on the
same machine.

On the same machine at a low load, ``make coverage`` took 13 minutes with
``JOBS=8`` within a clean-clone run of ``.ci/run`` that took 34 minutes in
all. A clean-clone run of ``.ci/run`` pinned to two cores (``JOBS=2``) of
the test list before the reset rows took 92 minutes, of which ``make
coverage`` took 27. A clean-clone run with ``JOBS=8`` of the final list, with
one core taken by a gate-level run, took 50 minutes, of which ``make
coverage`` took 17.

A testbench task that can write one input twice in a time step writes a copy
instead, and a process of its own passes the copy on. Verilator keeps the
first of two non-blocking writes from a task in one time step, where the
language makes the last one take effect.

4. Proofs
=========

``make formal`` runs every ``.sby`` file under ``formal/`` and fails on any
proof that fails, times out or ends undecided. The proofs run side by side on
``JOBS`` jobs, the three longest (``FORMAL_FIRST`` in the Makefile) first. A property that a proof shows
is also written as a concurrent assertion in the bound checker of its unit,
which runs in every test of that unit. The proofs, their method and the
assertions that repeat them are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 34 22 26

   * - Proof
     - Property
     - Method
     - Assertions
   * - ``code/gen_10``, ``code/gen_14``
     - Each generator matches two plain shift registers, every legal tap,
       initial state and length
     - k-induction of depth 3, unbounded, and BMC to 100 cycles at 14 stages
     - ``dwk_code_gen_chk`` (``a_reference_*``, ``a_reload``)
   * - ``code/sram``
     - Code SRAM grants in priority order, the locked scrub pair, array
       writes
     - k-induction of depth 6
     - ``dwk_code_sram_chk`` (the wait lemmas as ``a_host_wait_count``,
       ``a_rotate_mask``, ``a_wait_locked`` and ``a_wait_position``)
   * - ``fe/fe_count``
     - The 64-bit sample count steps once a tick and wraps
     - k-induction of depth 6
     - ``dwk_fe_chk`` (``a_count_*``, ``a_phase_on_tick``)
   * - ``corr/acc_limit``
     - No accumulator overflow over 20 ms at full scale
     - k-induction of depth 2
     - ``dwk_corr_acc_chk`` (the carrier entry as ``a_carrier_*``)
   * - ``corr/latch_atomic``
     - One capture strobe latches every channel
     - k-induction of depth 3
     - ``dwk_corr_chk`` (``a_latch_*``), ``dwk_corr_chan_chk``
       (``a_capture_*``)
   * - ``trk/queue``
     - Loop requests leave in arrival order, each at most behind every
       other channel
     - k-induction of depth 4
     - ``dwk_trk_chk`` (``a_pop_*``, ``a_wait_bound``),
       ``dwk_trk_queue_chk``
   * - ``trk/latency``
     - CORDIC busy 83 cycles and divider 85 after a start, done in the next
       cycle, a product seven cycles after it enters
     - PDR, unbounded
     - ``dwk_trk_path_chk`` (``a_cordic_*``, ``a_divider_busy``,
       ``a_divider_done``, ``a_product_*``)
   * - ``trk/service``
     - A loop request is served to the end of its service within 1,000
       cycles per channel of its arrival, from any reachable state, at two
       channels of one band
     - k-induction of depth 16
     - ``dwk_trk_chk`` (``a_served_time``), ``dwk_trk_queue_chk``,
       ``dwk_trk_seq_chk`` (``a_step_*``, ``a_engine_wait``,
       ``a_last_run_ending``, ``a_pending_valid``)

The service proof runs the queue, the sequence and the loop datapath of
``dwk_trk`` as they are, with the CORDIC, divider and multiplier replaced by
models of the timing that ``latency`` proves (``formal/trk/*_abstract.sv``).
The loop data that only steer branches (sequence numbers, magnitudes and the
lock and bump-jump unit) are cut to free values, so every branch is taken
either way. The band grants a dump read or a loop RAM word in the cycle
after a refusal and the pending words at once, as the design does. The one
assertion holds the bound together with the lemmas that make it inductive:
every step of the sequence ends within its limit, the cycles of a service
stay within the sum of the limits of the steps before the current one, and
the CORDIC and divider counts bound the waits on them, and a waiting request
is passed by at most one service of the other channel. The sum of the limits
over the longest path is 941 cycles. At 24 channels a request waits behind at
most 23 services (``queue``), which keeps it well within the specification's
shortest integration of 46,000 cycles, but that step from two channels to 24
is not proved.

Every lemma of a proof has an assertion of its own, but for some of
``service``. The lemmas that follow one watched request at two channels (its
cycles since arrival against the services ended and the idle cycles, at most
one service of the other channel ahead of it, and the queue never idle while
it waits) and the channel range of 0 or 1 have none. ``a_wait_ahead``,
``a_served_time`` and ``a_service_bound`` state the bounds that they carry at
every channel count. Two more, that a channel in service has no queued
request and that the watched request is not served while it waits, hold only
under the proof's assumption that no channel raises a request while it is
queued or served, which the overrun cases of the unit testbench break on
purpose. The engine counts of ``service`` stay within 83 and 85 cycles by
the construction of the checker's own model, which the latency assertions
tie to the engines' busy flags.

``dwk_trk_queue_chk`` checks the order over the age matrix of the queue
itself (``a_order_*``, ``a_head_*``, ``a_wait_ahead``), beside the arrival
time model of ``dwk_trk_chk``. The order of the queued slots is transitive
exactly when no two of them have the same number of queued slots ahead,
because every pair is ordered one way, so the assertion compares the counts
and costs SLOTS squared steps instead of SLOTS cubed.

Every assertion that repeats a lemma was seen to fail on a copy of the RTL
with a one-line fault, run against the unit test named below.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Assertions
     - Fault
     - Test
   * - ``a_order_transitive``
     - An order bit is written only when the lower slot enters
     - ``trk_s``
   * - ``a_order_arrival``
     - A new entry goes ahead of the queued ones
     - ``trk_s``
   * - ``a_head_oldest``, ``a_head_single``
     - Every queued slot is taken as the oldest
     - ``trk_s``
   * - ``a_head_queued``
     - The oldest is chosen among slots that are not queued
     - ``trk_s``
   * - ``a_pop_head_queued``
     - The head is valid with an empty queue
     - ``trk_s``
   * - ``a_queued_model``, ``a_wait_ahead``
     - A pop leaves its entry queued
     - ``trk_s``
   * - ``a_pop_dump``
     - The head's dump flag is read from the commit flags
     - ``trk_s``
   * - ``a_step_legal``
     - The loaded words run down to word 0
     - ``trk_s``
   * - ``a_engine_wait``
     - The CORDIC start also waits for the divider
     - ``trk_s``
   * - ``a_last_run_ending``
     - ``runs_finished`` is never set
     - ``trk_s``
   * - ``a_pending_valid``
     - A dump read stays pending after its data
     - ``trk_s``
   * - ``a_capture_reset``
     - Reset sets the latched phase to ones
     - ``corr_small``
   * - ``a_capture_take``
     - The latched code fraction is inverted
     - ``corr_small``
   * - ``a_capture_hold``
     - The latch registers load in every cycle
     - ``corr_small``
   * - ``a_capture_pad``
     - The status padding is latched as 01
     - ``corr_small``
   * - ``a_carrier_amplitude``
     - Carrier table entry 0 is 400
     - ``corr_small``
   * - ``a_carrier_sum``
     - Carrier table entry 128 is 281
     - ``corr_small``
   * - ``a_product_one_step``
     - Every step forms a product at once
     - ``corr_small``
   * - ``a_product_wiped``
     - The wipe-off load is tied low
     - ``corr_small``
   * - ``a_current_source``
     - Every step reads the accumulator of step 0
     - ``corr_small``
   * - ``a_reference_index_plus``
     - The next index reloads to 2
     - ``code_gen``
   * - ``a_writeback_address``
     - The write-back takes the scrub address
     - ``code_sram``
   * - ``a_rotate_mask``
     - Bit 0 of the next round robin mask is inverted
     - ``code_sram``
   * - ``a_wait_locked``
     - A window or write-back write also locks the arbiter
     - ``code_sram``
   * - ``a_wait_position``
     - The window read is never picked from the masked search
     - ``code_sram_wait``
   * - ``a_host_wait_count``
     - The arbiter closes while a scrub request waits
     - ``code_sram_wait``

The checker assertions count every cycle that a grant is held back beyond
what the proof allows, because the unit testbench holds grants back longer
than the band does. ``dwk_trk_chk`` asserts the proved bound per request on
every channel, against ``SLOTS`` times 1,000 cycles.

5. Mutants
==========

The mutant table (``doc/mutants.rst``) holds 30 or more one-line faults, drawn
by ``dv/mutants.py draw`` with the seed ``dwarka`` from the lines of one
unit's file list, checkers left out. Each of the eight units (fe, nco, code,
corr, trk, acq, tm and regs) holds at least four rows, two in control logic
and two in datapath lines, so the code SRAM and acquisition engine have rows
of their own. A unit's rows are drawn when its own tests first pass. A unit
that falls below its share, because rows left the table with their lines,
gets the missing rows with ``--kind``. Later draws only add rows, and the
table is committed before any run.

The shares of the current table are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Unit
     - Control
     - Data
     - Rows
   * - fe
     - 2
     - 2
     - M01, M34, M45, M50
   * - nco
     - 3
     - 2
     - M03, M04, M05, M32, M47
   * - code
     - 4
     - 4
     - M08 to M11, M41 to M44
   * - corr
     - 3
     - 2
     - M12 to M15, M17
   * - trk
     - 3
     - 3
     - M18 to M20, M22, M23, M36
   * - acq
     - 2
     - 2
     - M37, M38, M40, M48
   * - tm
     - 2
     - 2
     - M28 to M30, M46
   * - regs
     - 2
     - 2
     - M24 to M27

6. Carrier-Phase Observables
============================

6.1 Floating-Point Channel Model
--------------------------------

The latched code and carrier phases are compared with a floating-point model
of the channel (``dv/model/float_channel.py``), written from the datapath and
interface specifications. It is configured from the staging words of each
start and update commit and runs on the front-end codes of its band, so the
design and the model see the same samples. The model keeps the code phase in
chips and the carrier phase in cycles since the start sample. Every sample is
wiped off with the exact carrier ``exp(-j 2 pi theta)`` of the NCO phase, and
each tap replica is taken at the code phase of that sample, with the tap
offsets, subcarriers, weights and secondary codes of the specification.
Correlations are summed in floating point, and an integration ends at the
sample at which the floating-point code phase reaches the ``K``-th reference
epoch. The loops of Section 6 of the datapath specification run on the
four-quadrant (or Costas) angle, the angle difference and the normalized
early-minus-late ratio, with the programmed coefficients and the register
units of the states, but with no rounding, truncation or saturation. The words
of the dump of boundary ``k`` are active from boundary ``k + 1``, and the
aiding term and the rate clamp are applied exactly. Slews, bump-jumps, open
loops and memory codes are outside the model, which refuses such a
configuration.

The generator (``dv/model/observables.py``) writes the model's code and
carrier phase of every running channel at every epoch, and the testbench
compares each latched record with them, within 1/1024 chip and 1/256 cycle.
The difference is what the fixed-point arithmetic, the carrier table and the
latch timing add. The generator also prints, per channel, the worst error of
the bit-true latches against the model and of both against the signal truth,
which includes the loops' response to the signal and to the other satellites.
``dv/model/test_float_channel.py`` checks the model alone on clean signals.

6.2 Loops
---------

The observables cases run the loops as a receiver on a LEO bus runs them for
carrier phase. The channels pull in with a wide loop and are then handed over
by an update commit to the tracking loop. The settings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Loop
     - Pull-in, from the start
     - Tracking, from 45 ms
   * - Carrier
     - Third-order PLL, gains 0.2, 0.02 and 0.0008 per update (about 145 Hz)
     - Third-order PLL of 15 Hz, coefficients of datapath Section 6.5, no FLL
   * - Code
     - DLL of 0.4 Hz (band 0) and 0.3 Hz (band 1), carrier-aided
     - The same

A third-order PLL follows the constant Doppler rate of LEO dynamics (up to
100 Hz/s) without a steady-state error, and 15 Hz holds the thermal jitter at
45 dB-Hz at 0.0035 cycle (0.011 cycle at 145 Hz) while rejecting most of the cross-correlation of
other satellites, which beats at their Doppler differences. The pull-in loop
settles the rate state that the start leaves at zero. The carrier-aided DLL
follows only the code-carrier divergence, so it can stay below 1 Hz. Note
that the third-order design of Section 6.5 has a pair of poles at
``(-0.15 +- 0.67j) w``, which decays in about 0.35 s at 15 Hz, so the tracking
loop still settles from the hand-over during the epochs. This shows in the
errors against the signal truth, not in the comparison with the model.

6.3 Tests
---------

The observables tests are listed below. Each epoch latches every channel, and
every running channel is compared with the model.

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Test
     - Build
     - Stimulus
   * - ``top_observables_s``, ``top_observables_d``
     - S, D
     - Twelve equal-power satellites per band, LEO Doppler and rates, 12 epochs
       from 77 ms (band 0 channel 6 crosses zero Doppler at 81 ms) and one on
       a code epoch
   * - ``top_observables_single_d``
     - D
     - Channel 3 of each band alone at the level of the twelve, the control
       for the share of the cross-correlation in the errors against the truth
   * - ``top_observables_doppler_zero``
     - S
     - Band 0 channel 6 within 2 Hz of zero Doppler for 127 ms, crossing zero
       at 63 ms, 22 epochs from 20 ms to 126 ms through pull-in, hand-over and
       hold

7. Gate-level Tests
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
