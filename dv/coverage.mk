# ==============================================================================
# coverage.mk : line and branch coverage of the RTL in Verilator
# ==============================================================================

COVERAGE_SCRIPT := dv/coverage/coverage.py
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TARGET := 90

# Rows of the test list, one or more for each testbench top. The acquisition
# hand-over rows run 23 million cycles, so the job alone (top_acq_t0_race_s)
# stands in for them, as the test plan explains.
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
  top_epoch_fifo_d \
  top_regmap_s \
  top_regmap_d \
  top_regmap_hist_s \
  top_regmap_hist_d \
  top_regmap_acq_s \
  top_regmap_acq_d \
  top_regmap_code_s \
  top_regmap_code_d \
  top_hist_s \
  top_hist_d \
  top_acq_t0_race_s

# Testbenches whose rows run for seconds only, compiled without optimization
COVERAGE_UNOPTIMIZED ?= tb_common tb_fe tb_nco tb_trk tb_corr tb_code tb_code_sram tb_regs tb_tm \
  tb_time tb_hist

coverage:
	@$(call need,verilator)
	@$(call need,verilator_coverage)
	@$(call need,python3)
	python3 $(COVERAGE_SCRIPT) --list $(TEST_LIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --build $(BUILD)/coverage --jobs $(JOBS) --target $(COVERAGE_TARGET) $(RECORD_TIMES) \
	  --unoptimized $(COVERAGE_UNOPTIMIZED) -- $(COVERAGE_TESTS)
