# ==============================================================================
# pnr.mk : layout sign-off runs, equivalence and gate-level runs
# ==============================================================================

include syn/runs.mk

PNR_DIR      := $(BUILD)/pnr
PNR_CONFIG   := syn/config.mk
PNR_SDC      := syn/dwk.sdc
PNR_CHECK    := syn/pnr_check.py
PNR_CORES    ?= 3
PNR_PERIOD   := $(shell sed -n 's/^set clock_period *//p' $(PNR_SDC))
PNR_LIMIT_S  ?= 1800
PNR_PLATFORM := ihp-sg13g2

PNR_KIT    = $(PDK_ROOT)/ihp-sg13g2/libs.ref
PNR_MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_1024x32_c2_bm_bist \
              RM_IHPSG13_1P_1024x8_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
              RM_IHPSG13_2P_512x32_c2_bm_bist
PNR_SLOW_LIBS = $(PNR_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                $(foreach macro,$(PNR_MACROS),$(PNR_KIT)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)

# Folders of one run
pnr_run_dir   = $(PNR_DIR)/$(1)
pnr_synth_dir = $(PNR_DIR)/$(1)/synth
pnr_flow_dir  = $(PNR_DIR)/$(1)/flow
pnr_results   = $(PNR_DIR)/$(1)/flow/results/$(PNR_PLATFORM)/dwk_$(1)/base
pnr_reports   = $(PNR_DIR)/$(1)/flow/reports/$(PNR_PLATFORM)/dwk_$(1)/base
pnr_eq_dir    = $(PNR_DIR)/$(1)/eq

.PHONY: pnr check-pnr-tools $(addprefix pnr-,$(DWK_RUNS)) $(addprefix pnr-synth-,$(DWK_RUNS)) \
        $(addprefix pnr-flow-,$(DWK_RUNS)) $(addprefix pnr-check-,$(DWK_RUNS)) \
        $(addprefix pnr-eq-,$(DWK_RUNS)) gls gls-files gls-reset gls-track

# Every layout run, then both gate-level runs on the reduced top level's netlist
pnr: $(addprefix pnr-,$(DWK_RUNS))
	$(MAKE) --no-print-directory gls-reset
	$(MAKE) --no-print-directory gls-track

check-pnr-tools:
	@$(call need,gatesyn)
	@$(call need,laypnr)
	@$(call need,eqcheck)
	@$(call need,python3)
	@if [[ ! -d "$${PDK_ROOT:-}/ihp-sg13g2/libs.ref" ]]; then \
	  echo "pnr: \$$PDK_ROOT does not hold ihp-sg13g2" >&2; exit 1; \
	fi
	@if [[ ! -f "$${FLOW_HOME:-}/Makefile" ]]; then \
	  echo "pnr: \$$FLOW_HOME does not hold the OpenROAD flow scripts" >&2; exit 1; \
	fi

# One run: synthesis, layout, report check, then the proof of the routed netlist
$(addprefix pnr-,$(DWK_RUNS)): pnr-%:
	$(MAKE) --no-print-directory pnr-synth-$*
	$(MAKE) --no-print-directory pnr-flow-$*
	$(MAKE) --no-print-directory pnr-check-$*
	$(MAKE) --no-print-directory pnr-eq-$*

# ==============================================================================
# Synthesis of a run
# ==============================================================================

$(addprefix pnr-synth-,$(DWK_RUNS)): pnr-synth-%: check-pnr-tools
	rm -rf $(call pnr_synth_dir,$*)
	mkdir -p $(call pnr_synth_dir,$*)
	{ for parameter in $(DWK_PARAMETERS_$*); do echo "-G$$parameter"; done; \
	  echo "-f rtl/dwk.f"; } > $(call pnr_synth_dir,$*)/sources.f
	@start=$$(date +%s); \
	if ! gatesyn tools/pnr_synth.tcl $(DWK_TOP_$*) $(call pnr_synth_dir,$*)/sources.f $(PNR_SDC) \
	    $(call pnr_synth_dir,$*) $(PNR_CORES) \
	    > $(call pnr_synth_dir,$*)/synth.out 2> $(call pnr_synth_dir,$*)/synth.log; then \
	  tail -n 20 $(call pnr_synth_dir,$*)/synth.log >&2; \
	  echo "pnr: synthesis of $* failed, see $(call pnr_synth_dir,$*)/synth.log" >&2; exit 1; \
	fi; \
	echo "seconds $$(( $$(date +%s) - start ))" > $(call pnr_synth_dir,$*)/time.txt

# ==============================================================================
# Layout of a run
# ==============================================================================

# The stock flow runs on the router, from the synthesized netlist
$(addprefix pnr-flow-,$(DWK_RUNS)): pnr-flow-%: check-pnr-tools
	@if [[ ! -f $(call pnr_synth_dir,$*)/$(DWK_TOP_$*).v ]]; then \
	  echo "pnr: no netlist of $*, run make pnr-synth-$*" >&2; exit 1; \
	fi
	rm -rf $(call pnr_flow_dir,$*)
	mkdir -p $(call pnr_flow_dir,$*)
	@start=$$(date +%s); \
	if ! env -u MAKEFLAGS -u MAKELEVEL timeout $(PNR_LIMIT_S) \
	    make -C $(call pnr_flow_dir,$*) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) DWK_RUN=$* WORK_HOME=$(CURDIR)/$(call pnr_flow_dir,$*) \
	    OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) finish \
	    > $(call pnr_flow_dir,$*)/flow.log 2>&1; then \
	  tail -n 30 $(call pnr_flow_dir,$*)/flow.log >&2; \
	  echo "pnr: layout of $* failed or passed $(PNR_LIMIT_S) s, see $(call pnr_flow_dir,$*)/flow.log" >&2; \
	  exit 1; \
	fi; \
	echo "seconds $$(( $$(date +%s) - start ))" > $(call pnr_flow_dir,$*)/time.txt

$(addprefix pnr-check-,$(DWK_RUNS)): pnr-check-%:
	@$(call need,python3)
	python3 $(PNR_CHECK) --run $* --period $(PNR_PERIOD) \
	  --reports $(call pnr_reports,$*) --results $(call pnr_results,$*) \
	  --synth-time $(call pnr_synth_dir,$*)/time.txt --flow-time $(call pnr_flow_dir,$*)/time.txt \
	  --output $(call pnr_run_dir,$*)/signoff.txt

# ==============================================================================
# Equivalence of the routed netlist
# ==============================================================================

# The checker refuses inputs in its working folder, so they lie one below
$(addprefix pnr-eq-,$(DWK_RUNS)): pnr-eq-%: check-pnr-tools
	@if [[ ! -f $(call pnr_results,$*)/6_final.v ]]; then \
	  echo "pnr: no routed netlist of $*, run make pnr-flow-$*" >&2; exit 1; \
	fi
	rm -rf $(call pnr_eq_dir,$*)
	mkdir -p $(call pnr_eq_dir,$*)/in
	gatesyn ref --top $(DWK_TOP_$*) $(addprefix --lib ,$(PNR_SLOW_LIBS)) \
	  -o $(call pnr_eq_dir,$*)/in/ref.v --findings $(call pnr_eq_dir,$*)/in/ref.found \
	  -f $(call pnr_synth_dir,$*)/sources.f > $(call pnr_eq_dir,$*)/ref.log 2>&1 \
	  || { tail -n 20 $(call pnr_eq_dir,$*)/ref.log >&2; exit 1; }
	cp $(call pnr_results,$*)/6_final.v $(call pnr_eq_dir,$*)/in/routed.v
	cp -r $(call pnr_synth_dir,$*)/stages $(call pnr_eq_dir,$*)/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(DWK_TOP_$*)'"; \
	  echo "verilog_design2_top: '$(DWK_TOP_$*)'"; \
	  echo "liberty_files: [$$(echo $(PNR_SLOW_LIBS) | sed "s/\([^ ]*\)/'\1'/g; s/ /, /g")]"; \
	  echo "mode: replace"; \
	  if grep -Eq '^(x|undriven|full_case|parallel_case) ' $(call pnr_eq_dir,$*)/in/ref.found; then \
	    echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_LIMIT_S)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $(call pnr_eq_dir,$*)/job.yaml
	@status=0; start=$$(date +%s); \
	(cd $$(realpath $(call pnr_eq_dir,$*)) && eqcheck --config job.yaml > eqcheck.out 2>&1) \
	  || status=$$?; \
	echo "exit $$status seconds $$(( $$(date +%s) - start ))" > $(call pnr_eq_dir,$*)/result.txt; \
	tail -n 5 $(call pnr_eq_dir,$*)/eqcheck.out; \
	if [[ $$status -ne 0 ]]; then \
	  echo "pnr: the routed netlist of $* is not proved equal to its RTL (exit $$status)" >&2; exit 1; \
	fi

# ==============================================================================
# Gate-level runs of the reduced top level
# ==============================================================================

GLS_DIR     := $(BUILD)/gls/files
GLS_LIST    := dv/gls/gls.list
GLS_NETLIST := $(call pnr_synth_dir,top)/dwk_top.v
GLS_CELLS    = $(PNR_KIT)/sg13g2_stdcell/verilog

# The netlist module is renamed so that dv/gls/dwk_top_gates.sv can take
# the parameters of the testbenches. The cells are the kit's models, the
# macros the project's own.
gls-files:
	@$(call need,python3)
	@if [[ ! -f $(GLS_NETLIST) ]]; then \
	  echo "gls: no netlist of the reduced top level, run make pnr-synth-top" >&2; exit 1; \
	fi
	rm -rf $(GLS_DIR)
	mkdir -p $(GLS_DIR)
	sed 's/^module dwk_top(/module dwk_top_netlist(/' $(GLS_NETLIST) > $(GLS_DIR)/dwk_top_netlist.v
	grep -q '^module dwk_top_netlist(' $(GLS_DIR)/dwk_top_netlist.v
	python3 dv/gls/reset_points.py --netlist $(GLS_DIR)/dwk_top_netlist.v --scope tb.u_dut.u_gates \
	  --ram-data dv/gls/ram_data.txt --checks $(GLS_DIR)/gls_reset_points.svh \
	  --held-checks $(GLS_DIR)/gls_held_points.svh --data-only $(GLS_DIR)/data_only.txt
	{ echo "-nospecify"; \
	  echo "+incdir+$(GLS_DIR)"; \
	  echo "rtl/dwk_pkg.sv"; \
	  echo "-v $(GLS_CELLS)/sg13g2_udp.v"; \
	  echo "-v $(GLS_CELLS)/sg13g2_stdcell.v"; \
	  echo "-f rtl/common/macros/macros.f"; \
	  echo "$(GLS_DIR)/dwk_top_netlist.v"; \
	  echo "dv/gls/dwk_top_gates.sv"; } > $(GLS_DIR)/netlist.f

gls: gls-reset gls-track

gls-reset: gls-files
	python3 dv/run_tests.py --list $(GLS_LIST) --sim $(SIM_RUN) --build $(BUILD)/gls/test --only gls_reset

gls-track: gls-files
	python3 dv/run_tests.py --list $(GLS_LIST) --sim $(SIM_RUN) --build $(BUILD)/gls/test \
	  --only gls_single_channel
