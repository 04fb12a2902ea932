# OpenROAD flow settings for quad_enc on IHP SG13G2 (make synth BLOCK=quad_enc, make pnr
# BLOCK=quad_enc). No macros: the platform's default power grid.
export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = quad_enc
export DESIGN_NICKNAME  = quad_enc

export PROJECT_DIR     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's/\#.*//' $(PROJECT_DIR)/rtl/quad_enc/quad_enc.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl $(PROJECT_DIR)/rtl/quad_enc
export SDC_FILE         = $(PROJECT_DIR)/flow/quad_enc/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export CORNERS          = slow fast

# 0.25 mm2 of cells for three axes (17 000 cells, 2 250 flops; make synth BLOCK=quad_enc):
# a 760 um square die gives a 720 um core at about 48 % utilization, with the power ring
# 20 um inside the die.
export DIE_AREA          = 0 0 760 760
export CORE_AREA         = 20 20 740 740
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100
export USE_FILL          = 1
