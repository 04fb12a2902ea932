// Bound checker of meas_ctrl: legal states and transitions of the state table, each with its
// cause, the end of ACQUIRE against its window and record, the trigger enable against a sample
// count since the arm, the armed flag against the pulses that start and end a measurement, and
// one-clock datapath pulses.
`include "loran_delay_defs.vh"

module meas_ctrl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_arm,
    input logic        cmd_abort,
    input logic        cmd_soft_reset,
    input logic        cfg_auto_rearm,
    input logic [15:0] cfg_holdoff,
    input logic [10:0] cfg_pretrig,
    input logic        s_valid,
    input logic        s_trig,
    input logic        primed,
    input logic        win_done,
    input logic        rec_done,
    input logic [15:0] n_arm,
    input logic        soft_reset,
    input logic        arm,
    input logic        abort,
    input logic        trig_enable,
    input logic        sw_trig_req,
    input logic [ 1:0] state,
    input logic        armed,
    input logic        result_valid,
    input logic        meas_done
);

  localparam logic [1:0] IDLE = `LD_STATE_IDLE;
  localparam logic [1:0] ARMED = `LD_STATE_ARMED;
  localparam logic [1:0] WAIT_TRIG = `LD_STATE_WAIT_TRIG;
  localparam logic [1:0] ACQUIRE = `LD_STATE_ACQUIRE;

  // Tagged samples since the arm pulse, saturating: the pairs capbuf writes from pointer 0.
  // The sample on the arm pulse's own clock is not one of them.
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;
  logic [15:0] since_arm_reg;
  wire [15:0] since_arm = arm ? 16'd0 : since_arm_reg;
  wire enable_ready = primed && (since_arm >= cfg_holdoff) && (since_arm >= {5'd0, cfg_pretrig});

  always_ff @(posedge clk) begin
    if (!rst_n || arm) since_arm_reg <= 16'd0;
    else if (s_valid && since_arm_reg != COUNT_MAX) since_arm_reg <= since_arm_reg + 16'd1;
  end

  // Edges with rst_n high since the last reset edge, saturating at RESET_REACH: $past(x, N)
  // reads a clock after that reset edge only while this is at least N. A property that looks
  // back past its own first clock requires it in its consequent, so that an event the reset
  // should have cleared fails instead of matching a sample from before the reset.
  localparam int RESET_REACH = 2;
  int clocks_since_reset_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) clocks_since_reset_reg <= 0;
    else if (clocks_since_reset_reg < RESET_REACH)
      clocks_since_reset_reg <= clocks_since_reset_reg + 1;
  end

  property p_state_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        state
    );
  endproperty
  a_state_known :
  assert property (p_state_known)
  else $error("meas_ctrl: state unknown");

  // Legal transitions: the one that each state may not take
  property p_armed_next;
    @(posedge clk) disable iff (!rst_n) state == ARMED |=> state != ACQUIRE;
  endproperty
  a_armed_next :
  assert property (p_armed_next)
  else $error("meas_ctrl: ARMED -> ACQUIRE");

  property p_wait_trig_next;
    @(posedge clk) disable iff (!rst_n) state == WAIT_TRIG |=> state != ARMED;
  endproperty
  a_wait_trig_next :
  assert property (p_wait_trig_next)
  else $error("meas_ctrl: WAIT_TRIG -> ARMED");

  property p_acquire_next;
    @(posedge clk) disable iff (!rst_n) state == ACQUIRE |=> state != WAIT_TRIG;
  endproperty
  a_acquire_next :
  assert property (p_acquire_next)
  else $error("meas_ctrl: ACQUIRE -> WAIT_TRIG");

  // Each transition has its cause
  property p_idle_exit;
    @(posedge clk) disable iff (!rst_n) state == IDLE ##1 state != IDLE |->
      state == ARMED && arm && $past(
        cmd_arm && !cmd_abort && !cmd_soft_reset
    );
  endproperty
  a_idle_exit :
  assert property (p_idle_exit)
  else $error("meas_ctrl: left IDLE other than by an ARM command to ARMED");

  property p_enable_cause;
    @(posedge clk) disable iff (!rst_n) state == ARMED ##1 state == WAIT_TRIG |-> $past(
        enable_ready
    ) && $past(
        n_arm == since_arm
    );
  endproperty
  a_enable_cause :
  assert property (p_enable_cause)
  else $error("meas_ctrl: trigger enabled before HOLDOFF, PRETRIG or priming");

  // While ARMED the unit's count is the one above, saturating at 65535: a HOLDOFF of 65535
  // is met however long ARMED waits for priming, and the count never wraps.
  property p_count;
    @(posedge clk) disable iff (!rst_n) state == ARMED |-> n_arm == since_arm;
  endproperty
  a_count :
  assert property (p_count)
  else $error("meas_ctrl: samples-since-ARM count differs from the saturating count");

  wire count_held = state != ARMED || arm || n_arm == COUNT_MAX;
  property p_count_saturated;
    @(posedge clk) disable iff (!rst_n) state == ARMED && !arm && n_arm == COUNT_MAX |=> count_held;
  endproperty
  a_count_saturated :
  assert property (p_count_saturated)
  else $error("meas_ctrl: samples-since-ARM count left 65535 while ARMED");

  property p_acquire_cause;
    @(posedge clk) disable iff (!rst_n) state == WAIT_TRIG ##1 state == ACQUIRE |-> $past(
        s_valid && s_trig
    );
  endproperty
  a_acquire_cause :
  assert property (p_acquire_cause)
  else $error("meas_ctrl: ACQUIRE without a tagged trigger");

  // A disjunction after a multi-clock antecedent is not evaluated by the simulator, so each
  // such consequent is a named signal.
  wire  measurement_end = soft_reset || abort || meas_done;
  logic tagged_trigger_prev_reg;
  always_ff @(posedge clk) tagged_trigger_prev_reg <= s_valid && s_trig;
  wire enable_end = tagged_trigger_prev_reg || abort || soft_reset;

  property p_idle_entry_cause;
    @(posedge clk) disable iff (!rst_n) state != IDLE ##1 state == IDLE |-> measurement_end;
  endproperty
  a_idle_entry_cause :
  assert property (p_idle_entry_cause)
  else $error("meas_ctrl: returned to IDLE without soft reset, abort or completion");

  property p_rearm_cause;
    @(posedge clk) disable iff (!rst_n) state == ACQUIRE ##1 state == ARMED |->
      arm && meas_done && $past(
        cfg_auto_rearm
    );
  endproperty
  a_rearm_cause :
  assert property (p_rearm_cause)
  else $error("meas_ctrl: re-armed without auto re-arm and completion");

  property p_soft_reset_to_idle;
    @(posedge clk) disable iff (!rst_n) cmd_soft_reset |=> state == IDLE && soft_reset;
  endproperty
  a_soft_reset_to_idle :
  assert property (p_soft_reset_to_idle)
  else $error("meas_ctrl: soft reset command did not return to IDLE with a pulse");

  property p_abort_to_idle;
    @(posedge clk) disable iff (!rst_n) cmd_abort && !cmd_soft_reset && state != IDLE |=>
      state == IDLE && abort;
  endproperty
  a_abort_to_idle :
  assert property (p_abort_to_idle)
  else $error("meas_ctrl: abort command while armed did not return to IDLE");

  // Trigger enable: rises only once HOLDOFF and PRETRIG samples are counted since the arm and
  // the history is primed, follows that condition on the next clock, and ends only with a
  // tagged trigger, an abort or a soft reset.
  property p_enable_rise;
    @(posedge clk) disable iff (!rst_n) !trig_enable ##1 trig_enable |-> $past(
        enable_ready
    );
  endproperty
  a_enable_rise :
  assert property (p_enable_rise)
  else $error("meas_ctrl: trig_enable rose before HOLDOFF, PRETRIG or priming");

  property p_enable_prompt;
    @(posedge clk) disable iff (!rst_n)
      (state == ARMED && enable_ready && !cmd_abort && !cmd_soft_reset) |=> trig_enable;
  endproperty
  a_enable_prompt :
  assert property (p_enable_prompt)
  else $error("meas_ctrl: trig_enable not raised the clock after its conditions were met");

  property p_enable_fall;
    @(posedge clk) disable iff (!rst_n) trig_enable ##1 !trig_enable |-> enable_end;
  endproperty
  a_enable_fall :
  assert property (p_enable_fall)
  else $error("meas_ctrl: trig_enable fell without a tagged trigger, abort or soft reset");

  // armed, which locks the configuration, starts only with an arm pulse and ends only with
  // an abort, a soft reset or a completed measurement.
  property p_armed_rise;
    @(posedge clk) disable iff (!rst_n) !armed ##1 armed |-> arm;
  endproperty
  a_armed_rise :
  assert property (p_armed_rise)
  else $error("meas_ctrl: armed rose without an arm pulse");

  property p_armed_fall;
    @(posedge clk) disable iff (!rst_n) armed ##1 !armed |-> measurement_end;
  endproperty
  a_armed_fall :
  assert property (p_armed_fall)
  else $error("meas_ctrl: armed fell without abort, soft reset or completion");

  property p_sw_trig_only_armed;
    @(posedge clk) disable iff (!rst_n) sw_trig_req |-> state != IDLE;
  endproperty
  a_sw_trig_only_armed :
  assert property (p_sw_trig_only_armed)
  else $error("meas_ctrl: software trigger pending in IDLE");

  // Pulses: one clock each, and each with its state
  property p_arm_pulse;
    @(posedge clk) disable iff (!rst_n) arm |-> state == ARMED ##1 !arm;
  endproperty
  a_arm_pulse :
  assert property (p_arm_pulse)
  else $error("meas_ctrl: arm pulse longer than one clock or outside ARMED");

  property p_abort_pulse;
    @(posedge clk) disable iff (!rst_n) abort |-> state == IDLE && $past(
        state != IDLE
    ) && clocks_since_reset_reg >= 1 ##1 !abort;
  endproperty
  a_abort_pulse :
  assert property (p_abort_pulse)
  else $error("meas_ctrl: abort pulse longer than one clock or not from an armed state");

  // The commands are one-clock pulses from apb_regs; soft_reset is their registered copy.
  property p_cmd_pulses;
    @(posedge clk) disable iff (!rst_n) (cmd_arm || cmd_abort || cmd_soft_reset) |=>
      !(cmd_arm || cmd_abort || cmd_soft_reset);
  endproperty
  a_cmd_pulses :
  assert property (p_cmd_pulses)
  else $error("meas_ctrl: command input longer than one clock");

  property p_soft_reset_registered;
    @(posedge clk) disable iff (!rst_n) soft_reset |-> $past(
        cmd_soft_reset
    ) && clocks_since_reset_reg >= 1 ##1 !soft_reset;
  endproperty
  a_soft_reset_registered :
  assert property (p_soft_reset_registered)
  else $error("meas_ctrl: soft_reset not a one-clock registered copy of its command");

  property p_meas_done_pulse;
    @(posedge clk) disable iff (!rst_n) meas_done |-> $past(
        state == ACQUIRE
    ) && clocks_since_reset_reg >= 1 ##1 !meas_done;
  endproperty
  a_meas_done_pulse :
  assert property (p_meas_done_pulse)
  else $error("meas_ctrl: meas_done longer than one clock or not from ACQUIRE");

  // The two halves of an acquisition, each remembered until the measurement ends. The window
  // counts as done from the clock after its win_done (in ACQUIRE, the clock its result is
  // published), the record from the clock of rec_done, each from the trigger clock on. With
  // both counted ACQUIRE ends on the next clock, to IDLE or re-armed, with a meas_done pulse;
  // before that it ends only by ABORT or soft reset.
  wire  stop_taken = cmd_soft_reset || (cmd_abort && state != IDLE);
  logic window_publish_reg;
  logic window_seen_reg;
  logic record_seen_reg;
  wire  window_counted = window_seen_reg || window_publish_reg;
  wire  record_counted = record_seen_reg || rec_done;
  wire  finish_due = state == ACQUIRE && window_counted && record_counted && !stop_taken;
  wire  acquire_held = state == ACQUIRE && !finish_due && !stop_taken;
  wire  trigger_taken = state == WAIT_TRIG && s_valid && s_trig;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_publish_reg <= 1'b0;
      window_seen_reg    <= 1'b0;
      record_seen_reg    <= 1'b0;
    end else begin
      window_publish_reg <= win_done && (state == ACQUIRE || trigger_taken) && !stop_taken;
      if (acquire_held) begin
        window_seen_reg <= window_counted;
        record_seen_reg <= record_counted;
      end else if (trigger_taken && !stop_taken) begin
        window_seen_reg <= 1'b0;
        record_seen_reg <= rec_done;
      end else begin
        window_seen_reg <= 1'b0;
        record_seen_reg <= 1'b0;
      end
    end
  end

  property p_finish_idle;
    @(posedge clk) disable iff (!rst_n) finish_due && !cfg_auto_rearm |=> state == IDLE && meas_done;
  endproperty
  a_finish_idle :
  assert property (p_finish_idle)
  else $error("meas_ctrl: window and record counted, but no end to IDLE with meas_done");

  property p_finish_rearm;
    @(posedge clk) disable iff (!rst_n) finish_due && cfg_auto_rearm |=>
      state == ARMED && arm && meas_done;
  endproperty
  a_finish_rearm :
  assert property (p_finish_rearm)
  else $error("meas_ctrl: window and record counted, but no automatic re-arm with meas_done");

  property p_acquire_held;
    @(posedge clk) disable iff (!rst_n) acquire_held |=> state == ACQUIRE;
  endproperty
  a_acquire_held :
  assert property (p_acquire_held)
  else
    $error("meas_ctrl: ACQUIRE left before its window (from the clock after win_done) and record");

  property p_meas_done_cause;
    @(posedge clk) disable iff (!rst_n) meas_done |-> $past(
        finish_due
    ) && clocks_since_reset_reg >= 1;
  endproperty
  a_meas_done_cause :
  assert property (p_meas_done_cause)
  else $error("meas_ctrl: meas_done without its window and record counted");

  // result_valid rises on the clock the results are published, two clocks after a win_done
  // in ACQUIRE, unless a soft reset, an ABORT that meets a measurement or an accepted ARM is
  // taken on the clock of win_done or on the clock between.
  wire result_cleared = cmd_soft_reset || (cmd_abort && state != IDLE) ||
      (cmd_arm && !cmd_abort && state == IDLE);
  wire window_result = win_done && state == ACQUIRE && !result_cleared;
  wire result_kept = rst_n && !result_cleared;

  property p_result_set_cause;
    @(posedge clk) disable iff (!rst_n) !result_valid ##1 result_valid |-> $past(
        window_result, 2
    ) && $past(
        !result_cleared, 1
    ) && clocks_since_reset_reg >= 2;
  endproperty
  a_result_set_cause :
  assert property (p_result_set_cause)
  else $error("meas_ctrl: result_valid set other than two clocks after win_done in ACQUIRE");

  property p_result_set;
    @(posedge clk) disable iff (!rst_n) window_result ##1 result_kept |=> result_valid;
  endproperty
  a_result_set :
  assert property (p_result_set)
  else $error("meas_ctrl: result_valid not set two clocks after win_done in ACQUIRE");

  // Cover points: every transition of the table, including the re-arm and each abort; a
  // result set, and one cleared on the clock between win_done and its publish; an end on the
  // publish clock (record first) and one on the clock after rec_done (window first).
  c_arm :
  cover property (@(posedge clk) disable iff (!rst_n) state == IDLE ##1 state == ARMED);
  c_enable :
  cover property (@(posedge clk) disable iff (!rst_n) state == ARMED ##1 state == WAIT_TRIG);
  c_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) state == WAIT_TRIG ##1 state == ACQUIRE);
  c_finish :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == ACQUIRE ##1 state == IDLE && meas_done);
  c_rearm :
  cover property (@(posedge clk) disable iff (!rst_n) state == ACQUIRE ##1 state == ARMED);
  c_abort_armed :
  cover property (@(posedge clk) disable iff (!rst_n) state == ARMED ##1 abort);
  c_abort_wait_trig :
  cover property (@(posedge clk) disable iff (!rst_n) state == WAIT_TRIG ##1 abort);
  c_abort_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) state == ACQUIRE ##1 abort);
  c_soft_reset_armed :
  cover property (@(posedge clk) disable iff (!rst_n) state != IDLE ##1 soft_reset);
  c_result_set :
  cover property (@(posedge clk) disable iff (!rst_n) window_result ##2 result_valid);
  c_result_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) window_result ##1 result_cleared);
  c_end_on_publish :
  cover property (@(posedge clk) disable iff (!rst_n)
      finish_due && window_publish_reg && record_seen_reg);
  c_end_after_record :
  cover property (@(posedge clk) disable iff (!rst_n) finish_due && window_seen_reg && rec_done);

endmodule
