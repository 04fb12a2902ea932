// Formal harness of meas_ctrl: the count of tagged samples since the arm pulse is the
// specification's, saturating at 65535 (it never wraps, however long ARMED waits), and ARMED
// moves to WAIT_TRIG exactly when that count has reached HOLDOFF and PRETRIG with the history
// primed: never before, and on the next clock once met. result_valid rises exactly two clocks
// after a win_done in ACQUIRE with no soft reset, ABORT or ARM taken on those two clocks.
// ACQUIRE ends, with meas_done, exactly on the clock after both halves are counted: the window
// from the clock after its win_done, the record from its rec_done. Commands and the stream
// are free, but win_done never comes with a tagged sample.
`include "loran_delay_defs.vh"

module meas_ctrl_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        cmd_arm,
    input wire        cmd_abort,
    input wire        cmd_soft_reset,
    input wire        cmd_sw_trig,
    input wire        cfg_auto_rearm,
    input wire [15:0] cfg_holdoff,
    input wire [10:0] cfg_pretrig,
    input wire        s_valid,
    input wire        s_trig,
    input wire        primed,
    input wire        win_done,
    input wire        rec_done
);

  localparam [1:0] STATE_IDLE = `LD_STATE_IDLE;
  localparam [1:0] STATE_ARMED = `LD_STATE_ARMED;
  localparam [1:0] STATE_WAIT_TRIG = `LD_STATE_WAIT_TRIG;
  localparam [1:0] STATE_ACQUIRE = `LD_STATE_ACQUIRE;
  localparam [15:0] COUNT_MAX = 16'hFFFF;

  wire       soft_reset;
  wire       arm;
  wire       abort;
  wire       trig_enable;
  wire       sw_trig_req;
  wire [1:0] state;
  wire       armed;
  wire       result_valid;
  wire       meas_done;

  meas_ctrl dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_arm       (cmd_arm),
      .cmd_abort     (cmd_abort),
      .cmd_soft_reset(cmd_soft_reset),
      .cmd_sw_trig   (cmd_sw_trig),
      .cfg_auto_rearm(cfg_auto_rearm),
      .cfg_holdoff   (cfg_holdoff),
      .cfg_pretrig   (cfg_pretrig),
      .s_valid       (s_valid),
      .s_trig        (s_trig),
      .primed        (primed),
      .win_done      (win_done),
      .rec_done      (rec_done),
      .soft_reset    (soft_reset),
      .arm           (arm),
      .abort         (abort),
      .trig_enable   (trig_enable),
      .sw_trig_req   (sw_trig_req),
      .state         (state),
      .armed         (armed),
      .result_valid  (result_valid),
      .meas_done     (meas_done)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);
  // Environment: corr's win_done comes 300 clocks after the strobe of a tagged sample, and
  // the stream from trig keeps its samples at least 400 clocks apart, so win_done never shares
  // a clock with a tagged sample (the trigger clock's win_done is left to the unit bench).
  always @* assume (!(win_done && s_valid));

  // The specification's count: tagged samples after the clock of the arm pulse, saturating at
  // 65535. On the arm pulse's clock it is 0 (that clock's sample is not counted).
  reg [15:0] since_arm_reg;
  wire [15:0] since_arm = arm ? 16'd0 : since_arm_reg;
  wire enable_ready = primed && (since_arm >= cfg_holdoff) && (since_arm >= {5'd0, cfg_pretrig});

  always @(posedge clk) begin
    if (!rst_n || arm) since_arm_reg <= 16'd0;
    else if (s_valid && since_arm_reg != COUNT_MAX) since_arm_reg <= since_arm_reg + 16'd1;
  end

  // The previous clock's state, condition and commands.
  reg       past_valid_reg;
  reg [1:0] past_state_reg;
  reg       past_ready_reg;
  reg       past_stop_reg;
  reg       past_at_max_reg;

  always @(posedge clk) begin
    past_valid_reg  <= rst_n;
    past_state_reg  <= state;
    past_ready_reg  <= enable_ready;
    past_stop_reg   <= cmd_abort || cmd_soft_reset;
    past_at_max_reg <= (state == STATE_ARMED) && (dut.n_arm_reg == COUNT_MAX);
  end

  // A command that clears result_valid on this clock: a soft reset, an ABORT that meets a
  // measurement, an ARM taken in IDLE. A window result: win_done in ACQUIRE with none of them.
  wire result_cleared = cmd_soft_reset || (cmd_abort && state != STATE_IDLE) ||
      (cmd_arm && !cmd_abort && state == STATE_IDLE);
  wire window_result = win_done && (state == STATE_ACQUIRE) && !result_cleared;

  // result_valid, window results and clears of the last two clocks.
  reg prev_result_valid_reg;
  reg prev_window_result_reg;
  reg prev_kept_reg;
  reg prev2_window_result_reg;
  reg prev2_valid_reg;

  always @(posedge clk) begin
    prev_result_valid_reg   <= result_valid;
    prev_window_result_reg  <= rst_n && window_result;
    prev_kept_reg           <= rst_n && !result_cleared;
    prev2_window_result_reg <= prev_window_result_reg;
    prev2_valid_reg         <= past_valid_reg;
  end

  // The window counts as done from the clock after its win_done, the record from the clock of
  // rec_done, each from the trigger clock on; both are remembered until the measurement ends.
  // With both counted and no ABORT or soft reset taken, ACQUIRE ends.
  wire stop_taken = cmd_soft_reset || (cmd_abort && state != STATE_IDLE);
  reg  window_publish_reg;
  reg  window_seen_reg;
  reg  record_seen_reg;
  wire window_counted = window_seen_reg || window_publish_reg;
  wire record_counted = record_seen_reg || rec_done;
  wire finish_due = (state == STATE_ACQUIRE) && window_counted && record_counted && !stop_taken;
  wire acquire_held = (state == STATE_ACQUIRE) && !finish_due && !stop_taken;
  wire trigger_taken = (state == STATE_WAIT_TRIG) && s_valid && s_trig;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_publish_reg <= 1'b0;
      window_seen_reg    <= 1'b0;
      record_seen_reg    <= 1'b0;
    end else begin
      window_publish_reg <= win_done && ((state == STATE_ACQUIRE) || trigger_taken) && !stop_taken;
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

  reg prev_finish_due_reg;
  reg prev_auto_rearm_reg;
  reg prev_acquire_held_reg;

  always @(posedge clk) begin
    prev_finish_due_reg   <= rst_n && finish_due;
    prev_auto_rearm_reg   <= cfg_auto_rearm;
    prev_acquire_held_reg <= rst_n && acquire_held;
  end

  // The edge between the previous clock and this one sampled rst_n high.
  wire step = past_valid_reg;
  wire armed_to_wait = (past_state_reg == STATE_ARMED) && (state == STATE_WAIT_TRIG);
  wire result_rise = !prev_result_valid_reg && result_valid;

  // result_valid rises only two clocks after a window result with nothing cleared between,
  // and always then: the clock peak publishes the results.
  a_result_set_cause :
  assert property (@(posedge clk) init_reg || !(step && result_rise) ||
                   (prev2_valid_reg && prev2_window_result_reg && prev_kept_reg));
  a_result_set :
  assert property (@(posedge clk) init_reg || !(step && prev2_window_result_reg &&
                   prev_kept_reg) || result_valid);

  // ACQUIRE ends on the clock after both halves are counted, never before (unless ABORT or
  // soft reset), with a meas_done pulse that has no other cause.
  a_finish_idle :
  assert property (@(posedge clk) init_reg || !(step && prev_finish_due_reg &&
                   !prev_auto_rearm_reg) || (state == STATE_IDLE && meas_done));
  a_finish_rearm :
  assert property (@(posedge clk) init_reg || !(step && prev_finish_due_reg &&
                   prev_auto_rearm_reg) || (state == STATE_ARMED && arm && meas_done));
  a_acquire_held :
  assert property (@(posedge clk) init_reg || !(step && prev_acquire_held_reg) ||
                   state == STATE_ACQUIRE);
  a_meas_done_cause :
  assert property (@(posedge clk) init_reg || !(step && meas_done) || prev_finish_due_reg);

  always @* begin
    if (!init_reg) begin
      // Lemmas: the unit's completion flags against the harness's.
      l_window_publish : assert (dut.result_publish_reg == window_publish_reg);
      l_window_seen : assert (dut.win_seen_reg == window_seen_reg);
      l_record_seen : assert (dut.rec_seen_reg == record_seen_reg);
      // While ARMED the unit's count is the specification's saturating count.
      a_count : assert (state != STATE_ARMED || dut.n_arm_reg == since_arm);
      a_arm_armed : assert (!arm || state == STATE_ARMED);
    end
    if (!init_reg && step) begin
      // Saturation: a count at 65535 stays there while ARMED (no wrap to 0).
      a_saturated :
      assert (!(past_at_max_reg && state == STATE_ARMED && !arm) || dut.n_arm_reg == COUNT_MAX);
      // The trigger enable comes only once HOLDOFF, PRETRIG and priming are met ...
      a_enable_cause : assert (!armed_to_wait || past_ready_reg);
      // ... and on the next clock once they are, unless ABORT or SOFT_RESET acts.
      a_enable_prompt :
      assert (!(past_state_reg == STATE_ARMED && past_ready_reg && !past_stop_reg) ||
              state == STATE_WAIT_TRIG);
    end
  end

endmodule
