// quad_enc shared definitions: parameter defaults, register offsets, field positions and
// reset values. Included by the RTL and the testbenches; the tables of doc/quad_enc.rst are
// the same values in prose.
`ifndef QUAD_ENC_DEFS_VH
`define QUAD_ENC_DEFS_VH

// Parameter default and range
`define QE_NUM_AXES 3
`define QE_NUM_AXES_MIN 1
`define QE_NUM_AXES_MAX 8

// ID register value: "QE", major 1, minor 0
`define QE_ID_VALUE 32'h5145_0100

// Global registers (byte offsets)
`define QE_REG_ID 12'h000
`define QE_REG_CTRL 12'h004
`define QE_REG_STATUS 12'h008
`define QE_REG_IRQ_ENABLE 12'h00C
`define QE_REG_IRQ_STATUS 12'h010
`define QE_REG_PRESCALE 12'h014
`define QE_REG_SPEED_PERIOD 12'h018
`define QE_REG_TIMESTAMP 12'h01C
`define QE_REG_SNAP_TIME 12'h020
`define QE_REG_SNAP_COUNT 12'h024

// Axis register blocks: axis n at QE_AXIS_BASE + n * QE_AXIS_STRIDE
`define QE_AXIS_BASE 12'h100
`define QE_AXIS_STRIDE 12'h080

// Axis registers (byte offsets within an axis block)
`define QE_AX_CTRL 7'h00
`define QE_AX_CMD 7'h04
`define QE_AX_STATUS 7'h08
`define QE_AX_IRQ_ENABLE 7'h0C
`define QE_AX_IRQ_STATUS 7'h10
`define QE_AX_POS 7'h14
`define QE_AX_PRESET 7'h18
`define QE_AX_CPR 7'h1C
`define QE_AX_CMP0 7'h20
`define QE_AX_CMP1 7'h24
`define QE_AX_INDEX_POS 7'h28
`define QE_AX_INDEX_DELTA 7'h2C
`define QE_AX_SPEED 7'h30
`define QE_AX_EDGE_PERIOD 7'h34
`define QE_AX_STALL_TIMEOUT 7'h38
`define QE_AX_ERR_COUNT 7'h3C
`define QE_AX_SNAP_POS 7'h40
`define QE_AX_SNAP_SPEED 7'h44
`define QE_AX_SNAP_PERIOD 7'h48

// CTRL fields
`define QE_CTRL_SNAPSHOT 0
`define QE_CTRL_LATCH_EN 8

// STATUS fields
`define QE_STATUS_LATCH 0
`define QE_STATUS_NUM_AXES_LSB 8
`define QE_STATUS_NUM_AXES_MSB 11

// IRQ_ENABLE / IRQ_STATUS fields: bits 7:0 one per axis, then the global causes
`define QE_IRQ_AXIS_LSB 0
`define QE_IRQ_AXIS_MSB 7
`define QE_IRQ_SNAP 16
`define QE_IRQ_SPEED 17

// AX_CTRL fields
`define QE_AX_CTRL_ENABLE 0
`define QE_AX_CTRL_SWAP 1
`define QE_AX_CTRL_MODULO 2
`define QE_AX_CTRL_IDX_MODE_LSB 4
`define QE_AX_CTRL_IDX_MODE_MSB 5
`define QE_AX_CTRL_IDX_CHECK 6
`define QE_AX_CTRL_QUAL_EN 7
`define QE_AX_CTRL_QUAD_B 8
`define QE_AX_CTRL_QUAD_A 9
`define QE_AX_CTRL_CMP0_EN 12
`define QE_AX_CTRL_CMP1_EN 13
`define QE_AX_CTRL_FILTER_LSB 16
`define QE_AX_CTRL_FILTER_MSB 23

// IDX_MODE values (3 is refused)
`define QE_IDX_MODE_CAPTURE 2'd0
`define QE_IDX_MODE_FIRST 2'd1
`define QE_IDX_MODE_EVERY 2'd2

// AX_CMD fields
`define QE_AX_CMD_CLEAR 0
`define QE_AX_CMD_LOAD 1
`define QE_AX_CMD_ERR_CLEAR 2

// AX_STATUS fields
`define QE_AX_STATUS_A 0
`define QE_AX_STATUS_B 1
`define QE_AX_STATUS_Z 2
`define QE_AX_STATUS_DIR 3
`define QE_AX_STATUS_STALL 4
`define QE_AX_STATUS_IDX_SEEN 8

// AX_IRQ_ENABLE / AX_IRQ_STATUS causes
`define QE_AX_IRQ_OVF 0
`define QE_AX_IRQ_UNF 1
`define QE_AX_IRQ_ILLEGAL 2
`define QE_AX_IRQ_INDEX 3
`define QE_AX_IRQ_IDX_ERR 4
`define QE_AX_IRQ_CMP0 5
`define QE_AX_IRQ_CMP1 6
`define QE_AX_IRQ_STALL 7
`define QE_AX_IRQ_CAUSES 8

// Reset values
`define QE_RST_CTRL 32'h0000_0000
`define QE_RST_IRQ_ENABLE 32'h0000_0000
`define QE_RST_PRESCALE 16'h0000
`define QE_RST_SPEED_PERIOD 32'h0000_C34F
`define QE_RST_AX_CTRL 32'h0003_0000
`define QE_RST_FILTER_LEN 8'd3
`define QE_RST_PRESET 32'h0000_0000
`define QE_RST_CPR 32'h0000_1000
`define QE_RST_CMP 32'h0000_0000
`define QE_RST_STALL_TIMEOUT 32'h0000_0000
`define QE_RST_EDGE_PERIOD 32'hFFFF_FFFF

// Value limits
`define QE_CPR_MAX 32'h8000_0000
`define QE_ERR_COUNT_MAX 16'hFFFF

`endif
