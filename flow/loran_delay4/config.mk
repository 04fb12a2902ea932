# OpenROAD flow settings for loran_delay4 on IHP SG13G2 (make synth / make pnr
# BLOCK=loran_delay4): seven SRAM macros (doc/loran_delay4.rst, section 5.2).
export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = loran_delay4
export DESIGN_NICKNAME  = loran_delay4

export PROJECT_DIR     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's/\#.*//' $(PROJECT_DIR)/rtl/loran_delay4/loran_delay4.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl $(PROJECT_DIR)/rtl/loran_delay4
export SDC_FILE         = $(PROJECT_DIR)/flow/loran_delay4/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export CORNERS          = slow fast

# History 512x32, accumulator banks 2 x (256x32 + 256x48), record halves 2 x 1024x32.
SRAM_DIR   = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_CELLS = RM_IHPSG13_1P_512x32_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist \
             RM_IHPSG13_1P_256x48_c2_bm_bist RM_IHPSG13_1P_1024x32_c2_bm_bist
export ADDITIONAL_LEFS      += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       += $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/gds/$(m).gds)

# Seven macros of 0.60 mm2 together and 0.32 mm2 of cells (20 050 cells, 2 930 flops;
# make synth BLOCK=loran_delay4): a 1.6 mm square die, 39 % used, leaves room for the
# logic, the 20 um macro halos and a power ring 20 um inside the die.
export DIE_AREA          = 0 0 1600 1600
export CORE_AREA         = 20 20 1580 1580
export MACRO_PLACE_HALO  = 20 20
export PLACE_DENSITY     = 0.60
# loran_delay's grid: the standard-cell grid plus a Metal5 macro grid over every SRAM
export PDN_TCL           = $(PROJECT_DIR)/flow/pdn.tcl
export TNS_END_PERCENT   = 100
export USE_FILL          = 1

# Hold at the SRAM inputs, as in loran_delay's layout (doc/spec.rst, section 14): the global
# route places the register clock tree about 0.34 ns later than extraction after detailed
# routing finds it, so the skew that covers the macros' hold requirement shrinks after
# routing; a 0.4 ns hold margin at global-route repair covers the gap. The clock-tree stage
# repairs nothing, as its placement-based estimate is coarser still.
export SKIP_CTS_REPAIR_TIMING = 1
export HOLD_SLACK_MARGIN      = 0.4
