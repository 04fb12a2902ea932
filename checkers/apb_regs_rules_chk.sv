// Register-rule checker of apb_regs: refused accesses (unmapped, unaligned, read-only, locked
// while armed, bad values, readback not allowed) and no effect of a refused write; every
// configuration register and command changes only by an accepted write, to the merged value;
// a publish is a new result (RESULT cause, unread, overrun) only when STATUS shows it valid.
`include "loran_delay_defs.vh"

module apb_regs_rules_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        armed,
    input logic        rec_valid,
    input logic        result_valid,
    input logic        cmd_arm,
    input logic        cmd_abort,
    input logic        cmd_soft_reset,
    input logic        cmd_sw_trig,
    input logic        cfg_auto_rearm,
    input logic [ 1:0] cfg_ch_en,
    input logic [ 7:0] cfg_level,
    input logic [ 7:0] cfg_hyst,
    input logic [ 3:0] cfg_shift,
    input logic [15:0] cfg_holdoff,
    input logic [10:0] cfg_pretrig,
    input logic [10:0] cfg_window,
    input logic [10:0] buf_index,
    input logic [ 8:0] corr_index,
    input logic        soft_reset,
    input logic        pk_done,
    // internal: the interrupt enable register, the RESULT bit of the interrupt status, the
    // unread state of the result and the RESULT_OVERRUN flag
    input logic [ 3:0] irq_enable,
    input logic        irq_result,
    input logic        result_unread,
    input logic        result_overrun
);

  localparam logic [11:0] LAST_OFFSET = `LD_REG_CORR_DATA;
  // Reset values of the register map: CTRL.CH_EN 11, THRESH LEVEL 32, HYST 8, SHIFT 4,
  // PRETRIG 256, WINDOW 1024; HOLDOFF, IRQ_ENABLE and the readback indices 0.
  localparam logic [1:0] CH_EN_RESET = 2'b11;
  localparam logic [19:0] THRESH_RESET = {4'd4, 8'd8, 8'd32};
  localparam logic [10:0] PRETRIG_RESET = 11'd256;
  localparam logic [10:0] WINDOW_RESET = 11'd1024;

  wire setup_phase = psel && !penable;
  wire complete = psel && penable && pready;
  wire accepted = complete && !pslverr;
  wire unmapped = (paddr[1:0] != 2'b00) || (paddr > LAST_OFFSET);
  wire read_only = (paddr == `LD_REG_ID) ||
      (paddr >= `LD_REG_RESULT_LAG && paddr <= `LD_REG_LIVE) ||
      (paddr == `LD_REG_BUF_DATA) || (paddr == `LD_REG_CORR_DATA);
  wire locked = (paddr == `LD_REG_THRESH) || (paddr == `LD_REG_HOLDOFF) ||
      (paddr == `LD_REG_PRETRIG) || (paddr == `LD_REG_WINDOW);
  wire fetched = (paddr == `LD_REG_BUF_DATA) || (paddr == `LD_REG_CORR_DATA);

  // Write values after the byte-lane merge with the register's current value.
  wire [31:0] lanes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] set_bits = pwdata & lanes;
  wire [31:0] ctrl_word = {22'd0, cfg_ch_en, 3'd0, cfg_auto_rearm, 4'd0};
  wire [31:0] thresh_word = {12'd0, cfg_shift, cfg_hyst, cfg_level};
  wire [31:0] ctrl_merged = set_bits | (ctrl_word & ~lanes);
  wire [31:0] thresh_merged = set_bits | (thresh_word & ~lanes);
  wire [31:0] holdoff_merged = set_bits | ({16'd0, cfg_holdoff} & ~lanes);
  wire [31:0] pretrig_merged = set_bits | ({21'd0, cfg_pretrig} & ~lanes);
  wire [31:0] window_merged = set_bits | ({21'd0, cfg_window} & ~lanes);
  wire [31:0] irq_enable_merged = set_bits | ({28'd0, irq_enable} & ~lanes);
  wire [31:0] buf_index_merged = set_bits | ({21'd0, buf_index} & ~lanes);
  wire [31:0] corr_index_merged = set_bits | ({23'd0, corr_index} & ~lanes);

  wire [7:0] merged_level = thresh_merged[`LD_THRESH_LEVEL_MSB:`LD_THRESH_LEVEL_LSB];
  wire [7:0] merged_hyst = thresh_merged[`LD_THRESH_HYST_MSB:`LD_THRESH_HYST_LSB];
  wire value_bad = ((paddr == `LD_REG_THRESH) && (merged_level == 8'd0 ||
      merged_hyst >= merged_level)) ||
      ((paddr == `LD_REG_WINDOW) && (window_merged == 32'd0 ||
      window_merged > `LD_WINDOW_MAX)) ||
      ((paddr == `LD_REG_PRETRIG) && (pretrig_merged >= `LD_BUF_DEPTH)) ||
      ((paddr == `LD_REG_BUF_INDEX) && (buf_index_merged >= `LD_BUF_DEPTH)) ||
      ((paddr == `LD_REG_CORR_INDEX) && (corr_index_merged >= `LD_NUM_LAGS));

  // Of several command bits in one write only the first of SOFT_RESET, ABORT, ARM, SW_TRIG
  // acts; the vector is {soft reset, abort, arm, sw trig}.
  wire [3:0] ctrl_command = set_bits[`LD_CTRL_SOFT_RESET] ? 4'b1000 :
      set_bits[`LD_CTRL_ABORT] ? 4'b0100 : set_bits[`LD_CTRL_ARM] ? 4'b0010 :
      set_bits[`LD_CTRL_SW_TRIG] ? 4'b0001 : 4'b0000;
  wire ctrl_write_ok = accepted && pwrite && (paddr == `LD_REG_CTRL);

  // Observers. "Armed" for the register rules is STATUS.ARMED: it starts on the clock after
  // an ARM write completes and ends on the clock after an ABORT write that meets a running
  // measurement, or a SOFT_RESET write, completes; readback is refused from then on too.
  // rst_n_prev is rst_n of the previous edge: a compare with the previous clock's value is in
  // operation only when it is high (a hard reset may be one clock long).
  logic rst_n_prev;
  logic write_ok_reg;
  logic read_ok_reg;
  logic [11:0] done_addr_reg;
  logic [3:0] command_reg;
  logic arm_written_reg;
  logic abort_written_reg;
  logic soft_reset_written_reg;
  logic locked_setup_reg;
  logic rec_valid_setup_reg;
  logic result_valid_setup_reg;
  logic soft_reset_setup_reg;
  logic [31:0] merged_reg;

  // STATUS.ARMED as the setup phase of an access sees it.
  wire armed_shown = ((armed && !abort_written_reg) || arm_written_reg) && !soft_reset_written_reg;

  always_ff @(posedge clk) rst_n_prev <= rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ok_reg           <= 1'b0;
      read_ok_reg            <= 1'b0;
      command_reg            <= 4'b0000;
      arm_written_reg        <= 1'b0;
      abort_written_reg      <= 1'b0;
      soft_reset_written_reg <= 1'b0;
    end else begin
      write_ok_reg           <= accepted && pwrite;
      read_ok_reg            <= accepted && !pwrite;
      command_reg            <= ctrl_write_ok ? ctrl_command : 4'b0000;
      arm_written_reg        <= ctrl_write_ok && ctrl_command == 4'b0010;
      abort_written_reg      <= ctrl_write_ok && ctrl_command == 4'b0100;
      soft_reset_written_reg <= ctrl_write_ok && ctrl_command == 4'b1000;
    end
    done_addr_reg <= paddr;
    case (paddr)
      `LD_REG_CTRL:       merged_reg <= ctrl_merged;
      `LD_REG_THRESH:     merged_reg <= thresh_merged;
      `LD_REG_HOLDOFF:    merged_reg <= holdoff_merged;
      `LD_REG_PRETRIG:    merged_reg <= pretrig_merged;
      `LD_REG_WINDOW:     merged_reg <= window_merged;
      `LD_REG_IRQ_ENABLE: merged_reg <= irq_enable_merged;
      `LD_REG_BUF_INDEX:  merged_reg <= buf_index_merged;
      default:            merged_reg <= corr_index_merged;
    endcase
    if (setup_phase) begin
      locked_setup_reg       <= armed_shown;
      rec_valid_setup_reg    <= rec_valid && !(armed && abort_written_reg);
      result_valid_setup_reg <= result_valid && !(armed && abort_written_reg);
      soft_reset_setup_reg   <= soft_reset_written_reg;
    end
  end

  // Result events. STATUS shows RESULT_VALID 0 from the clock after an ARM write that the
  // measurement control takes (nothing armed on that clock), an ABORT write that meets a
  // running measurement, or a SOFT_RESET write, completes; result_valid is 0 from the clock
  // after. A publish (pk_done) is a new result only when STATUS shows RESULT_VALID 1 on its
  // clock: it raises the RESULT cause, makes the result unread and sets RESULT_OVERRUN when
  // the previous one is unread and not read on that clock. A publish met by a command taken
  // since its window ended changes none of them. A completed RESULT_LAG read reads the
  // result, a soft reset clears the unread state, a W1C write clears a flag unless its cause
  // comes on the same clock.
  wire result_shown = result_valid && !(arm_written_reg && !armed) &&
      !(abort_written_reg && armed) && !soft_reset_written_reg;
  wire result_new = pk_done && result_shown;
  wire result_lag_read = accepted && !pwrite && paddr == `LD_REG_RESULT_LAG;
  wire overrun_write = accepted && pwrite && paddr == `LD_REG_STATUS &&
      set_bits[`LD_STATUS_RESULT_OVERRUN];
  wire irq_result_write = accepted && pwrite && paddr == `LD_REG_IRQ_STATUS &&
      set_bits[`LD_IRQ_RESULT];
  logic events_known_reg;
  logic unread_model_reg;
  logic overrun_model_reg;
  logic irq_result_model_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_known_reg     <= 1'b1;
      unread_model_reg     <= 1'b0;
      overrun_model_reg    <= 1'b0;
      irq_result_model_reg <= 1'b0;
    end else begin
      unread_model_reg <= soft_reset ? 1'b0 : result_new ? 1'b1 : result_lag_read ? 1'b0 :
          unread_model_reg;
      overrun_model_reg <= (result_new && unread_model_reg && !result_lag_read) ||
          (overrun_model_reg && !overrun_write);
      irq_result_model_reg <= result_new || (irq_result_model_reg && !irq_result_write);
    end
  end

  function automatic logic wrote(input logic [11:0] offset);
    return write_ok_reg && done_addr_reg == offset;
  endfunction

  // Refused accesses
  property p_unmapped_refused;
    @(posedge clk) disable iff (!rst_n) (complete && unmapped) |-> pslverr;
  endproperty
  a_unmapped_refused :
  assert property (p_unmapped_refused)
  else $error("apb_regs: unmapped or unaligned address 0x%03h not refused", paddr);

  property p_read_only_refused;
    @(posedge clk) disable iff (!rst_n) (complete && pwrite && read_only) |-> pslverr;
  endproperty
  a_read_only_refused :
  assert property (p_read_only_refused)
  else $error("apb_regs: write to read-only 0x%03h not refused", paddr);

  property p_locked_refused;
    @(posedge clk) disable iff (!rst_n) (complete && pwrite && locked && locked_setup_reg) |->
      pslverr;
  endproperty
  a_locked_refused :
  assert property (p_locked_refused)
  else $error("apb_regs: write to locked 0x%03h while armed not refused", paddr);

  // The other side of the lock: with nothing armed at its setup phase (back to back with a
  // SOFT_RESET write or an ABORT that meets a measurement included) a legal value is taken.
  property p_locked_open;
    @(posedge clk) disable iff (!rst_n) (complete && pwrite && locked && !value_bad &&
      !locked_setup_reg) |-> !pslverr;
  endproperty
  a_locked_open :
  assert property (p_locked_open)
  else $error("apb_regs: legal write to 0x%03h refused with nothing armed", paddr);

  property p_value_refused;
    @(posedge clk) disable iff (!rst_n) (complete && pwrite && value_bad) |-> pslverr;
  endproperty
  a_value_refused :
  assert property (p_value_refused)
  else
    $error("apb_regs: illegal value %h (strobes %b) to 0x%03h not refused", pwdata, pstrb, paddr);

  property p_buf_read_refused;
    @(posedge clk) disable iff (!rst_n) (complete && !pwrite && paddr == `LD_REG_BUF_DATA &&
      (locked_setup_reg || !rec_valid_setup_reg || soft_reset_setup_reg)) |-> pslverr;
  endproperty
  a_buf_read_refused :
  assert property (p_buf_read_refused)
  else $error("apb_regs: BUF_DATA read while armed or with no record not refused");

  property p_corr_read_refused;
    @(posedge clk) disable iff (!rst_n) (complete && !pwrite && paddr == `LD_REG_CORR_DATA &&
      (locked_setup_reg || !result_valid_setup_reg || soft_reset_setup_reg)) |-> pslverr;
  endproperty
  a_corr_read_refused :
  assert property (p_corr_read_refused)
  else $error("apb_regs: CORR_DATA read while armed or with no result not refused");

  // Accesses that no rule refuses: reads of plain registers, writes to registers that are
  // never locked, with a legal value.
  property p_plain_access_accepted;
    @(posedge clk) disable iff (!rst_n) (complete && !unmapped && (pwrite ? (!read_only &&
      !locked && !value_bad) : !fetched)) |-> !pslverr;
  endproperty
  a_plain_access_accepted :
  assert property (p_plain_access_accepted)
  else $error("apb_regs: legal access to 0x%03h refused", paddr);

  // Locked registers hold while armed: a write changing one completes a clock before the
  // change, and its setup phase a clock before that.
  property p_locked_stable;
    @(posedge clk) disable iff (!rst_n) armed [* 3] |-> $stable(
        {cfg_shift, cfg_hyst, cfg_level, cfg_holdoff, cfg_pretrig, cfg_window}
    );
  endproperty
  a_locked_stable :
  assert property (p_locked_stable)
  else $error("apb_regs: THRESH, HOLDOFF, PRETRIG or WINDOW changed while armed");

  // A register changes only on the clock after an accepted write to it (the readback
  // indices also after an accepted read of their data), and takes the merged value. On the
  // first clock after a hard reset it holds its reset value instead.
  property p_reset_values;
    @(posedge clk) disable iff (!rst_n) !rst_n_prev |->
      {cfg_ch_en, cfg_auto_rearm} == {CH_EN_RESET, 1'b0} &&
      {cfg_shift, cfg_hyst, cfg_level} == THRESH_RESET && cfg_holdoff == 16'd0 &&
      cfg_pretrig == PRETRIG_RESET && cfg_window == WINDOW_RESET && irq_enable == 4'd0 &&
      buf_index == 11'd0 && corr_index == 9'd0;
  endproperty
  a_reset_values :
  assert property (p_reset_values)
  else $error("apb_regs: configuration registers not at their reset values after a hard reset");

  property p_changed_by_write(value, logic [11:0] offset);
    @(posedge clk) disable iff (!rst_n) (rst_n_prev && $changed(
        value
    )) |-> wrote(
        offset
    );
  endproperty

  a_ctrl_changed :
  assert property (p_changed_by_write({cfg_ch_en, cfg_auto_rearm}, `LD_REG_CTRL))
  else $error("apb_regs: CTRL fields changed without an accepted write");
  a_thresh_changed :
  assert property (p_changed_by_write({cfg_shift, cfg_hyst, cfg_level}, `LD_REG_THRESH))
  else $error("apb_regs: THRESH changed without an accepted write");
  a_holdoff_changed :
  assert property (p_changed_by_write(cfg_holdoff, `LD_REG_HOLDOFF))
  else $error("apb_regs: HOLDOFF changed without an accepted write");
  a_pretrig_changed :
  assert property (p_changed_by_write(cfg_pretrig, `LD_REG_PRETRIG))
  else $error("apb_regs: PRETRIG changed without an accepted write");
  a_window_changed :
  assert property (p_changed_by_write(cfg_window, `LD_REG_WINDOW))
  else $error("apb_regs: WINDOW changed without an accepted write");
  a_irq_enable_changed :
  assert property (p_changed_by_write(irq_enable, `LD_REG_IRQ_ENABLE))
  else $error("apb_regs: IRQ_ENABLE changed without an accepted write");

  property p_index_changed(value, logic [11:0] index_offset, logic [11:0] data_offset);
    @(posedge clk) disable iff (!rst_n) (rst_n_prev && $changed(
        value
    )) |-> wrote(
        index_offset
    ) || (read_ok_reg && done_addr_reg == data_offset);
  endproperty

  a_buf_index_changed :
  assert property (p_index_changed(buf_index, `LD_REG_BUF_INDEX, `LD_REG_BUF_DATA))
  else $error("apb_regs: BUF_INDEX changed without an accepted write or BUF_DATA read");
  a_corr_index_changed :
  assert property (p_index_changed(corr_index, `LD_REG_CORR_INDEX, `LD_REG_CORR_DATA))
  else $error("apb_regs: CORR_INDEX changed without an accepted write or CORR_DATA read");

  property p_write_takes_merged;
    @(posedge clk) disable iff (!rst_n) write_ok_reg |->
      (done_addr_reg != `LD_REG_CTRL ||
       {cfg_ch_en, cfg_auto_rearm} == {merged_reg[9:8], merged_reg[4]}) &&
      (done_addr_reg != `LD_REG_THRESH || {cfg_shift, cfg_hyst, cfg_level} == merged_reg[19:0]) &&
      (done_addr_reg != `LD_REG_HOLDOFF || cfg_holdoff == merged_reg[15:0]) &&
      (done_addr_reg != `LD_REG_PRETRIG || cfg_pretrig == merged_reg[10:0]) &&
      (done_addr_reg != `LD_REG_WINDOW || cfg_window == merged_reg[10:0]) &&
      (done_addr_reg != `LD_REG_IRQ_ENABLE || irq_enable == merged_reg[3:0]) &&
      (done_addr_reg != `LD_REG_BUF_INDEX || buf_index == merged_reg[10:0]) &&
      (done_addr_reg != `LD_REG_CORR_INDEX || corr_index == merged_reg[8:0]);
  endproperty
  a_write_takes_merged :
  assert property (p_write_takes_merged)
  else $error("apb_regs: accepted write to 0x%03h did not load %h", done_addr_reg, merged_reg);

  // Commands: exactly the one the accepted CTRL write asked for, on the clock after it.
  property p_commands;
    @(posedge clk) disable iff (!rst_n)
      {cmd_soft_reset, cmd_abort, cmd_arm, cmd_sw_trig} == command_reg;
  endproperty
  a_commands :
  assert property (p_commands)
  else
    $error(
        "apb_regs: commands %b, the accepted CTRL write asked for %b",
        {
          cmd_soft_reset, cmd_abort, cmd_arm, cmd_sw_trig
        },
        command_reg
    );

  // Result events against the register map's rules: the RESULT cause of IRQ_STATUS, the
  // unread state and RESULT_OVERRUN.
  property p_result_irq;
    @(posedge clk) disable iff (!rst_n) events_known_reg |-> irq_result == irq_result_model_reg;
  endproperty
  a_result_irq :
  assert property (p_result_irq)
  else $error("apb_regs: IRQ_STATUS.RESULT %b, expected %b", irq_result, irq_result_model_reg);

  property p_result_unread;
    @(posedge clk) disable iff (!rst_n) events_known_reg |-> result_unread == unread_model_reg;
  endproperty
  a_result_unread :
  assert property (p_result_unread)
  else $error("apb_regs: result unread %b, expected %b", result_unread, unread_model_reg);

  property p_result_overrun;
    @(posedge clk) disable iff (!rst_n) events_known_reg |-> result_overrun == overrun_model_reg;
  endproperty
  a_result_overrun :
  assert property (p_result_overrun)
  else $error("apb_regs: RESULT_OVERRUN %b, expected %b", result_overrun, overrun_model_reg);

  // Cover points: each refusal, a locked write back to back after ARM, after an ABORT and
  // after a SOFT_RESET that meet a measurement, a partial-lane write; a publish that is a
  // new result over an unread one, and one that STATUS does not show valid.
  c_locked_after_arm :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && pwrite && locked && pslverr && !armed);
  c_locked_after_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && pwrite && locked && !pslverr && !locked_setup_reg && $past(
      armed, 1
  ) && rst_n_prev);
  c_locked_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      complete && pwrite && locked && !pslverr && soft_reset_setup_reg && $past(
      armed, 1
  ) && rst_n_prev);
  c_value_refused :
  cover property (@(posedge clk) disable iff (!rst_n) complete && pwrite && value_bad);
  c_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) complete && unmapped);
  c_partial_write :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && pwrite && pstrb != 4'hF &&
      pstrb != 4'h0);
  c_result_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) result_new && unread_model_reg);
  c_publish_not_shown :
  cover property (@(posedge clk) disable iff (!rst_n) pk_done && !result_shown);

endmodule
