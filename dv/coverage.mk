# ==============================================================================
# coverage.mk : line and branch coverage of the RTL in Verilator
# ==============================================================================

COVERAGE_SCRIPT := dv/coverage/coverage.py
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TARGET := 90

# Rows of the test list, one or more for each testbench top, chosen to keep
# the target near a quarter of an hour on two cores. Left out are the register
# map testbench, because Verilator refuses timing controls in DPI-exported
# tasks, the acquisition hand-over testbench, whose passing row runs 23 million
# cycles, and the histogram testbench, whose rows are known issues.
COVERAGE_TESTS ?= \
  common \
  fe \
  nco_directed \
  trk_d \
  corr \
  code_gen \
  code_memory_scrub \
  code_sram \
  regs_d \
  tm \
  acq_smoke \
  acq_queue \
  top_all_channels_d \
  top_errors_reset \
  top_epoch_fifo_d

coverage:
	@$(call need,verilator)
	@$(call need,verilator_coverage)
	@$(call need,python3)
	python3 $(COVERAGE_SCRIPT) --list $(TEST_LIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --build $(BUILD)/coverage --jobs $(JOBS) --target $(COVERAGE_TARGET) $(COVERAGE_TESTS)
