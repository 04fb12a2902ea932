// pdm_rx shared definitions: parameter defaults, datapath widths, timing constants, register
// offsets, field positions and reset values. Included by the RTL and the benches; the tables
// of doc/pdm_rx.rst are the same values in prose.
`ifndef PDM_RX_DEFS_VH
`define PDM_RX_DEFS_VH

// Parameter defaults
`define PD_NUM_LINES 1
`define PD_FIFO_DEPTH 16

// Decimation chain
`define PD_CIC_ORDER 5
`define PD_CIC_WIDTH 37
`define PD_R_MIN 8
`define PD_R_MAX 128
`define PD_FIR_IN_WIDTH 24
`define PD_FIR_IN_BITS_FS 22
`define PD_COEF_WIDTH 18
`define PD_COEF_FRAC 16
`define PD_FIR1_TAPS 32
`define PD_FIR2_TAPS 56
`define PD_FIR_DEPTH 56
`define PD_PROD_WIDTH 42
`define PD_ACC_WIDTH 44
`define PD_FIR_OUT_WIDTH 26
`define PD_HPF_FRAC 16
`define PD_HPF_STATE_WIDTH 43
`define PD_HPF_OUT_WIDTH 28
`define PD_OUT_SHIFT 7
`define PD_SAMPLE_WIDTH 16

// Timing, in clocks (doc/pdm_rx.rst, section 6)
`define PD_DIV_MIN 8
`define PD_DIV_MAX 254
`define PD_MIN_WINDOW_CLKS 256
`define PD_FRAME_PHASE 6
`define PD_LAT_PER_CH 56
`define PD_LAT_BASE 14
`define PD_SETTLE_MIN 40
`define PD_HPF_K_MIN 4

// APB register offsets (byte addresses, 12-bit space)
`define PD_REG_ID 12'h000
`define PD_REG_CTRL 12'h004
`define PD_REG_PDM_CLK 12'h008
`define PD_REG_DECIM 12'h00C
`define PD_REG_FILTER 12'h010
`define PD_REG_SETTLE 12'h014
`define PD_REG_STATUS 12'h018
`define PD_REG_IRQ_ENABLE 12'h01C
`define PD_REG_IRQ_STATUS 12'h020
`define PD_REG_FIFO_CTRL 12'h024
`define PD_REG_FIFO_STATUS 12'h028
`define PD_REG_FIFO_DATA0 12'h02C
`define PD_REG_FIFO_DATA1 12'h030
`define PD_REG_CONFIG 12'h034

// ID register value: "PD", major 1, minor 0
`define PD_ID_VALUE 32'h5044_0100

// CTRL fields; CH_EN resets to all ones for the channels present
`define PD_CTRL_EN 0
`define PD_CTRL_CH_EN_LSB 4
`define PD_CTRL_CH_EN_MSB 7

// PDM_CLK fields and reset value
`define PD_PDM_CLK_DIV_LSB 0
`define PD_PDM_CLK_DIV_MSB 7
`define PD_PDM_CLK_CAPT_A_LSB 8
`define PD_PDM_CLK_CAPT_A_MSB 15
`define PD_PDM_CLK_CAPT_B_LSB 16
`define PD_PDM_CLK_CAPT_B_MSB 23
`define PD_PDM_CLK_RESET 32'h0000_0810
`define PD_DIV_RESET 8'd16
`define PD_CAPT_A_RESET 8'd8
`define PD_CAPT_B_RESET 8'd0

// DECIM fields and reset value
`define PD_DECIM_R_LSB 0
`define PD_DECIM_R_MSB 7
`define PD_DECIM_D2 8
`define PD_DECIM_RESET 32'h0000_0047
`define PD_R_RESET 8'd71

// FILTER fields and reset value
`define PD_FILTER_HPF_K_LSB 0
`define PD_FILTER_HPF_K_MSB 3
`define PD_FILTER_HPF_BYPASS 4
`define PD_FILTER_GAIN_LSB 8
`define PD_FILTER_GAIN_MSB 11
`define PD_FILTER_RESET 32'h0000_040A
`define PD_HPF_K_RESET 4'd10
`define PD_GAIN_RESET 4'd4

// SETTLE field and reset value
`define PD_SETTLE_LSB 0
`define PD_SETTLE_MSB 11
`define PD_SETTLE_RESET 12'd256

// STATUS fields
`define PD_STATUS_CLIP_LSB 0
`define PD_STATUS_CLIP_MSB 3
`define PD_STATUS_OVERRUN 8
`define PD_STATUS_MUTED_LSB 16
`define PD_STATUS_MUTED_MSB 19
`define PD_STATUS_RUNNING 24

// IRQ_ENABLE / IRQ_STATUS causes
`define PD_IRQ_FIFO_LEVEL 0
`define PD_IRQ_OVERRUN 1
`define PD_IRQ_CLIP 2
`define PD_IRQ_BITS 3

// FIFO_CTRL fields and reset value
`define PD_FIFO_CTRL_THRESH_LSB 0
`define PD_FIFO_CTRL_THRESH_MSB 7
`define PD_FIFO_CTRL_FLUSH 8
`define PD_FIFO_CTRL_RESET 32'h0000_0008
`define PD_THRESH_RESET 8'd8

// FIFO_STATUS fields
`define PD_FIFO_STATUS_LEVEL_LSB 0
`define PD_FIFO_STATUS_LEVEL_MSB 7
`define PD_FIFO_STATUS_EMPTY 8
`define PD_FIFO_STATUS_FULL 9

// CONFIG fields
`define PD_CONFIG_NCH_LSB 0
`define PD_CONFIG_NCH_MSB 3
`define PD_CONFIG_DEPTH_LSB 8
`define PD_CONFIG_DEPTH_MSB 15

`endif
