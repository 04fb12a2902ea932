// uart_stream shared definitions: parameter defaults, register offsets, field positions,
// reset values, packet and host command formats. Included by the RTL and the testbenches;
// doc/uart_stream.rst gives the same values in prose.
`ifndef UART_STREAM_DEFS_VH
`define UART_STREAM_DEFS_VH

// Parameter defaults
`define US_TX_DEPTH 16
`define US_RX_DEPTH 16
`define US_REC_PAIRS 2048
`define US_PAIR_DEPTH 4
`define US_PAIRS_PER_BLOCK 32

// APB register offsets (byte addresses, 12-bit space)
`define US_REG_ID 12'h000
`define US_REG_CTRL 12'h004
`define US_REG_STATUS 12'h008
`define US_REG_IRQ_ENABLE 12'h00C
`define US_REG_IRQ_STATUS 12'h010
`define US_REG_LINE_CFG 12'h014
`define US_REG_BAUD_DIV 12'h018
`define US_REG_FIFO_CFG 12'h01C
`define US_REG_FIFO_LEVEL 12'h020
`define US_REG_DATA 12'h024
`define US_REG_SRC_BASE 12'h028
`define US_REG_SRC_BUF_OFF 12'h02C
`define US_REG_SRC_RES_OFF0 12'h030
`define US_REG_SRC_RES_OFF1 12'h034
`define US_REG_SRC_CFG 12'h038
`define US_REG_CMD_CFG 12'h03C
`define US_REG_CMD_COUNT 12'h040
`define US_REG_PKT_STATUS 12'h044
// first unmapped offset
`define US_REG_END 12'h048

// ID register value: "US", major 1, minor 0
`define US_ID_VALUE 32'h5553_0100

// CTRL fields
`define US_CTRL_DUMP 0
`define US_CTRL_RESULT 1
`define US_CTRL_ABORT 2
`define US_CTRL_SOFT_RESET 3
`define US_CTRL_RX_FLUSH 4
`define US_CTRL_COUNT_CLEAR 5
`define US_CTRL_CMD_EN 8
`define US_CTRL_EV_EN 9
`define US_CTRL_EV_LEVEL 10
`define US_CTRL_CTS_EN 11
`define US_CTRL_RTS_EN 12
`define US_CTRL_LOOPBACK 13
`define US_CTRL_RESET 32'h0000_0100

// STATUS fields
`define US_STATUS_BUSY 0
`define US_STATUS_TX_IDLE 1
`define US_STATUS_RX_IDLE 2
`define US_STATUS_CTS 3
`define US_STATUS_RTS 4
`define US_STATUS_EV 5
`define US_STATUS_FRAME_ERR 16
`define US_STATUS_PARITY_ERR 17
`define US_STATUS_OVERRUN 18
`define US_STATUS_BREAK 19
`define US_STATUS_SRC_ERR 20
`define US_STATUS_SRC_TIMEOUT 21
`define US_STATUS_START_IGNORED 22
// value read just after reset with s_uart_cts_n and ev_record low
`define US_STATUS_RESET 32'h0000_001E

// IRQ_ENABLE / IRQ_STATUS causes
`define US_IRQ_TX_LOW 0
`define US_IRQ_RX_HIGH 1
`define US_IRQ_FRAME 2
`define US_IRQ_PARITY 3
`define US_IRQ_OVERRUN 4
`define US_IRQ_BREAK 5
`define US_IRQ_PKT_DONE 6
`define US_IRQ_SRC_ERR 7
`define US_IRQ_SRC_TIMEOUT 8
`define US_IRQ_CMD_BAD 9
`define US_IRQ_CMD_OK 10
`define US_IRQ_BITS 11

// LINE_CFG fields
`define US_LINE_PARITY_LSB 0
`define US_LINE_PARITY_MSB 1
`define US_LINE_STOP2 2
`define US_PARITY_NONE 2'd0
`define US_PARITY_EVEN 2'd1
`define US_PARITY_ODD 2'd2
`define US_LINE_CFG_RESET 32'h0000_0000

// BAUD_DIV: 16 x clocks per bit, 17 bits (INT 16:4, FRAC 3:0)
`define US_BAUD_DIV_BITS 17
`define US_BAUD_DIV_MIN 256
`define US_BAUD_DIV_RESET 32'h0000_1B20

// FIFO_CFG fields
`define US_FIFO_TX_THR_LSB 0
`define US_FIFO_RX_THR_LSB 8
`define US_FIFO_RTS_THR_LSB 16
`define US_FIFO_TX_THR_RESET 0
`define US_FIFO_RX_THR_RESET 1
// RTS_THR resets to RX_DEPTH - 4
`define US_FIFO_RTS_MARGIN 4
`define US_FIFO_CFG_RESET 32'h000C_0100

// FIFO_LEVEL fields
`define US_LEVEL_TX_LSB 0
`define US_LEVEL_RX_LSB 8

// DATA read fields
`define US_DATA_FE 8
`define US_DATA_PE 9
`define US_DATA_BE 10

// Source registers (loran_delay's offsets as reset values)
`define US_SRC_BASE_RESET 32'h0000_0000
`define US_SRC_BUF_OFF_RESET 32'h0044_0040
`define US_SRC_RES_OFF0_RESET 32'h0028_0024
`define US_SRC_RES_OFF1_RESET 32'h0008_0034
`define US_SRC_OFF_LO_LSB 0
`define US_SRC_OFF_HI_LSB 16

// SRC_CFG fields
`define US_SRC_TIMEOUT_LSB 0
`define US_SRC_PPROT_LSB 16
`define US_SRC_CFG_RESET 32'h0000_0040

// CMD_CFG, CMD_COUNT, PKT_STATUS
`define US_CMD_CFG_RESET 32'h0000_0000
`define US_COUNT_BAD_LSB 0
`define US_COUNT_GOOD_LSB 16
`define US_PKT_NEXT_SEQ_LSB 0
`define US_PKT_LAST_TYPE_LSB 8
`define US_PKT_LAST_CODE_LSB 16

// Packet format
`define US_SYNC0 8'hA5
`define US_SYNC1 8'h5A
`define US_TYPE_NONE 8'h00
`define US_TYPE_DUMP 8'h01
`define US_TYPE_RESULT 8'h02
`define US_TYPE_PONG 8'h03
`define US_TYPE_ERROR 8'h04
`define US_MARK_DATA 8'h44
`define US_MARK_END 8'h45
`define US_HEADER_BYTES 16
`define US_LEN_RESULT 16
`define US_LEN_PONG 1
`define US_LEN_ERROR 2
// LEN of a DUMP: 16 + 65 x REC_PAIRS / 32 + 2 (4178 at the default)
`define US_BLOCK_BYTES 65
`define US_LEN_DUMP_EXTRA 18

// Trailer and ERROR codes
`define US_CODE_OK 8'h00
`define US_CODE_SRC_SLVERR 8'h01
`define US_CODE_SRC_TIMEOUT 8'h02
`define US_CODE_ABORTED 8'h03
`define US_CODE_BAD_OPCODE 8'h04

// CRC-16/CCITT-FALSE
`define US_CRC_POLY 16'h1021
`define US_CRC_INIT 16'hFFFF

// Host command frame
`define US_CMD_SOF 8'h3C
`define US_OP_DUMP 8'h01
`define US_OP_RESULT 8'h02
`define US_OP_ABORT 8'h03
`define US_OP_PING 8'h04

`endif
