..
   ==========================================================================
   mutants.rst : deliberate RTL faults and what catches each
   ==========================================================================

======================
Dwarka-GNSS Mutants
======================

1. Method
=========

The mutants are deliberate test bugs. Each is a one-line fault in the RTL,
applied to a copy of the tree and never to the product, and run against the
test named for it. The lines were drawn with ``shuf`` across the units, half
from control logic and half from datapath lines, and each fault was taken
from a fixed list of operators by ``dv/mutants.py``. The table
``dv/mutants.tsv`` is never rewritten. A row leaves it only if the row no
longer builds or its line is gone, and later draws only add rows.

A mutant is killed when its test fails, whether by a mismatch, an assertion or
the testbench's cycle watchdog. A copy that does not build, a failed stimulus
generator and a wall-clock time-out are not kills. Every test is first run on
an unmutated copy, and a test that fails there kills nothing. The line of a
row is found by its old text, so edits elsewhere in a file do not move it.

A survivor is closed in ``dv/mutants_resolved.tsv`` by a new test, by an
equivalence proof with eqy (``formal/mutants/``) or by a waiver with its
reason. At most two rows may be waived. Each proof is run at the smallest
parameter set that still contains the changed line, on the mutated module
alone. The instances below that module become ports of the proof, so their
inputs are compared and their outputs are free in both designs. A proof reads
the original from the design's file list ``rtl/dwk.f`` and the mutant from a
copy of that list with the mutated file in its place, so it follows a module
that moves or changes around the mutated line.

2. Runs
=======

``make mutants`` is part of CI and runs every row of the table in
parallel, the simulated rows against their tests and the equivalent rows by
their proofs. A proof spreads its partitions over every core, which it
shares with the rows beside it, and a proof that runs past the time-out of a
row fails like a test. ``make mutant-proofs`` runs the equivalent rows alone. The rows start
longest first, by the seconds recorded in ``dv/run_times.txt``. Before its
test, a simulated row is elaborated in the simulator as build D, and a copy
that does not elaborate does not build.

3. Mutants
==========

The mutants and the check that decides each are listed in the following
table. A test name is that of ``dv/tests.list``. Rows M16, M06, M07 and M21
left the table when timing work removed their lines, and M31, M32, M33 and
M36 were drawn in their place. Rows M34 to M45 were drawn for the
decimator, the histograms, the acquisition engine and the code SRAM when
their tests first passed, and M45 replaced M35 when pipelining removed its
line. M46 was drawn for the time unit, which held one datapath row less than
the share of Section 5 of the test plan. M31 and M33 left the table when
the finer carrier wipe-off and the split accumulator add removed their lines.
M39 left the table when the quarter-chip cells removed its line from the
power unit. M47 and M48 were drawn with ``--kind data`` to restore the data
shares of the NCO and the acquisition engine. M02 left the table when the
front-end count was split into registered steps. Its replacement M49 did not
build, because the script turned an arithmetic left shift into an invalid
operator, and left the table. The script was corrected and M50 drawn.

.. list-table::
   :header-rows: 1
   :widths: 5 5 7 34 34 15

   * - ID
     - Unit
     - Kind
     - Old text
     - New text
     - Caught by
   * - M01
     - fe
     - control
     - ``strobe_skew  <= 1'b0;``
     - ``strobe_skew  <= 1'b1;``
     - test ``fe``
   * - M03
     - nco
     - control
     - ``if (ovr_carrier_write) begin``
     - ``if (!(ovr_carrier_write)) begin``
     - test ``nco_random``
   * - M04
     - nco
     - control
     - ``assign slot_start[slot]   = 1'b0;``
     - ``assign slot_start[slot]   = 1'b1;``
     - proof ``M04.eqy``
   * - M05
     - nco
     - control
     - ``slew_down <= 1'b0;``
     - ``slew_down <= 1'b1;``
     - proof ``M05.eqy``
   * - M08
     - code
     - control
     - ``assign boc6_negative = 1'(({2'b00, phase} + {1'b0, phase, 1'b0} + {4'b0000, low_carry}) >> 2);``
     - ``assign boc6_negative = 1'(({2'b00, phase} + {1'b1, phase, 1'b0} + {4'b0000, low_carry}) >> 2);``
     - proof ``M08.eqy``
   * - M09
     - code
     - control
     - ``assign fill  = (fill_count != '0);``
     - ``assign fill  = (fill_count == '0);``
     - test ``code``
   * - M10
     - code
     - data
     - ``assign feedback2 = ^(register2 & taps2);``
     - ``assign feedback2 = |(register2 & taps2);``
     - test ``code``
   * - M11
     - code
     - data
     - ``head[0] = w0 + w1;``
     - ``head[0] = w0 - w1;``
     - test ``code``
   * - M12
     - corr
     - control
     - ``ack_from_port <= 1'b0;``
     - ``ack_from_port <= 1'b1;``
     - proof ``M12.eqy``
   * - M13
     - corr
     - control
     - ``for (int ch = 0; ch < NUM_CHANNELS; ch++) begin``
     - ``for (int ch = 0; ch <= NUM_CHANNELS; ch++) begin``
     - test ``corr``
   * - M14
     - corr
     - control
     - ``if (BAND >= NUM_BANDS || NUM_CHANNELS > CHANNELS) begin : g_size_check``
     - ``if (BAND >= NUM_BANDS && NUM_CHANNELS > CHANNELS) begin : g_size_check``
     - waived
   * - M15
     - corr
     - data
     - ``assign wiped_q  = wide_q * wide_cos - wide_i * wide_sin;``
     - ``assign wiped_q  = wide_q * wide_cos + wide_i * wide_sin;``
     - test ``acq_smoke``
   * - M17
     - corr
     - data
     - ``assign epochs_done = {1'b0, epoch_count} + 1'b1 == {1'b0, cfg.epochs};``
     - ``assign epochs_done = {1'b0, epoch_count} - 1'b1 == {1'b0, cfg.epochs};``
     - test ``corr``
   * - M18
     - trk
     - control
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - test ``trk_d``
   * - M19
     - trk
     - control
     - ``window_busy         <= 1'b0;``
     - ``window_busy         <= 1'b1;``
     - test ``trk_d``
   * - M20
     - trk
     - control
     - ``window_busy <= 1'b1;``
     - ``window_busy <= 1'b0;``
     - test ``trk_d``
   * - M22
     - trk
     - data
     - ``wr_slew       = jump_late ? SLEW_W'(SLEW_HALF_CHIP) : -SLEW_W'(SLEW_HALF_CHIP);``
     - ``wr_slew       = jump_late ? SLEW_W'(SLEW_HALF_CHIP) : +SLEW_W'(SLEW_HALF_CHIP);``
     - test ``trk_d``
   * - M23
     - trk
     - data
     - ``lock_loss    <= (carrier_lock & ~carrier_next) | (code_lock & ~code_next);``
     - ``lock_loss    <= (carrier_lock & carrier_next) | (code_lock & ~code_next);``
     - test ``trk_d``
   * - M24
     - regs
     - control
     - ``TARGET_STAGE:         local_err = pwrite && band_pending;``
     - ``TARGET_STAGE:         local_err = pwrite || band_pending;``
     - test ``regs_d``
   * - M25
     - regs
     - control
     - ``if (check_done) begin``
     - ``if (!(check_done)) begin``
     - test ``regs_d``
   * - M26
     - regs
     - data
     - ``sticky <= ((sticky & ~(status_clear ? written : '0)) | cause_set) & STICKY_CAUSES;``
     - ``sticky <= ((sticky & (status_clear ? written : '0)) | cause_set) & STICKY_CAUSES;``
     - test ``regs_d``
   * - M27
     - regs
     - data
     - ``if (offset == REG_DUMP_READY + 12'(4 * b)) begin``
     - ``if (offset == REG_DUMP_READY - 12'(4 * b)) begin``
     - test ``regs_d``
   * - M28
     - tm
     - control
     - ``read_pointer <= read_pointer + 1'b1;``
     - ``read_pointer <= read_pointer + 1'b0;``
     - test ``tm``
   * - M29
     - tm
     - control
     - ``busy           <= 1'b0;``
     - ``busy           <= 1'b1;``
     - test ``tm``
   * - M30
     - tm
     - data
     - ``assign last_issue = !in_header && word == LATCH_WORD_W'(LATCH_WORDS - 1)``
     - ``assign last_issue = !in_header && word == LATCH_WORD_W'(LATCH_WORDS + 1)``
     - test ``tm``
   * - M32
     - nco
     - data
     - ``for (int index = stage * ROWS_PER_STAGE; index < (stage + 1) * ROWS_PER_STAGE; index++) begin``
     - ``for (int index = stage * ROWS_PER_STAGE; index < (stage - 1) * ROWS_PER_STAGE; index++) begin``
     - test ``nco_random``
   * - M36
     - trk
     - data
     - ``1: return negative ? -26'sd1238021 : 26'sd1238021;``
     - ``1: return negative ? +26'sd1238021 : 26'sd1238021;``
     - test ``trk_d``
   * - M34
     - fe
     - control
     - ``if (counting) begin``
     - ``if (!(counting)) begin``
     - test ``fe``
   * - M37
     - acq
     - control
     - ``if (take && count[2:0] != 3'd7) begin``
     - ``if (take && count[2:0] == 3'd7) begin``
     - test ``acq_traffic``
   * - M38
     - acq
     - control
     - ``stays[entry] = entry_valid[entry] && entry_power[entry] >= power && !power_tag.bin_first;``
     - ``stays[entry] = entry_valid[entry] || entry_power[entry] >= power && !power_tag.bin_first;``
     - test ``acq_traffic``
   * - M40
     - acq
     - data
     - ``chip_bit <= chip_bit + 1'b1;``
     - ``chip_bit <= chip_bit - 1'b1;``
     - test ``acq_directed``
   * - M41
     - code
     - control
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - test ``code``
   * - M42
     - code
     - data
     - ``assign masked_pick = masked_req & ~masked_lower;``
     - ``assign masked_pick = masked_req & masked_lower;``
     - test ``code_wrap``
   * - M43
     - code
     - control
     - ``assign flips[index] = syndrome == CHECK_COLUMNS[index];``
     - ``assign flips[index] = syndrome != CHECK_COLUMNS[index];``
     - test ``code_sram``
   * - M44
     - code
     - data
     - ``assign prompt_last = (prompt_index == length - 1'b1);``
     - ``assign prompt_last = (prompt_index == length + 1'b1);``
     - test ``code``
   * - M45
     - fe
     - data
     - ``if (offset == HIST_COUNT + 12'(HIST_BAND_STRIDE * b + 4 * k)) begin``
     - ``if (offset == HIST_COUNT - 12'(HIST_BAND_STRIDE * b + 4 * k)) begin``
     - test ``fe``
   * - M46
     - tm
     - data
     - ``merge = (stored & ~mask) | (regs.wdata & mask);``
     - ``merge = (stored & mask) | (regs.wdata & mask);``
     - test ``tm``
   * - M47
     - nco
     - data
     - ``if (chunk < CHUNKS - 1) begin : g_carry``
     - ``if (chunk < CHUNKS + 1) begin : g_carry``
     - proof ``M47.eqy``
   * - M48
     - acq
     - data
     - ``bin <= bin + 1'b1;``
     - ``bin <= bin - 1'b1;``
     - test ``acq_directed``
   * - M50
     - fe
     - data
     - ``assign output_i = sum_i + (at_middle ? pair_single_i : pair_double_i);``
     - ``assign output_i = sum_i - (at_middle ? pair_single_i : pair_double_i);``
     - test ``fe``

4. Survivors
============

The rows that their own test does not kill are closed as the following table
shows. Each proof shows that the outputs of the unmutated and the mutated
unit agree for every input sequence from reset. For M12 the read data is
compared as the register unit takes it, that is, only with an acknowledge.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - ID
     - Closed by
     - Reason
   * - M04
     - proof ``formal/mutants/M04.eqy``
     - The scan counter wraps at the last channel, so the spare slots of the
       power-of-two operand arrays are never read.
   * - M05
     - proof ``formal/mutants/M05.eqy``
     - The direction only acts through the step, and the step and the
       remainder stay zero until the first start or slot take, both of which
       set the direction. A retarding zero step adds the complement of zero
       plus one, which flips only the carry out of the code sum, and the
       registered direction flips it back. The row was closed by an
       equivalence proof outside CI until the proofs joined ``make mutants``.
       That proof ran for over 20 minutes without an answer, because the
       halves of the code sum are compared through inputs that change between
       the sum and its use, and the row was waived. The present proof matches
       no internal net, only the ports, so one PDR run over the whole channel
       finds the invariant that ties the two directions to a zero step.
   * - M08
     - proof ``formal/mutants/M08.eqy``
     - The changed bit lies above bit 2 of the sum, the only bit that is kept,
       so no carry reaches it.
   * - M12
     - proof ``formal/mutants/M12.eqy``
     - The flag only steers read data until the first access, and the register
       unit takes read data only with an acknowledge, which no access has yet
       given.
   * - M14
     - waiver
     - The line is a generate-time check of the parameters and builds no
       hardware. At every legal parameter set both forms of the condition are
       false, so the fault only changes which illegal sets are refused at
       elaboration.
   * - M15
     - test ``acq_smoke``
     - The channel wipe-off now has a table of its own, so only the
       acquisition engine reads this line. acq_smoke fails with the fault.
   * - M42
     - test ``code_wrap``
     - The fault changes the order of the round robin, which only shows when many generators ask at once. code_wrap starts all 24 generators of a band on one sample with memory codes and fails with the fault.
   * - M44
     - test ``code``
     - The fault moves the prompt's last chip, which only shows at a code epoch of a running generator. code_sram drives the code SRAM with no channel running, and code runs the generators through their wraps.
   * - M47
     - proof ``formal/mutants/M47.eqy``
     - The chunks cover the product exactly, so the top chunk is as wide as
       the others and both forms of its sum are the same add.
