// Formal harness of apb_regs: APB4 master rules and the readback fetch latency of 1 to 3
// clocks are assumed; the slave's handshake is asserted (PSLVERR only with PREADY in an
// access phase, at most 3 wait states, PRDATA 0 on an error or a write), and a refused
// write has no effect (WINDOW, PRETRIG, HOLDOFF, THRESH, CTRL fields unchanged, no command);
// a WINDOW write is refused while armed and taken back to back with a SOFT_RESET write; a
// publish raises the RESULT cause, makes the result unread and sets RESULT_OVERRUN only when
// STATUS shows RESULT_VALID 1 on its clock.
`include "loran_delay_defs.vh"

module apb_regs_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot,
    input wire [ 1:0] state,
    input wire        armed,
    input wire        result_valid,
    input wire        soft_reset,
    input wire        rec_valid,
    input wire        rec_done,
    input wire        primed,
    input wire        s_valid,
    input wire [ 7:0] s_x0,
    input wire [ 7:0] s_x1,
    input wire [ 1:0] s_err,
    input wire        s_trig,
    input wire [ 1:0] s_first,
    input wire [15:0] base0,
    input wire [15:0] base1,
    input wire        pk_done,
    input wire [ 8:0] pk_lag,
    input wire [25:0] pk_value,
    input wire [25:0] pk_prev,
    input wire [25:0] pk_next,
    input wire        pk_oor,
    input wire        buf_rd_valid,
    input wire [ 7:0] buf_rd_x0,
    input wire [ 7:0] buf_rd_x1,
    input wire        corr_rd_valid,
    input wire [25:0] corr_rd_data
);

  localparam integer WAIT_MAX = `LD_READ_WAIT_MAX;
  // The unit's select vector has one bit per register in map order: bit = offset / 4.
  localparam integer SEL_BUF_DATA = `LD_REG_BUF_DATA / 4;
  localparam integer SEL_CORR_DATA = `LD_REG_CORR_DATA / 4;

  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        cmd_arm;
  wire        cmd_abort;
  wire        cmd_soft_reset;
  wire        cmd_sw_trig;
  wire        cfg_auto_rearm;
  wire [ 1:0] cfg_ch_en;
  wire [ 7:0] cfg_level;
  wire [ 7:0] cfg_hyst;
  wire [ 3:0] cfg_shift;
  wire [15:0] cfg_holdoff;
  wire [10:0] cfg_pretrig;
  wire [10:0] cfg_window;
  wire        buf_rd_req;
  wire [10:0] buf_rd_index;
  wire        corr_rd_req;
  wire [ 8:0] corr_rd_index;
  wire        irq;

  apb_regs dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (psel),
      .s_apb_penable (penable),
      .s_apb_pwrite  (pwrite),
      .s_apb_paddr   (paddr),
      .s_apb_pwdata  (pwdata),
      .s_apb_pstrb   (pstrb),
      .s_apb_pprot   (pprot),
      .s_apb_prdata  (prdata),
      .s_apb_pready  (pready),
      .s_apb_pslverr (pslverr),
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

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  wire        setup_phase = psel && !penable;
  wire        access_phase = psel && penable;
  wire        access_wait = access_phase && !pready;
  wire        complete = access_phase && pready;

  // ---------------------------------------------------------------------------------------
  // Environment: APB4 master. No transfer in reset; a setup phase is followed by an access
  // phase; PENABLE only continues a transfer; the transfer's controls and data hold from the
  // setup phase until it completes; after a completion PENABLE drops.
  reg         run_prev_reg;
  reg         setup_prev_reg;
  reg         wait_prev_reg;
  reg  [11:0] paddr_prev_reg;
  reg         pwrite_prev_reg;
  reg  [31:0] pwdata_prev_reg;
  reg  [ 3:0] pstrb_prev_reg;
  reg  [ 2:0] pprot_prev_reg;

  always @(posedge clk) begin
    run_prev_reg    <= rst_n;
    setup_prev_reg  <= rst_n && setup_phase;
    wait_prev_reg   <= rst_n && access_wait;
    paddr_prev_reg  <= paddr;
    pwrite_prev_reg <= pwrite;
    pwdata_prev_reg <= pwdata;
    pstrb_prev_reg  <= pstrb;
    pprot_prev_reg  <= pprot;
  end

  wire in_transfer = setup_prev_reg || wait_prev_reg;

  always @* begin
    if (!rst_n) assume (!psel);
    if (in_transfer) begin
      assume (psel && penable);
      assume (paddr == paddr_prev_reg && pwrite == pwrite_prev_reg);
      assume (pwdata == pwdata_prev_reg && pstrb == pstrb_prev_reg && pprot == pprot_prev_reg);
    end else begin
      assume (!penable);
    end
  end

  // Environment: capbuf and corr answer a fetch request once, 1 to 3 clocks later.
  reg       buf_pend_reg;
  reg [1:0] buf_age_reg;
  reg       corr_pend_reg;
  reg [1:0] corr_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_pend_reg  <= 1'b0;
      buf_age_reg   <= 2'd0;
      corr_pend_reg <= 1'b0;
      corr_age_reg  <= 2'd0;
    end else begin
      if (buf_rd_req) begin
        buf_pend_reg <= 1'b1;
        buf_age_reg  <= 2'd1;
      end else if (buf_rd_valid) begin
        buf_pend_reg <= 1'b0;
      end else if (buf_pend_reg) begin
        buf_age_reg <= buf_age_reg + 1'b1;
      end
      if (corr_rd_req) begin
        corr_pend_reg <= 1'b1;
        corr_age_reg  <= 2'd1;
      end else if (corr_rd_valid) begin
        corr_pend_reg <= 1'b0;
      end else if (corr_pend_reg) begin
        corr_age_reg <= corr_age_reg + 1'b1;
      end
    end
  end

  // Environment: meas_ctrl answers a soft-reset command on the next clock with its one-clock
  // soft_reset pulse and IDLE, so armed is low then; the pulse comes at no other time.
  reg cmd_soft_reset_prev_reg;
  always @(posedge clk) cmd_soft_reset_prev_reg <= rst_n && cmd_soft_reset;

  // meas_ctrl takes an ARM command in IDLE and an ABORT while armed on the clock of the
  // command, and any soft reset: from the next clock it is armed, or idle, with result_valid
  // 0.
  reg cmd_arm_prev_reg;
  reg cmd_abort_prev_reg;
  reg armed_prev_reg;

  always @(posedge clk) begin
    cmd_arm_prev_reg   <= rst_n && cmd_arm;
    cmd_abort_prev_reg <= rst_n && cmd_abort;
    armed_prev_reg     <= armed;
  end

  always @* begin
    if (!init_reg) assume (soft_reset == cmd_soft_reset_prev_reg);
    if (cmd_soft_reset_prev_reg) assume (!armed && !result_valid);
    if (cmd_arm_prev_reg && !armed_prev_reg) assume (armed && !result_valid);
    if (cmd_abort_prev_reg && armed_prev_reg) assume (!armed && !result_valid);
  end

  always @* begin
    if (buf_rd_valid) assume (buf_pend_reg);
    if (buf_pend_reg && buf_age_reg == 2'd3) assume (buf_rd_valid);
    if (corr_rd_valid) assume (corr_pend_reg);
    if (corr_pend_reg && corr_age_reg == 2'd3) assume (corr_rd_valid);
  end

  // ---------------------------------------------------------------------------------------
  // Observers: wait states of the current access; the completed transfer of the previous
  // clock; configuration of the previous clock; whether the transfer's setup saw "armed".
  reg  [ 2:0] waits_reg;
  reg         done_prev_reg;
  reg         done_ok_prev_reg;
  reg         done_write_prev_reg;
  reg  [11:0] done_addr_prev_reg;
  reg         armed_setup_reg;
  reg         soft_reset_setup_reg;
  reg  [10:0] window_prev_reg;
  reg  [10:0] pretrig_prev_reg;
  reg  [15:0] holdoff_prev_reg;
  reg  [19:0] thresh_prev_reg;
  reg  [ 2:0] ctrl_prev_reg;
  reg  [31:0] window_merged_reg;

  wire [31:0] lane_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] window_merged = (pwdata & lane_mask) | ({21'd0, cfg_window} & ~lane_mask);
  wire [19:0] thresh_now = {cfg_shift, cfg_hyst, cfg_level};
  wire [ 2:0] ctrl_now = {cfg_ch_en, cfg_auto_rearm};

  always @(posedge clk) begin
    if (!rst_n) begin
      waits_reg     <= 3'd0;
      done_prev_reg <= 1'b0;
    end else begin
      waits_reg     <= access_wait ? waits_reg + 1'b1 : 3'd0;
      done_prev_reg <= complete;
    end
    done_ok_prev_reg    <= complete && !pslverr;
    done_write_prev_reg <= pwrite;
    done_addr_prev_reg  <= paddr;
    if (setup_phase) begin
      // An ABORT that meets a running measurement, or a SOFT_RESET, ends "armed" from the
      // clock after its write, the clock its command pulse is out.
      armed_setup_reg      <= armed && !cmd_abort && !cmd_soft_reset;
      soft_reset_setup_reg <= cmd_soft_reset;
      window_merged_reg    <= window_merged;
    end
    window_prev_reg  <= cfg_window;
    pretrig_prev_reg <= cfg_pretrig;
    holdoff_prev_reg <= cfg_holdoff;
    thresh_prev_reg  <= thresh_now;
    ctrl_prev_reg    <= ctrl_now;
  end

  wire        good_write_prev = done_prev_reg && done_ok_prev_reg && done_write_prev_reg;
  wire        unmapped = (paddr[1:0] != 2'b00) || (paddr > `LD_REG_CORR_DATA);
  wire        window_legal = (window_merged_reg != 32'd0) && (window_merged_reg <= `LD_WINDOW_MAX);

  // Result events. STATUS shows RESULT_VALID 0 from the clock after an ARM write that
  // meas_ctrl takes, an ABORT write that meets a running measurement, or a SOFT_RESET write,
  // completes. A publish is a new result only when STATUS shows RESULT_VALID 1 on its clock:
  // it raises the RESULT cause, makes the result unread, and sets RESULT_OVERRUN when the
  // previous one is unread and not read on that clock. A completed RESULT_LAG read reads the
  // result, a soft reset clears the unread state, a W1C write clears a flag unless its cause
  // comes on its clock.
  wire [31:0] set_bits = pwdata & lane_mask;
  wire        accepted = complete && !pslverr;
  wire        ctrl_done = accepted && pwrite && paddr == `LD_REG_CTRL;
  reg         arm_written_reg;
  reg         abort_written_reg;
  reg         soft_reset_written_reg;

  always @(posedge clk) begin
    arm_written_reg <= rst_n && ctrl_done && set_bits[`LD_CTRL_ARM] &&
        !set_bits[`LD_CTRL_ABORT] && !set_bits[`LD_CTRL_SOFT_RESET];
    abort_written_reg <= rst_n && ctrl_done && set_bits[`LD_CTRL_ABORT] &&
        !set_bits[`LD_CTRL_SOFT_RESET];
    soft_reset_written_reg <= rst_n && ctrl_done && set_bits[`LD_CTRL_SOFT_RESET];
  end

  wire result_shown = result_valid && !(arm_written_reg && !armed) &&
      !(abort_written_reg && armed) && !soft_reset_written_reg;
  wire result_new = pk_done && result_shown;
  wire result_lag_read = accepted && !pwrite && paddr == `LD_REG_RESULT_LAG;
  wire overrun_write = accepted && pwrite && paddr == `LD_REG_STATUS &&
      set_bits[`LD_STATUS_RESULT_OVERRUN];
  wire irq_result_write = accepted && pwrite && paddr == `LD_REG_IRQ_STATUS &&
      set_bits[`LD_IRQ_RESULT];
  reg unread_reg;
  reg overrun_reg;
  reg irq_result_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unread_reg     <= 1'b0;
      overrun_reg    <= 1'b0;
      irq_result_reg <= 1'b0;
    end else begin
      unread_reg <= soft_reset ? 1'b0 : result_new ? 1'b1 : result_lag_read ? 1'b0 : unread_reg;
      overrun_reg <= (result_new && unread_reg && !result_lag_read) ||
          (overrun_reg && !overrun_write);
      irq_result_reg <= result_new || (irq_result_reg && !irq_result_write);
    end
  end

  a_result_irq :
  assert property (@(posedge clk) init_reg || dut.irq_status_reg[`LD_IRQ_RESULT] == irq_result_reg);
  a_result_unread :
  assert property (@(posedge clk) init_reg || dut.result_unread_reg == unread_reg);
  a_result_overrun :
  assert property (@(posedge clk) init_reg || dut.result_overrun_reg == overrun_reg);

  // A WINDOW write back to back with a SOFT_RESET write (its setup phase on the clock after
  // the SOFT_RESET write completes) meets nothing armed: a legal value is taken.
  a_window_open :
  assert property (@(posedge clk) init_reg || !(complete && pwrite && paddr == `LD_REG_WINDOW &&
                   soft_reset_setup_reg && window_legal) || !pslverr);

  always @* begin
    if (!init_reg) begin
      // Handshake: PSLVERR only with PREADY in an access phase; PREADY low only while an
      // access waits; at most WAIT_MAX wait states; PRDATA 0 on an error or a write.
      a_slverr_access : assert (!pslverr || complete);
      a_pready_access : assert (pready || access_phase || !run_prev_reg);
      a_wait_bound : assert (!(access_wait && waits_reg == WAIT_MAX));
      a_error_zero : assert (!(complete && (pslverr || pwrite)) || prdata == 32'd0);
      // Error rules: an unmapped or unaligned address, and a WINDOW write while armed or
      // with a merged value outside 1..1024, are refused.
      a_unmapped : assert (!(complete && unmapped) || pslverr);
      a_window_armed :
      assert (!(complete && pwrite && paddr == `LD_REG_WINDOW && armed_setup_reg) || pslverr);
      a_window_value :
      assert (!(complete && pwrite && paddr == `LD_REG_WINDOW &&
              (window_merged_reg == 32'd0 ||
              window_merged_reg > `LD_WINDOW_MAX)) || pslverr);
      // A register changes only the clock after an accepted write to it; a refused write
      // changes nothing and issues no command.
      a_window_kept :
      assert (cfg_window == window_prev_reg || !run_prev_reg ||
              (good_write_prev && done_addr_prev_reg == `LD_REG_WINDOW));
      a_pretrig_kept :
      assert (cfg_pretrig == pretrig_prev_reg || !run_prev_reg ||
              (good_write_prev && done_addr_prev_reg == `LD_REG_PRETRIG));
      a_holdoff_kept :
      assert (cfg_holdoff == holdoff_prev_reg || !run_prev_reg ||
              (good_write_prev && done_addr_prev_reg == `LD_REG_HOLDOFF));
      a_thresh_kept :
      assert (thresh_now == thresh_prev_reg || !run_prev_reg ||
              (good_write_prev && done_addr_prev_reg == `LD_REG_THRESH));
      a_ctrl_kept :
      assert (ctrl_now == ctrl_prev_reg || !run_prev_reg ||
              (good_write_prev && done_addr_prev_reg == `LD_REG_CTRL));
      a_cmd_only_ctrl :
      assert (!(cmd_arm || cmd_abort || cmd_soft_reset || cmd_sw_trig) ||
              (good_write_prev && done_addr_prev_reg == `LD_REG_CTRL));
      // Fetches: one at a time, only from the setup phase of a BUF_DATA or CORR_DATA read.
      a_fetch_setup : assert (!(buf_rd_req || corr_rd_req) || (setup_phase && !pwrite));
      a_fetch_one : assert (!(buf_rd_req && corr_rd_req));
      a_fetch_idle : assert (!(buf_rd_req || corr_rd_req) || !(buf_pend_reg || corr_pend_reg));
      // Lemmas for induction: the slave's transfer state against the bus.
      l_decode : assert (!in_transfer || (dut.sel_reg == dut.hit && dut.write_reg == pwrite));
      l_first : assert (!setup_prev_reg || (pslverr == !dut.accept_reg));
      l_wait : assert (!wait_prev_reg || (dut.accept_reg && !pslverr));
      l_slverr : assert (!pslverr || setup_prev_reg);
      l_ready :
      assert (pready || (in_transfer && !pwrite && dut.accept_reg &&
              ((buf_pend_reg && dut.sel_reg[SEL_BUF_DATA]) ||
              (corr_pend_reg && dut.sel_reg[SEL_CORR_DATA]))));
      l_pend :
      assert (!(buf_pend_reg || corr_pend_reg) ||
              (!pready && !(buf_pend_reg && corr_pend_reg) &&
              (buf_pend_reg ? buf_age_reg : corr_age_reg) == waits_reg + 1'b1));
      l_waits : assert (waits_reg <= WAIT_MAX && (waits_reg == 3'd0 || wait_prev_reg));
      l_prdata : assert (prdata == 32'd0 || (in_transfer && !pwrite && dut.accept_reg));
      l_soft_reset_pending :
      assert (dut.soft_reset_pending_reg == (cmd_soft_reset || cmd_soft_reset_prev_reg));
      l_arm_pending :
      assert (dut.arm_pending_reg == (cmd_arm || (cmd_arm_prev_reg && !armed_prev_reg)));
      l_commands :
      assert ({cmd_arm, cmd_abort, cmd_soft_reset} ==
              {arm_written_reg, abort_written_reg, soft_reset_written_reg});
    end
  end

endmodule
