// Unit bench for apb_regs: an APB4 master against a register model of the register map,
// with readback stubs for capbuf and corr, a small stand-in for meas_ctrl, and the status,
// stream and result inputs driven directly, publishes met by commands included. The APB
// protocol checker is bound to the slave.
`timescale 1ns / 1ps
`include "loran_delay_defs.vh"

module tb_apb_regs;

  localparam int CLK_PERIOD = 20;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int FAIL_PRINT_MAX = 60;
  localparam int BUF_DEPTH = `LD_BUF_DEPTH;
  localparam int NUM_LAGS = `LD_NUM_LAGS;
  localparam int WAIT_MAX = `LD_READ_WAIT_MAX;
  localparam int RANDOM_OPS = 40000;

  localparam logic [1:0] ST_IDLE = `LD_STATE_IDLE;
  localparam logic [1:0] ST_ARMED = `LD_STATE_ARMED;
  localparam logic [1:0] ST_WAIT_TRIG = `LD_STATE_WAIT_TRIG;
  localparam logic [1:0] ST_ACQUIRE = `LD_STATE_ACQUIRE;

  // Command vector order used by the bench: {SOFT_RESET, ABORT, ARM, SW_TRIG}
  localparam logic [3:0] CMD_SOFT_RESET = 4'b1000;
  localparam logic [3:0] CMD_ABORT = 4'b0100;
  localparam logic [3:0] CMD_ARM = 4'b0010;
  localparam logic [3:0] CMD_SW_TRIG = 4'b0001;

  typedef enum int {
    FETCH_NONE,
    FETCH_BUF,
    FETCH_CORR
  } fetch_t;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [ 3:0] s_apb_pstrb;
  logic [ 2:0] s_apb_pprot;
  wire  [31:0] s_apb_prdata;
  wire         s_apb_pready;
  wire         s_apb_pslverr;
  wire         cmd_arm;
  wire         cmd_abort;
  wire         cmd_soft_reset;
  wire         cmd_sw_trig;
  wire         cfg_auto_rearm;
  wire  [ 1:0] cfg_ch_en;
  wire  [ 7:0] cfg_level;
  wire  [ 7:0] cfg_hyst;
  wire  [ 3:0] cfg_shift;
  wire  [15:0] cfg_holdoff;
  wire  [10:0] cfg_pretrig;
  wire  [10:0] cfg_window;
  logic [ 1:0] state;
  wire         armed;
  logic        result_valid;
  logic        soft_reset;
  logic        rec_valid;
  logic        rec_done;
  logic        primed;
  logic        s_valid;
  logic [ 7:0] s_x0;
  logic [ 7:0] s_x1;
  logic [ 1:0] s_err;
  logic        s_trig;
  logic [ 1:0] s_first;
  logic [15:0] base0;
  logic [15:0] base1;
  logic        pk_done;
  logic [ 8:0] pk_lag;
  logic [25:0] pk_value;
  logic [25:0] pk_prev;
  logic [25:0] pk_next;
  logic        pk_oor;
  wire         buf_rd_req;
  wire  [10:0] buf_rd_index;
  logic        buf_rd_valid;
  logic [ 7:0] buf_rd_x0;
  logic [ 7:0] buf_rd_x1;
  wire         corr_rd_req;
  wire  [ 8:0] corr_rd_index;
  logic        corr_rd_valid;
  logic [25:0] corr_rd_data;
  wire         irq;

  always #(CLK_PERIOD / 2) clk = ~clk;

  apb_regs u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .cmd_arm       (cmd_arm),
      .cmd_abort     (cmd_abort),
      .cmd_soft_reset(cmd_soft_reset),
      .cmd_sw_trig   (cmd_sw_trig),
      .cfg_auto_rearm(cfg_auto_rearm),
      .cfg_ch_en     (cfg_ch_en),
      .cfg_level     (cfg_level),
      .cfg_hyst      (cfg_hyst),
      .cfg_shift     (cfg_shift),
      .cfg_holdoff   (cfg_holdoff),
      .cfg_pretrig   (cfg_pretrig),
      .cfg_window    (cfg_window),
      .state         (state),
      .armed         (armed),
      .result_valid  (result_valid),
      .soft_reset    (soft_reset),
      .rec_valid     (rec_valid),
      .rec_done      (rec_done),
      .primed        (primed),
      .s_valid       (s_valid),
      .s_x0          (s_x0),
      .s_x1          (s_x1),
      .s_err         (s_err),
      .s_trig        (s_trig),
      .s_first       (s_first),
      .base0         (base0),
      .base1         (base1),
      .pk_done       (pk_done),
      .pk_lag        (pk_lag),
      .pk_value      (pk_value),
      .pk_prev       (pk_prev),
      .pk_next       (pk_next),
      .pk_oor        (pk_oor),
      .buf_rd_req    (buf_rd_req),
      .buf_rd_index  (buf_rd_index),
      .buf_rd_valid  (buf_rd_valid),
      .buf_rd_x0     (buf_rd_x0),
      .buf_rd_x1     (buf_rd_x1),
      .corr_rd_req   (corr_rd_req),
      .corr_rd_index (corr_rd_index),
      .corr_rd_valid (corr_rd_valid),
      .corr_rd_data  (corr_rd_data),
      .irq           (irq)
  );

  int     error_count = 0;
  longint cycle = 0;

  function automatic void fail(input string msg);
    if (error_count < FAIL_PRINT_MAX) $display("FAIL cycle %0d: %s", cycle, msg);
    error_count++;
  endfunction

  // Waits count rising edges and 1 ns; one timed wait after the first edge keeps long gaps
  // cheap in simulation.
  task automatic tick(input int count);
    if (count > 0) begin
      @(posedge clk);
      #((count - 1) * CLK_PERIOD + 1);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Stand-in for meas_ctrl, peak, trig, capbuf and corr as apb_regs sees them: commands move
  // the state, soft reset reaches the datapath one clock after its command and clears the
  // results, the record, the baselines and the history priming. meas_ctrl takes ARM and
  // ABORT on the clock they arrive: state, result_valid and its arm or abort pulse change
  // from the next clock. capbuf drops rec_valid on the clock of the abort pulse, and on the
  // clock after the arm pulse.
  assign armed = (state != ST_IDLE);
  logic rec_clear_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      soft_reset <= 1'b0;
      rec_clear_pending <= 1'b0;
    end else begin
      soft_reset <= cmd_soft_reset;
      rec_clear_pending <= 1'b0;
      if (rec_clear_pending) rec_valid <= 1'b0;
      if (cmd_soft_reset) begin
        state <= ST_IDLE;
        result_valid <= 1'b0;
        rec_valid <= 1'b0;
        pk_lag <= 9'd0;
        pk_value <= 26'd0;
        pk_prev <= 26'd0;
        pk_next <= 26'd0;
        pk_oor <= 1'b0;
        base0 <= 16'd0;
        base1 <= 16'd0;
        primed <= 1'b0;
      end else if (cmd_abort && state != ST_IDLE) begin
        state <= ST_IDLE;
        result_valid <= 1'b0;
        rec_valid <= 1'b0;
      end else if (cmd_arm && state == ST_IDLE) begin
        state <= ST_ARMED;
        result_valid <= 1'b0;
        rec_clear_pending <= 1'b1;
      end
    end
  end

  // Readback stubs: answer a request 1 to 3 clocks later with data from the bench's arrays.
  logic [15:0] buf_mem  [ BUF_DEPTH];
  logic [25:0] corr_mem [  NUM_LAGS];
  int          wait_hist[WAIT_MAX+2];

  initial begin
    buf_rd_valid = 1'b0;
    {buf_rd_x1, buf_rd_x0} = 16'($urandom);
    forever begin
      @(negedge clk);
      if (rst_n && buf_rd_req === 1'b1) begin
        int index;
        int latency;
        index   = int'(buf_rd_index);
        latency = $urandom_range(1, WAIT_MAX);
        repeat (latency) @(posedge clk);
        #1;
        buf_rd_valid = 1'b1;
        {buf_rd_x1, buf_rd_x0} = buf_mem[index];
        tick(1);
        buf_rd_valid = 1'b0;
        {buf_rd_x1, buf_rd_x0} = 16'($urandom);
      end
    end
  end

  initial begin
    corr_rd_valid = 1'b0;
    corr_rd_data  = 26'($urandom);
    forever begin
      @(negedge clk);
      if (rst_n && corr_rd_req === 1'b1) begin
        int index;
        int latency;
        index   = int'(corr_rd_index);
        latency = $urandom_range(1, WAIT_MAX);
        repeat (latency) @(posedge clk);
        #1;
        corr_rd_valid = 1'b1;
        corr_rd_data  = (index < NUM_LAGS) ? corr_mem[index] : 26'hxxxxxxx;
        tick(1);
        corr_rd_valid = 1'b0;
        corr_rd_data  = 26'($urandom);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register model
  logic        m_auto_rearm;
  logic [ 1:0] m_ch_en;
  logic [ 3:0] m_irq_enable;
  logic [ 3:0] m_irq_status;
  logic [19:0] m_thresh;
  logic [15:0] m_holdoff;
  logic [10:0] m_pretrig;
  logic [10:0] m_window;
  logic        m_triggered;
  logic [ 1:0] m_first_ch;
  logic [31:0] m_trig_time;
  logic [31:0] m_sample_count;
  logic [ 7:0] m_live_x0;
  logic [ 7:0] m_live_x1;
  bit          m_live_known;
  logic        m_adc0_err;
  logic        m_adc1_err;
  logic        m_overrun;
  bit          m_result_unread;
  logic [10:0] m_buf_index;
  logic [ 8:0] m_corr_index;

  function automatic void model_hard_reset();
    m_auto_rearm = 1'b0;
    m_ch_en = 2'b11;
    m_irq_enable = 4'h0;
    m_irq_status = 4'h0;
    m_thresh = 20'(`LD_THRESH_RESET);
    m_holdoff = 16'(`LD_HOLDOFF_RESET);
    m_pretrig = 11'(`LD_PRETRIG_RESET);
    m_window = 11'(`LD_WINDOW_RESET);
    m_triggered = 1'b0;
    m_first_ch = 2'b00;
    m_trig_time = 32'd0;
    m_sample_count = 32'd0;
    m_live_x0 = 8'd0;
    m_live_x1 = 8'd0;
    m_live_known = 1'b1;
    m_adc0_err = 1'b0;
    m_adc1_err = 1'b0;
    m_overrun = 1'b0;
    m_result_unread = 1'b0;
    m_buf_index = 11'd0;
    m_corr_index = 9'd0;
  endfunction

  function automatic logic [31:0] sext9(input logic [8:0] value);
    return {{23{value[8]}}, value};
  endfunction

  function automatic logic [31:0] sext26(input logic [25:0] value);
    return {{6{value[25]}}, value};
  endfunction

  // The measurement inputs as an access sees them: the values held at the clock of its setup
  // phase, taken when the setup phase starts. From the clock after an accepted ARM write
  // completes, STATUS and the readback rules see ARMED with no result and no record; from the
  // clock after an ABORT write that meets a running measurement completes, IDLE with no
  // result and no record (the stand-in goes idle a clock later); from the clock after a
  // SOFT_RESET write completes, IDLE with no result, no record and no priming. TRIGGERED and
  // FIRST_CH follow the command in the model registers themselves.
  logic [ 1:0] v_state = ST_IDLE;
  logic        v_armed = 1'b0;
  logic        v_result_valid = 1'b0;
  logic        v_rec_valid = 1'b0;
  logic        v_primed = 1'b0;
  logic [31:0] v_trig_time = 32'd0;
  // TRIG_TIME before a SOFT_RESET write: the register clears when the measurement control
  // acts, two clocks later, so a read back to back with the write still returns it.
  logic [31:0] m_trig_time_held = 32'd0;

  function automatic void take_view(input logic [3:0] command);
    v_trig_time = (command == CMD_SOFT_RESET) ? m_trig_time_held : m_trig_time;
    v_state = state;
    v_armed = armed;
    v_result_valid = result_valid;
    v_rec_valid = rec_valid;
    v_primed = primed;
    if (command == CMD_ARM) begin
      v_state = ST_ARMED;
      v_armed = 1'b1;
      v_result_valid = 1'b0;
      v_rec_valid = 1'b0;
    end else if (command == CMD_ABORT) begin
      v_state = ST_IDLE;
      v_armed = 1'b0;
      v_result_valid = 1'b0;
      v_rec_valid = 1'b0;
    end else if (command == CMD_SOFT_RESET) begin
      v_state = ST_IDLE;
      v_armed = 1'b0;
      v_result_valid = 1'b0;
      v_rec_valid = 1'b0;
      v_primed = 1'b0;
    end
  endfunction

  function automatic logic [31:0] model_status();
    logic [31:0] value;
    value = 32'd0;
    value[`LD_STATUS_STATE_MSB:`LD_STATUS_STATE_LSB] = v_state;
    value[`LD_STATUS_ARMED] = v_armed;
    value[`LD_STATUS_TRIGGERED] = m_triggered;
    value[`LD_STATUS_FIRST_CH_MSB:`LD_STATUS_FIRST_CH_LSB] = m_first_ch;
    value[`LD_STATUS_RESULT_VALID] = v_result_valid;
    value[`LD_STATUS_OUT_OF_RANGE] = v_result_valid & pk_oor;
    value[`LD_STATUS_RECORD_READY] = v_rec_valid & !v_armed;
    value[`LD_STATUS_PRIMED] = v_primed;
    value[`LD_STATUS_ADC0_ERR] = m_adc0_err;
    value[`LD_STATUS_ADC1_ERR] = m_adc1_err;
    value[`LD_STATUS_RESULT_OVERRUN] = m_overrun;
    return value;
  endfunction

  // Read value of a mapped, non-fetch register; known = 0 where the model does not know it.
  function automatic logic [31:0] model_value(input logic [11:0] addr, output bit known);
    known = 1'b1;
    case (addr)
      `LD_REG_ID: return `LD_ID_VALUE;
      `LD_REG_CTRL: return {22'd0, m_ch_en, 3'd0, m_auto_rearm, 4'd0};
      `LD_REG_STATUS: return model_status();
      `LD_REG_IRQ_ENABLE: return {28'd0, m_irq_enable};
      `LD_REG_IRQ_STATUS: return {28'd0, m_irq_status};
      `LD_REG_THRESH: return {12'd0, m_thresh};
      `LD_REG_HOLDOFF: return {16'd0, m_holdoff};
      `LD_REG_PRETRIG: return {21'd0, m_pretrig};
      `LD_REG_WINDOW: return {21'd0, m_window};
      `LD_REG_RESULT_LAG: return sext9(pk_lag);
      `LD_REG_PEAK_VALUE: return sext26(pk_value);
      `LD_REG_PEAK_PREV: return sext26(pk_prev);
      `LD_REG_PEAK_NEXT: return sext26(pk_next);
      `LD_REG_TRIG_TIME: return v_trig_time;
      `LD_REG_SAMPLE_COUNT: return m_sample_count;
      `LD_REG_LIVE: begin
        known = m_live_known;
        return {base1[15:8], base0[15:8], m_live_x1, m_live_x0};
      end
      `LD_REG_BUF_INDEX: return {21'd0, m_buf_index};
      `LD_REG_CORR_INDEX: return {23'd0, m_corr_index};
      default: begin
        known = 1'b0;
        return 32'd0;
      end
    endcase
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    return addr[1:0] == 2'b00 && addr <= `LD_REG_CORR_DATA;
  endfunction

  function automatic bit is_read_only(input logic [11:0] addr);
    return addr == `LD_REG_ID || (addr >= `LD_REG_RESULT_LAG && addr <= `LD_REG_LIVE) ||
        addr == `LD_REG_BUF_DATA || addr == `LD_REG_CORR_DATA;
  endfunction

  function automatic bit is_locked(input logic [11:0] addr);
    return addr == `LD_REG_THRESH || addr == `LD_REG_HOLDOFF || addr == `LD_REG_PRETRIG ||
        addr == `LD_REG_WINDOW;
  endfunction

  function automatic logic [31:0] lane_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // The value a write leaves in the register before its value checks: PWDATA merged into
  // the strobed lanes of the current contents.
  function automatic logic [31:0] merged_value(input logic [11:0] addr, input logic [31:0] wdata,
                                               input logic [3:0] strb);
    bit known;
    logic [31:0] current;
    current = model_value(addr, known);
    return (current & ~lane_mask(strb)) | (wdata & lane_mask(strb));
  endfunction

  // Error rules of the register map for a write, on the merged value.
  function automatic bit write_refused(input logic [11:0] addr, input logic [31:0] wdata,
                                       input logic [3:0] strb);
    logic [31:0] merged;
    if (!is_mapped(addr) || is_read_only(addr)) return 1'b1;
    if (is_locked(addr) && armed) return 1'b1;
    merged = merged_value(addr, wdata, strb);
    case (addr)
      `LD_REG_THRESH: return merged[7:0] == 8'd0 || merged[15:8] >= merged[7:0];
      `LD_REG_PRETRIG: return merged >= 32'd2048;
      `LD_REG_WINDOW: return merged == 32'd0 || merged > 32'd1024;
      `LD_REG_BUF_INDEX: return merged >= 32'd2048;
      `LD_REG_CORR_INDEX: return merged >= 32'd293;
      default: return 1'b0;
    endcase
  endfunction

  function automatic fetch_t read_fetch(input logic [11:0] addr);
    if (addr == `LD_REG_BUF_DATA && !v_armed && v_rec_valid) return FETCH_BUF;
    if (addr == `LD_REG_CORR_DATA && !v_armed && v_result_valid) return FETCH_CORR;
    return FETCH_NONE;
  endfunction

  function automatic bit read_refused(input logic [11:0] addr);
    if (!is_mapped(addr)) return 1'b1;
    if (addr == `LD_REG_BUF_DATA || addr == `LD_REG_CORR_DATA)
      return read_fetch(addr) == FETCH_NONE;
    return 1'b0;
  endfunction

  // The command a CTRL write issues: the first of SOFT_RESET, ABORT, ARM, SW_TRIG in its
  // strobed low lane.
  function automatic logic [3:0] ctrl_command(input logic [31:0] wdata, input logic [3:0] strb);
    if (!strb[0]) return 4'b0000;
    if (wdata[`LD_CTRL_SOFT_RESET]) return CMD_SOFT_RESET;
    if (wdata[`LD_CTRL_ABORT]) return CMD_ABORT;
    if (wdata[`LD_CTRL_ARM]) return CMD_ARM;
    if (wdata[`LD_CTRL_SW_TRIG]) return CMD_SW_TRIG;
    return 4'b0000;
  endfunction

  // Applies an accepted write to the model (after the access completed).
  logic [3:0] cmd_expect = 4'b0000;
  bit         cmd_may_skip = 1'b0;

  function automatic void model_write(input logic [11:0] addr, input logic [31:0] wdata,
                                      input logic [3:0] strb, input bit was_armed);
    logic [31:0] merged;
    logic [31:0] w1c;
    merged = merged_value(addr, wdata, strb);
    w1c = wdata & lane_mask(strb);
    case (addr)
      `LD_REG_CTRL: begin
        logic [3:0] command;
        command = ctrl_command(wdata, strb);
        if (strb[0]) m_auto_rearm = wdata[`LD_CTRL_AUTO_REARM];
        if (strb[1]) m_ch_en = wdata[`LD_CTRL_CH_EN_MSB:`LD_CTRL_CH_EN_LSB];
        cmd_expect = command;
        // The stand-in for meas_ctrl ignores ARM while armed, ABORT and SW_TRIG while idle;
        // a slave that does not pulse those is equally correct.
        cmd_may_skip = (command == CMD_ARM && was_armed) ||
            (command == CMD_ABORT && !was_armed) || (command == CMD_SW_TRIG && !was_armed);
        if (command == CMD_ARM && !was_armed) m_triggered = 1'b0;
        if (command == CMD_SOFT_RESET) begin
          m_triggered      = 1'b0;
          m_first_ch       = 2'b00;
          m_trig_time_held = m_trig_time;
          m_trig_time      = 32'd0;
          m_live_known     = 1'b0;
          m_result_unread  = 1'b0;
        end
      end
      `LD_REG_STATUS: begin
        if (w1c[`LD_STATUS_ADC0_ERR]) m_adc0_err = 1'b0;
        if (w1c[`LD_STATUS_ADC1_ERR]) m_adc1_err = 1'b0;
        if (w1c[`LD_STATUS_RESULT_OVERRUN]) m_overrun = 1'b0;
      end
      `LD_REG_IRQ_ENABLE: m_irq_enable = merged[3:0];
      `LD_REG_IRQ_STATUS: m_irq_status = m_irq_status & ~w1c[3:0];
      `LD_REG_THRESH: m_thresh = merged[19:0];
      `LD_REG_HOLDOFF: m_holdoff = merged[15:0];
      `LD_REG_PRETRIG: m_pretrig = merged[10:0];
      `LD_REG_WINDOW: m_window = merged[10:0];
      `LD_REG_BUF_INDEX: m_buf_index = merged[10:0];
      `LD_REG_CORR_INDEX: m_corr_index = merged[8:0];
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // APB4 master. Every transfer starts 1 ns after a rising edge with its setup phase and
  // returns 1 ns after the rising edge that completed it, so transfers can run back to back.
  fetch_t        fetch_open = FETCH_NONE;
  bit            fetch_seen = 1'b0;
  int            wait_min = 99;
  int            wait_max = 0;
  int            fetch_count = 0;
  int            refused_count = 0;
  // The command of the last access (ARM and ABORT only when they act, SOFT_RESET) and the
  // time it returned: an access starting at that time is back to back with it.
  logic    [3:0] last_command = 4'b0000;
  realtime       last_done_time = -1.0;
  bit            last_b2b = 1'b0;

  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int            waits;
    bit            want_slverr;
    fetch_t        want_fetch;
    logic   [31:0] want_rdata;
    bit            known;
    bit            was_armed;
    logic   [31:0] setup_rdata;
    bit            setup_known;
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    s_apb_pstrb = strb;
    s_apb_pprot = 3'($urandom);
    last_b2b = ($realtime == last_done_time);
    take_view(last_b2b ? last_command : 4'b0000);
    setup_rdata = model_value(addr, setup_known);
    // A fetch may start in the setup phase; only an allowed BUF_DATA or CORR_DATA read may.
    fetch_open  = write ? FETCH_NONE : read_fetch(addr);
    fetch_seen  = 1'b0;
    tick(1);
    s_apb_penable = 1'b1;
    @(negedge clk);
    // The slave decides with what it sees in the access phase.
    was_armed = armed;
    if (write) begin
      want_slverr = write_refused(addr, wdata, strb);
      want_fetch  = FETCH_NONE;
      want_rdata  = 32'd0;
      known       = 1'b1;
    end else begin
      want_fetch  = read_fetch(addr);
      want_slverr = read_refused(addr);
      want_rdata  = 32'd0;
      known       = 1'b1;
      if (want_fetch == FETCH_BUF) want_rdata = {16'd0, buf_mem[m_buf_index]};
      else if (want_fetch == FETCH_CORR) want_rdata = sext26(corr_mem[m_corr_index]);
      else if (!want_slverr) begin
        want_rdata = setup_rdata;
        known = setup_known;
      end
    end
    if (irq !== |(m_irq_status & m_irq_enable))
      fail($sformatf("irq %b, model IRQ_STATUS %h IRQ_ENABLE %h", irq, m_irq_status, m_irq_enable));
    waits = 0;
    while (s_apb_pready !== 1'b1 && waits <= WAIT_MAX + 2) begin
      waits++;
      @(negedge clk);
    end
    rdata  = s_apb_prdata;
    slverr = s_apb_pslverr;
    if (s_apb_pready !== 1'b1)
      fail($sformatf(
           "%s 0x%03h: no PREADY after %0d wait states", write ? "write" : "read", addr, waits));
    if (slverr !== want_slverr)
      fail($sformatf(
           "%s 0x%03h data %h strb %b: PSLVERR %b, model %b (armed %b rec_valid %b result_valid %b)",
           write ? "write" : "read",
           addr,
           wdata,
           strb,
           slverr,
           want_slverr,
           armed,
           rec_valid,
           result_valid
           ));
    if (want_fetch != FETCH_NONE) begin
      if (waits < 1 || waits > WAIT_MAX)
        fail($sformatf("read 0x%03h: %0d wait states, allowed 1..%0d", addr, waits, WAIT_MAX));
      if (!fetch_seen) fail($sformatf("read 0x%03h: no readback request", addr));
      wait_hist[waits>WAIT_MAX+1?WAIT_MAX+1 : waits]++;
      if (waits < wait_min) wait_min = waits;
      if (waits > wait_max) wait_max = waits;
      fetch_count++;
    end else if (waits != 0)
      fail($sformatf(
           "%s 0x%03h: %0d wait states on a register access", write ? "write" : "read", addr, waits
           ));
    if (write || slverr) begin
      if (rdata !== 32'd0) fail($sformatf("PRDATA %h on a write or an error", rdata));
    end else if (known && rdata !== want_rdata)
      fail($sformatf("read 0x%03h: PRDATA %h, model %h", addr, rdata, want_rdata));
    if (slverr) refused_count++;
    @(posedge clk);
    #1;
    fetch_open   = FETCH_NONE;
    // Model update for the completed access.
    last_command = 4'b0000;
    if (write && !want_slverr && addr == `LD_REG_CTRL) begin
      last_command = ctrl_command(wdata, strb);
      if (last_command == CMD_ARM && was_armed) last_command = 4'b0000;
      if (last_command == CMD_ABORT && !was_armed) last_command = 4'b0000;
      if (last_command == CMD_SW_TRIG) last_command = 4'b0000;
    end
    last_done_time = $realtime;
    if (write && !want_slverr) model_write(addr, wdata, strb, was_armed);
    if (!write && !want_slverr) begin
      if (addr == `LD_REG_RESULT_LAG) m_result_unread = 1'b0;
      if (want_fetch == FETCH_BUF) m_buf_index = m_buf_index + 11'd1;
      if (want_fetch == FETCH_CORR)
        m_corr_index = (m_corr_index == 9'(NUM_LAGS - 1)) ? 9'd0 : m_corr_index + 9'd1;
    end
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'($urandom);
    s_apb_paddr = 12'($urandom);
    s_apb_pwdata = $urandom;
    s_apb_pstrb = 4'($urandom);
  endtask

  // Transfers are served by one process, so that the transfer code exists once however
  // many places ask for one; a request made when the previous transfer completes still
  // starts its setup phase on that clock (back to back).
  bit          xfer_write;
  logic [11:0] xfer_addr;
  logic [31:0] xfer_wdata;
  logic [ 3:0] xfer_strb;
  logic [31:0] xfer_rdata;
  bit          xfer_slverr;
  int          xfer_requested = 0;
  int          xfer_served = 0;

  initial begin
    forever begin
      wait (xfer_requested != xfer_served);
      apb_transfer(xfer_write, xfer_addr, xfer_wdata, xfer_strb, xfer_rdata, xfer_slverr);
      xfer_served++;
    end
  end

  task automatic apb_request(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    xfer_write = write;
    xfer_addr  = addr;
    xfer_wdata = wdata;
    xfer_strb  = strb;
    xfer_requested++;
    wait (xfer_served == xfer_requested);
    rdata  = xfer_rdata;
    slverr = xfer_slverr;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    apb_request(1'b1, addr, wdata, strb, rdata, slverr);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit slverr;
    apb_request(1'b0, addr, 32'($urandom), 4'($urandom), rdata, slverr);
  endtask

  task automatic apb_check_read(input logic [11:0] addr);
    logic [31:0] rdata;
    apb_read(addr, rdata);
  endtask

  // Reads every plain register and compares it with the model.
  task automatic check_all_registers();
    for (int addr = 0; addr <= `LD_REG_CORR_INDEX; addr += 4)
      if (addr != `LD_REG_BUF_DATA) apb_check_read(12'(addr));
  endtask

  // A CTRL write with a command, then time for the stand-in to act on it.
  task automatic command(input logic [31:0] wdata, input logic [3:0] strb = 4'hF);
    apb_write(`LD_REG_CTRL, wdata, strb);
    tick(4);
  endtask

  // ---------------------------------------------------------------------------------------
  // Monitors, sampled on the falling edge where every output is settled.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      logic [3:0] got;
      got = {cmd_soft_reset, cmd_abort, cmd_arm, cmd_sw_trig};
      if (got !== cmd_expect && !(got === 4'b0000 && cmd_may_skip))
        fail($sformatf("command pulses {SOFT_RESET,ABORT,ARM,SW_TRIG} %b, model %b", got, cmd_expect
             ));
      cmd_expect   = 4'b0000;
      cmd_may_skip = 1'b0;
      if (cfg_auto_rearm !== m_auto_rearm || cfg_ch_en !== m_ch_en ||
          cfg_level !== m_thresh[7:0] || cfg_hyst !== m_thresh[15:8] ||
          cfg_shift !== m_thresh[19:16] || cfg_holdoff !== m_holdoff ||
          cfg_pretrig !== m_pretrig || cfg_window !== m_window)
        fail($sformatf(
             "configuration outputs rearm %b ch_en %b thresh %h holdoff %h pretrig %h window %h, model %b %b %h %h %h %h",
             cfg_auto_rearm,
             cfg_ch_en,
             {
               cfg_shift, cfg_hyst, cfg_level
             },
             cfg_holdoff,
             cfg_pretrig,
             cfg_window,
             m_auto_rearm,
             m_ch_en,
             m_thresh,
             m_holdoff,
             m_pretrig,
             m_window
             ));
      if (buf_rd_req === 1'b1) begin
        if (fetch_open != FETCH_BUF) fail("buf_rd_req outside an allowed BUF_DATA read");
        else if (fetch_seen) fail("second buf_rd_req in one BUF_DATA read");
        else if (buf_rd_index !== m_buf_index)
          fail($sformatf("buf_rd_index %0d, model BUF_INDEX %0d", buf_rd_index, m_buf_index));
        fetch_seen = 1'b1;
      end else if (buf_rd_req !== 1'b0) fail("buf_rd_req unknown");
      if (corr_rd_req === 1'b1) begin
        if (fetch_open != FETCH_CORR) fail("corr_rd_req outside an allowed CORR_DATA read");
        else if (fetch_seen) fail("second corr_rd_req in one CORR_DATA read");
        else if (corr_rd_index !== m_corr_index)
          fail($sformatf("corr_rd_index %0d, model CORR_INDEX %0d", corr_rd_index, m_corr_index));
        fetch_seen = 1'b1;
      end else if (corr_rd_req !== 1'b0) fail("corr_rd_req unknown");
      if (irq !== 1'b0 && irq !== 1'b1) fail("irq unknown");
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: bench did not finish in %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // ---------------------------------------------------------------------------------------
  // Status and stream events. Pins are driven for one clock; the model follows.
  function automatic void model_sample(input logic [7:0] x0, input logic [7:0] x1,
                                       input logic [1:0] err, input logic trig,
                                       input logic [1:0] first);
    if (trig) begin
      m_triggered = 1'b1;
      m_first_ch = first;
      m_trig_time = m_sample_count;
      m_irq_status[`LD_IRQ_TRIG] = 1'b1;
    end
    if (err[0]) m_adc0_err = 1'b1;
    if (err[1]) m_adc1_err = 1'b1;
    if (|err) m_irq_status[`LD_IRQ_ADC_ERR] = 1'b1;
    m_live_x0 = x0;
    m_live_x1 = x1;
    m_live_known = 1'b1;
    m_sample_count = m_sample_count + 32'd1;
  endfunction

  task automatic drive_sample_pins(input logic [7:0] x0, input logic [7:0] x1,
                                   input logic [1:0] err, input logic trig,
                                   input logic [1:0] first);
    s_valid = 1'b1;
    s_x0 = x0;
    s_x1 = x1;
    s_err = err;
    s_trig = trig;
    s_first = first;
    tick(1);
    s_valid = 1'b0;
    s_x0 = 8'($urandom);
    s_x1 = 8'($urandom);
    s_err = 2'($urandom);
    s_trig = 1'($urandom);
    s_first = 2'($urandom);
  endtask

  task automatic sample (input logic [7:0] x0, input logic [7:0] x1, input logic [1:0] err,
                         input logic trig, input logic [1:0] first);
    drive_sample_pins(x0, x1, err, trig, first);
    model_sample(x0, x1, err, trig, first);
    tick(2);
  endtask

  task automatic random_sample();
    logic trig;
    logic [1:0] err;
    trig = $urandom_range(0, 9) == 0;
    err  = ($urandom_range(0, 5) == 0) ? 2'($urandom) : 2'b00;
    sample (8'($urandom), 8'($urandom), err, trig, 2'($urandom));
  endtask

  function automatic void model_result();
    if (m_result_unread) m_overrun = 1'b1;
    m_result_unread = 1'b1;
    m_irq_status[`LD_IRQ_RESULT] = 1'b1;
  endfunction

  // A new peak result, with result_valid as win_done sets it.
  task automatic result(input logic [8:0] lag, input logic [25:0] value, input logic [25:0] prev,
                        input logic [25:0] next, input logic oor);
    pk_done = 1'b1;
    pk_lag = lag;
    pk_value = value;
    pk_prev = prev;
    pk_next = next;
    pk_oor = oor;
    result_valid = 1'b1;
    tick(1);
    pk_done = 1'b0;
    model_result();
    tick(2);
  endtask

  task automatic random_result();
    int lag;
    lag = $urandom_range(0, 292) - 146;
    result(9'(lag), 26'($urandom), 26'($urandom), 26'($urandom), (lag == -146 || lag == 146));
  endtask

  task automatic record_done();
    rec_done  = 1'b1;
    rec_valid = 1'b1;
    tick(1);
    rec_done = 1'b0;
    m_irq_status[`LD_IRQ_RECORD] = 1'b1;
    tick(2);
  endtask

  task automatic set_state(input logic [1:0] next_state);
    state = next_state;
    tick(2);
  endtask

  task automatic hard_reset();
    rst_n = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_valid = 1'b0;
    rec_done = 1'b0;
    pk_done = 1'b0;
    result_valid = 1'b0;
    rec_valid = 1'b0;
    primed = 1'b0;
    pk_lag = 9'd0;
    pk_value = 26'd0;
    pk_prev = 26'd0;
    pk_next = 26'd0;
    pk_oor = 1'b0;
    base0 = 16'd0;
    base1 = 16'd0;
    cmd_expect = 4'b0000;
    model_hard_reset();
    tick(5);
    rst_n = 1'b1;
    tick(2);
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed checks
  task automatic check_reset_values(input string where);
    int errors_before;
    errors_before = error_count;
    if (irq !== 1'b0) fail($sformatf("%s: irq %b", where, irq));
    if ({cmd_soft_reset, cmd_abort, cmd_arm, cmd_sw_trig} !== 4'b0000)
      fail($sformatf("%s: command outputs not 0", where));
    if ({buf_rd_req, corr_rd_req} !== 2'b00) fail($sformatf("%s: read requests not 0", where));
    // The model holds the reset values of the register map; check them as literals too.
    if (m_thresh != 20'h40820 || m_pretrig != 11'd256 || m_window != 11'd1024)
      fail("bench: reset values of the model");
    check_all_registers();
    if (error_count != errors_before) fail($sformatf("%s: reset values differ", where));
  endtask

  // RW registers with random data and random strobes: merge per lane, ignored bits, value
  // checks on the merged value.
  task automatic check_rw_fields();
    logic [11:0] rw_regs[8];
    rw_regs = '{
        `LD_REG_CTRL,
        `LD_REG_IRQ_ENABLE,
        `LD_REG_THRESH,
        `LD_REG_HOLDOFF,
        `LD_REG_PRETRIG,
        `LD_REG_WINDOW,
        `LD_REG_BUF_INDEX,
        `LD_REG_CORR_INDEX
    };
    for (int i = 0; i < 600; i++) begin
      logic [11:0] addr;
      logic [31:0] data;
      logic [ 3:0] strb;
      addr = rw_regs[$urandom_range(0, 7)];
      data = $urandom;
      // Bias towards legal values so that merges are seen, and the edges of each range.
      case ($urandom_range(
          0, 5
      ))
        0: data = data & 32'h0000_07FF;
        1: data = data & 32'h0000_01FF;
        2:
        data = {12'($urandom), 4'($urandom), 8'($urandom_range(0, 40)), 8'($urandom_range(1, 60))};
        3: data = 32'($urandom_range(1020, 1030));
        4: data = 32'($urandom_range(2040, 2050));
        default: data = 32'($urandom_range(288, 296));
      endcase
      if (addr == `LD_REG_CTRL) data = data & ~32'h0000_000F;
      strb = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF;
      apb_write(addr, data, strb);
      apb_check_read(addr);
    end
    // Edge values of each checked range, written whole.
    apb_write(`LD_REG_WINDOW, 32'd0);
    apb_write(`LD_REG_WINDOW, 32'd1);
    apb_write(`LD_REG_WINDOW, 32'd1024);
    apb_write(`LD_REG_WINDOW, 32'd1025);
    apb_write(`LD_REG_WINDOW, 32'h0001_0001);
    apb_write(`LD_REG_PRETRIG, 32'd0);
    apb_write(`LD_REG_PRETRIG, 32'd2047);
    apb_write(`LD_REG_PRETRIG, 32'd2048);
    apb_write(`LD_REG_PRETRIG, 32'h8000_0005);
    apb_write(`LD_REG_THRESH, 32'h0000_0000);
    apb_write(`LD_REG_THRESH, 32'h0000_0101);
    apb_write(`LD_REG_THRESH, 32'h0000_0001);
    apb_write(`LD_REG_THRESH, 32'hFFFF_FEFF);
    apb_write(`LD_REG_THRESH, 32'h000F_0000);
    apb_write(`LD_REG_BUF_INDEX, 32'd2047);
    apb_write(`LD_REG_BUF_INDEX, 32'd2048);
    apb_write(`LD_REG_CORR_INDEX, 32'd292);
    apb_write(`LD_REG_CORR_INDEX, 32'd293);
    apb_write(`LD_REG_CORR_INDEX, 32'h0000_0200);
    apb_write(`LD_REG_HOLDOFF, 32'hFFFF_FFFF);
    apb_write(`LD_REG_IRQ_ENABLE, 32'hFFFF_FFF0);
    // A merge that makes a legal value illegal: only the high lane of WINDOW written.
    apb_write(`LD_REG_WINDOW, 32'd1000);
    apb_write(`LD_REG_WINDOW, 32'h0000_0300, 4'b0010);
    apb_write(`LD_REG_WINDOW, 32'h0000_0200, 4'b0010);
    apb_write(`LD_REG_PRETRIG, 32'h0000_0700, 4'b0010);
    apb_write(`LD_REG_PRETRIG, 32'h0000_0800, 4'b0010);
    apb_write(`LD_REG_PRETRIG, 32'h00FF_0000, 4'b0100);
    apb_write(`LD_REG_THRESH, 32'h0000_3000, 4'b0010);
    apb_write(`LD_REG_THRESH, 32'h0000_1000, 4'b0010);
    apb_write(`LD_REG_THRESH, 32'h0000_0005, 4'b0001);
    apb_write(`LD_REG_THRESH, 32'h0009_0000, 4'b1011);
    apb_write(`LD_REG_THRESH, 32'h0000_0000, 4'b0000);
    check_all_registers();
    // Back to defaults for what follows.
    apb_write(`LD_REG_THRESH, `LD_THRESH_RESET);
    apb_write(`LD_REG_PRETRIG, `LD_PRETRIG_RESET);
    apb_write(`LD_REG_WINDOW, `LD_WINDOW_RESET);
    apb_write(`LD_REG_HOLDOFF, 32'd0);
  endtask

  // Unmapped and unaligned addresses, and writes to read-only registers: refused, no effect.
  task automatic check_refused_addresses();
    logic [31:0] rdata;
    for (int i = 0; i < 300; i++) begin
      logic [11:0] addr;
      case ($urandom_range(
          0, 2
      ))
        0: addr = 12'($urandom_range(`LD_REG_CORR_DATA + 1, 4095));
        1: addr = {10'($urandom_range(0, 19)), 2'($urandom_range(1, 3))};
        default: addr = 12'($urandom);
      endcase
      if ($urandom_range(0, 1) == 0) apb_read(addr, rdata);
      else apb_write(addr, $urandom, 4'($urandom));
    end
    apb_write(12'h050, 32'hFFFF_FFFF);
    apb_write(12'hFFC, 32'hFFFF_FFFF);
    apb_read(12'h050, rdata);
    apb_read(12'hFFC, rdata);
    apb_write(12'h005, 32'hFFFF_FFFF);
    apb_write(12'h016, 32'hFFFF_FFFF);
    apb_read(12'h001, rdata);
    apb_read(12'h04F, rdata);
    for (int addr = 0; addr <= `LD_REG_CORR_DATA; addr += 4)
      if (is_read_only(12'(addr))) begin
        apb_write(12'(addr), 32'hFFFF_FFFF);
        apb_write(12'(addr), $urandom, 4'($urandom));
      end
    check_all_registers();
  endtask

  // Command pulses, their lane strobe and their priority.
  task automatic check_commands();
    for (int i = 0; i < 200; i++) begin
      logic [31:0] data;
      logic [ 3:0] strb;
      data = $urandom;
      strb = 4'($urandom);
      // ARM while armed is left out once the trigger has fired; check_command_status
      // checks that it keeps TRIGGERED.
      if (armed && m_triggered && ctrl_command(data, strb) == CMD_ARM) data[`LD_CTRL_ARM] = 1'b0;
      command(data, strb);
      if (state != ST_IDLE && $urandom_range(0, 2) == 0) set_state(2'($urandom_range(1, 3)));
      apb_check_read(`LD_REG_CTRL);
      apb_check_read(`LD_REG_STATUS);
    end
    // Each command alone, each pair with the higher one winning, and a missing strobe.
    command(32'h0000_0001);
    command(32'h0000_0008);
    command(32'h0000_0002);
    command(32'h0000_0001);
    command(32'h0000_000E);
    command(32'h0000_0001);
    command(32'h0000_0003);
    command(32'h0000_0009);
    command(32'h0000_000F);
    command(32'h0000_0001, 4'b1110);
    command(32'h0000_000C);
    command(32'h0000_0001);
    command(32'h0000_0004, 4'b0000);
    command(32'h0000_0002);
    command(32'h0000_0302);
    command(32'h0000_0004);
    apb_check_read(`LD_REG_STATUS);
  endtask

  // Locked registers while armed, in every armed state and back to back after the ARM write.
  task automatic check_locked_while_armed();
    logic [11:0] locked[4];
    logic [31:0] legal [4];
    locked = '{`LD_REG_THRESH, `LD_REG_HOLDOFF, `LD_REG_PRETRIG, `LD_REG_WINDOW};
    legal  = '{32'h0003_0510, 32'd77, 32'd300, 32'd500};
    if (armed) command(32'h0000_0002);  // ABORT
    for (int k = 0; k < 4; k++) begin
      // Back to back: the write's setup phase is the clock after the ARM write completes.
      apb_write(`LD_REG_CTRL, 32'h0000_0301);
      apb_write(locked[k], legal[k]);
      tick(3);
      for (int s = 1; s <= 3; s++) begin
        set_state(2'(s));
        for (int j = 0; j < 4; j++) apb_write(locked[j], legal[j] + 32'(s));
        // Not locked while armed: BUF_INDEX, CORR_INDEX, IRQ_ENABLE, STATUS, CTRL fields.
        apb_write(`LD_REG_BUF_INDEX, 32'(s));
        apb_write(`LD_REG_CORR_INDEX, 32'(s));
        apb_write(`LD_REG_IRQ_ENABLE, 32'(s));
        apb_write(`LD_REG_CTRL, 32'h0000_0110, 4'b0011);
      end
      check_all_registers();
      command(32'h0000_0002);  // ABORT
      for (int j = 0; j < 4; j++) apb_write(locked[j], legal[j] + 32'(k));
      check_all_registers();
    end
    // ARM, then a locked write one idle clock later: refused as well.
    apb_write(`LD_REG_CTRL, 32'h0000_0301);
    tick(1);
    apb_write(`LD_REG_WINDOW, 32'd10);
    command(32'h0000_0002);
    apb_write(`LD_REG_WINDOW, `LD_WINDOW_RESET);
    apb_write(`LD_REG_THRESH, `LD_THRESH_RESET);
    apb_write(`LD_REG_PRETRIG, `LD_PRETRIG_RESET);
    apb_write(`LD_REG_HOLDOFF, 32'd0);
    apb_write(`LD_REG_IRQ_ENABLE, 32'd0);
    check_all_registers();
  endtask

  // STATUS fields from the inputs and the stream, W1C sticky bits with their lane strobe.
  task automatic check_status();
    logic [31:0] rdata;
    primed = 1'b1;
    tick(2);
    apb_check_read(`LD_REG_STATUS);
    rec_valid = 1'b1;
    tick(2);
    apb_check_read(`LD_REG_STATUS);
    set_state(ST_ARMED);
    apb_check_read(`LD_REG_STATUS);
    set_state(ST_WAIT_TRIG);
    apb_check_read(`LD_REG_STATUS);
    sample (8'h12, 8'hF3, 2'b00, 1'b0, 2'b11);
    apb_check_read(`LD_REG_STATUS);
    sample (8'h7F, 8'h80, 2'b00, 1'b1, 2'b10);
    set_state(ST_ACQUIRE);
    apb_check_read(`LD_REG_STATUS);
    apb_check_read(`LD_REG_TRIG_TIME);
    apb_check_read(`LD_REG_LIVE);
    base0 = 16'hA5C3;
    base1 = 16'h3C5A;
    tick(2);
    apb_check_read(`LD_REG_LIVE);
    result(9'h16E, 26'h3FF_FFFF, 26'h200_0000, 26'h000_0001, 1'b1);
    apb_check_read(`LD_REG_STATUS);
    set_state(ST_IDLE);
    apb_check_read(`LD_REG_STATUS);
    pk_oor = 1'b0;
    tick(2);
    apb_check_read(`LD_REG_STATUS);
    apb_check_read(`LD_REG_RESULT_LAG);
    apb_check_read(`LD_REG_PEAK_VALUE);
    apb_check_read(`LD_REG_PEAK_PREV);
    apb_check_read(`LD_REG_PEAK_NEXT);
    result(9'h092, 26'h0FF_FFFF, 26'h1FF_FFFF, 26'h3FF_FF00, 1'b1);
    check_all_registers();
    // ARM clears TRIGGERED but keeps FIRST_CH and TRIG_TIME.
    command(32'h0000_0001);
    apb_check_read(`LD_REG_STATUS);
    apb_check_read(`LD_REG_TRIG_TIME);
    sample (8'h01, 8'h02, 2'b00, 1'b1, 2'b01);
    sample (8'h03, 8'h04, 2'b00, 1'b0, 2'b10);
    apb_check_read(`LD_REG_STATUS);
    apb_check_read(`LD_REG_TRIG_TIME);
    command(32'h0000_0002);
    // Sticky errors on either channel; W1C needs its lane strobe and ignores zeros.
    sample (8'h05, 8'h06, 2'b01, 1'b0, 2'b00);
    sample (8'h07, 8'h08, 2'b10, 1'b0, 2'b00);
    apb_check_read(`LD_REG_STATUS);
    apb_write(`LD_REG_STATUS, 32'hFFFF_FFFF, 4'b1011);
    apb_check_read(`LD_REG_STATUS);
    apb_write(`LD_REG_STATUS, 32'h0001_0000, 4'b0100);
    apb_check_read(`LD_REG_STATUS);
    apb_write(`LD_REG_STATUS, 32'h0000_0000, 4'b1111);
    apb_check_read(`LD_REG_STATUS);
    apb_write(`LD_REG_STATUS, 32'hFFFF_FFFF, 4'b0100);
    apb_check_read(`LD_REG_STATUS);
    sample (8'h09, 8'h0A, 2'b11, 1'b0, 2'b00);
    apb_check_read(`LD_REG_STATUS);
    apb_write(`LD_REG_STATUS, 32'h0002_0000);
    apb_check_read(`LD_REG_STATUS);
    // A cause on the clock of a W1C write wins: error sample while STATUS.ADC1_ERR is cleared.
    fork
      apb_write(`LD_REG_STATUS, 32'h0007_0000);
      begin
        tick(1);
        drive_sample_pins(8'h0B, 8'h0C, 2'b10, 1'b0, 2'b00);
      end
    join
    model_sample(8'h0B, 8'h0C, 2'b10, 1'b0, 2'b00);
    tick(2);
    apb_check_read(`LD_REG_STATUS);
    apb_write(`LD_REG_STATUS, 32'h0007_0000);
    apb_check_read(`LD_REG_STATUS);
    rec_valid = 1'b0;
    primed = 1'b0;
    tick(2);
    apb_check_read(`LD_REG_STATUS);
    apb_check_read(`LD_REG_SAMPLE_COUNT);
    apb_read(`LD_REG_RESULT_LAG, rdata);
  endtask

  // Interrupt causes, IRQ_STATUS W1C, IRQ_ENABLE and the irq level.
  task automatic check_interrupts();
    apb_write(`LD_REG_IRQ_STATUS, 32'h0000_000F);
    apb_write(`LD_REG_IRQ_ENABLE, 32'h0000_0000);
    apb_check_read(`LD_REG_IRQ_STATUS);
    sample (8'h00, 8'h00, 2'b00, 1'b1, 2'b01);
    apb_check_read(`LD_REG_IRQ_STATUS);
    random_result();
    apb_check_read(`LD_REG_IRQ_STATUS);
    record_done();
    apb_check_read(`LD_REG_IRQ_STATUS);
    sample (8'h00, 8'h00, 2'b01, 1'b0, 2'b00);
    apb_check_read(`LD_REG_IRQ_STATUS);
    for (int cause = 0; cause < 4; cause++) begin
      apb_write(`LD_REG_IRQ_ENABLE, 32'(1 << cause));
      apb_check_read(`LD_REG_IRQ_STATUS);
      apb_write(`LD_REG_IRQ_STATUS, 32'(1 << cause), 4'b1110);
      apb_check_read(`LD_REG_IRQ_STATUS);
      apb_write(`LD_REG_IRQ_STATUS, 32'(1 << cause), 4'b0001);
      apb_check_read(`LD_REG_IRQ_STATUS);
      case (cause)
        0: sample (8'h00, 8'h00, 2'b00, 1'b1, 2'b10);
        1: random_result();
        2: record_done();
        default: sample (8'h00, 8'h00, 2'b10, 1'b0, 2'b00);
      endcase
      apb_check_read(`LD_REG_IRQ_STATUS);
      apb_write(`LD_REG_IRQ_ENABLE, 32'(~(1 << cause)));
      apb_check_read(`LD_REG_IRQ_STATUS);
      apb_write(`LD_REG_IRQ_STATUS, 32'hFFFF_FFFF);
      apb_check_read(`LD_REG_IRQ_STATUS);
    end
    // A cause on the clock of the clearing write wins, for each cause.
    apb_write(`LD_REG_IRQ_ENABLE, 32'h0000_000F);
    for (int cause = 0; cause < 4; cause++) begin
      case (cause)
        0: sample (8'h00, 8'h00, 2'b00, 1'b1, 2'b10);
        1: random_result();
        2: record_done();
        default: sample (8'h00, 8'h00, 2'b10, 1'b0, 2'b00);
      endcase
      fork
        apb_write(`LD_REG_IRQ_STATUS, 32'h0000_000F);
        begin
          tick(1);
          case (cause)
            0: drive_sample_pins(8'h00, 8'h00, 2'b00, 1'b1, 2'b10);
            1: begin
              pk_done = 1'b1;
              tick(1);
              pk_done = 1'b0;
            end
            2: begin
              rec_done = 1'b1;
              tick(1);
              rec_done = 1'b0;
            end
            default: drive_sample_pins(8'h00, 8'h00, 2'b10, 1'b0, 2'b00);
          endcase
        end
      join
      case (cause)
        0: model_sample(8'h00, 8'h00, 2'b00, 1'b1, 2'b10);
        1: model_result();
        2: m_irq_status[`LD_IRQ_RECORD] = 1'b1;
        default: model_sample(8'h00, 8'h00, 2'b10, 1'b0, 2'b00);
      endcase
      tick(2);
      apb_check_read(`LD_REG_IRQ_STATUS);
      apb_check_read(`LD_REG_STATUS);
    end
    apb_write(`LD_REG_IRQ_STATUS, 32'h0000_000F);
    apb_check_read(`LD_REG_IRQ_STATUS);
    apb_write(`LD_REG_STATUS, 32'h0007_0000);
    apb_check_read(`LD_REG_RESULT_LAG);
  endtask

  // Result overrun: a new result while RESULT_LAG was not read since the last one.
  task automatic check_overrun();
    logic [31:0] rdata;
    apb_write(`LD_REG_STATUS, 32'h0004_0000);
    random_result();
    apb_check_read(`LD_REG_RESULT_LAG);
    random_result();
    apb_check_read(`LD_REG_STATUS);
    apb_check_read(`LD_REG_PEAK_VALUE);
    random_result();
    apb_check_read(`LD_REG_STATUS);
    apb_write(`LD_REG_STATUS, 32'h0004_0000);
    apb_check_read(`LD_REG_STATUS);
    apb_check_read(`LD_REG_RESULT_LAG);
    random_result();
    apb_check_read(`LD_REG_STATUS);
    // An unaligned or refused access near RESULT_LAG is not a read of it.
    apb_read(`LD_REG_RESULT_LAG + 12'd1, rdata);
    apb_write(`LD_REG_RESULT_LAG, 32'd0);
    random_result();
    apb_check_read(`LD_REG_STATUS);
    apb_write(`LD_REG_STATUS, 32'h0004_0000);
    apb_check_read(`LD_REG_RESULT_LAG);
  endtask

  // BUF_DATA and CORR_DATA: refused cases, then allowed reads with wait states, data and
  // the index advancing with its wrap.
  task automatic check_readback();
    logic [31:0] rdata;
    // No record, idle: refused, index unchanged.
    rec_valid = 1'b0;
    result_valid = 1'b0;
    tick(2);
    apb_write(`LD_REG_BUF_INDEX, 32'd5);
    apb_write(`LD_REG_CORR_INDEX, 32'd7);
    apb_read(`LD_REG_BUF_DATA, rdata);
    apb_read(`LD_REG_CORR_DATA, rdata);
    apb_check_read(`LD_REG_BUF_INDEX);
    apb_check_read(`LD_REG_CORR_INDEX);
    // Record and result present but armed: refused in every armed state.
    rec_valid = 1'b1;
    result_valid = 1'b1;
    for (int s = 1; s <= 3; s++) begin
      set_state(2'(s));
      apb_read(`LD_REG_BUF_DATA, rdata);
      apb_read(`LD_REG_CORR_DATA, rdata);
      apb_check_read(`LD_REG_BUF_INDEX);
      apb_check_read(`LD_REG_CORR_INDEX);
    end
    set_state(ST_IDLE);
    // Allowed: every record index from 2040 round the wrap, then all 2048 in order.
    apb_write(`LD_REG_BUF_INDEX, 32'd2040);
    for (int i = 0; i < 16; i++) apb_check_read(`LD_REG_BUF_DATA);
    apb_check_read(`LD_REG_BUF_INDEX);
    apb_write(`LD_REG_BUF_INDEX, 32'd0);
    for (int i = 0; i < BUF_DEPTH; i++) apb_check_read(`LD_REG_BUF_DATA);
    apb_check_read(`LD_REG_BUF_INDEX);
    apb_write(`LD_REG_CORR_INDEX, 32'd0);
    for (int i = 0; i < NUM_LAGS + 5; i++) apb_check_read(`LD_REG_CORR_DATA);
    apb_check_read(`LD_REG_CORR_INDEX);
    // Back to back fetches with register reads between, and refusals in between.
    for (int i = 0; i < 200; i++) begin
      case ($urandom_range(
          0, 5
      ))
        0: apb_check_read(`LD_REG_BUF_DATA);
        1: apb_check_read(`LD_REG_CORR_DATA);
        2: apb_write(`LD_REG_BUF_INDEX, 32'($urandom_range(2030, 2047)));
        3: apb_write(`LD_REG_CORR_INDEX, 32'($urandom_range(280, 292)));
        4: begin
          rec_valid = $urandom_range(0, 3) != 0;
          result_valid = $urandom_range(0, 3) != 0;
          tick(2);
        end
        default: apb_check_read(`LD_REG_STATUS);
      endcase
    end
    rec_valid = 1'b1;
    result_valid = 1'b1;
    tick(2);
  endtask

  // Soft reset keeps configuration, interrupts, sticky errors, SAMPLE_COUNT and the indices;
  // clears TRIGGERED, FIRST_CH and TRIG_TIME.
  task automatic check_soft_reset();
    apb_write(`LD_REG_THRESH, 32'h000A_0C40);
    apb_write(`LD_REG_HOLDOFF, 32'd1234);
    apb_write(`LD_REG_PRETRIG, 32'd2000);
    apb_write(`LD_REG_WINDOW, 32'd3);
    apb_write(`LD_REG_IRQ_ENABLE, 32'd5);
    apb_write(`LD_REG_BUF_INDEX, 32'd1999);
    apb_write(`LD_REG_CORR_INDEX, 32'd201);
    apb_write(`LD_REG_CTRL, 32'h0000_0110);
    command(32'h0000_0001);
    sample (8'h44, 8'h55, 2'b11, 1'b1, 2'b11);
    random_result();
    apb_check_read(`LD_REG_RESULT_LAG);
    record_done();
    check_all_registers();
    command(32'h0000_0004);
    check_all_registers();
    apb_check_read(`LD_REG_STATUS);
    sample (8'h66, 8'h77, 2'b00, 1'b0, 2'b00);
    check_all_registers();
    // Soft reset together with other commands: it wins.
    command(32'h0000_0001);
    sample (8'h01, 8'h02, 2'b00, 1'b1, 2'b10);
    command(32'h0000_000F);
    check_all_registers();
  endtask

  // STATUS and the readback rules back to back with a command write, against literal values
  // written from the register map as well as the model.
  task automatic expect_read(input string what, input logic [31:0] rdata, input bit slverr,
                             input logic [31:0] want_rdata, input bit want_slverr);
    if (!last_b2b) fail($sformatf("%s: bench: the read was not back to back", what));
    if (slverr !== want_slverr || rdata !== want_rdata)
      fail($sformatf(
           "%s: PRDATA %h PSLVERR %b, expected %h %b", what, rdata, slverr, want_rdata, want_slverr
           ));
  endtask

  // A CTRL write and a read whose setup phase is the clock after the write completes.
  task automatic command_then_read(input logic [31:0] ctrl_data, input logic [11:0] addr,
                                   output logic [31:0] rdata, output bit slverr);
    logic [31:0] write_rdata;
    bit write_slverr;
    apb_request(1'b1, `LD_REG_CTRL, ctrl_data, 4'hF, write_rdata, write_slverr);
    apb_request(1'b0, addr, 32'($urandom), 4'($urandom), rdata, slverr);
  endtask

  // A measurement run to its end from IDLE: the trigger sample with its first-channel mask
  // and error bits, a result at lag `lag` and a complete record, back in IDLE with the
  // result read.
  task automatic held_measurement(input logic [1:0] first, input logic [1:0] err,
                                  input logic [8:0] lag);
    command(32'h0000_0301);
    set_state(ST_WAIT_TRIG);
    sample (8'h5A, 8'hA5, err, 1'b1, first);
    set_state(ST_ACQUIRE);
    result(lag, 26'h012_3456, 26'h011_0000, 26'h010_0000, lag == 9'h092 || lag == 9'h16E);
    record_done();
    set_state(ST_IDLE);
    apb_check_read(`LD_REG_RESULT_LAG);
  endtask

  task automatic check_command_status();
    logic [31:0] rdata;
    logic [31:0] status_before;
    logic [31:0] trig_time;
    bit slverr;
    if (armed) command(32'h0000_0302);
    apb_write(`LD_REG_STATUS, 32'h0007_0000);
    apb_write(`LD_REG_HOLDOFF, 32'd0);
    apb_write(`LD_REG_BUF_INDEX, 32'd17);
    apb_write(`LD_REG_CORR_INDEX, 32'd33);
    primed = 1'b1;
    tick(2);
    // Accepted ARM in IDLE with a held result at +146, TRIGGERED with FIRST_CH 10, a record,
    // PRIMED and ADC0_ERR: ARMED, FIRST_CH, PRIMED and the sticky bit.
    held_measurement(2'b10, 2'b01, 9'h092);
    apb_check_read(`LD_REG_STATUS);
    command_then_read(32'h0000_0301, `LD_REG_STATUS, rdata, slverr);
    expect_read("STATUS back to back with ARM from IDLE", rdata, slverr, 32'h0001_0225, 1'b0);
    apb_read(`LD_REG_STATUS, rdata);
    expect_read("STATUS two clocks after ARM", rdata, 1'b0, 32'h0001_0225, 1'b0);
    command(32'h0000_0302);
    // The same without PRIMED or sticky bits, FIRST_CH 11 and a result inside the range.
    apb_write(`LD_REG_STATUS, 32'h0007_0000);
    primed = 1'b0;
    tick(2);
    held_measurement(2'b11, 2'b00, 9'h005);
    command_then_read(32'h0000_0301, `LD_REG_STATUS, rdata, slverr);
    expect_read("STATUS back to back with ARM, not primed", rdata, slverr, 32'h0000_0035, 1'b0);
    command(32'h0000_0302);
    primed = 1'b1;
    tick(2);
    // Readback refused from the clock after the ARM write, index unchanged.
    held_measurement(2'b01, 2'b00, 9'h1F0);
    command_then_read(32'h0000_0301, `LD_REG_BUF_DATA, rdata, slverr);
    expect_read("BUF_DATA back to back with ARM", rdata, slverr, 32'd0, 1'b1);
    command(32'h0000_0302);
    held_measurement(2'b01, 2'b00, 9'h1F0);
    command_then_read(32'h0000_0301, `LD_REG_CORR_DATA, rdata, slverr);
    expect_read("CORR_DATA back to back with ARM", rdata, slverr, 32'd0, 1'b1);
    command(32'h0000_0302);
    apb_check_read(`LD_REG_BUF_INDEX);
    apb_check_read(`LD_REG_CORR_INDEX);
    // ARM while armed is ignored: STATUS back to back with it is the STATUS before it, in
    // ARMED, in WAIT_TRIG and in ACQUIRE with TRIGGERED, a held result and a record.
    command(32'h0000_0301);
    for (int s = 1; s <= 3; s++) begin
      set_state(2'(s));
      if (s == 3) begin
        sample (8'h11, 8'h22, 2'b00, 1'b1, 2'b01);
        result(9'h16E, 26'h000_0100, 26'h000_0080, 26'h000_0000, 1'b1);
        apb_check_read(`LD_REG_RESULT_LAG);
        record_done();
      end
      apb_read(`LD_REG_STATUS, status_before);
      command_then_read(32'h0000_0301, `LD_REG_STATUS, rdata, slverr);
      expect_read($sformatf("STATUS back to back with ARM in state %0d", s), rdata, slverr,
                  status_before, 1'b0);
      if (rdata[`LD_STATUS_STATE_MSB:`LD_STATUS_STATE_LSB] !== 2'(s) ||
          rdata[`LD_STATUS_ARMED] !== 1'b1 || rdata[`LD_STATUS_TRIGGERED] !== (s == 3))
        fail($sformatf("STATUS %h in state %0d, ARM ignored", rdata, s));
    end
    apb_read(`LD_REG_STATUS, rdata);
    if (rdata[`LD_STATUS_TRIGGERED] !== 1'b1 || rdata[`LD_STATUS_RESULT_VALID] !== 1'b1)
      fail($sformatf("STATUS %h after an ARM ignored in ACQUIRE: TRIGGERED or result lost", rdata));
    // SOFT_RESET in ACQUIRE with every measurement field set and every sticky bit: only the
    // sticky bits, on the clock after the write and after.
    apb_write(`LD_REG_STATUS, 32'h0007_0000);
    result(9'h002, 26'h000_0200, 26'h000_0100, 26'h000_0100, 1'b0);
    result(9'h003, 26'h000_0300, 26'h000_0100, 26'h000_0100, 1'b0);
    sample (8'h33, 8'h44, 2'b11, 1'b0, 2'b00);
    apb_check_read(`LD_REG_RESULT_LAG);
    apb_check_read(`LD_REG_STATUS);
    command_then_read(32'h0000_0304, `LD_REG_STATUS, rdata, slverr);
    expect_read("STATUS back to back with SOFT_RESET in ACQUIRE", rdata, slverr, 32'h0007_0000,
                1'b0);
    apb_read(`LD_REG_STATUS, rdata);
    expect_read("STATUS two clocks after SOFT_RESET", rdata, 1'b0, 32'h0007_0000, 1'b0);
    apb_write(`LD_REG_STATUS, 32'h0007_0000);
    // SOFT_RESET in IDLE with a held result and a record.
    primed = 1'b1;
    tick(2);
    held_measurement(2'b10, 2'b00, 9'h1F0);
    command_then_read(32'h0000_0304, `LD_REG_STATUS, rdata, slverr);
    expect_read("STATUS back to back with SOFT_RESET in IDLE", rdata, slverr, 32'd0, 1'b0);
    primed = 1'b1;
    tick(2);
    held_measurement(2'b10, 2'b00, 9'h1F0);
    command_then_read(32'h0000_0304, `LD_REG_BUF_DATA, rdata, slverr);
    expect_read("BUF_DATA back to back with SOFT_RESET", rdata, slverr, 32'd0, 1'b1);
    held_measurement(2'b10, 2'b00, 9'h1F0);
    command_then_read(32'h0000_0304, `LD_REG_CORR_DATA, rdata, slverr);
    expect_read("CORR_DATA back to back with SOFT_RESET", rdata, slverr, 32'd0, 1'b1);
    // The result registers and TRIG_TIME change when the soft reset reaches the datapath: a
    // read back to back with the write returns the values held before it.
    held_measurement(2'b10, 2'b00, 9'h1F0);
    command_then_read(32'h0000_0304, `LD_REG_RESULT_LAG, rdata, slverr);
    expect_read("RESULT_LAG back to back with SOFT_RESET", rdata, slverr, 32'hFFFF_FFF0, 1'b0);
    held_measurement(2'b10, 2'b00, 9'h1F0);
    apb_read(`LD_REG_TRIG_TIME, trig_time);
    command_then_read(32'h0000_0304, `LD_REG_TRIG_TIME, rdata, slverr);
    expect_read("TRIG_TIME back to back with SOFT_RESET", rdata, slverr, trig_time, 1'b0);
    tick(4);
    check_all_registers();
    apb_write(`LD_REG_STATUS, 32'h0007_0000);
  endtask

  // An access and its expected completion, for the accesses after a command that are not
  // back to back with it.
  task automatic expect_value(input string what, input logic [31:0] rdata, input bit slverr,
                              input logic [31:0] want_rdata, input bit want_slverr);
    if (slverr !== want_slverr || rdata !== want_rdata)
      fail($sformatf(
           "%s: PRDATA %h PSLVERR %b, expected %h %b", what, rdata, slverr, want_rdata, want_slverr
           ));
  endtask

  // A CTRL write and a write whose setup phase is the clock after the CTRL write completes.
  task automatic command_then_write(input logic [31:0] ctrl_data, input logic [11:0] addr,
                                    input logic [31:0] wdata, output logic [31:0] rdata,
                                    output bit slverr);
    logic [31:0] write_rdata;
    bit write_slverr;
    apb_request(1'b1, `LD_REG_CTRL, ctrl_data, 4'hF, write_rdata, write_slverr);
    apb_request(1'b1, addr, wdata, 4'hF, rdata, slverr);
  endtask

  // A running measurement from IDLE, left in ARMED, WAIT_TRIG or ACQUIRE (with a complete
  // record). With `held`, a measurement under AUTO_REARM ran to its end first: TRIGGERED,
  // FIRST_CH and a result at -146 (OUT_OF_RANGE) are held across the automatic re-arm. With
  // `sticky`, ADC0_ERR, ADC1_ERR and RESULT_OVERRUN are set before the ARM.
  task automatic running_measurement(input logic [1:0] run_state, input bit held, input bit sticky,
                                     input logic [1:0] first);
    if (armed) command(32'h0000_0302);
    apb_write(`LD_REG_STATUS, 32'h0007_0000);
    if (sticky) begin
      sample (8'h21, 8'h43, 2'b11, 1'b0, 2'b00);
      random_result();
      random_result();
      apb_check_read(`LD_REG_RESULT_LAG);
    end
    command(held ? 32'h0000_0311 : 32'h0000_0301);
    if (held) begin
      set_state(ST_WAIT_TRIG);
      sample (8'h5A, 8'hA5, 2'b00, 1'b1, ~first);
      set_state(ST_ACQUIRE);
      result(9'h16E, 26'h000_4321, 26'h000_1234, 26'h000_0042, 1'b1);
      apb_check_read(`LD_REG_RESULT_LAG);
      record_done();
      // Automatic re-arm: capbuf's arm pulse clears the record, the result stays.
      state = ST_ARMED;
      rec_valid = 1'b0;
      tick(2);
    end
    if (run_state != ST_ARMED) set_state(ST_WAIT_TRIG);
    if (run_state == ST_ACQUIRE) begin
      sample (8'h3C, 8'hC3, 2'b00, 1'b1, first);
      set_state(ST_ACQUIRE);
      record_done();
    end
  endtask

  // ABORT that meets a running measurement: from the clock after the write completes STATUS
  // reads IDLE with no result and no record (TRIGGERED, FIRST_CH, PRIMED and the sticky bits
  // kept), locked registers take writes and BUF_DATA and CORR_DATA reads are refused, back
  // to back with the write and after it. ABORT in IDLE changes nothing. Expected values are
  // literals of the register map or STATUS before the ABORT masked to the kept fields.
  task automatic check_abort_rules();
    localparam logic [31:0] KEPT_FIELDS = 32'h0007_0238;
    logic  [11:0] locked        [4];
    logic  [31:0] legal         [4];
    logic  [31:0] rdata;
    logic  [31:0] status_before;
    logic  [31:0] want_status;
    logic  [31:0] abort_data;
    bit           slverr;
    int           case_count;
    string        what;
    locked = '{`LD_REG_THRESH, `LD_REG_HOLDOFF, `LD_REG_PRETRIG, `LD_REG_WINDOW};
    legal = '{32'h0003_0510, 32'd77, 32'd300, 32'd500};
    case_count = 0;
    for (int run_state = 1; run_state <= 3; run_state++) begin
      for (int held = 0; held <= 1; held++) begin
        for (int probe = 0; probe < 10; probe++) begin
          case_count++;
          what   = $sformatf("ABORT in state %0d%s", run_state, held ? " with a held result" : "");
          primed = 1'((probe + run_state + held) % 2);
          tick(2);
          running_measurement(2'(run_state), held != 0, ((probe + held) % 2) != 0,
                              2'(1 + probe % 3));
          apb_write(`LD_REG_BUF_INDEX, 32'(100 + case_count));
          apb_write(`LD_REG_CORR_INDEX, 32'(150 + case_count));
          apb_read(`LD_REG_STATUS, status_before);
          if (status_before[`LD_STATUS_STATE_MSB:`LD_STATUS_STATE_LSB] !== 2'(run_state) ||
              status_before[`LD_STATUS_ARMED] !== 1'b1 ||
              status_before[`LD_STATUS_RESULT_VALID] !== 1'(held) ||
              status_before[`LD_STATUS_TRIGGERED] !== (run_state == 3 || held != 0))
            fail($sformatf("%s: bench: STATUS %h before the ABORT", what, status_before));
          want_status = status_before & KEPT_FIELDS;
          // With a held result the ABORT write keeps AUTO_REARM set.
          abort_data  = held ? 32'h0000_0312 : 32'h0000_0302;
          case (probe)
            0: begin
              command_then_read(abort_data, `LD_REG_STATUS, rdata, slverr);
              expect_read({what, ": STATUS back to back"}, rdata, slverr, want_status, 1'b0);
              apb_read(`LD_REG_STATUS, rdata);
              expect_value({what, ": STATUS two clocks after"}, rdata, 1'b0, want_status, 1'b0);
              tick(1);
              apb_read(`LD_REG_STATUS, rdata);
              expect_value({what, ": STATUS later"}, rdata, 1'b0, want_status, 1'b0);
              tick(2);
              apb_read(`LD_REG_STATUS, rdata);
              expect_value({what, ": STATUS later"}, rdata, 1'b0, want_status, 1'b0);
            end
            1, 2, 3, 4: begin
              logic [31:0] value;
              value = legal[probe-1] + 32'(case_count);
              command_then_write(abort_data, locked[probe-1], value, rdata, slverr);
              expect_read($sformatf("%s: write 0x%03h back to back", what, locked[probe-1]), rdata,
                          slverr, 32'd0, 1'b0);
              apb_read(locked[probe-1], rdata);
              expect_value($sformatf("%s: 0x%03h after the write", what, locked[probe-1]), rdata,
                           1'b0, value, 1'b0);
              // The other locked registers are open from then on too.
              for (int j = 0; j < 4; j++) begin
                apb_request(1'b1, locked[j], legal[j] + 32'(case_count + 1), 4'hF, rdata, slverr);
                expect_value($sformatf("%s: later write 0x%03h", what, locked[j]), rdata, slverr,
                             32'd0, 1'b0);
              end
            end
            5: begin
              command_then_read(abort_data, `LD_REG_BUF_DATA, rdata, slverr);
              expect_read({what, ": BUF_DATA back to back"}, rdata, slverr, 32'd0, 1'b1);
              apb_request(1'b0, `LD_REG_BUF_DATA, 32'd0, 4'hF, rdata, slverr);
              expect_value({what, ": BUF_DATA two clocks after"}, rdata, slverr, 32'd0, 1'b1);
              tick(1);
              apb_request(1'b0, `LD_REG_BUF_DATA, 32'd0, 4'hF, rdata, slverr);
              expect_value({what, ": BUF_DATA later"}, rdata, slverr, 32'd0, 1'b1);
              apb_read(`LD_REG_BUF_INDEX, rdata);
              expect_value({what, ": BUF_INDEX after refused reads"}, rdata, 1'b0,
                           32'(100 + case_count), 1'b0);
            end
            6: begin
              command_then_read(abort_data, `LD_REG_CORR_DATA, rdata, slverr);
              expect_read({what, ": CORR_DATA back to back"}, rdata, slverr, 32'd0, 1'b1);
              apb_request(1'b0, `LD_REG_CORR_DATA, 32'd0, 4'hF, rdata, slverr);
              expect_value({what, ": CORR_DATA two clocks after"}, rdata, slverr, 32'd0, 1'b1);
              tick(1);
              apb_request(1'b0, `LD_REG_CORR_DATA, 32'd0, 4'hF, rdata, slverr);
              expect_value({what, ": CORR_DATA later"}, rdata, slverr, 32'd0, 1'b1);
              apb_read(`LD_REG_CORR_INDEX, rdata);
              expect_value({what, ": CORR_INDEX after refused reads"}, rdata, 1'b0,
                           32'(150 + case_count), 1'b0);
            end
            // One idle clock after the ABORT write: the first setup phase in which the inputs
            // from the measurement control and capbuf already show the abort.
            7: begin
              apb_write(`LD_REG_CTRL, abort_data);
              tick(1);
              apb_request(1'b0, `LD_REG_STATUS, 32'd0, 4'hF, rdata, slverr);
              expect_value({what, ": STATUS after an idle clock"}, rdata, slverr, want_status,
                           1'b0);
            end
            8: begin
              apb_write(`LD_REG_CTRL, abort_data);
              tick(1);
              apb_request(1'b0, `LD_REG_BUF_DATA, 32'd0, 4'hF, rdata, slverr);
              expect_value({what, ": BUF_DATA after an idle clock"}, rdata, slverr, 32'd0, 1'b1);
              apb_read(`LD_REG_BUF_INDEX, rdata);
              expect_value({what, ": BUF_INDEX after a refused read"}, rdata, 1'b0,
                           32'(100 + case_count), 1'b0);
            end
            default: begin
              apb_write(`LD_REG_CTRL, abort_data);
              tick(1);
              apb_request(1'b0, `LD_REG_CORR_DATA, 32'd0, 4'hF, rdata, slverr);
              expect_value({what, ": CORR_DATA after an idle clock"}, rdata, slverr, 32'd0, 1'b1);
              apb_read(`LD_REG_CORR_INDEX, rdata);
              expect_value({what, ": CORR_INDEX after a refused read"}, rdata, 1'b0,
                           32'(150 + case_count), 1'b0);
            end
          endcase
          tick(3);
          apb_read(`LD_REG_STATUS, rdata);
          expect_value({what, ": STATUS once the stand-in acted"}, rdata, 1'b0, want_status, 1'b0);
        end
      end
    end
    // ABORT in IDLE with a held result, a record, TRIGGERED, FIRST_CH, PRIMED and ADC0_ERR:
    // STATUS and the readback rules are those before it.
    for (int probe = 0; probe < 4; probe++) begin
      what = $sformatf("ABORT in IDLE, case %0d", probe);
      apb_write(`LD_REG_STATUS, 32'h0007_0000);
      primed = 1'b1;
      tick(2);
      held_measurement(2'b10, 2'b01, 9'h092);
      apb_write(`LD_REG_BUF_INDEX, 32'd2047);
      apb_write(`LD_REG_CORR_INDEX, 32'd292);
      apb_read(`LD_REG_STATUS, status_before);
      if (status_before !== 32'h0001_03E8)
        fail($sformatf("%s: bench: STATUS %h before the ABORT", what, status_before));
      case (probe)
        0: begin
          command_then_read(32'h0000_0302, `LD_REG_STATUS, rdata, slverr);
          expect_read({what, ": STATUS back to back"}, rdata, slverr, status_before, 1'b0);
          apb_read(`LD_REG_STATUS, rdata);
          expect_value({what, ": STATUS two clocks after"}, rdata, 1'b0, status_before, 1'b0);
        end
        1: begin
          command_then_read(32'h0000_0302, `LD_REG_BUF_DATA, rdata, slverr);
          expect_read({what, ": BUF_DATA back to back"}, rdata, slverr, {16'd0, buf_mem[2047]},
                      1'b0);
          apb_read(`LD_REG_BUF_INDEX, rdata);
          expect_value({what, ": BUF_INDEX after the read"}, rdata, 1'b0, 32'd0, 1'b0);
        end
        2: begin
          command_then_read(32'h0000_0302, `LD_REG_CORR_DATA, rdata, slverr);
          expect_read({what, ": CORR_DATA back to back"}, rdata, slverr, sext26(corr_mem[292]),
                      1'b0);
          apb_read(`LD_REG_CORR_INDEX, rdata);
          expect_value({what, ": CORR_INDEX after the read"}, rdata, 1'b0, 32'd0, 1'b0);
        end
        default: begin
          command_then_write(32'h0000_0302, `LD_REG_WINDOW, 32'd700, rdata, slverr);
          expect_read({what, ": WINDOW write back to back"}, rdata, slverr, 32'd0, 1'b0);
          apb_read(`LD_REG_WINDOW, rdata);
          expect_value({what, ": WINDOW after the write"}, rdata, 1'b0, 32'd700, 1'b0);
        end
      endcase
      tick(3);
      apb_read(`LD_REG_STATUS, rdata);
      expect_value({what, ": STATUS later"}, rdata, 1'b0, status_before, 1'b0);
      apb_write(`LD_REG_STATUS, 32'h0007_0000);
    end
    // Back to the reset configuration for what follows.
    apb_write(`LD_REG_CTRL, 32'h0000_0300);
    apb_write(`LD_REG_THRESH, `LD_THRESH_RESET);
    apb_write(`LD_REG_HOLDOFF, 32'd0);
    apb_write(`LD_REG_PRETRIG, `LD_PRETRIG_RESET);
    apb_write(`LD_REG_WINDOW, `LD_WINDOW_RESET);
    check_all_registers();
  endtask

  // Locked registers back to back with a command write (the write's setup phase on the clock
  // after the command write completes), against literal values: taken after a SOFT_RESET in
  // every state and after an ABORT that meets a measurement, refused after an ARM from IDLE,
  // and taken after a SOFT_RESET back to back with an ARM. PSLVERR and the value read back.
  task automatic check_locked_back_to_back();
    logic  [11:0] locked [4];
    logic  [31:0] legal  [4];
    logic  [31:0] rdata;
    logic  [31:0] value;
    logic  [31:0] held;
    bit           slverr;
    string        what;
    locked = '{`LD_REG_THRESH, `LD_REG_HOLDOFF, `LD_REG_PRETRIG, `LD_REG_WINDOW};
    legal  = '{32'h0003_0510, 32'd77, 32'd300, 32'd500};
    if (armed) command(32'h0000_0302);
    for (int k = 0; k < 4; k++) begin
      for (int run_state = 0; run_state <= 3; run_state++) begin
        // SOFT_RESET in IDLE, ARMED, WAIT_TRIG and ACQUIRE.
        if (run_state != 0) begin
          command(32'h0000_0301);
          if (run_state > 1) set_state(2'(run_state));
        end
        value = legal[k] + 32'(run_state + 1);
        what  = $sformatf("0x%03h back to back with SOFT_RESET in state %0d", locked[k], run_state);
        command_then_write(32'h0000_0304, locked[k], value, rdata, slverr);
        expect_read({"write to ", what}, rdata, slverr, 32'd0, 1'b0);
        apb_read(locked[k], rdata);
        expect_value({"read back of ", what}, rdata, 1'b0, value, 1'b0);
        // ABORT that meets a measurement in ARMED, WAIT_TRIG and ACQUIRE.
        if (run_state != 0) begin
          command(32'h0000_0301);
          if (run_state > 1) set_state(2'(run_state));
          value = legal[k] + 32'(run_state + 5);
          what  = $sformatf("0x%03h back to back with ABORT in state %0d", locked[k], run_state);
          command_then_write(32'h0000_0302, locked[k], value, rdata, slverr);
          expect_read({"write to ", what}, rdata, slverr, 32'd0, 1'b0);
          apb_read(locked[k], rdata);
          expect_value({"read back of ", what}, rdata, 1'b0, value, 1'b0);
        end
      end
      // ARM from IDLE: refused, the register keeps the value written before.
      held = legal[k] + 32'd9;
      apb_write(locked[k], held);
      what = $sformatf("0x%03h back to back with ARM", locked[k]);
      command_then_write(32'h0000_0301, locked[k], legal[k] + 32'd10, rdata, slverr);
      expect_read({"write to ", what}, rdata, slverr, 32'd0, 1'b1);
      apb_read(locked[k], rdata);
      expect_value({"read back of ", what}, rdata, 1'b0, held, 1'b0);
      command(32'h0000_0302);
      // ARM, SOFT_RESET back to back with it, and the write back to back with that: taken.
      value = legal[k] + 32'd11;
      what  = $sformatf("0x%03h back to back with SOFT_RESET after ARM", locked[k]);
      apb_request(1'b1, `LD_REG_CTRL, 32'h0000_0301, 4'hF, rdata, slverr);
      command_then_write(32'h0000_0304, locked[k], value, rdata, slverr);
      expect_read({"write to ", what}, rdata, slverr, 32'd0, 1'b0);
      apb_read(locked[k], rdata);
      expect_value({"read back of ", what}, rdata, 1'b0, value, 1'b0);
      tick(4);
    end
    apb_write(`LD_REG_THRESH, `LD_THRESH_RESET);
    apb_write(`LD_REG_HOLDOFF, 32'd0);
    apb_write(`LD_REG_PRETRIG, `LD_PRETRIG_RESET);
    apb_write(`LD_REG_WINDOW, `LD_WINDOW_RESET);
    check_all_registers();
  endtask

  // A publish (pk_done) is a new result only when STATUS shows RESULT_VALID 1 on its clock:
  // it raises IRQ_STATUS.RESULT, makes the result unread and sets RESULT_OVERRUN over an
  // unread one. A publish met by an ABORT taken (on its command's clock with result_valid
  // still 1, or on the next with it cleared), an ARM taken in IDLE, or a soft reset (on its
  // command's clock, or on its pulse) is none of these. An ARM ignored in ACQUIRE and an
  // ABORT ignored in IDLE do not hide it. Each case runs with the previous result unread
  // and with it read; the next publish shows the unread state through RESULT_OVERRUN.
  typedef enum int {
    MEET_NONE,
    MEET_ABORT,
    MEET_ABORT_AFTER,
    MEET_ARM,
    MEET_SOFT_RESET_CMD,
    MEET_SOFT_RESET_PULSE,
    MEET_ARM_IGNORED,
    MEET_ABORT_IGNORED,
    MEET_KINDS
  } meet_e;

  task automatic publish_met(input meet_e meet, input bit previous_unread);
    logic [31:0] ctrl_data;
    logic [31:0] rdata;
    bit idle_case;
    bit counted;
    bit valid_in;
    int delay;
    idle_case = (meet == MEET_ARM || meet == MEET_ABORT_IGNORED);
    if (armed) command(32'h0000_0302);
    // The previous result: published in ACQUIRE and kept in IDLE, or published in ACQUIRE
    // with the measurement still running.
    command(32'h0000_0301);
    set_state(ST_ACQUIRE);
    random_result();
    if (idle_case) set_state(ST_IDLE);
    if (!previous_unread) apb_check_read(`LD_REG_RESULT_LAG);
    apb_write(`LD_REG_STATUS, 32'h0004_0000);
    apb_write(`LD_REG_IRQ_STATUS, 32'h0000_000F);
    apb_check_read(`LD_REG_STATUS);
    case (meet)
      MEET_ABORT, MEET_ABORT_IGNORED: ctrl_data = 32'h0000_0302;
      MEET_ABORT_AFTER: ctrl_data = 32'h0000_0302;
      MEET_ARM, MEET_ARM_IGNORED: ctrl_data = 32'h0000_0301;
      MEET_SOFT_RESET_CMD, MEET_SOFT_RESET_PULSE: ctrl_data = 32'h0000_0304;
      default: ctrl_data = 32'h0000_0300;
    endcase
    // The command pulse is out on the clock after the write completes (2 clocks after its
    // setup phase starts), the soft-reset pulse and the stand-in's response one clock later.
    delay = (meet == MEET_ABORT_AFTER || meet == MEET_SOFT_RESET_PULSE) ? 3 : 2;
    // result_valid on the publish clock: 1 as meas_ctrl sets it, but 0 once the stand-in has
    // acted on an ABORT or a soft reset.
    valid_in = !(meet == MEET_ABORT_AFTER || meet == MEET_SOFT_RESET_PULSE);
    counted = (meet == MEET_NONE || meet == MEET_ARM_IGNORED || meet == MEET_ABORT_IGNORED);
    fork
      apb_write(`LD_REG_CTRL, ctrl_data);
      begin
        tick(delay);
        pk_done  = 1'b1;
        pk_lag   = 9'($urandom_range(0, 292) - 146);
        pk_value = 26'($urandom);
        if (valid_in) result_valid = 1'b1;
        tick(1);
        pk_done = 1'b0;
      end
    join
    if (counted) model_result();
    tick(3);
    apb_check_read(`LD_REG_IRQ_STATUS);
    apb_check_read(`LD_REG_STATUS);
    if (m_irq_status[`LD_IRQ_RESULT] !== counted)
      fail($sformatf("bench: publish met by %s: RESULT cause expected %b", meet.name(), counted));
    if (m_overrun !== (counted && previous_unread))
      fail($sformatf(
           "bench: publish met by %s: overrun expected %b", meet.name(), counted && previous_unread
           ));
    // The next publish, shown valid: an overrun exactly when a result is still unread.
    apb_write(`LD_REG_STATUS, 32'h0004_0000);
    random_result();
    apb_check_read(`LD_REG_STATUS);
    apb_check_read(`LD_REG_IRQ_STATUS);
    apb_check_read(`LD_REG_RESULT_LAG);
    apb_write(`LD_REG_STATUS, 32'h0004_0000);
    apb_write(`LD_REG_IRQ_STATUS, 32'h0000_000F);
  endtask

  task automatic check_result_events();
    apb_write(`LD_REG_IRQ_ENABLE, 32'(1 << `LD_IRQ_RESULT));
    for (int meet = 0; meet < MEET_KINDS; meet++)
      for (int unread = 0; unread < 2; unread++) publish_met(meet_e'(meet), 1'(unread));
    if (armed) command(32'h0000_0302);
    apb_write(`LD_REG_IRQ_ENABLE, 32'd0);
    check_all_registers();
  endtask

  // Random accesses and events against the model.
  task automatic random_mix(input int count);
    logic [31:0] rdata;
    for (int i = 0; i < count; i++) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 30) apb_check_read(12'($urandom_range(0, `LD_REG_CORR_DATA / 4) * 4));
      else if (pick < 50) begin
        logic [11:0] addr;
        logic [31:0] data;
        addr = 12'($urandom_range(0, `LD_REG_CORR_DATA / 4) * 4);
        data = ($urandom_range(0, 1) == 0) ? $urandom : $urandom & 32'h0000_0FFF;
        if (addr == `LD_REG_CTRL) begin
          // Commands are rare, and SOFT_RESET rarer, so that measurements run.
          if ($urandom_range(0, 3) != 0) data = data & ~32'h0000_000F;
          if ($urandom_range(0, 3) != 0) data = data & ~32'h0000_0004;
          if (armed && m_triggered && ctrl_command(data, 4'hF) == CMD_ARM)
            data[`LD_CTRL_ARM] = 1'b0;
          if (m_result_unread && ctrl_command(data, 4'hF) == CMD_SOFT_RESET)
            apb_check_read(`LD_REG_RESULT_LAG);
          command(data, ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF);
        end else apb_write(addr, data, ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF);
      end else if (pick < 55) apb_read(12'($urandom), rdata);
      else if (pick < 58) apb_write(12'($urandom), $urandom, 4'($urandom));
      else if (pick < 75) random_sample();
      else if (pick < 80) random_result();
      else if (pick < 83) record_done();
      else if (pick < 86) begin
        rec_valid = $urandom_range(0, 1);
        result_valid = $urandom_range(0, 1);
        pk_oor = $urandom_range(0, 1);
        primed = $urandom_range(0, 1);
        tick(2);
      end else if (pick < 89) begin
        base0 = 16'($urandom);
        base1 = 16'($urandom);
        tick(2);
      end else if (pick < 92) begin
        if (armed) set_state(2'($urandom_range(1, 3)));
      end else if (pick < 96) apb_write(`LD_REG_IRQ_STATUS, $urandom, 4'($urandom));
      else apb_write(`LD_REG_STATUS, $urandom, 4'($urandom));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  initial begin
    foreach (buf_mem[i]) buf_mem[i] = 16'($urandom);
    foreach (corr_mem[i]) corr_mem[i] = 26'($urandom);
    foreach (wait_hist[i]) wait_hist[i] = 0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 12'd0;
    s_apb_pwdata = 32'd0;
    s_apb_pstrb = 4'd0;
    s_apb_pprot = 3'd0;
    s_x0 = 8'd0;
    s_x1 = 8'd0;
    s_err = 2'd0;
    s_trig = 1'b0;
    s_first = 2'd0;
    hard_reset();
    check_reset_values("after reset");
    check_rw_fields();
    check_refused_addresses();
    check_commands();
    check_locked_while_armed();
    check_status();
    check_interrupts();
    check_overrun();
    check_readback();
    check_soft_reset();
    check_command_status();
    check_abort_rules();
    check_locked_back_to_back();
    check_result_events();
    random_mix(RANDOM_OPS);
    // Hard reset in operation: every register back to its reset value.
    hard_reset();
    check_reset_values("after a hard reset in operation");
    random_mix(RANDOM_OPS / 4);
    tick(10);
    $display(
        "apb_regs_unit: %0d readback fetches, wait states %0d..%0d (1/2/3: %0d/%0d/%0d), %0d refused accesses",
        fetch_count, wait_min, wait_max, wait_hist[1], wait_hist[2], wait_hist[3], refused_count);
    if (wait_hist[1] == 0 || wait_hist[3] == 0) fail("cover: fetches with 1 and 3 wait states");
    if (error_count == 0) $display("PASS apb_regs_unit");
    else $display("FAIL apb_regs_unit: %0d errors", error_count);
    $finish;
  end

endmodule
