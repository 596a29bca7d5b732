REPO_DIR := $(abspath $(dir $(DESIGN_CONFIG))/..)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_256x16_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist

export DESIGN_NAME ?= tev_top
export DESIGN_NICKNAME = tev
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter %.sv,$(shell cat $(REPO_DIR)/rtl/tev.f)))
export SDC_FILE = $(REPO_DIR)/syn/constraint.sdc
# Port delays of a unit laid out alone (make budget).
export PORT_BUDGET = $(REPO_DIR)/syn/port_budget.txt

# SYNTHESIS
# Concurrent assertions use default clocking, which the Slang frontend reads as timing.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --ignore-timing
export SYNTH_ARGS = -noabc
# Hierarchical synthesis with ABC's area script gives the smallest netlist that meets
# timing before placement (doc/design.rst, Synthesis settings).
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1

# SRAM MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2


# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
