# OpenROAD flow settings for dotmatrix on IHP SG13G2 (make synth / make pnr BLOCK=dotmatrix).
export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = dotmatrix
export DESIGN_NICKNAME  = dotmatrix

export PROJECT_DIR     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's/\#.*//' $(PROJECT_DIR)/rtl/dotmatrix/dotmatrix.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl $(PROJECT_DIR)/rtl/dotmatrix
export SDC_FILE         = $(PROJECT_DIR)/flow/dotmatrix/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export CORNERS          = slow fast
# Synthesis turns the font's case statement into a 256 x 35 ROM (and the message text into a
# 64 x 7 one) before mapping them to gates: constant tables, no storage, so the memory limit
# that guards against flop-built RAMs is raised above their 8960 bits.
export SYNTH_MEMORY_MAX_BITS = 10240

# No macros: the frame buffers are flops (2 x 32 characters and 2 x 8 x COLS pixels), so
# the platform's standard-cell power grid is enough. The synthesized cells take about
# 0.25 mm2 (make synth); a 720 um square core holds them at about 48 % utilisation, with
# the power ring 20 um inside the die.
export DIE_AREA          = 0 0 760 760
export CORE_AREA         = 20 20 740 740
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100
export USE_FILL          = 1
