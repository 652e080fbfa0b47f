# Clarity-TSU and Clarity-TSCH on IHP SG13G2, stock OpenROAD flow

export DESIGN_NAME     ?= cty_tsu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM        = ihp-sg13g2

export SYN_DIR         := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export REPO_DIR        := $(abspath $(SYN_DIR)/..)
# Pick the file list by block, and give the TSCH packet RAM its macro
ifneq ($(filter cty_tsch%,$(DESIGN_NAME)),)
export SYN_FILE_LIST   = $(REPO_DIR)/rtl/cty_tsch_syn.f
else
export SYN_FILE_LIST   = $(REPO_DIR)/rtl/cty_tsu_syn.f
endif

# Drop listed files that do not exist yet, so that a finished TSCH unit can be
# synthesized while others are still being written
export VERILOG_FILES   = $(wildcard $(foreach f,$(shell cat $(SYN_FILE_LIST)),$(REPO_DIR)/$(f)))

export SRAM_DIR        = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export SRAM_MACRO      = RM_IHPSG13_1P_512x32_c2_bm_bist
export SRAM_DESIGNS    = cty_tsch cty_tsch_mem cty_tsch_ram
ifneq ($(filter $(DESIGN_NAME),$(SRAM_DESIGNS)),)
export ADDITIONAL_LEFS      = $(SRAM_DIR)/lef/$(SRAM_MACRO).lef
export ADDITIONAL_LIBS      = $(SRAM_DIR)/lib/$(SRAM_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_TYP_LIBS  = $(SRAM_DIR)/lib/$(SRAM_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS       = $(SRAM_DIR)/gds/$(SRAM_MACRO).gds
endif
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

export CORE_MARGIN      = 20
ifneq ($(filter $(DESIGN_NAME),$(SRAM_DESIGNS)),)
# Keep the block's pins off the top edge, where the packet RAM is placed,
# because Metal4 is blocked over the macro and no vertical wire can cross it
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
export MACRO_PLACE_HALO    = 10 10
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/cty_tsch_macro.tcl
export PDN_TCL             = $(SYN_DIR)/cty_tsch_pdn.tcl
export PLACE_PINS_ARGS     = -exclude top:*
else
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
endif
export USE_FILL         = 1
export TNS_END_PERCENT  = 100
