# ==============================================================================
# config.mk : stock OpenROAD flow settings on IHP SG13G2
# ==============================================================================

DWK_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DWK_RUN names one run of runs.mk
include $(DWK_HOME)/syn/runs.mk

DWK_RUN ?= tm
ifeq ($(DWK_TOP_$(DWK_RUN)),)
  $(error DWK_RUN '$(DWK_RUN)' is not a run of syn/runs.mk)
endif

export DESIGN_NAME     = $(DWK_TOP_$(DWK_RUN))
export DESIGN_NICKNAME = dwk_$(DWK_RUN)
export PLATFORM        = ihp-sg13g2

# ==============================================================================
# Netlist and constraints
# ==============================================================================

# The flow starts from the netlist that make pnr synthesizes for the run
export SYNTH_NETLIST_FILES ?= $(DWK_HOME)/build/pnr/$(DWK_RUN)/synth/$(DESIGN_NAME).v
export SDC_FILE             = $(DWK_HOME)/syn/dwk.sdc

# ==============================================================================
# Corners and SRAM macros
# ==============================================================================

export CORNERS = slow fast

DWK_SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
DWK_SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist \
                  RM_IHPSG13_1P_1024x32_c2_bm_bist \
                  RM_IHPSG13_1P_1024x8_c2_bm_bist \
                  RM_IHPSG13_1P_256x64_c2_bm_bist \
                  RM_IHPSG13_2P_512x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach macro,$(DWK_SRAM_MACROS),$(DWK_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(DWK_SRAM_MACROS),$(DWK_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(DWK_SRAM_MACROS),$(DWK_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(DWK_SRAM_MACROS),$(DWK_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       = $(foreach macro,$(DWK_SRAM_MACROS),$(DWK_SRAM_DIR)/gds/$(macro).gds)

# ==============================================================================
# Floorplan, placement and power
# ==============================================================================

export CORE_UTILIZATION = $(or $(DWK_UTILIZATION_$(DWK_RUN)),45)
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 40 40
export PDN_TCL          = $(DWK_HOME)/syn/pdn.tcl

# ==============================================================================
# Timing repair and finishing
# ==============================================================================

export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# Sign-off figures of both corners, read by syn/pnr_check.py
export POST_FINAL_REPORT_TCL = $(DWK_HOME)/syn/signoff.tcl

# Decap cells break rule M1.b of the kit, so fill with plain fillers
export USE_FILL   = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
