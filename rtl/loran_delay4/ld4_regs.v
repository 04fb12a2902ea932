// Register file of loran_delay4 behind the shared APB front end: commands, configuration,
// status, interrupts, the three pair blocks and the record and correlation readback, decoded
// in the setup phase; irq is registered (doc/loran_delay4.rst, section 8).
`include "loran_delay4_defs.vh"

module ld4_regs #(
    parameter integer NS_PER_SAMPLE = `L4_NS_PER_SAMPLE
) (
    input  wire        clk,
    input  wire        rst_n,
    // register file side of apb_reg_if
    input  wire        reg_setup,
    input  wire [11:0] reg_addr,
    input  wire        reg_write,
    input  wire [31:0] reg_wdata,
    input  wire [31:0] reg_wmask,
    input  wire        reg_wr_en,
    input  wire        reg_rd_en,
    output wire [31:0] reg_rdata,
    output wire        reg_refuse,
    output wire        reg_fetch,
    output wire        reg_fetch_valid,
    output wire [31:0] reg_fetch_data,
    // commands and configuration
    output wire        cmd_arm,
    output wire        cmd_abort,
    output wire        cmd_soft_reset,
    output wire        cmd_sw_trig,
    output wire        cfg_auto_rearm,
    output wire [ 3:0] cfg_ch_en,
    output wire [ 7:0] cfg_level,
    output wire [ 7:0] cfg_hyst,
    output wire [ 3:0] cfg_shift,
    output wire [15:0] cfg_holdoff,
    output wire [10:0] cfg_pretrig,
    output wire [10:0] cfg_window,
    // measurement control
    input  wire [ 1:0] state,
    input  wire        armed,
    input  wire        result_valid,
    input  wire        soft_reset,
    // record and correlator status
    input  wire        rec_valid,
    input  wire        rec_done,
    input  wire        primed,
    // tagged sample stream: channel 0, then channels 1..3 in 8-bit lanes
    input  wire        s_valid,
    input  wire [ 7:0] s_x0,
    input  wire [23:0] s_x1,
    input  wire [ 3:0] s_err,
    input  wire        s_trig,
    input  wire [ 3:0] s_first,
    // baselines, channels 1..3 in 16-bit lanes; LIVE shows only their integer parts
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] base0,
    input  wire [47:0] base1,
    /* verilator lint_on UNUSEDSIGNAL */
    // published results of ld4_interp, pair p in lane p-1
    input  wire        res_done,
    input  wire [26:0] res_lag,
    input  wire [77:0] res_value,
    input  wire [77:0] res_prev,
    input  wire [77:0] res_next,
    input  wire [ 2:0] res_oor,
    input  wire [ 2:0] res_flat,
    input  wire [50:0] res_delta,
    input  wire [74:0] res_frac_lag,
    input  wire [74:0] res_ns,
    // record readback
    output wire        buf_rd_req,
    output wire [10:0] buf_rd_index,
    input  wire        buf_rd_valid,
    input  wire [ 7:0] buf_rd_x0,
    input  wire [23:0] buf_rd_x1,
    // correlation readback: the word of lag index kk holds the three pairs' values
    output wire        corr_rd_req,
    output wire [ 8:0] corr_rd_index,
    input  wire        corr_rd_valid,
    input  wire [77:0] corr_rd_data,
    // interrupt
    output wire        irq
);

  localparam integer NUM_PAIRS = `L4_NUM_PAIRS;
  localparam integer ACC_WIDTH = `L4_ACC_WIDTH;
  localparam integer LAG_WIDTH = `L4_LAG_WIDTH;
  localparam integer DELTA_WIDTH = `L4_DELTA_WIDTH;
  localparam integer FRAC_LAG_WIDTH = `L4_FRAC_LAG_WIDTH;
  localparam integer NS_WIDTH = `L4_NS_WIDTH;
  localparam integer IRQ_COUNT = `L4_IRQ_COUNT;

  localparam [31:0] CTRL_RESET = `L4_CTRL_RESET;
  localparam [31:0] THRESH_RESET = `L4_THRESH_RESET;
  localparam [31:0] HOLDOFF_RESET = `L4_HOLDOFF_RESET;
  localparam [31:0] PRETRIG_RESET = `L4_PRETRIG_RESET;
  localparam [31:0] WINDOW_RESET = `L4_WINDOW_RESET;
  localparam [31:0] WINDOW_MAX = `L4_WINDOW_MAX;
  localparam [31:0] BUF_DEPTH = `L4_BUF_DEPTH;
  localparam [31:0] CORR_INDEX_COUNT = `L4_CORR_INDEX_COUNT;
  localparam [9:0] CORR_INDEX_LAST = `L4_CORR_INDEX_COUNT - 1;
  // CORR_INDEX = 293 (p - 1) + kk: the first index of pairs 2 and 3, and the last kk
  localparam [9:0] PAIR2_FIRST = `L4_NUM_LAGS;
  localparam [9:0] PAIR3_FIRST = 2 * `L4_NUM_LAGS;
  localparam [8:0] KK_LAST = `L4_NUM_LAGS - 1;
  localparam integer PAIR_LAST_INDEX = NUM_PAIRS - 1;
  localparam [1:0] PAIR_LAST = PAIR_LAST_INDEX[1:0];

  // CONFIG: NS_PER_SAMPLE, FRAC_BITS and the channel count, fixed by the build
  localparam [15:0] CONFIG_NS = NS_PER_SAMPLE[15:0];
  localparam [7:0] CONFIG_FRAC = `L4_FRAC_BITS;
  localparam [3:0] CONFIG_CHANNELS = `L4_NUM_CHANNELS;
  localparam [31:0] CONFIG_WORD = {4'd0, CONFIG_CHANNELS, CONFIG_FRAC, CONFIG_NS};

  // The nanosecond scale factor must fit CONFIG's 16-bit field.
  generate
    if (NS_PER_SAMPLE < 1 || NS_PER_SAMPLE > 65535) begin : gen_bad_ns_per_sample
      ld4_regs_illegal_ns_per_sample u_illegal ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  reg                  auto_rearm_reg;
  reg  [          3:0] ch_en_reg;
  reg  [          7:0] level_reg;
  reg  [          7:0] hyst_reg;
  reg  [          3:0] shift_reg;
  reg  [         15:0] holdoff_reg;
  reg  [         10:0] pretrig_reg;
  reg  [         10:0] window_reg;
  reg  [IRQ_COUNT-1:0] irq_enable_reg;
  reg  [IRQ_COUNT-1:0] irq_status_reg;
  reg                  irq_reg;
  reg  [         10:0] buf_index_reg;
  reg  [          9:0] corr_index_reg;
  reg  [          1:0] corr_pair_reg;
  reg  [          8:0] corr_kk_reg;
  reg                  triggered_reg;
  reg  [          3:0] first_ch_reg;
  reg  [         31:0] trig_time_reg;
  reg  [         31:0] sample_count_reg;
  reg  [         31:0] live_x_reg;
  reg  [          3:0] adc_err_reg;
  reg                  result_overrun_reg;
  reg                  result_unread_reg;
  reg                  arm_pending_reg;
  reg                  soft_reset_pending_reg;
  reg                  cmd_arm_reg;
  reg                  cmd_abort_reg;
  reg                  cmd_soft_reset_reg;
  reg                  cmd_sw_trig_reg;

  // ---------------------------------------------------------------------------------------
  // Status as software sees it. An accepted ARM, ABORT or SOFT_RESET shows from the clock
  // after its write completes, before meas_ctrl and the units act on it, so that a poll right
  // after the command never sees the measurement before it. meas_ctrl takes an ABORT on the
  // clock its command pulse meets a running measurement, and is IDLE from the next.
  // ---------------------------------------------------------------------------------------
  wire                 arm_shown = arm_pending_reg & ~armed;
  wire                 abort_shown = cmd_abort_reg & armed;
  wire                 clear_shown = soft_reset_pending_reg | abort_shown;
  wire                 armed_shown = (armed | arm_shown) & ~clear_shown;
  wire                 result_shown = result_valid & ~arm_shown & ~clear_shown;
  wire [          1:0] state_shown;
  // An abort keeps the trigger record (TRIGGERED, FIRST_CH) and the priming.
  wire [          3:0] first_shown = soft_reset_pending_reg ? 4'd0 : first_ch_reg;

  assign state_shown = clear_shown ? `L4_STATE_IDLE : (arm_shown ? `L4_STATE_ARMED : state);

  reg [31:0] status_word;
  always @* begin
    status_word = 32'd0;
    status_word[`L4_STATUS_STATE_MSB:`L4_STATUS_STATE_LSB] = state_shown;
    status_word[`L4_STATUS_ARMED] = armed_shown;
    status_word[`L4_STATUS_TRIGGERED] = triggered_reg & ~arm_shown & ~soft_reset_pending_reg;
    status_word[`L4_STATUS_FIRST_CH_LO_MSB:`L4_STATUS_FIRST_CH_LO_LSB] = first_shown[1:0];
    status_word[`L4_STATUS_RESULT_VALID] = result_shown;
    status_word[`L4_STATUS_OUT_OF_RANGE] = result_shown & (|res_oor);
    status_word[`L4_STATUS_RECORD_READY] = rec_valid & ~armed & ~arm_shown & ~clear_shown;
    status_word[`L4_STATUS_PRIMED] = primed & ~soft_reset_pending_reg;
    status_word[`L4_STATUS_FIRST_CH_MSB:`L4_STATUS_FIRST_CH_LSB] = first_shown;
    status_word[`L4_STATUS_ADC0_ERR] = adc_err_reg[0];
    status_word[`L4_STATUS_ADC1_ERR] = adc_err_reg[1];
    status_word[`L4_STATUS_RESULT_OVERRUN] = result_overrun_reg;
    status_word[`L4_STATUS_ADC2_ERR] = adc_err_reg[2];
    status_word[`L4_STATUS_ADC3_ERR] = adc_err_reg[3];
  end

  reg [31:0] ctrl_word;
  always @* begin
    ctrl_word = 32'd0;
    ctrl_word[`L4_CTRL_AUTO_REARM] = auto_rearm_reg;
    ctrl_word[`L4_CTRL_CH_EN_MSB:`L4_CTRL_CH_EN_LSB] = ch_en_reg;
  end

  wire [31:0] thresh_word = {12'd0, shift_reg, hyst_reg, level_reg};
  wire [31:0] live_word = {base1[15:8], base0[15:8], live_x_reg[15:0]};
  wire [31:0] live_hi_word = {base1[47:40], base1[31:24], live_x_reg[31:16]};

  // ---------------------------------------------------------------------------------------
  // Decode of the transfer at reg_addr: global registers by offset, then the pair blocks.
  // reg_addr holds from the setup phase to completion, so the same decode serves the
  // setup-phase answer and the completion. An unaligned address matches nothing.
  // ---------------------------------------------------------------------------------------
  reg         global_hit;
  reg         writable;
  reg         locked;
  reg  [31:0] global_word;

  always @* begin
    global_hit  = 1'b1;
    writable    = 1'b0;
    locked      = 1'b0;
    global_word = 32'd0;
    case (reg_addr)
      `L4_REG_ID: global_word = `L4_ID_VALUE;
      `L4_REG_CTRL: begin
        writable    = 1'b1;
        global_word = ctrl_word;
      end
      `L4_REG_STATUS: begin
        writable    = 1'b1;
        global_word = status_word;
      end
      `L4_REG_IRQ_ENABLE: begin
        writable    = 1'b1;
        global_word = {{(32 - IRQ_COUNT) {1'b0}}, irq_enable_reg};
      end
      `L4_REG_IRQ_STATUS: begin
        writable    = 1'b1;
        global_word = {{(32 - IRQ_COUNT) {1'b0}}, irq_status_reg};
      end
      `L4_REG_THRESH: begin
        writable    = 1'b1;
        locked      = 1'b1;
        global_word = thresh_word;
      end
      `L4_REG_HOLDOFF: begin
        writable    = 1'b1;
        locked      = 1'b1;
        global_word = {16'd0, holdoff_reg};
      end
      `L4_REG_PRETRIG: begin
        writable    = 1'b1;
        locked      = 1'b1;
        global_word = {21'd0, pretrig_reg};
      end
      `L4_REG_WINDOW: begin
        writable    = 1'b1;
        locked      = 1'b1;
        global_word = {21'd0, window_reg};
      end
      `L4_REG_RESULT_LAG:
      global_word = {{(32 - LAG_WIDTH) {res_lag[LAG_WIDTH-1]}}, res_lag[LAG_WIDTH-1:0]};
      `L4_REG_PEAK_VALUE:
      global_word = {{(32 - ACC_WIDTH) {res_value[ACC_WIDTH-1]}}, res_value[ACC_WIDTH-1:0]};
      `L4_REG_PEAK_PREV:
      global_word = {{(32 - ACC_WIDTH) {res_prev[ACC_WIDTH-1]}}, res_prev[ACC_WIDTH-1:0]};
      `L4_REG_PEAK_NEXT:
      global_word = {{(32 - ACC_WIDTH) {res_next[ACC_WIDTH-1]}}, res_next[ACC_WIDTH-1:0]};
      `L4_REG_TRIG_TIME: global_word = trig_time_reg;
      `L4_REG_SAMPLE_COUNT: global_word = sample_count_reg;
      `L4_REG_LIVE: global_word = live_word;
      `L4_REG_BUF_INDEX: begin
        writable    = 1'b1;
        global_word = {21'd0, buf_index_reg};
      end
      `L4_REG_BUF_DATA: global_word = 32'd0;
      `L4_REG_CORR_INDEX: begin
        writable    = 1'b1;
        global_word = {22'd0, corr_index_reg};
      end
      `L4_REG_CORR_DATA: global_word = 32'd0;
      `L4_REG_LIVE_HI: global_word = live_hi_word;
      `L4_REG_CONFIG: global_word = CONFIG_WORD;
      default: global_hit = 1'b0;
    endcase
  end

  // Pair blocks: 0x080 + 0x20 (p - 1), eight read-only words each.
  wire in_pair_blocks = (reg_addr[11:7] == 5'b00001) & (reg_addr[1:0] == 2'b00);
  wire [1:0] pair_sel = reg_addr[6:5];
  wire [2:0] pair_field = reg_addr[4:2];
  wire pair_hit = in_pair_blocks & (pair_sel <= PAIR_LAST);

  // The published values of every pair, sign-extended to register words.
  wire [31:0] pair_words[0:NUM_PAIRS*8-1];
  genvar pair;
  generate
    for (pair = 0; pair < NUM_PAIRS; pair = pair + 1) begin : gen_pair_words
      wire [     LAG_WIDTH-1:0] lag = res_lag[pair*LAG_WIDTH+:LAG_WIDTH];
      wire [     ACC_WIDTH-1:0] value = res_value[pair*ACC_WIDTH+:ACC_WIDTH];
      wire [     ACC_WIDTH-1:0] prev = res_prev[pair*ACC_WIDTH+:ACC_WIDTH];
      wire [     ACC_WIDTH-1:0] next = res_next[pair*ACC_WIDTH+:ACC_WIDTH];
      wire [FRAC_LAG_WIDTH-1:0] frac = res_frac_lag[pair*FRAC_LAG_WIDTH+:FRAC_LAG_WIDTH];
      wire [      NS_WIDTH-1:0] ns = res_ns[pair*NS_WIDTH+:NS_WIDTH];
      wire [   DELTA_WIDTH-1:0] delta = res_delta[pair*DELTA_WIDTH+:DELTA_WIDTH];
      reg  [              31:0] flags;
      always @* begin
        flags = 32'd0;
        flags[`L4_FLAGS_OUT_OF_RANGE] = res_oor[pair];
        flags[`L4_FLAGS_FLAT] = res_flat[pair];
      end
      assign pair_words[pair*8+0] = {{(32 - LAG_WIDTH) {lag[LAG_WIDTH-1]}}, lag};
      assign pair_words[pair*8+1] = {{(32 - ACC_WIDTH) {value[ACC_WIDTH-1]}}, value};
      assign pair_words[pair*8+2] = {{(32 - ACC_WIDTH) {prev[ACC_WIDTH-1]}}, prev};
      assign pair_words[pair*8+3] = {{(32 - ACC_WIDTH) {next[ACC_WIDTH-1]}}, next};
      assign pair_words[pair*8+4] = {{(32 - FRAC_LAG_WIDTH) {frac[FRAC_LAG_WIDTH-1]}}, frac};
      assign pair_words[pair*8+5] = {{(32 - NS_WIDTH) {ns[NS_WIDTH-1]}}, ns};
      assign pair_words[pair*8+6] = {{(32 - DELTA_WIDTH) {delta[DELTA_WIDTH-1]}}, delta};
      assign pair_words[pair*8+7] = flags;
    end
  endgenerate

  wire [31:0] pair_word = pair_hit ? pair_words[{pair_sel, pair_field}] : 32'd0;

  // Accesses with side effects
  wire hit_ctrl = (reg_addr == `L4_REG_CTRL);
  wire hit_status = (reg_addr == `L4_REG_STATUS);
  wire hit_irq_enable = (reg_addr == `L4_REG_IRQ_ENABLE);
  wire hit_irq_status = (reg_addr == `L4_REG_IRQ_STATUS);
  wire hit_thresh = (reg_addr == `L4_REG_THRESH);
  wire hit_holdoff = (reg_addr == `L4_REG_HOLDOFF);
  wire hit_pretrig = (reg_addr == `L4_REG_PRETRIG);
  wire hit_window = (reg_addr == `L4_REG_WINDOW);
  wire hit_buf_index = (reg_addr == `L4_REG_BUF_INDEX);
  wire hit_corr_index = (reg_addr == `L4_REG_CORR_INDEX);
  wire hit_buf_data = (reg_addr == `L4_REG_BUF_DATA);
  wire hit_corr_data = (reg_addr == `L4_REG_CORR_DATA);
  // A result set counts as read once RESULT_LAG or any pair's LAG has been read.
  wire hit_lag = (reg_addr == `L4_REG_RESULT_LAG) | (pair_hit & (pair_field == 3'd0));

  // ---------------------------------------------------------------------------------------
  // Setup-phase answer: value, refusal and fetch
  // ---------------------------------------------------------------------------------------
  wire [31:0] read_word = global_word | pair_word;
  wire mapped = global_hit | pair_hit;

  // One merge serves every writable register: its read value is its stored value, and
  // bits that read 0 merge as 0. The value checks see the whole merged word.
  wire [31:0] set_bits = reg_wdata & reg_wmask;
  wire [31:0] merged = (read_word & ~reg_wmask) | set_bits;
  wire [7:0] merged_level = merged[`L4_THRESH_LEVEL_MSB:`L4_THRESH_LEVEL_LSB];
  wire [7:0] merged_hyst = merged[`L4_THRESH_HYST_MSB:`L4_THRESH_HYST_LSB];

  wire value_bad = (hit_thresh & ((merged_level == 8'd0) | (merged_hyst >= merged_level))) |
      (hit_window & ((merged == 32'd0) | (merged > WINDOW_MAX))) |
      (hit_pretrig & (merged >= BUF_DEPTH)) | (hit_buf_index & (merged >= BUF_DEPTH)) |
      (hit_corr_index & (merged >= CORR_INDEX_COUNT));

  // "Armed" is STATUS.ARMED: it starts on the clock after an ARM write completes and ends on
  // the clock after an ABORT write that meets a running measurement, or a SOFT_RESET write,
  // completes, before meas_ctrl reports either; the record and the result are gone from then.
  wire armed_rule = (armed | arm_pending_reg) & ~clear_shown;
  wire buf_read_ok = ~armed_rule & rec_valid & ~clear_shown;
  wire corr_read_ok = ~armed_rule & result_valid & ~clear_shown;

  wire write_refused = ~writable | (locked & armed_rule) | value_bad;
  wire read_refused = (hit_buf_data & ~buf_read_ok) | (hit_corr_data & ~corr_read_ok);

  assign reg_refuse = ~mapped | (reg_write ? write_refused : read_refused);
  assign reg_rdata  = read_word;
  assign reg_fetch  = hit_buf_data | hit_corr_data;

  // An allowed readback read requests its word in the setup phase; the unit answers two
  // clocks later, so the read has two wait states. The request's own decode is short, to
  // keep the path from PADDR to the RAM port short.
  wire setup_read = reg_setup & ~reg_write;
  assign buf_rd_req    = setup_read & hit_buf_data & buf_read_ok;
  assign buf_rd_index  = buf_index_reg;
  assign corr_rd_req   = setup_read & hit_corr_data & corr_read_ok;
  assign corr_rd_index = corr_kk_reg;

  // The fetched word: the record instant, or the addressed pair's lane of the lag word.
  // CORR_INDEX holds until the read completes, so its pair selects the lane.
  wire [ACC_WIDTH-1:0] corr_lane = corr_rd_data[corr_pair_reg*ACC_WIDTH+:ACC_WIDTH];
  assign reg_fetch_valid = buf_rd_valid | corr_rd_valid;
  assign reg_fetch_data = corr_rd_valid ? {{(32 - ACC_WIDTH) {corr_lane[ACC_WIDTH-1]}}, corr_lane} :
      {buf_rd_x1, buf_rd_x0};

  // ---------------------------------------------------------------------------------------
  // Completion: writes and read side effects
  // ---------------------------------------------------------------------------------------
  wire wr_ctrl = reg_wr_en & hit_ctrl;
  wire wr_status = reg_wr_en & hit_status;
  wire wr_irq_enable = reg_wr_en & hit_irq_enable;
  wire wr_irq_status = reg_wr_en & hit_irq_status;
  wire wr_thresh = reg_wr_en & hit_thresh;
  wire wr_holdoff = reg_wr_en & hit_holdoff;
  wire wr_pretrig = reg_wr_en & hit_pretrig;
  wire wr_window = reg_wr_en & hit_window;
  wire wr_buf_index = reg_wr_en & hit_buf_index;
  wire wr_corr_index = reg_wr_en & hit_corr_index;
  wire rd_lag = reg_rd_en & hit_lag;
  wire rd_buf_data = reg_rd_en & hit_buf_data;
  wire rd_corr_data = reg_rd_en & hit_corr_data;

  // Commands, one-clock pulses in priority order SOFT_RESET, ABORT, ARM, SW_TRIG.
  wire do_soft_reset = wr_ctrl & set_bits[`L4_CTRL_SOFT_RESET];
  wire do_abort = wr_ctrl & ~set_bits[`L4_CTRL_SOFT_RESET] & set_bits[`L4_CTRL_ABORT];
  wire do_arm = wr_ctrl & ~set_bits[`L4_CTRL_SOFT_RESET] & ~set_bits[`L4_CTRL_ABORT] &
      set_bits[`L4_CTRL_ARM];
  wire do_sw_trig = wr_ctrl & ~set_bits[`L4_CTRL_SOFT_RESET] & ~set_bits[`L4_CTRL_ABORT] &
      ~set_bits[`L4_CTRL_ARM] & set_bits[`L4_CTRL_SW_TRIG];

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_soft_reset_reg <= 1'b0;
      cmd_abort_reg      <= 1'b0;
      cmd_arm_reg        <= 1'b0;
      cmd_sw_trig_reg    <= 1'b0;
    end else begin
      cmd_soft_reset_reg <= do_soft_reset;
      cmd_abort_reg      <= do_abort;
      cmd_arm_reg        <= do_arm;
      cmd_sw_trig_reg    <= do_sw_trig;
    end
  end

  // The pending flags bridge the clocks until meas_ctrl's armed output, or its soft-reset
  // pulse, takes over. An ARM while armed is ignored by meas_ctrl and drops here too.
  always @(posedge clk) begin
    if (!rst_n) begin
      arm_pending_reg        <= 1'b0;
      soft_reset_pending_reg <= 1'b0;
    end else begin
      if (do_arm) arm_pending_reg <= 1'b1;
      else if (armed | soft_reset) arm_pending_reg <= 1'b0;
      if (do_soft_reset) soft_reset_pending_reg <= 1'b1;
      else if (soft_reset) soft_reset_pending_reg <= 1'b0;
    end
  end

  assign cmd_arm        = cmd_arm_reg;
  assign cmd_abort      = cmd_abort_reg;
  assign cmd_soft_reset = cmd_soft_reset_reg;
  assign cmd_sw_trig    = cmd_sw_trig_reg;

  // Configuration: kept by soft reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      auto_rearm_reg <= CTRL_RESET[`L4_CTRL_AUTO_REARM];
      ch_en_reg      <= CTRL_RESET[`L4_CTRL_CH_EN_MSB:`L4_CTRL_CH_EN_LSB];
      level_reg      <= THRESH_RESET[`L4_THRESH_LEVEL_MSB:`L4_THRESH_LEVEL_LSB];
      hyst_reg       <= THRESH_RESET[`L4_THRESH_HYST_MSB:`L4_THRESH_HYST_LSB];
      shift_reg      <= THRESH_RESET[`L4_THRESH_SHIFT_MSB:`L4_THRESH_SHIFT_LSB];
      holdoff_reg    <= HOLDOFF_RESET[15:0];
      pretrig_reg    <= PRETRIG_RESET[10:0];
      window_reg     <= WINDOW_RESET[10:0];
      irq_enable_reg <= {IRQ_COUNT{1'b0}};
    end else begin
      if (wr_ctrl) begin
        auto_rearm_reg <= merged[`L4_CTRL_AUTO_REARM];
        ch_en_reg      <= merged[`L4_CTRL_CH_EN_MSB:`L4_CTRL_CH_EN_LSB];
      end
      if (wr_thresh) begin
        level_reg <= merged_level;
        hyst_reg  <= merged_hyst;
        shift_reg <= merged[`L4_THRESH_SHIFT_MSB:`L4_THRESH_SHIFT_LSB];
      end
      if (wr_holdoff) holdoff_reg <= merged[15:0];
      if (wr_pretrig) pretrig_reg <= merged[10:0];
      if (wr_window) window_reg <= merged[10:0];
      if (wr_irq_enable) irq_enable_reg <= merged[IRQ_COUNT-1:0];
    end
  end

  assign cfg_auto_rearm = auto_rearm_reg;
  assign cfg_ch_en      = ch_en_reg;
  assign cfg_level      = level_reg;
  assign cfg_hyst       = hyst_reg;
  assign cfg_shift      = shift_reg;
  assign cfg_holdoff    = holdoff_reg;
  assign cfg_pretrig    = pretrig_reg;
  assign cfg_window     = window_reg;

  // ---------------------------------------------------------------------------------------
  // Readback indices: written by the host, advanced by each allowed read, kept by soft
  // reset. CORR_INDEX is held as the host's linear index and as (pair, kk), so that neither
  // the read value nor the RAM address needs an adder.
  // ---------------------------------------------------------------------------------------
  wire [9:0] corr_index_merged = merged[9:0];
  wire [1:0] corr_pair_merged = (corr_index_merged >= PAIR3_FIRST) ? 2'd2 :
      (corr_index_merged >= PAIR2_FIRST) ? 2'd1 : 2'd0;
  wire [9:0] corr_pair_first = (corr_index_merged >= PAIR3_FIRST) ? PAIR3_FIRST :
      (corr_index_merged >= PAIR2_FIRST) ? PAIR2_FIRST : 10'd0;
  wire [9:0] corr_kk_merged = corr_index_merged - corr_pair_first;
  wire corr_kk_wraps = (corr_kk_reg == KK_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_index_reg  <= 11'd0;
      corr_index_reg <= 10'd0;
      corr_pair_reg  <= 2'd0;
      corr_kk_reg    <= 9'd0;
    end else begin
      // BUF_DEPTH is 2^11: the 11-bit increment wraps 2047 to 0
      if (wr_buf_index) buf_index_reg <= merged[10:0];
      else if (rd_buf_data) buf_index_reg <= buf_index_reg + 11'd1;
      if (wr_corr_index) begin
        corr_index_reg <= corr_index_merged;
        corr_pair_reg  <= corr_pair_merged;
        corr_kk_reg    <= corr_kk_merged[8:0];
      end else if (rd_corr_data) begin
        corr_index_reg <= (corr_index_reg == CORR_INDEX_LAST) ? 10'd0 : corr_index_reg + 10'd1;
        corr_kk_reg    <= corr_kk_wraps ? 9'd0 : corr_kk_reg + 9'd1;
        if (corr_kk_wraps)
          corr_pair_reg <= (corr_pair_reg == PAIR_LAST) ? 2'd0 : corr_pair_reg + 2'd1;
      end
    end
  end

  // Bits of the merge above the index fields are only range-checked.
  wire unused_corr_kk_bit = corr_kk_merged[9];

  // ---------------------------------------------------------------------------------------
  // Tagged stream: sample count, trigger record and live samples. SAMPLE_COUNT holds n of
  // the next sample, so the trigger sample's n is the count before its own increment.
  // ---------------------------------------------------------------------------------------
  wire trig_sample = s_valid & s_trig;
  // An ARM that meas_ctrl takes (it is IDLE) starts a measurement with no trigger yet.
  wire arm_taken = cmd_arm_reg & ~armed;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_count_reg <= 32'd0;
      live_x_reg       <= 32'd0;
    end else if (s_valid) begin
      sample_count_reg <= sample_count_reg + 32'd1;
      live_x_reg       <= {s_x1, s_x0};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      triggered_reg <= 1'b0;
      first_ch_reg  <= 4'd0;
      trig_time_reg <= 32'd0;
    end else if (trig_sample) begin
      triggered_reg <= 1'b1;
      first_ch_reg  <= s_first;
      trig_time_reg <= sample_count_reg;
    end else if (arm_taken) begin
      triggered_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sticky flags and interrupt causes: a cause on the clock of a write of 1 wins. A lag read
  // that completes on the publish clock returned the old set: that set was read, no overrun.
  // A publish counts as a new set only when STATUS shows it valid on its clock: one met by an
  // ABORT, ARM or soft reset taken since the interpolation ended (RESULT_VALID stays 0, and a
  // soft reset clears the set at once) is not unread, sets no overrun and raises no RESULT
  // cause.
  // ---------------------------------------------------------------------------------------
  wire result_new = res_done & result_shown;
  wire [3:0] adc_err_set = s_valid ? s_err : 4'd0;
  wire [3:0] adc_err_clear = wr_status ? {set_bits[`L4_STATUS_ADC3_ERR],
      set_bits[`L4_STATUS_ADC2_ERR], set_bits[`L4_STATUS_ADC1_ERR],
      set_bits[`L4_STATUS_ADC0_ERR]} : 4'd0;
  wire overrun_set = result_new & result_unread_reg & ~rd_lag;
  wire overrun_clear = wr_status & set_bits[`L4_STATUS_RESULT_OVERRUN];

  reg [IRQ_COUNT-1:0] irq_cause;
  always @* begin
    irq_cause = {IRQ_COUNT{1'b0}};
    irq_cause[`L4_IRQ_TRIG] = trig_sample;
    irq_cause[`L4_IRQ_RESULT] = result_new;
    irq_cause[`L4_IRQ_RECORD] = rec_done;
    irq_cause[`L4_IRQ_ADC_ERR] = s_valid & (|s_err);
  end
  wire [IRQ_COUNT-1:0] irq_clear = wr_irq_status ? set_bits[IRQ_COUNT-1:0] : {IRQ_COUNT{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      adc_err_reg        <= 4'd0;
      result_overrun_reg <= 1'b0;
      result_unread_reg  <= 1'b0;
      irq_status_reg     <= {IRQ_COUNT{1'b0}};
      irq_reg            <= 1'b0;
    end else begin
      adc_err_reg        <= adc_err_set | (adc_err_reg & ~adc_err_clear);
      result_overrun_reg <= overrun_set | (result_overrun_reg & ~overrun_clear);
      if (soft_reset) result_unread_reg <= 1'b0;
      else if (result_new) result_unread_reg <= 1'b1;
      else if (rd_lag) result_unread_reg <= 1'b0;
      irq_status_reg <= irq_cause | (irq_status_reg & ~irq_clear);
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg;

endmodule
