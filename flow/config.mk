# OpenROAD flow settings for loran_delay on IHP SG13G2 (make pnr).
export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = loran_delay
export DESIGN_NICKNAME  = loran_delay

export PROJECT_DIR     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's/\#.*//' $(PROJECT_DIR)/rtl/rtl.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE         = $(PROJECT_DIR)/flow/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export CORNERS          = slow fast

SRAM_DIR   = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_CELLS = RM_IHPSG13_1P_512x16_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist \
             RM_IHPSG13_1P_1024x16_c2_bm_bist
export ADDITIONAL_LEFS      += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/gds/$(m).gds)

# Five macros of about 0.35 mm2 together: a 1.2 mm square die leaves room for the logic,
# the macro halos and a power ring 20 um inside the die.
export DIE_AREA          = 0 0 1200 1200
export CORE_AREA         = 20 20 1180 1180
export MACRO_PLACE_HALO  = 20 20
export PLACE_DENSITY     = 0.60
export PDN_TCL           = $(PROJECT_DIR)/flow/pdn.tcl
export TNS_END_PERCENT   = 100
export USE_FILL          = 1

# Hold at the SRAM inputs (doc/spec.rst, section 14): global-route estimates put the register
# clock tree about 0.34 ns later than extraction finds it after detailed routing, so the skew
# that covers the macros' hold requirement shrinks by up to 0.32 ns after routing. A 0.4 ns
# hold margin at global-route repair covers that gap. The clock-tree stage repairs nothing:
# its placement-based estimate is coarser still, and a margin there spent the whole repair
# buffer budget.
export SKIP_CTS_REPAIR_TIMING = 1
export HOLD_SLACK_MARGIN      = 0.4
