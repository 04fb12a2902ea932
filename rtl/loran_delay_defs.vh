// loran_delay shared definitions: parameter defaults, register offsets, field positions and
// reset values. Included by the RTL and the testbenches; the tables in doc/registers.rst are
// the same values in prose.
`ifndef LORAN_DELAY_DEFS_VH
`define LORAN_DELAY_DEFS_VH

// Parameter defaults
`define LD_SAMPLE_DIV 1136
`define LD_LEAD_BITS 4
`define LD_ADC_BITS 12
`define LD_SAMPLE_BITS 8
`define LD_MAX_LAG 146
`define LD_NUM_LAGS 293
`define LD_HIST_DEPTH 512
`define LD_WINDOW_MAX 1024
`define LD_BUF_DEPTH 2048
`define LD_ACC_WIDTH 26
`define LD_PRIME_SAMPLES 292
`define LD_TRIG_LATENCY 2

// Sample timing within one period, in timebase phases (clk cycles)
`define LD_START_PHASE 0
`define LD_START_CLOCKS 4
`define LD_FIRST_LAUNCH_PHASE 4
`define LD_CAPTURE_OFFSET 5
// the sample strobe follows the edge of phase 54 + 4 * LEAD_BITS (70 at the default)
`define LD_SAMPLE_PHASE_BASE 54

// APB register offsets (byte addresses, 12-bit space)
`define LD_REG_ID 12'h000
`define LD_REG_CTRL 12'h004
`define LD_REG_STATUS 12'h008
`define LD_REG_IRQ_ENABLE 12'h00C
`define LD_REG_IRQ_STATUS 12'h010
`define LD_REG_THRESH 12'h014
`define LD_REG_HOLDOFF 12'h018
`define LD_REG_PRETRIG 12'h01C
`define LD_REG_WINDOW 12'h020
`define LD_REG_RESULT_LAG 12'h024
`define LD_REG_PEAK_VALUE 12'h028
`define LD_REG_PEAK_PREV 12'h02C
`define LD_REG_PEAK_NEXT 12'h030
`define LD_REG_TRIG_TIME 12'h034
`define LD_REG_SAMPLE_COUNT 12'h038
`define LD_REG_LIVE 12'h03C
`define LD_REG_BUF_INDEX 12'h040
`define LD_REG_BUF_DATA 12'h044
`define LD_REG_CORR_INDEX 12'h048
`define LD_REG_CORR_DATA 12'h04C

// ID register value: "LD", major 1, minor 0
`define LD_ID_VALUE 32'h4C44_0100

// CTRL fields
`define LD_CTRL_ARM 0
`define LD_CTRL_ABORT 1
`define LD_CTRL_SOFT_RESET 2
`define LD_CTRL_SW_TRIG 3
`define LD_CTRL_AUTO_REARM 4
`define LD_CTRL_CH_EN_LSB 8
`define LD_CTRL_CH_EN_MSB 9
`define LD_CTRL_RESET 32'h0000_0300

// STATUS fields
`define LD_STATUS_STATE_LSB 0
`define LD_STATUS_STATE_MSB 1
`define LD_STATUS_ARMED 2
`define LD_STATUS_TRIGGERED 3
`define LD_STATUS_FIRST_CH_LSB 4
`define LD_STATUS_FIRST_CH_MSB 5
`define LD_STATUS_RESULT_VALID 6
`define LD_STATUS_OUT_OF_RANGE 7
`define LD_STATUS_RECORD_READY 8
`define LD_STATUS_PRIMED 9
`define LD_STATUS_ADC0_ERR 16
`define LD_STATUS_ADC1_ERR 17
`define LD_STATUS_RESULT_OVERRUN 18

// Measurement states, as read in STATUS.STATE
`define LD_STATE_IDLE 2'd0
`define LD_STATE_ARMED 2'd1
`define LD_STATE_WAIT_TRIG 2'd2
`define LD_STATE_ACQUIRE 2'd3

// Interrupt causes (IRQ_ENABLE and IRQ_STATUS bit positions)
`define LD_IRQ_TRIG 0
`define LD_IRQ_RESULT 1
`define LD_IRQ_RECORD 2
`define LD_IRQ_ADC_ERR 3
`define LD_IRQ_COUNT 4

// THRESH fields and reset value
`define LD_THRESH_LEVEL_LSB 0
`define LD_THRESH_LEVEL_MSB 7
`define LD_THRESH_HYST_LSB 8
`define LD_THRESH_HYST_MSB 15
`define LD_THRESH_SHIFT_LSB 16
`define LD_THRESH_SHIFT_MSB 19
`define LD_THRESH_RESET 32'h0004_0820

// Reset values of the other configuration registers
`define LD_HOLDOFF_RESET 32'd0
`define LD_PRETRIG_RESET 32'd256
`define LD_WINDOW_RESET 32'd1024

// Readback: the most wait states a BUF_DATA or CORR_DATA read may insert
`define LD_READ_WAIT_MAX 3

`endif
