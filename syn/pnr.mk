include $(dir $(DESIGN_CONFIG))config.mk

# FLOORPLAN
# The core ring needs about 17 um between die and core.
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export MACRO_PLACE_HALO = 40 40
export PDN_TCL = $(REPO_DIR)/syn/pdn.tcl

# PLACEMENT
# Timing-driven placement keeps the bank arbiters next to their macros and the links.
# Without it, 1,197 endpoints still missed setup after the clock-tree repair, against
# 128 with it.
export PLACE_DENSITY = 0.50
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1

# TIMING REPAIR
# Thousands of endpoints miss setup after placement, so repair works on the worst fifth
# of them to keep the run within hours.
export TNS_END_PERCENT = 20
export SKIP_LAST_GASP = 1

# ROUTING
# The block has about 180,000 cells, so the global router skips its incremental repair
# and the detailed router stops after six iterations.
export SKIP_INCREMENTAL_REPAIR = 1
export DETAILED_ROUTE_END_ITERATION = 6
export USE_FILL = 0
