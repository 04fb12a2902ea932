# OpenROAD flow settings for pdm_rx on IHP SG13G2 (make synth BLOCK=pdm_rx, make pnr BLOCK=pdm_rx).
export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = pdm_rx
export DESIGN_NICKNAME  = pdm_rx

export PROJECT_DIR     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's/\#.*//' $(PROJECT_DIR)/rtl/pdm_rx/pdm_rx.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl $(PROJECT_DIR)/rtl/pdm_rx
export SDC_FILE         = $(PROJECT_DIR)/flow/pdm_rx/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export CORNERS          = slow fast

# Flops and standard cells only, no macro: the default power grid of the platform serves.
# At the defaults (NUM_LINES 1) about 0.50 mm2 of cells (make synth BLOCK=pdm_rx): a 0.92 mm2
# core keeps utilization near 55 %, with the power ring 20 um inside the die. NUM_LINES 2
# synthesizes to about 0.84 mm2 and needs a die of about 1300 um.
export DIE_AREA          = 0 0 1000 1000
export CORE_AREA         = 20 20 980 980
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100
export USE_FILL          = 1
