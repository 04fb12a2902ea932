# OpenROAD flow settings for uart_stream on IHP SG13G2 (make synth / make pnr BLOCK=uart_stream).
export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      = uart_stream
export DESIGN_NICKNAME  = uart_stream

export PROJECT_DIR     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES    = $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's/\#.*//' $(PROJECT_DIR)/rtl/uart_stream/uart_stream.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl $(PROJECT_DIR)/rtl/uart_stream
export SDC_FILE         = $(PROJECT_DIR)/flow/uart_stream/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export CORNERS          = slow fast

# Standard cells only (the FIFOs are flops): the platform's default power grid serves. About
# 0.11 mm2 of cells after synthesis: a 500 um square core (well above the 100 um minimum of
# the power ring, which sits 20 um inside the die) keeps the utilization near 45 %.
export DIE_AREA          = 0 0 540 540
export CORE_AREA         = 20 20 520 520
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100
export USE_FILL          = 1
