// Bound checker of ld4_regs: the refusal decision against the rules of doc/loran_delay4.rst,
// section 8.4, written from the map; STATUS.ARMED and RESULT_VALID as the commands show them;
// new results, their RESULT cause and overrun (8.5); locked registers; one command at a time.
`include "loran_delay4_defs.vh"

module ld4_regs_chk (
    input logic        clk,
    input logic        rst_n,
    // register file side of apb_reg_if
    input logic        reg_setup,
    input logic [11:0] reg_addr,
    input logic        reg_write,
    input logic [31:0] reg_wdata,
    input logic [31:0] reg_wmask,
    input logic        reg_wr_en,
    input logic        reg_rd_en,
    input logic        reg_refuse,
    // state the rules depend on
    input logic        armed,
    input logic        rec_valid,
    input logic        result_valid,
    input logic        soft_reset,
    input logic        res_done,
    // STATUS.ARMED and RESULT_VALID as a read in this setup phase returns them
    input logic        status_armed,
    input logic        status_result_valid,
    // commands and the registers the value rules merge with
    input logic        cmd_arm,
    input logic        cmd_abort,
    input logic        cmd_soft_reset,
    input logic        cmd_sw_trig,
    input logic        cfg_auto_rearm,
    input logic [ 3:0] cfg_ch_en,
    input logic [ 7:0] cfg_level,
    input logic [ 7:0] cfg_hyst,
    input logic [ 3:0] cfg_shift,
    input logic [15:0] cfg_holdoff,
    input logic [10:0] cfg_pretrig,
    input logic [10:0] cfg_window,
    input logic [10:0] buf_index,
    input logic [ 9:0] corr_index,
    input logic [ 3:0] irq_enable,
    input logic [ 3:0] irq_status,
    input logic        result_overrun,
    input logic        result_unread,
    input logic        irq
);

  localparam logic [11:0] PAIR_FIRST = `L4_REG_P1_LAG;
  localparam logic [11:0] PAIR_LAST = `L4_REG_P3_FLAGS;

  // Completion of an accepted CTRL write and the command that acts: the first of
  // SOFT_RESET, ABORT, ARM, SW_TRIG, as {soft reset, abort, arm, sw trig}.
  wire [31:0] set_bits = reg_wdata & reg_wmask;
  wire ctrl_done = reg_wr_en && reg_addr == `L4_REG_CTRL;
  wire [3:0] ctrl_command = !ctrl_done ? 4'b0000 : set_bits[`L4_CTRL_SOFT_RESET] ? 4'b1000 :
      set_bits[`L4_CTRL_ABORT] ? 4'b0100 : set_bits[`L4_CTRL_ARM] ? 4'b0010 :
      set_bits[`L4_CTRL_SW_TRIG] ? 4'b0001 : 4'b0000;

  // "Armed" from the clock after an accepted ARM write until meas_ctrl reports it; no
  // readback from the clock after an accepted SOFT_RESET write until its pulse.
  logic arm_written_reg;
  logic soft_reset_written_reg;
  logic [3:0] command_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_written_reg        <= 1'b0;
      soft_reset_written_reg <= 1'b0;
      command_reg            <= 4'b0000;
    end else begin
      arm_written_reg <= (ctrl_command == 4'b0010) || (arm_written_reg && !armed && !soft_reset);
      soft_reset_written_reg <= (ctrl_command == 4'b1000) || (soft_reset_written_reg &&
                                                              !soft_reset);
      command_reg <= ctrl_command;
    end
  end
  // "Armed" is STATUS.ARMED: from the clock after an accepted ARM write, until the clock after
  // an ABORT write that meets a running measurement, or a SOFT_RESET write, completes; either
  // one ends it one clock before meas_ctrl reports IDLE, and the readback with it. command_reg
  // holds the command of the write that completed on the clock before.
  wire  abort_taken = command_reg == 4'b0100 && armed;
  wire  armed_rule = (armed || arm_written_reg) && !abort_taken && !soft_reset_written_reg;
  wire  readback_gone = soft_reset_written_reg || abort_taken;
  // RESULT_VALID as STATUS shows it: meas_ctrl's, cleared from the clock after an ARM write
  // that meets an idle block, an ABORT that meets a measurement or a SOFT_RESET write.
  wire  arm_shown = arm_written_reg && !armed;
  wire  result_valid_rule = result_valid && !arm_shown && !readback_gone;

  // The rules, from the tables of 8.1 and 8.4.
  logic expect_refuse;
  always_comb begin
    logic        mapped;
    logic        writable;
    logic        bad_value;
    logic        read_bad;
    logic [31:0] stored;
    mapped    = 1'b1;
    writable  = 1'b0;
    bad_value = 1'b0;
    read_bad  = 1'b0;
    stored    = 32'd0;
    case (reg_addr)
      `L4_REG_CTRL: begin
        writable = 1'b1;
        stored   = {20'd0, cfg_ch_en, 3'd0, cfg_auto_rearm, 4'd0};
      end
      `L4_REG_STATUS, `L4_REG_IRQ_STATUS: writable = 1'b1;
      `L4_REG_IRQ_ENABLE: begin
        writable = 1'b1;
        stored   = {28'd0, irq_enable};
      end
      `L4_REG_THRESH: begin
        writable  = !armed_rule;
        stored    = {12'd0, cfg_shift, cfg_hyst, cfg_level};
        stored    = (stored & ~reg_wmask) | set_bits;
        bad_value = stored[7:0] == 8'd0 || stored[15:8] >= stored[7:0];
      end
      `L4_REG_HOLDOFF: writable = !armed_rule;
      `L4_REG_PRETRIG: begin
        writable  = !armed_rule;
        stored    = ({21'd0, cfg_pretrig} & ~reg_wmask) | set_bits;
        bad_value = stored >= `L4_BUF_DEPTH;
      end
      `L4_REG_WINDOW: begin
        writable  = !armed_rule;
        stored    = ({21'd0, cfg_window} & ~reg_wmask) | set_bits;
        bad_value = stored == 32'd0 || stored > `L4_WINDOW_MAX;
      end
      `L4_REG_BUF_INDEX: begin
        writable  = 1'b1;
        stored    = ({21'd0, buf_index} & ~reg_wmask) | set_bits;
        bad_value = stored >= `L4_BUF_DEPTH;
      end
      `L4_REG_CORR_INDEX: begin
        writable  = 1'b1;
        stored    = ({22'd0, corr_index} & ~reg_wmask) | set_bits;
        bad_value = stored >= `L4_CORR_INDEX_COUNT;
      end
      `L4_REG_BUF_DATA: read_bad = armed_rule || !rec_valid || readback_gone;
      `L4_REG_CORR_DATA: read_bad = armed_rule || !result_valid || readback_gone;
      `L4_REG_ID, `L4_REG_RESULT_LAG, `L4_REG_PEAK_VALUE, `L4_REG_PEAK_PREV,
          `L4_REG_PEAK_NEXT, `L4_REG_TRIG_TIME, `L4_REG_SAMPLE_COUNT, `L4_REG_LIVE,
          `L4_REG_LIVE_HI, `L4_REG_CONFIG:
      mapped = 1'b1;
      default: mapped = reg_addr >= PAIR_FIRST && reg_addr <= PAIR_LAST;
    endcase
    if (reg_addr[1:0] != 2'b00) mapped = 1'b0;
    expect_refuse = !mapped || (reg_write ? (!writable || bad_value) : read_bad);
  end

  property p_refusal_rules;
    @(posedge clk) disable iff (!rst_n) reg_setup |-> reg_refuse == expect_refuse;
  endproperty
  a_refusal_rules :
  assert property (p_refusal_rules)
  else
    $error(
        "ld4_regs: %s of 0x%03h (data %h, mask %h) refuse %b, the rules say %b",
        reg_write ? "write" : "read",
        reg_addr,
        reg_wdata,
        reg_wmask,
        reg_refuse,
        expect_refuse
    );

  // STATUS.ARMED is the "armed" of the rules on every clock.
  property p_status_armed;
    @(posedge clk) disable iff (!rst_n) status_armed == armed_rule;
  endproperty
  a_status_armed :
  assert property (p_status_armed)
  else $error("ld4_regs: STATUS.ARMED %b, the rules' armed %b", status_armed, armed_rule);

  property p_status_result_valid;
    @(posedge clk) disable iff (!rst_n) status_result_valid == result_valid_rule;
  endproperty
  a_status_result_valid :
  assert property (p_status_result_valid)
  else
    $error(
        "ld4_regs: STATUS.RESULT_VALID %b, meas_ctrl's %b after the commands shown %b",
        status_result_valid,
        result_valid,
        result_valid_rule
    );

  // Commands: exactly the one the accepted CTRL write asked for, on the clock after it.
  property p_commands;
    @(posedge clk) disable iff (!rst_n)
      {cmd_soft_reset, cmd_abort, cmd_arm, cmd_sw_trig} == command_reg;
  endproperty
  a_commands :
  assert property (p_commands)
  else $error("ld4_regs: commands not those of the accepted CTRL write");

  // Locked registers never change while armed.
  property p_locked_stable;
    @(posedge clk) disable iff (!rst_n) armed [* 2] |-> $stable(
        {cfg_shift, cfg_hyst, cfg_level, cfg_holdoff, cfg_pretrig, cfg_window}
    );
  endproperty
  a_locked_stable :
  assert property (p_locked_stable)
  else $error("ld4_regs: THRESH, HOLDOFF, PRETRIG or WINDOW changed while armed");

  // A publish is a new set only when STATUS shows RESULT_VALID on its clock: one met by an
  // ABORT, ARM or soft reset taken after ready counts for nothing. A new set is unread until
  // a lag read completes or a soft reset; a new set while one is unread sets the sticky
  // overrun bit, and nothing else does but the same clock's write cannot clear it.
  wire new_result = res_done && status_result_valid;
  wire lag_read = reg_rd_en && (reg_addr == `L4_REG_RESULT_LAG || reg_addr == `L4_REG_P1_LAG ||
                                reg_addr == `L4_REG_P2_LAG || reg_addr == `L4_REG_P3_LAG);
  logic unread_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) unread_reg <= 1'b0;
    else if (new_result) unread_reg <= 1'b1;
    else if (lag_read) unread_reg <= 1'b0;
  end
  wire overrun_event = new_result && unread_reg && !lag_read && !soft_reset;

  property p_unread;
    @(posedge clk) disable iff (!rst_n) result_unread == unread_reg;
  endproperty
  a_unread :
  assert property (p_unread)
  else $error("ld4_regs: unread state %b, the rules say %b", result_unread, unread_reg);

  property p_overrun_set;
    @(posedge clk) disable iff (!rst_n) overrun_event |=> result_overrun;
  endproperty
  a_overrun_set :
  assert property (p_overrun_set)
  else $error("ld4_regs: a result set replaced an unread one without RESULT_OVERRUN");

  property p_overrun_cause;
    @(posedge clk) disable iff (!rst_n) !result_overrun ##1 result_overrun |-> $past(
        overrun_event
    );
  endproperty
  a_overrun_cause :
  assert property (p_overrun_cause)
  else $error("ld4_regs: RESULT_OVERRUN set with no unread result replaced");

  // IRQ_STATUS.RESULT: set on the clock after a new set, and by nothing else.
  property p_result_cause_set;
    @(posedge clk) disable iff (!rst_n) new_result |=> irq_status[`L4_IRQ_RESULT];
  endproperty
  a_result_cause_set :
  assert property (p_result_cause_set)
  else $error("ld4_regs: a new result set without IRQ_STATUS.RESULT");

  property p_result_cause_only;
    @(posedge clk) disable iff (!rst_n) !irq_status[`L4_IRQ_RESULT] ##1
      irq_status[`L4_IRQ_RESULT] |-> $past(
        new_result
    );
  endproperty
  a_result_cause_only :
  assert property (p_result_cause_only)
  else $error("ld4_regs: IRQ_STATUS.RESULT set by a publish that STATUS did not show valid");

  // irq is the registered OR of the enabled causes.
  property p_irq;
    @(posedge clk) disable iff (!rst_n) ##1 irq == $past(
        |(irq_status & irq_enable)
    );
  endproperty
  a_irq :
  assert property (p_irq)
  else $error("ld4_regs: irq is not the registered OR of the enabled causes");

  // Cover points: a locked write refused back to back after ARM, accepted back to back after
  // SOFT_RESET and after an ABORT that meets a measurement (meas_ctrl still armed), an overrun,
  // a refused CORR_DATA read after a soft reset, a publish that counts for nothing although
  // meas_ctrl shows it valid (an ABORT or ARM taken on its clock).
  c_locked_after_arm :
  cover property (@(posedge clk) disable iff (!rst_n) reg_setup && reg_write && reg_refuse &&
      arm_written_reg && !armed && reg_addr == `L4_REG_WINDOW);
  c_locked_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) reg_setup && reg_write && !reg_refuse &&
      soft_reset_written_reg && armed && reg_addr == `L4_REG_WINDOW);
  c_locked_after_abort :
  cover property (@(posedge clk) disable iff (!rst_n) reg_setup && reg_write && !reg_refuse &&
      abort_taken && reg_addr == `L4_REG_WINDOW);
  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_event);
  c_corr_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) reg_setup && !reg_write && reg_refuse &&
      soft_reset_written_reg && reg_addr == `L4_REG_CORR_DATA);
  c_publish_not_shown :
  cover property (@(posedge clk) disable iff (!rst_n) res_done && result_valid &&
      !status_result_valid);

endmodule
