// loran_delay4 shared definitions: parameter defaults, fixed-point widths, the interpolation
// schedule, register offsets, field positions and reset values. Included by the RTL and the
// benches; the tables of doc/loran_delay4.rst are the same values in prose.
`ifndef LORAN_DELAY4_DEFS_VH
`define LORAN_DELAY4_DEFS_VH

// Parameter defaults and ranges
`define L4_SAMPLE_DIV 1136
`define L4_SAMPLE_DIV_MIN 768
`define L4_SAMPLE_DIV_MAX 3276
`define L4_LEAD_BITS 4
`define L4_NUM_CHANNELS 4
`define L4_NUM_PAIRS 3
`define L4_MAX_LAG 146
`define L4_NUM_LAGS 293
`define L4_WINDOW_MAX 1024
`define L4_BUF_DEPTH 2048
`define L4_HIST_DEPTH 512
`define L4_PRIME_SAMPLES 292
`define L4_TRIG_LATENCY 2

// Datapath widths
`define L4_SAMPLE_BITS 8
`define L4_HIST_WIDTH 32
`define L4_REC_WIDTH 32
`define L4_ACC_WIDTH 26
// lag word: lane p-1 (pair p) in bits 26p-1:26p-26, bits 79:78 zero; bits 31:0 in the
// bank's 256x32 macro, bits 79:32 in its 256x48 macro
`define L4_LAG_WORD_WIDTH 80
`define L4_LAG_WORD_LO_WIDTH 32
`define L4_LAG_WORD_HI_WIDTH 48
`define L4_LAG_WIDTH 9

// Interpolation fixed point: d and L in units of 2^-FRAC_BITS sample
`define L4_FRAC_BITS 16
`define L4_DIFF_WIDTH 27
`define L4_NUM_WIDTH 26
`define L4_DIV_WIDTH 28
`define L4_TRIAL_WIDTH 29
`define L4_QUOT_WIDTH 17
`define L4_DELTA_WIDTH 17
`define L4_DELTA_MAX 32768
`define L4_FRAC_LAG_WIDTH 25
`define L4_FRAC_LAG_MAG_WIDTH 24

// Nanosecond conversion: ns = round(L * NS_PER_SAMPLE / 2^16), ties away from zero
`define L4_CLK_PERIOD_NS 20
`define L4_NS_PER_SAMPLE 22720
`define L4_NS_SCALE_WIDTH 16
`define L4_NS_PRODUCT_WIDTH 40
`define L4_NS_ROUND 32768
`define L4_NS_WIDTH 25

// Interpolation schedule, in clocks from the peak done pulse (load on clock 0)
`define L4_DIV_CLOCKS 17
`define L4_PAIR_CLOCKS 22
`define L4_PAIR_FIRST_CLOCK 1
`define L4_READY_CLOCK 66
`define L4_PUBLISH_CLOCK 67
`define L4_INTERP_CLOCKS 68
// Targets: first write-back after the strobe, publish after the last write-back
`define L4_FIRST_WB_TARGET 16
`define L4_PUBLISH_AFTER_WB 71
`define L4_PUBLISH_TARGET 80

// APB register offsets (byte addresses, 12-bit space)
`define L4_REG_ID 12'h000
`define L4_REG_CTRL 12'h004
`define L4_REG_STATUS 12'h008
`define L4_REG_IRQ_ENABLE 12'h00C
`define L4_REG_IRQ_STATUS 12'h010
`define L4_REG_THRESH 12'h014
`define L4_REG_HOLDOFF 12'h018
`define L4_REG_PRETRIG 12'h01C
`define L4_REG_WINDOW 12'h020
`define L4_REG_RESULT_LAG 12'h024
`define L4_REG_PEAK_VALUE 12'h028
`define L4_REG_PEAK_PREV 12'h02C
`define L4_REG_PEAK_NEXT 12'h030
`define L4_REG_TRIG_TIME 12'h034
`define L4_REG_SAMPLE_COUNT 12'h038
`define L4_REG_LIVE 12'h03C
`define L4_REG_BUF_INDEX 12'h040
`define L4_REG_BUF_DATA 12'h044
`define L4_REG_CORR_INDEX 12'h048
`define L4_REG_CORR_DATA 12'h04C
`define L4_REG_LIVE_HI 12'h050
`define L4_REG_CONFIG 12'h054

// Pair blocks: pair p at PAIR_BASE + PAIR_STRIDE * (p - 1), then these offsets
`define L4_PAIR_BASE 12'h080
`define L4_PAIR_STRIDE 12'h020
`define L4_PAIR_LAG 12'h000
`define L4_PAIR_VALUE 12'h004
`define L4_PAIR_PREV 12'h008
`define L4_PAIR_NEXT 12'h00C
`define L4_PAIR_FRAC 12'h010
`define L4_PAIR_NS 12'h014
`define L4_PAIR_DELTA 12'h018
`define L4_PAIR_FLAGS 12'h01C

`define L4_REG_P1_LAG 12'h080
`define L4_REG_P1_VALUE 12'h084
`define L4_REG_P1_PREV 12'h088
`define L4_REG_P1_NEXT 12'h08C
`define L4_REG_P1_FRAC 12'h090
`define L4_REG_P1_NS 12'h094
`define L4_REG_P1_DELTA 12'h098
`define L4_REG_P1_FLAGS 12'h09C
`define L4_REG_P2_LAG 12'h0A0
`define L4_REG_P2_VALUE 12'h0A4
`define L4_REG_P2_PREV 12'h0A8
`define L4_REG_P2_NEXT 12'h0AC
`define L4_REG_P2_FRAC 12'h0B0
`define L4_REG_P2_NS 12'h0B4
`define L4_REG_P2_DELTA 12'h0B8
`define L4_REG_P2_FLAGS 12'h0BC
`define L4_REG_P3_LAG 12'h0C0
`define L4_REG_P3_VALUE 12'h0C4
`define L4_REG_P3_PREV 12'h0C8
`define L4_REG_P3_NEXT 12'h0CC
`define L4_REG_P3_FRAC 12'h0D0
`define L4_REG_P3_NS 12'h0D4
`define L4_REG_P3_DELTA 12'h0D8
`define L4_REG_P3_FLAGS 12'h0DC

// ID register value: "L4", major 1, minor 0
`define L4_ID_VALUE 32'h4C34_0100

// CTRL fields
`define L4_CTRL_ARM 0
`define L4_CTRL_ABORT 1
`define L4_CTRL_SOFT_RESET 2
`define L4_CTRL_SW_TRIG 3
`define L4_CTRL_AUTO_REARM 4
`define L4_CTRL_CH_EN_LSB 8
`define L4_CTRL_CH_EN_MSB 11
`define L4_CTRL_RESET 32'h0000_0F00

// STATUS fields (loran_delay's positions kept; FIRST_CH_LO repeats FIRST_CH bits 1:0)
`define L4_STATUS_STATE_LSB 0
`define L4_STATUS_STATE_MSB 1
`define L4_STATUS_ARMED 2
`define L4_STATUS_TRIGGERED 3
`define L4_STATUS_FIRST_CH_LO_LSB 4
`define L4_STATUS_FIRST_CH_LO_MSB 5
`define L4_STATUS_RESULT_VALID 6
`define L4_STATUS_OUT_OF_RANGE 7
`define L4_STATUS_RECORD_READY 8
`define L4_STATUS_PRIMED 9
`define L4_STATUS_FIRST_CH_LSB 12
`define L4_STATUS_FIRST_CH_MSB 15
`define L4_STATUS_ADC0_ERR 16
`define L4_STATUS_ADC1_ERR 17
`define L4_STATUS_RESULT_OVERRUN 18
`define L4_STATUS_ADC2_ERR 19
`define L4_STATUS_ADC3_ERR 20

// Measurement states, as read in STATUS.STATE
`define L4_STATE_IDLE 2'd0
`define L4_STATE_ARMED 2'd1
`define L4_STATE_WAIT_TRIG 2'd2
`define L4_STATE_ACQUIRE 2'd3

// Interrupt causes (IRQ_ENABLE and IRQ_STATUS bit positions)
`define L4_IRQ_TRIG 0
`define L4_IRQ_RESULT 1
`define L4_IRQ_RECORD 2
`define L4_IRQ_ADC_ERR 3
`define L4_IRQ_COUNT 4

// THRESH fields and reset value (one setting for all four channels)
`define L4_THRESH_LEVEL_LSB 0
`define L4_THRESH_LEVEL_MSB 7
`define L4_THRESH_HYST_LSB 8
`define L4_THRESH_HYST_MSB 15
`define L4_THRESH_SHIFT_LSB 16
`define L4_THRESH_SHIFT_MSB 19
`define L4_THRESH_RESET 32'h0004_0820

// Reset values of the other configuration registers
`define L4_HOLDOFF_RESET 32'd0
`define L4_PRETRIG_RESET 32'd256
`define L4_WINDOW_RESET 32'd1024

// Readback indices: CORR_INDEX = 293 (p - 1) + kk, 0 .. 878
`define L4_CORR_INDEX_COUNT 879
`define L4_CORR_INDEX_WIDTH 10

// CONFIG fields and reset value (at the default SAMPLE_DIV)
`define L4_CONFIG_NS_LSB 0
`define L4_CONFIG_NS_MSB 15
`define L4_CONFIG_FRAC_LSB 16
`define L4_CONFIG_FRAC_MSB 23
`define L4_CONFIG_CHANNELS_LSB 24
`define L4_CONFIG_CHANNELS_MSB 27
`define L4_CONFIG_RESET 32'h0410_58C0

// Pair FLAGS fields
`define L4_FLAGS_OUT_OF_RANGE 0
`define L4_FLAGS_FLAT 1

// Readback: the most wait states a BUF_DATA or CORR_DATA read may insert
`define L4_READ_WAIT_MAX 3

`endif
