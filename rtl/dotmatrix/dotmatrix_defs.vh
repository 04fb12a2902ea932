// dotmatrix shared definitions: parameter defaults, register offsets, field positions and
// reset values. Included by the RTL and the testbenches; doc/dotmatrix.rst has the same
// values in prose.
`ifndef DOTMATRIX_DEFS_VH
`define DOTMATRIX_DEFS_VH

// Parameters and fixed sizes
`define DM_COLS 48
`define DM_COLS_MIN 8
`define DM_COLS_MAX 256
`define DM_ROWS 8
`define DM_TEXT_MAX 32
`define DM_CELL_COLS 6
`define DM_GLYPH_COLS 5
`define DM_LEVELS 64
// formatter: clocks from its start edge to TXT_PEND, and the widths of its arithmetic
`define DM_FMT_CYCLES 80
`define DM_MAG_W 9
`define DM_PROD_W 25
`define DM_P_W 36
`define DM_BCD_DIGITS 11
`define DM_US_FACTOR 2272
// pin latency of the scanner: pins show the internal slot state this many clocks later
`define DM_PIN_LATENCY 2

// APB register offsets (byte addresses, 12-bit space)
`define DM_REG_ID 12'h000
`define DM_REG_CTRL 12'h004
`define DM_REG_STATUS 12'h008
`define DM_REG_IRQ_ENABLE 12'h00C
`define DM_REG_IRQ_STATUS 12'h010
`define DM_REG_SCAN 12'h014
`define DM_REG_BRIGHT 12'h018
`define DM_REG_SCROLL 12'h01C
`define DM_REG_FMT 12'h020
`define DM_REG_SOUND 12'h024
`define DM_REG_RESULT 12'h028
`define DM_REG_TEXT_LEN 12'h02C
`define DM_REG_SCROLL_POS 12'h030
`define DM_REG_FRAME_COUNT 12'h034
// windows: TEXT 8 words from 0x100, PIXEL ceil(COLS / 4) words from 0x400
`define DM_TEXT_BASE 12'h100
`define DM_TEXT_WORDS 8
`define DM_PIXEL_BASE 12'h400

// ID register value: "DM", major 1, minor 0
`define DM_ID_VALUE 32'h444D_0100

// CTRL fields
`define DM_CTRL_EN 0
`define DM_CTRL_BLANK 1
`define DM_CTRL_MODE 2
`define DM_CTRL_TXT_SRC 3
`define DM_CTRL_PIX_SWAP 8
`define DM_CTRL_TXT_SWAP 9
`define DM_CTRL_RESET 32'h0000_0009

// STATUS fields
`define DM_STATUS_RUN 0
`define DM_STATUS_PIX_PEND 1
`define DM_STATUS_TXT_PEND 2
`define DM_STATUS_FMT_BUSY 3
`define DM_STATUS_RES_NEW 4
`define DM_STATUS_SCROLLING 5
`define DM_STATUS_MODE 6
`define DM_STATUS_FRONT_LEN_LSB 8

// IRQ causes (IRQ_ENABLE and IRQ_STATUS bit positions)
`define DM_IRQ_FRAME 0
`define DM_IRQ_UNDERRUN 1
`define DM_IRQ_DROP 2
`define DM_IRQ_BITS 3

// SCAN fields and reset value (DEAD 50, SHIFT_DIV 1, STEP 96)
`define DM_SCAN_DEAD_LSB 0
`define DM_SCAN_SHIFT_DIV_LSB 8
`define DM_SCAN_STEP_LSB 16
`define DM_SCAN_DEAD_RESET 8'd50
`define DM_SCAN_SHIFT_DIV_RESET 3'd1
`define DM_SCAN_STEP_RESET 16'd96
`define DM_SCAN_RESET 32'h0060_0132

// BRIGHT, SCROLL, FMT, SOUND, RESULT, TEXT_LEN
`define DM_BRIGHT_RESET 7'd32
`define DM_BRIGHT_MAX 64
`define DM_SCROLL_RATE_RESET 8'd40
`define DM_FMT_MODE_LSB 0
`define DM_FMT_DEC_LSB 4
`define DM_FMT_MODE_SAMPLES 2'd0
`define DM_FMT_MODE_US 2'd1
`define DM_FMT_MODE_MM 2'd2
`define DM_FMT_MODE_RESET 2'd1
`define DM_FMT_DEC_RESET 2'd0
`define DM_FMT_RESET 32'h0000_0001
`define DM_SOUND_RESET 16'd3430
`define DM_RESULT_FLAGS_LSB 16
`define DM_RESULT_FLAG_RANGE 0
`define DM_RESULT_FLAG_NONE 1
`define DM_RESULT_RESET 32'h0002_0000
`define DM_TEXT_LEN_MAX 32

// character codes the formatter writes
`define DM_CHAR_SPACE 8'h20
`define DM_CHAR_MINUS 8'h2D
`define DM_CHAR_POINT 8'h2E
`define DM_CHAR_ZERO 8'h30
`define DM_CHAR_M 8'h6D
`define DM_CHAR_P 8'h70
`define DM_CHAR_S 8'h73
`define DM_CHAR_MICRO 8'hB5
`define DM_CHAR_BLOCK 8'h7F

`endif
