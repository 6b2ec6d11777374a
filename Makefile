# ==============================================================================
# Makefile : lint, simulation, synthesis lint, formal and mutant runs
# ==============================================================================

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
MAKEFLAGS += --no-builtin-rules

BUILD := build
TOP := dwk_top
BUILDS := s d
JOBS ?= $(shell nproc)

# ==============================================================================
# Sources
# ==============================================================================

# Each build list sets its own NUM_BANDS
FILE_LIST_s := rtl/build_s.f
FILE_LIST_d := rtl/build_d.f

# Checkers and binds, read by lint and simulation but never by synthesis
CHECKER_LISTS := rtl/checkers.f

COMMON_LIST := rtl/common/common.f
COMMON_CHECKERS := rtl/common/checkers.f
COMMON_MODULES := dwk_ram_1p dwk_ram_2p dwk_sync dwk_fifo dwk_reset_tree

VERILATOR_WAIVERS := rtl/lint_waivers.vlt
SLANG_WAIVERS := rtl/lint_waivers_slang.f
VERILATOR_LINT := verilator --lint-only -Wall --quiet -Mdir $(BUILD)/lint $(VERILATOR_WAIVERS)
SLANG_LINT := slang --quiet -Wextra -Werror -f $(SLANG_WAIVERS)

TEST_LIST := dv/tests.list
# RECORD=1 writes the seconds of each row into dv/run_times.txt, from which the
# runners start the longest rows first
RECORD ?=
RECORD_TIMES = $(if $(RECORD),--record)
FORMAL_DIR := formal
FORMAL_JOBS = $(sort $(shell find $(FORMAL_DIR) -name '*.sby' 2> /dev/null))
MUTANT_TABLE := dv/mutants.tsv
MUTANT_SCRIPT := dv/mutants.py
# Proofs of make mutant-proofs at once
PROOF_JOBS ?= 2
PROOF_TIMEOUT ?= 1800

need = command -v $(1) > /dev/null || { echo "$(1) not found on PATH" >&2; exit 1; }

.PHONY: all check-tools lint lint-common test elab coverage formal mutants mutant-proofs mutant-files \
        clean $(addprefix proof-,$(FORMAL_JOBS))

all: lint test elab

# Simulator and synthesis commands
include tools/tools.mk

check-tools: check-flow-tools
	@$(call need,verilator)
	@$(call need,slang)
	@$(call need,python3)

# ==============================================================================
# Lint
# ==============================================================================

lint: lint-common $(addprefix lint-,$(BUILDS))

# Every common piece alone, at its default parameters
lint-common:
	@$(call need,verilator)
	@$(call need,slang)
	for module in $(COMMON_MODULES); do \
	  $(VERILATOR_LINT) --top-module $$module -f $(COMMON_LIST) -f $(COMMON_CHECKERS); \
	  $(SLANG_LINT) --top $$module -f $(COMMON_LIST) -f $(COMMON_CHECKERS); \
	done

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(call need,verilator)
	@$(call need,slang)
	$(VERILATOR_LINT) --top-module $(TOP) -f $(FILE_LIST_$*) $(addprefix -f ,$(CHECKER_LISTS))
	$(SLANG_LINT) --top $(TOP) -f $(FILE_LIST_$*) $(addprefix -f ,$(CHECKER_LISTS))

# ==============================================================================
# Simulation
# ==============================================================================

test:
	@$(call need,python3)
	python3 dv/run_tests.py --list $(TEST_LIST) --sim $(SIM_RUN) --jobs $(JOBS) $(RECORD_TIMES)

test-%:
	@$(call need,python3)
	python3 dv/run_tests.py --list $(TEST_LIST) --sim $(SIM_RUN) --only $*

# Line and branch coverage runs the testbenches in Verilator
ifneq ($(wildcard dv/coverage.mk),)
include dv/coverage.mk
else
coverage:
	@echo "coverage: the Verilator testbench build (dv/coverage.mk) is not in place yet" >&2
	@exit 1
endif

# ==============================================================================
# Model studies
# ==============================================================================

# Acquisition detection study
acq-study:
	python3 dv/model/acq_study.py --signal 120 --noise 300 --cn0 40 38.5

acq-study-final:
	python3 dv/model/acq_study.py --final --signal 200 --noise 1000 --cn0 40 38.5

acq-window:
	python3 dv/model/acq_study.py --window --signal 40 --noise 200 --cn0 40

# ==============================================================================
# Formal
# ==============================================================================

# Proofs side by side, the longest first. The rest follow in name order.
FORMAL_FIRST := formal/trk/latency.sby formal/corr/acc_limit.sby formal/code/gen_14.sby
FORMAL_ORDER = $(filter $(FORMAL_JOBS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_JOBS))

formal:
	@$(call need,sby)
	@if [[ -z "$(FORMAL_JOBS)" ]]; then \
	  echo "formal: no .sby file under $(FORMAL_DIR)/" >&2; exit 1; \
	fi
	@$(MAKE) --no-print-directory --keep-going -j $(JOBS) $(addprefix proof-,$(FORMAL_ORDER))

$(addprefix proof-,$(FORMAL_JOBS)): proof-%.sby:
	@name=$$(echo "$*" | tr / _); \
	if (cd $(dir $*) && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$$name $(notdir $*).sby > /dev/null); then \
	  echo "PASS  $*.sby"; \
	else \
	  echo "FAIL  $*.sby, see $(BUILD)/formal/$$name*"; exit 1; \
	fi

# ==============================================================================
# Mutants
# ==============================================================================

# Every row in parallel: the simulated rows against their tests and the
# equivalent rows by their proofs, each proof spread over every core
mutants: mutant-files
	@$(call need,python3)
	@$(call need,eqy)
	python3 $(MUTANT_SCRIPT) --table $(MUTANT_TABLE) run --jobs $(JOBS) $(RECORD_TIMES)

# The equivalent rows alone
mutant-proofs: mutant-files
	@$(call need,python3)
	@$(call need,eqy)
	python3 $(MUTANT_SCRIPT) --table $(MUTANT_TABLE) run --proofs only --jobs $(PROOF_JOBS) \
	  --timeout $(PROOF_TIMEOUT)

mutant-files:
	@if [[ ! -f $(MUTANT_TABLE) ]]; then \
	  echo "mutants: the mutant table $(MUTANT_TABLE) is missing" >&2; exit 1; \
	fi
	@if [[ ! -f $(MUTANT_SCRIPT) ]]; then \
	  echo "mutants: the mutant script $(MUTANT_SCRIPT) is missing" >&2; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
