# Clarity-TSU on IHP SG13G2, stock OpenROAD flow

export DESIGN_NAME     ?= cty_tsu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM        = ihp-sg13g2

export SYN_DIR         := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export REPO_DIR        := $(abspath $(SYN_DIR)/..)
export VERILOG_FILES   = $(foreach f,$(shell cat $(REPO_DIR)/rtl/cty_tsu_syn.f),$(REPO_DIR)/$(f))
export SDC_FILE        = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 0

# Map for area, because the block is sized by cell count and 80 MHz is slow
# for this process. The plain Yosys carry lookahead replaces the flow's
# Kogge-Stone map, which costs about a fifth more cells on the timebase.
export ABC_AREA              = 1
export SYNTH_OPERATIONS_ARGS = -noabc
export CORNERS            = slow fast
export HOLD_SLACK_MARGIN  = 0.2
# Repair setup past zero, because detailed routing and extraction move the
# slack of the global-route estimate
export SETUP_SLACK_MARGIN = 0.2

export FASTROUTE_TCL     = $(SYN_DIR)/fastroute.tcl

export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
export CORE_MARGIN      = 20
export USE_FILL         = 1
export TNS_END_PERCENT  = 100
