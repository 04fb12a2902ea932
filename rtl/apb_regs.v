// loran_delay APB4 register slave: configuration and command registers, status, results,
// interrupts, and the record and correlation readback ports.
// The address is decoded in the setup phase; PRDATA, PREADY and PSLVERR are flop outputs.
`include "loran_delay_defs.vh"

module apb_regs (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    // PPROT is accepted and ignored: every register is open to every access
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    // commands and configuration
    output wire        cmd_arm,
    output wire        cmd_abort,
    output wire        cmd_soft_reset,
    output wire        cmd_sw_trig,
    output wire        cfg_auto_rearm,
    output wire [ 1:0] cfg_ch_en,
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
    // tagged sample stream and baselines
    input  wire        s_valid,
    input  wire [ 7:0] s_x0,
    input  wire [ 7:0] s_x1,
    input  wire [ 1:0] s_err,
    input  wire        s_trig,
    input  wire [ 1:0] s_first,
    // LIVE shows only the integer part of the baselines
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] base0,
    input  wire [15:0] base1,
    /* verilator lint_on UNUSEDSIGNAL */
    // peak results
    input  wire        pk_done,
    input  wire [ 8:0] pk_lag,
    input  wire [25:0] pk_value,
    input  wire [25:0] pk_prev,
    input  wire [25:0] pk_next,
    input  wire        pk_oor,
    // record readback
    output wire        buf_rd_req,
    output wire [10:0] buf_rd_index,
    input  wire        buf_rd_valid,
    input  wire [ 7:0] buf_rd_x0,
    input  wire [ 7:0] buf_rd_x1,
    // correlation readback
    output wire        corr_rd_req,
    output wire [ 8:0] corr_rd_index,
    input  wire        corr_rd_valid,
    input  wire [25:0] corr_rd_data,
    // interrupt
    output wire        irq
);

  // Register select bits, in map order.
  localparam integer REG_ID = 0;
  localparam integer REG_CTRL = 1;
  localparam integer REG_STATUS = 2;
  localparam integer REG_IRQ_ENABLE = 3;
  localparam integer REG_IRQ_STATUS = 4;
  localparam integer REG_THRESH = 5;
  localparam integer REG_HOLDOFF = 6;
  localparam integer REG_PRETRIG = 7;
  localparam integer REG_WINDOW = 8;
  localparam integer REG_RESULT_LAG = 9;
  localparam integer REG_PEAK_VALUE = 10;
  localparam integer REG_PEAK_PREV = 11;
  localparam integer REG_PEAK_NEXT = 12;
  localparam integer REG_TRIG_TIME = 13;
  localparam integer REG_SAMPLE_COUNT = 14;
  localparam integer REG_LIVE = 15;
  localparam integer REG_BUF_INDEX = 16;
  localparam integer REG_BUF_DATA = 17;
  localparam integer REG_CORR_INDEX = 18;
  localparam integer REG_CORR_DATA = 19;
  localparam integer NUM_REGS = REG_CORR_DATA + 1;

  localparam [31:0] WINDOW_MAX = `LD_WINDOW_MAX;
  localparam [31:0] BUF_DEPTH = `LD_BUF_DEPTH;
  localparam [31:0] NUM_LAGS = `LD_NUM_LAGS;
  localparam [8:0] LAST_LAG_INDEX = `LD_NUM_LAGS - 1;
  localparam [31:0] CTRL_RESET = `LD_CTRL_RESET;
  localparam [31:0] THRESH_RESET = `LD_THRESH_RESET;
  localparam [31:0] HOLDOFF_RESET = `LD_HOLDOFF_RESET;
  localparam [31:0] PRETRIG_RESET = `LD_PRETRIG_RESET;
  localparam [31:0] WINDOW_RESET = `LD_WINDOW_RESET;

  // A write merges PWDATA into the byte lanes whose strobe is set.
  function [31:0] merge_lanes;
    input [31:0] old_value;
    input [31:0] wdata;
    input [31:0] lane_mask;
    begin
      merge_lanes = (wdata & lane_mask) | (old_value & ~lane_mask);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Registers
  reg                 auto_rearm_reg;
  reg  [         1:0] ch_en_reg;
  reg  [         7:0] level_reg;
  reg  [         7:0] hyst_reg;
  reg  [         3:0] shift_reg;
  reg  [        15:0] holdoff_reg;
  reg  [        10:0] pretrig_reg;
  reg  [        10:0] window_reg;
  reg  [         3:0] irq_enable_reg;
  reg  [         3:0] irq_status_reg;
  reg                 irq_reg;
  reg  [        10:0] buf_index_reg;
  reg  [         8:0] corr_index_reg;
  reg                 triggered_reg;
  reg  [         1:0] first_ch_reg;
  reg  [        31:0] trig_time_reg;
  reg  [        31:0] sample_count_reg;
  reg  [         7:0] live_x0_reg;
  reg  [         7:0] live_x1_reg;
  reg  [         1:0] adc_err_reg;
  reg                 result_overrun_reg;
  reg                 result_unread_reg;
  reg                 arm_pending_reg;
  reg                 soft_reset_pending_reg;
  reg                 cmd_arm_reg;
  reg                 cmd_abort_reg;
  reg                 cmd_soft_reset_reg;
  reg                 cmd_sw_trig_reg;
  // the transfer decoded in its setup phase, held until it completes
  reg  [NUM_REGS-1:0] sel_reg;
  reg                 write_reg;
  reg                 accept_reg;
  reg  [        31:0] prdata_reg;
  reg                 pready_reg;
  reg                 pslverr_reg;

  // ---------------------------------------------------------------------------------------
  // Setup-phase decode: one address compare per register; an unaligned address hits none.
  wire                setup_phase = s_apb_psel & ~s_apb_penable;
  wire [NUM_REGS-1:0] hit;

  assign hit[REG_ID]           = (s_apb_paddr == `LD_REG_ID);
  assign hit[REG_CTRL]         = (s_apb_paddr == `LD_REG_CTRL);
  assign hit[REG_STATUS]       = (s_apb_paddr == `LD_REG_STATUS);
  assign hit[REG_IRQ_ENABLE]   = (s_apb_paddr == `LD_REG_IRQ_ENABLE);
  assign hit[REG_IRQ_STATUS]   = (s_apb_paddr == `LD_REG_IRQ_STATUS);
  assign hit[REG_THRESH]       = (s_apb_paddr == `LD_REG_THRESH);
  assign hit[REG_HOLDOFF]      = (s_apb_paddr == `LD_REG_HOLDOFF);
  assign hit[REG_PRETRIG]      = (s_apb_paddr == `LD_REG_PRETRIG);
  assign hit[REG_WINDOW]       = (s_apb_paddr == `LD_REG_WINDOW);
  assign hit[REG_RESULT_LAG]   = (s_apb_paddr == `LD_REG_RESULT_LAG);
  assign hit[REG_PEAK_VALUE]   = (s_apb_paddr == `LD_REG_PEAK_VALUE);
  assign hit[REG_PEAK_PREV]    = (s_apb_paddr == `LD_REG_PEAK_PREV);
  assign hit[REG_PEAK_NEXT]    = (s_apb_paddr == `LD_REG_PEAK_NEXT);
  assign hit[REG_TRIG_TIME]    = (s_apb_paddr == `LD_REG_TRIG_TIME);
  assign hit[REG_SAMPLE_COUNT] = (s_apb_paddr == `LD_REG_SAMPLE_COUNT);
  assign hit[REG_LIVE]         = (s_apb_paddr == `LD_REG_LIVE);
  assign hit[REG_BUF_INDEX]    = (s_apb_paddr == `LD_REG_BUF_INDEX);
  assign hit[REG_BUF_DATA]     = (s_apb_paddr == `LD_REG_BUF_DATA);
  assign hit[REG_CORR_INDEX]   = (s_apb_paddr == `LD_REG_CORR_INDEX);
  assign hit[REG_CORR_DATA]    = (s_apb_paddr == `LD_REG_CORR_DATA);

  // Read values; unlisted bits read 0.
  reg [31:0] ctrl_word;
  reg [31:0] status_word;
  reg [31:0] thresh_word;
  reg [31:0] live_word;

  always @* begin
    ctrl_word = 32'd0;
    ctrl_word[`LD_CTRL_AUTO_REARM] = auto_rearm_reg;
    ctrl_word[`LD_CTRL_CH_EN_MSB:`LD_CTRL_CH_EN_LSB] = ch_en_reg;
  end

  // STATUS shows an accepted ARM, an ABORT or a SOFT_RESET from the clock after its write
  // completes, as the refusal rules do, while meas_ctrl and the units act on it one or two
  // clocks later: a poll right after the command never sees the measurement before it.
  // meas_ctrl takes an ABORT that meets a running measurement on the clock of the command
  // pulse, so the measurement is shown ended on that clock.
  wire arm_taking = arm_pending_reg & ~armed;
  wire abort_taking = cmd_abort_reg & armed;
  wire status_cleared = soft_reset_pending_reg;
  wire armed_shown = (armed & ~abort_taking) | arm_taking;
  wire [1:0] state_shown = (status_cleared | abort_taking) ? `LD_STATE_IDLE :
      arm_taking ? `LD_STATE_ARMED : state;
  wire result_shown = result_valid & ~arm_taking & ~abort_taking & ~status_cleared;

  always @* begin
    status_word = 32'd0;
    status_word[`LD_STATUS_STATE_MSB:`LD_STATUS_STATE_LSB] = state_shown;
    status_word[`LD_STATUS_ARMED] = armed_shown & ~status_cleared;
    status_word[`LD_STATUS_TRIGGERED] = triggered_reg & ~arm_taking & ~status_cleared;
    status_word[`LD_STATUS_FIRST_CH_MSB:`LD_STATUS_FIRST_CH_LSB] =
        status_cleared ? 2'd0 : first_ch_reg;
    status_word[`LD_STATUS_RESULT_VALID] = result_shown;
    status_word[`LD_STATUS_OUT_OF_RANGE] = result_shown & pk_oor;
    status_word[`LD_STATUS_RECORD_READY] = rec_valid & ~armed_shown & ~abort_taking &
        ~status_cleared;
    status_word[`LD_STATUS_PRIMED] = primed & ~status_cleared;
    status_word[`LD_STATUS_ADC0_ERR] = adc_err_reg[0];
    status_word[`LD_STATUS_ADC1_ERR] = adc_err_reg[1];
    status_word[`LD_STATUS_RESULT_OVERRUN] = result_overrun_reg;
  end

  always @* begin
    thresh_word = 32'd0;
    thresh_word[`LD_THRESH_LEVEL_MSB:`LD_THRESH_LEVEL_LSB] = level_reg;
    thresh_word[`LD_THRESH_HYST_MSB:`LD_THRESH_HYST_LSB] = hyst_reg;
    thresh_word[`LD_THRESH_SHIFT_MSB:`LD_THRESH_SHIFT_LSB] = shift_reg;
  end

  always @* begin
    live_word = {base1[15:8], base0[15:8], live_x1_reg, live_x0_reg};
  end

  // BUF_DATA and CORR_DATA are fetched, not muxed: their slots read 0 here.
  wire [NUM_REGS*32-1:0] reg_words;

  assign reg_words[REG_ID*32+:32]           = `LD_ID_VALUE;
  assign reg_words[REG_CTRL*32+:32]         = ctrl_word;
  assign reg_words[REG_STATUS*32+:32]       = status_word;
  assign reg_words[REG_IRQ_ENABLE*32+:32]   = {28'd0, irq_enable_reg};
  assign reg_words[REG_IRQ_STATUS*32+:32]   = {28'd0, irq_status_reg};
  assign reg_words[REG_THRESH*32+:32]       = thresh_word;
  assign reg_words[REG_HOLDOFF*32+:32]      = {16'd0, holdoff_reg};
  assign reg_words[REG_PRETRIG*32+:32]      = {21'd0, pretrig_reg};
  assign reg_words[REG_WINDOW*32+:32]       = {21'd0, window_reg};
  assign reg_words[REG_RESULT_LAG*32+:32]   = {{23{pk_lag[8]}}, pk_lag};
  assign reg_words[REG_PEAK_VALUE*32+:32]   = {{6{pk_value[25]}}, pk_value};
  assign reg_words[REG_PEAK_PREV*32+:32]    = {{6{pk_prev[25]}}, pk_prev};
  assign reg_words[REG_PEAK_NEXT*32+:32]    = {{6{pk_next[25]}}, pk_next};
  assign reg_words[REG_TRIG_TIME*32+:32]    = trig_time_reg;
  assign reg_words[REG_SAMPLE_COUNT*32+:32] = sample_count_reg;
  assign reg_words[REG_LIVE*32+:32]         = live_word;
  assign reg_words[REG_BUF_INDEX*32+:32]    = {21'd0, buf_index_reg};
  assign reg_words[REG_BUF_DATA*32+:32]     = 32'd0;
  assign reg_words[REG_CORR_INDEX*32+:32]   = {23'd0, corr_index_reg};
  assign reg_words[REG_CORR_DATA*32+:32]    = 32'd0;

  // The hit vector is one-hot, so the read mux is a plain AND-OR.
  reg     [31:0] read_word;
  integer        reg_i;

  always @* begin
    read_word = 32'd0;
    for (reg_i = 0; reg_i < NUM_REGS; reg_i = reg_i + 1) begin
      read_word = read_word | ({32{hit[reg_i]}} & reg_words[reg_i*32+:32]);
    end
  end

  // Write values after the lane merge. PWDATA and PSTRB hold from setup to completion, so
  // the same values serve the setup-phase checks and the write at completion.
  wire [31:0] strobe_bits = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  // Bits not listed in the map are ignored on write, so parts of these words go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] set_bits = s_apb_pwdata & strobe_bits;
  wire [31:0] ctrl_merged = merge_lanes(ctrl_word, s_apb_pwdata, strobe_bits);
  wire [31:0] irq_enable_merged = merge_lanes({28'd0, irq_enable_reg}, s_apb_pwdata, strobe_bits);
  wire [31:0] thresh_merged = merge_lanes(thresh_word, s_apb_pwdata, strobe_bits);
  wire [31:0] holdoff_merged = merge_lanes({16'd0, holdoff_reg}, s_apb_pwdata, strobe_bits);
  wire [31:0] pretrig_merged = merge_lanes({21'd0, pretrig_reg}, s_apb_pwdata, strobe_bits);
  wire [31:0] window_merged = merge_lanes({21'd0, window_reg}, s_apb_pwdata, strobe_bits);
  wire [31:0] buf_index_merged = merge_lanes({21'd0, buf_index_reg}, s_apb_pwdata, strobe_bits);
  wire [31:0] corr_index_merged = merge_lanes({23'd0, corr_index_reg}, s_apb_pwdata, strobe_bits);

  /* verilator lint_on UNUSEDSIGNAL */

  wire [7:0] merged_level = thresh_merged[`LD_THRESH_LEVEL_MSB:`LD_THRESH_LEVEL_LSB];
  wire [7:0] merged_hyst = thresh_merged[`LD_THRESH_HYST_MSB:`LD_THRESH_HYST_LSB];
  wire thresh_bad = (merged_level == 8'd0) | (merged_hyst >= merged_level);
  wire window_bad = (window_merged == 32'd0) | (window_merged > WINDOW_MAX);
  wire pretrig_bad = (pretrig_merged >= BUF_DEPTH);
  wire buf_index_bad = (buf_index_merged >= BUF_DEPTH);
  wire corr_index_bad = (corr_index_merged >= NUM_LAGS);

  // "Armed" is STATUS.ARMED: it starts on the clock after an ARM write completes, before
  // meas_ctrl reports it, and ends on the clock after an ABORT write that meets a measurement,
  // or a SOFT_RESET write, completes; the record and result are gone from then on too.
  wire armed_now = ((armed & ~abort_taking) | arm_pending_reg) & ~soft_reset_pending_reg;
  wire buf_read_ok = ~armed_now & rec_valid & ~abort_taking & ~soft_reset_pending_reg;
  wire corr_read_ok = ~armed_now & result_valid & ~abort_taking & ~soft_reset_pending_reg;

  wire read_only_hit = hit[REG_ID] | hit[REG_RESULT_LAG] | hit[REG_PEAK_VALUE] |
      hit[REG_PEAK_PREV] | hit[REG_PEAK_NEXT] | hit[REG_TRIG_TIME] | hit[REG_SAMPLE_COUNT] |
      hit[REG_LIVE] | hit[REG_BUF_DATA] | hit[REG_CORR_DATA];
  wire locked_hit = hit[REG_THRESH] | hit[REG_HOLDOFF] | hit[REG_PRETRIG] | hit[REG_WINDOW];
  wire value_bad = (hit[REG_THRESH] & thresh_bad) | (hit[REG_WINDOW] & window_bad) |
      (hit[REG_PRETRIG] & pretrig_bad) | (hit[REG_BUF_INDEX] & buf_index_bad) |
      (hit[REG_CORR_INDEX] & corr_index_bad);
  wire write_refused = read_only_hit | (locked_hit & armed_now) | value_bad;
  wire read_refused = (hit[REG_BUF_DATA] & ~buf_read_ok) | (hit[REG_CORR_DATA] & ~corr_read_ok);
  wire access_refused = ~(|hit) | (s_apb_pwrite ? write_refused : read_refused);

  // An allowed readback read requests its word in the setup phase, so that the fetch
  // latency of 1 to 3 clocks gives 1 to 3 wait states. The request is decoded on its own
  // to keep the path from PADDR to the RAM port short.
  wire setup_read = setup_phase & ~s_apb_pwrite;
  wire setup_read_ok = setup_read & ~access_refused;

  assign buf_rd_req    = setup_read & hit[REG_BUF_DATA] & buf_read_ok;
  assign buf_rd_index  = buf_index_reg;
  assign corr_rd_req   = setup_read & hit[REG_CORR_DATA] & corr_read_ok;
  assign corr_rd_index = corr_index_reg;

  // ---------------------------------------------------------------------------------------
  // Access phase: the transfer completes with PREADY; its effects happen on that clock.
  wire access_done = s_apb_psel & s_apb_penable & pready_reg;
  wire write_done = access_done & write_reg & accept_reg;
  wire read_done = access_done & ~write_reg & accept_reg;
  wire fetch_done = ~pready_reg & ((sel_reg[REG_BUF_DATA] & buf_rd_valid) |
                                   (sel_reg[REG_CORR_DATA] & corr_rd_valid));
  wire [31:0] fetch_word = sel_reg[REG_BUF_DATA] ? {16'd0, buf_rd_x1, buf_rd_x0} :
      {{6{corr_rd_data[25]}}, corr_rd_data};

  wire wr_ctrl = write_done & sel_reg[REG_CTRL];
  wire wr_status = write_done & sel_reg[REG_STATUS];
  wire wr_irq_enable = write_done & sel_reg[REG_IRQ_ENABLE];
  wire wr_irq_status = write_done & sel_reg[REG_IRQ_STATUS];
  wire wr_thresh = write_done & sel_reg[REG_THRESH];
  wire wr_holdoff = write_done & sel_reg[REG_HOLDOFF];
  wire wr_pretrig = write_done & sel_reg[REG_PRETRIG];
  wire wr_window = write_done & sel_reg[REG_WINDOW];
  wire wr_buf_index = write_done & sel_reg[REG_BUF_INDEX];
  wire wr_corr_index = write_done & sel_reg[REG_CORR_INDEX];
  wire rd_result_lag = read_done & sel_reg[REG_RESULT_LAG];
  wire rd_buf_data = read_done & sel_reg[REG_BUF_DATA];
  wire rd_corr_data = read_done & sel_reg[REG_CORR_DATA];

  // APB response
  wire [NUM_REGS-1:0] sel_next = setup_phase ? hit : sel_reg;
  wire write_next = setup_phase ? s_apb_pwrite : write_reg;
  wire accept_next = setup_phase ? ~access_refused : accept_reg;
  wire fetch_start = buf_rd_req | corr_rd_req;
  wire pready_next = fetch_start ? 1'b0 : fetch_done ? 1'b1 : pready_reg;
  wire pslverr_next = setup_phase & access_refused;
  reg [31:0] prdata_next;

  always @* begin
    if (setup_read_ok & ~fetch_start) begin
      prdata_next = read_word;
    end else if (fetch_done) begin
      prdata_next = fetch_word;
    end else begin
      prdata_next = 32'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_reg     <= {NUM_REGS{1'b0}};
      write_reg   <= 1'b0;
      accept_reg  <= 1'b0;
      prdata_reg  <= 32'd0;
      pready_reg  <= 1'b1;
      pslverr_reg <= 1'b0;
    end else begin
      sel_reg     <= sel_next;
      write_reg   <= write_next;
      accept_reg  <= accept_next;
      prdata_reg  <= prdata_next;
      pready_reg  <= pready_next;
      pslverr_reg <= pslverr_next;
    end
  end

  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pslverr_reg;

  // ---------------------------------------------------------------------------------------
  // Commands: one-clock pulses; of several command bits in one write only the first of
  // SOFT_RESET, ABORT, ARM, SW_TRIG acts.
  wire cmd_soft_reset_next = wr_ctrl & set_bits[`LD_CTRL_SOFT_RESET];
  wire cmd_abort_next = wr_ctrl & set_bits[`LD_CTRL_ABORT] & ~set_bits[`LD_CTRL_SOFT_RESET];
  wire cmd_arm_next = wr_ctrl & set_bits[`LD_CTRL_ARM] & ~set_bits[`LD_CTRL_ABORT] &
      ~set_bits[`LD_CTRL_SOFT_RESET];
  wire cmd_sw_trig_next = wr_ctrl & set_bits[`LD_CTRL_SW_TRIG] & ~set_bits[`LD_CTRL_ARM] &
      ~set_bits[`LD_CTRL_ABORT] & ~set_bits[`LD_CTRL_SOFT_RESET];

  // meas_ctrl takes an ARM command only in IDLE; the pending flag holds "armed" until its
  // armed output (or a soft reset) takes over.
  wire arm_pending_next = cmd_arm_next ? 1'b1 : (armed | soft_reset) ? 1'b0 : arm_pending_reg;
  wire soft_reset_pending_next = cmd_soft_reset_next ? 1'b1 :
      soft_reset ? 1'b0 : soft_reset_pending_reg;
  // An ARM command that meas_ctrl takes (it is in IDLE) starts a new measurement.
  wire arm_accepted = cmd_arm_reg & ~armed;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_arm_reg            <= 1'b0;
      cmd_abort_reg          <= 1'b0;
      cmd_soft_reset_reg     <= 1'b0;
      cmd_sw_trig_reg        <= 1'b0;
      arm_pending_reg        <= 1'b0;
      soft_reset_pending_reg <= 1'b0;
    end else begin
      cmd_arm_reg            <= cmd_arm_next;
      cmd_abort_reg          <= cmd_abort_next;
      cmd_soft_reset_reg     <= cmd_soft_reset_next;
      cmd_sw_trig_reg        <= cmd_sw_trig_next;
      arm_pending_reg        <= arm_pending_next;
      soft_reset_pending_reg <= soft_reset_pending_next;
    end
  end

  assign cmd_arm        = cmd_arm_reg;
  assign cmd_abort      = cmd_abort_reg;
  assign cmd_soft_reset = cmd_soft_reset_reg;
  assign cmd_sw_trig    = cmd_sw_trig_reg;

  // ---------------------------------------------------------------------------------------
  // Configuration registers: kept by soft reset.
  wire auto_rearm_next = wr_ctrl ? ctrl_merged[`LD_CTRL_AUTO_REARM] : auto_rearm_reg;
  wire [1:0] ch_en_next = wr_ctrl ? ctrl_merged[`LD_CTRL_CH_EN_MSB:`LD_CTRL_CH_EN_LSB] : ch_en_reg;
  wire [7:0] level_next = wr_thresh ? merged_level : level_reg;
  wire [7:0] hyst_next = wr_thresh ? merged_hyst : hyst_reg;
  wire [3:0] shift_next = wr_thresh ? thresh_merged[`LD_THRESH_SHIFT_MSB:`LD_THRESH_SHIFT_LSB] :
      shift_reg;
  wire [15:0] holdoff_next = wr_holdoff ? holdoff_merged[15:0] : holdoff_reg;
  wire [10:0] pretrig_next = wr_pretrig ? pretrig_merged[10:0] : pretrig_reg;
  wire [10:0] window_next = wr_window ? window_merged[10:0] : window_reg;
  wire [3:0] irq_enable_next = wr_irq_enable ? irq_enable_merged[3:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      auto_rearm_reg <= CTRL_RESET[`LD_CTRL_AUTO_REARM];
      ch_en_reg      <= CTRL_RESET[`LD_CTRL_CH_EN_MSB:`LD_CTRL_CH_EN_LSB];
      level_reg      <= THRESH_RESET[`LD_THRESH_LEVEL_MSB:`LD_THRESH_LEVEL_LSB];
      hyst_reg       <= THRESH_RESET[`LD_THRESH_HYST_MSB:`LD_THRESH_HYST_LSB];
      shift_reg      <= THRESH_RESET[`LD_THRESH_SHIFT_MSB:`LD_THRESH_SHIFT_LSB];
      holdoff_reg    <= HOLDOFF_RESET[15:0];
      pretrig_reg    <= PRETRIG_RESET[10:0];
      window_reg     <= WINDOW_RESET[10:0];
      irq_enable_reg <= 4'd0;
    end else begin
      auto_rearm_reg <= auto_rearm_next;
      ch_en_reg      <= ch_en_next;
      level_reg      <= level_next;
      hyst_reg       <= hyst_next;
      shift_reg      <= shift_next;
      holdoff_reg    <= holdoff_next;
      pretrig_reg    <= pretrig_next;
      window_reg     <= window_next;
      irq_enable_reg <= irq_enable_next;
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
  // Readback indices: written by the host, advanced by each allowed read, kept by soft reset.
  reg [10:0] buf_index_next;
  reg [ 8:0] corr_index_next;

  always @* begin
    if (wr_buf_index) begin
      buf_index_next = buf_index_merged[10:0];
    end else if (rd_buf_data) begin
      // BUF_DEPTH is 2^11: the 11-bit increment wraps 2047 to 0
      buf_index_next = buf_index_reg + 11'd1;
    end else begin
      buf_index_next = buf_index_reg;
    end
  end

  always @* begin
    if (wr_corr_index) begin
      corr_index_next = corr_index_merged[8:0];
    end else if (rd_corr_data) begin
      corr_index_next = (corr_index_reg == LAST_LAG_INDEX) ? 9'd0 : corr_index_reg + 9'd1;
    end else begin
      corr_index_next = corr_index_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_index_reg  <= 11'd0;
      corr_index_reg <= 9'd0;
    end else begin
      buf_index_reg  <= buf_index_next;
      corr_index_reg <= corr_index_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tagged-stream bookkeeping. SAMPLE_COUNT holds n of the next sample, so the trigger
  // sample's n is the count before its own increment.
  wire trig_sample = s_valid & s_trig;
  wire [31:0] sample_count_next = s_valid ? sample_count_reg + 32'd1 : sample_count_reg;
  wire [7:0] live_x0_next = s_valid ? s_x0 : live_x0_reg;
  wire [7:0] live_x1_next = s_valid ? s_x1 : live_x1_reg;
  reg triggered_next;
  reg [1:0] first_ch_next;
  reg [31:0] trig_time_next;

  always @* begin
    if (soft_reset) begin
      triggered_next = 1'b0;
      first_ch_next  = 2'd0;
      trig_time_next = 32'd0;
    end else if (trig_sample) begin
      triggered_next = 1'b1;
      first_ch_next  = s_first;
      trig_time_next = sample_count_reg;
    end else begin
      triggered_next = arm_accepted ? 1'b0 : triggered_reg;
      first_ch_next  = first_ch_reg;
      trig_time_next = trig_time_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_count_reg <= 32'd0;
      live_x0_reg      <= 8'd0;
      live_x1_reg      <= 8'd0;
      triggered_reg    <= 1'b0;
      first_ch_reg     <= 2'd0;
      trig_time_reg    <= 32'd0;
    end else begin
      sample_count_reg <= sample_count_next;
      live_x0_reg      <= live_x0_next;
      live_x1_reg      <= live_x1_next;
      triggered_reg    <= triggered_next;
      first_ch_reg     <= first_ch_next;
      trig_time_reg    <= trig_time_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sticky flags and interrupt status: a cause on the same clock as a write of 1 wins.
  // A result read in the clock a new one arrives returned the old one: that is no overrun.
  // A publish counts as a new result only when STATUS shows it valid on its clock: one met by
  // an ABORT, ARM or soft reset taken since its window ended (RESULT_VALID stays 0) is not
  // unread, sets no overrun and raises no RESULT cause.
  wire result_new = pk_done & result_shown;
  wire [1:0] adc_err_set = s_valid ? s_err : 2'b00;
  wire [1:0] adc_err_clear = wr_status ? set_bits[`LD_STATUS_ADC1_ERR:`LD_STATUS_ADC0_ERR] : 2'b00;
  wire [1:0] adc_err_next = adc_err_set | (adc_err_reg & ~adc_err_clear);
  wire overrun_set = result_new & result_unread_reg & ~rd_result_lag;
  wire overrun_clear = wr_status & set_bits[`LD_STATUS_RESULT_OVERRUN];
  wire result_overrun_next = overrun_set | (result_overrun_reg & ~overrun_clear);
  wire result_unread_next = soft_reset ? 1'b0 : result_new ? 1'b1 :
      rd_result_lag ? 1'b0 : result_unread_reg;

  reg [3:0] irq_cause;

  always @* begin
    irq_cause = 4'd0;
    irq_cause[`LD_IRQ_TRIG] = trig_sample;
    irq_cause[`LD_IRQ_RESULT] = result_new;
    irq_cause[`LD_IRQ_RECORD] = rec_done;
    irq_cause[`LD_IRQ_ADC_ERR] = s_valid & (|s_err);
  end

  wire [3:0] irq_clear = wr_irq_status ? set_bits[3:0] : 4'd0;
  wire [3:0] irq_status_next = irq_cause | (irq_status_reg & ~irq_clear);
  wire irq_next = |(irq_status_reg & irq_enable_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      adc_err_reg        <= 2'd0;
      result_overrun_reg <= 1'b0;
      result_unread_reg  <= 1'b0;
      irq_status_reg     <= 4'd0;
      irq_reg            <= 1'b0;
    end else begin
      adc_err_reg        <= adc_err_next;
      result_overrun_reg <= result_overrun_next;
      result_unread_reg  <= result_unread_next;
      irq_status_reg     <= irq_status_next;
      irq_reg            <= irq_next;
    end
  end

  assign irq = irq_reg;

endmodule
