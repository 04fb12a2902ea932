// Measurement control: the IDLE / ARMED / WAIT_TRIG / ACQUIRE state machine, the arm, abort
// and soft-reset pulses to the datapath, the trigger enable and the software trigger request.
`include "loran_delay_defs.vh"

module meas_ctrl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cmd_arm,
    input  wire        cmd_abort,
    input  wire        cmd_soft_reset,
    input  wire        cmd_sw_trig,
    input  wire        cfg_auto_rearm,
    input  wire [15:0] cfg_holdoff,
    input  wire [10:0] cfg_pretrig,
    input  wire        s_valid,
    input  wire        s_trig,
    input  wire        primed,
    input  wire        win_done,
    input  wire        rec_done,
    output wire        soft_reset,
    output wire        arm,
    // The port name is the specification's; Verilator only renames it in its C++ model.
    /* verilator lint_off SYMRSVDWORD */
    output wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire        trig_enable,
    output wire        sw_trig_req,
    output wire [ 1:0] state,
    output wire        armed,
    output wire        result_valid,
    output wire        meas_done
);

  localparam [1:0] STATE_IDLE = `LD_STATE_IDLE;
  localparam [1:0] STATE_ARMED = `LD_STATE_ARMED;
  localparam [1:0] STATE_WAIT_TRIG = `LD_STATE_WAIT_TRIG;
  localparam [1:0] STATE_ACQUIRE = `LD_STATE_ACQUIRE;

  localparam [15:0] N_ARM_MAX = 16'hFFFF;

  reg  [ 1:0] state_reg;
  reg  [ 1:0] state_next;

  // Tagged samples since the arm pulse, saturating; only needed while ARMED.
  reg  [15:0] n_arm_reg;
  reg  [15:0] n_arm_next;

  // The two halves of an acquisition end in either order; each is remembered until both are.
  reg         win_seen_reg;
  reg         win_seen_next;
  reg         rec_seen_reg;
  reg         rec_seen_next;

  reg         sw_trig_req_reg;
  reg         sw_trig_req_next;
  reg         result_valid_reg;
  reg         result_valid_next;
  reg         result_publish_reg;
  reg         result_publish_next;

  // Datapath pulses, registered so that every unit sees them on the same clock.
  reg         soft_reset_reg;
  reg         arm_reg;
  reg         arm_next;
  reg         abort_reg;
  reg         abort_next;
  reg         meas_done_reg;
  reg         meas_done_next;

  wire        is_idle = (state_reg == STATE_IDLE);
  wire        is_armed = (state_reg == STATE_ARMED);
  wire        is_wait_trig = (state_reg == STATE_WAIT_TRIG);
  wire        is_acquire = (state_reg == STATE_ACQUIRE);

  wire        tagged_trigger = s_valid & s_trig;
  // The window counts as done on the clock after win_done, so that the measurement ends on
  // the clock its result is published (see result_valid below), never before it.
  wire        win_done_any = win_seen_reg | result_publish_reg;
  wire        rec_done_any = rec_seen_reg | rec_done;

  // The sample on the arm pulse's own clock is not yet captured by capbuf, so it is not
  // counted either: n_arm is the number of record pairs written since the arm.
  wire        count_sample = is_armed & s_valid & ~arm_reg & (n_arm_reg != N_ARM_MAX);
  wire        holdoff_met = (n_arm_reg >= cfg_holdoff);
  wire        pretrig_met = (n_arm_reg >= {5'd0, cfg_pretrig});
  wire        enable_ready = holdoff_met & pretrig_met & primed;

  // Commands in priority order: soft reset, then abort, then arm; each acts only in the
  // states where the table allows it.
  wire        do_soft_reset = cmd_soft_reset;
  wire        do_abort = ~do_soft_reset & cmd_abort & ~is_idle;
  wire        do_arm = ~do_soft_reset & ~cmd_abort & cmd_arm & is_idle;
  wire        do_finish = ~do_soft_reset & ~do_abort & is_acquire & win_done_any & rec_done_any;
  wire        do_rearm = do_finish & cfg_auto_rearm;

  always @* begin
    state_next = state_reg;
    arm_next = 1'b0;
    abort_next = 1'b0;
    meas_done_next = 1'b0;
    if (do_soft_reset) begin
      state_next = STATE_IDLE;
    end else if (do_abort) begin
      state_next = STATE_IDLE;
      abort_next = 1'b1;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (do_arm) begin
            state_next = STATE_ARMED;
            arm_next   = 1'b1;
          end
        end
        STATE_ARMED: begin
          if (enable_ready) state_next = STATE_WAIT_TRIG;
        end
        STATE_WAIT_TRIG: begin
          if (tagged_trigger) state_next = STATE_ACQUIRE;
        end
        default: begin
          if (do_finish) begin
            meas_done_next = 1'b1;
            if (do_rearm) begin
              state_next = STATE_ARMED;
              arm_next   = 1'b1;
            end else begin
              state_next = STATE_IDLE;
            end
          end
        end
      endcase
    end
  end

  always @* begin
    n_arm_next = n_arm_reg;
    if (arm_next) n_arm_next = 16'd0;
    else if (count_sample) n_arm_next = n_arm_reg + 16'd1;
  end

  // The done flags start clear at every arm; a done on the trigger clock itself is kept. A
  // win_done there counts from the next clock, as one in ACQUIRE does through result_publish,
  // and carries no result (the measurement was not yet in ACQUIRE).
  always @* begin
    win_seen_next = win_seen_reg;
    rec_seen_next = rec_seen_reg;
    if (state_next == STATE_IDLE || arm_next) begin
      win_seen_next = 1'b0;
      rec_seen_next = 1'b0;
    end else if (is_acquire) begin
      win_seen_next = win_done_any;
      rec_seen_next = rec_done_any;
    end else if (is_wait_trig && tagged_trigger) begin
      win_seen_next = win_done;
      rec_seen_next = rec_done;
    end
  end

  // A software trigger pends while armed until a trigger is tagged. It also clears when the
  // measurement returns to IDLE, so that it cannot fire the next, unrelated ARM; with auto
  // re-arm a request made during ACQUIRE carries over to the next measurement.
  always @* begin
    sw_trig_req_next = sw_trig_req_reg;
    if (state_next == STATE_IDLE) sw_trig_req_next = 1'b0;
    else if (cmd_sw_trig && !is_idle) sw_trig_req_next = 1'b1;
    else if (tagged_trigger) sw_trig_req_next = 1'b0;
  end

  // Cleared by an accepted ARM command (not by the automatic re-arm), ABORT and soft reset;
  // set only by the window of the running measurement. The results are published two clocks
  // after win_done (by peak; in loran_delay4, after the interpolator's ready): result_publish
  // waits out the first, so that result_valid rises on the publish clock and no status word
  // pairs it with the previous result's flags.
  always @* begin
    result_publish_next = win_done & is_acquire & ~do_soft_reset & ~do_abort;
    result_valid_next   = result_valid_reg;
    if (do_soft_reset || do_abort || do_arm) result_valid_next = 1'b0;
    else if (result_publish_reg) result_valid_next = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= STATE_IDLE;
      n_arm_reg          <= 16'd0;
      win_seen_reg       <= 1'b0;
      rec_seen_reg       <= 1'b0;
      sw_trig_req_reg    <= 1'b0;
      result_valid_reg   <= 1'b0;
      result_publish_reg <= 1'b0;
      soft_reset_reg     <= 1'b0;
      arm_reg            <= 1'b0;
      abort_reg          <= 1'b0;
      meas_done_reg      <= 1'b0;
    end else begin
      state_reg          <= state_next;
      n_arm_reg          <= n_arm_next;
      win_seen_reg       <= win_seen_next;
      rec_seen_reg       <= rec_seen_next;
      sw_trig_req_reg    <= sw_trig_req_next;
      result_valid_reg   <= result_valid_next;
      result_publish_reg <= result_publish_next;
      soft_reset_reg     <= do_soft_reset;
      arm_reg            <= arm_next;
      abort_reg          <= abort_next;
      meas_done_reg      <= meas_done_next;
    end
  end

  assign soft_reset   = soft_reset_reg;
  assign arm          = arm_reg;
  assign abort        = abort_reg;
  assign trig_enable  = is_wait_trig;
  assign sw_trig_req  = sw_trig_req_reg;
  assign state        = state_reg;
  assign armed        = ~is_idle;
  assign result_valid = result_valid_reg;
  assign meas_done    = meas_done_reg;

endmodule
