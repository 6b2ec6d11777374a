# ==============================================================================
# synth.mk : full-size synthesis and pre-placement timing (make synth)
# ==============================================================================

SYNTH_DIR     := $(BUILD)/syn
SYNTH_LIST    := $(FILE_LIST_d)
SYNTH_SDC     := syn/dwk.sdc
SYNTH_PERIOD  := $(shell sed -n 's/^set clock_period *//p' $(SYNTH_SDC))
SYNTH_THREADS ?= $(JOBS)

# Every unit must show a timed path in the report
SYNTH_BAND_UNITS := $(foreach band,0 1,$(foreach part,u_nco u_code u_corr,g_band[$(band)].u_band.$(part)))
SYNTH_UNITS      := u_fe $(SYNTH_BAND_UNITS) u_trk u_acq u_tm u_regs u_reset reset outputs design

# The acquisition engine alone, for its area and timing
SYNTH_ACQ_DIR   := $(BUILD)/syn_acq
SYNTH_ACQ_LIST  := rtl/acq/acq_unit.f
SYNTH_ACQ_SDC   := syn/dwk_acq.sdc
SYNTH_ACQ_UNITS := u_capture u_fill u_feed u_seq u_array u_power u_peak outputs design

.PHONY: synth synth-acq

synth:
	@$(call need,gatesyn)
	@$(call need,python3)
	@if [[ ! -d "$${PDK_ROOT:-}/ihp-sg13g2/libs.ref" ]]; then \
	  echo "synth: \$$PDK_ROOT does not hold ihp-sg13g2" >&2; exit 1; \
	fi
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	@start=$$(date +%s); \
	if ! gatesyn tools/synth.tcl $(TOP) $(SYNTH_LIST) $(SYNTH_SDC) $(SYNTH_DIR) $(SYNTH_THREADS) \
	    > $(SYNTH_DIR)/synth.out 2> $(SYNTH_DIR)/synth.log; then \
	  tail -n 20 $(SYNTH_DIR)/synth.log >&2; \
	  echo "synth: gatesyn failed, see $(SYNTH_DIR)/synth.log" >&2; exit 1; \
	fi; \
	python3 tools/syn_report.py --dir $(SYNTH_DIR) --log $(SYNTH_DIR)/synth.log \
	  --units "$(SYNTH_UNITS)" --period $(SYNTH_PERIOD) \
	  --seconds $$(( $$(date +%s) - start )) --output $(SYNTH_DIR)/report.txt

synth-acq:
	@$(call need,gatesyn)
	@$(call need,python3)
	@if [[ ! -d "$${PDK_ROOT:-}/ihp-sg13g2/libs.ref" ]]; then \
	  echo "synth-acq: \$$PDK_ROOT does not hold ihp-sg13g2" >&2; exit 1; \
	fi
	rm -rf $(SYNTH_ACQ_DIR)
	mkdir -p $(SYNTH_ACQ_DIR)
	@start=$$(date +%s); \
	if ! gatesyn tools/synth.tcl dwk_acq $(SYNTH_ACQ_LIST) $(SYNTH_ACQ_SDC) $(SYNTH_ACQ_DIR) \
	    $(SYNTH_THREADS) "$(filter-out outputs design,$(SYNTH_ACQ_UNITS))" \
	    > $(SYNTH_ACQ_DIR)/synth.out 2> $(SYNTH_ACQ_DIR)/synth.log; then \
	  tail -n 20 $(SYNTH_ACQ_DIR)/synth.log >&2; \
	  echo "synth-acq: gatesyn failed, see $(SYNTH_ACQ_DIR)/synth.log" >&2; exit 1; \
	fi; \
	python3 tools/syn_report.py --top dwk_acq --dir $(SYNTH_ACQ_DIR) \
	  --log $(SYNTH_ACQ_DIR)/synth.log --units "$(SYNTH_ACQ_UNITS)" --period $(SYNTH_PERIOD) \
	  --seconds $$(( $$(date +%s) - start )) --output $(SYNTH_ACQ_DIR)/report.txt
