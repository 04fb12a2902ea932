// Unit bench for meas_ctrl: directed sequences through every row of the state table, then
// random commands, stream and completion events, completions outside ACQUIRE too; with
// +case=holdoff_max, HOLDOFF = 65535 and the sample count saturating; with
// +case=trigger_clock, a completion on the trigger clock. Every output is compared against a
// reference model written from the specification.
`include "loran_delay_defs.vh"

module tb_meas_ctrl;

  localparam int IDLE = `LD_STATE_IDLE;
  localparam int ARMED = `LD_STATE_ARMED;
  localparam int WAIT_TRIG = `LD_STATE_WAIT_TRIG;
  localparam int ACQUIRE = `LD_STATE_ACQUIRE;
  localparam int N_ARM_MAX = 65535;
  localparam int SPACING_MIN = 400;
  localparam int CYCLE_LIMIT = 6_000_000;
  localparam int HOLDOFF_CYCLE_LIMIT = 56_000_000;
  localparam int HOLDOFF_MAX = 65535;
  localparam int PRETRIG_MAX = 2047;
  localparam int SATURATION_EXTRA = 300;  // samples counted past HOLDOFF_MAX while unprimed
  localparam int FAIL_PRINT_MAX = 20;

  typedef enum int {
    CMD_NONE,
    CMD_ARM,
    CMD_ABORT,
    CMD_SOFT_RESET,
    CMD_SW_TRIG
  } cmd_e;

  // Which condition was met last when ARMED moved to WAIT_TRIG (coverage of the orders).
  typedef enum int {
    LAST_AT_ONCE,
    LAST_HOLDOFF,
    LAST_PRETRIG,
    LAST_BOTH_COUNTS,
    LAST_PRIMED,
    LAST_KINDS
  } last_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cmd_arm = 1'b0;
  logic cmd_abort = 1'b0;
  logic cmd_soft_reset = 1'b0;
  logic cmd_sw_trig = 1'b0;
  logic cfg_auto_rearm = 1'b0;
  logic [15:0] cfg_holdoff = '0;
  logic [10:0] cfg_pretrig = '0;
  logic s_valid = 1'b0;
  logic s_trig = 1'b0;
  logic primed = 1'b0;
  logic win_done = 1'b0;
  logic rec_done = 1'b0;
  wire soft_reset;
  wire arm;
  wire abort;
  wire trig_enable;
  wire sw_trig_req;
  wire [1:0] state;
  wire armed;
  wire result_valid;
  wire meas_done;

  always #10 clk = ~clk;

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

  // ---------------------------------------------------------------------------------------
  // Reference model. Every output is a register: the inputs sampled at an edge decide the  // values shown in the cycle after it, pulses included. n_arm counts the tagged samples
  // after the clock of the arm pulse, the samples capbuf writes from its pointer 0 on; the
  // enable test uses the count held before the edge. SOFT_RESET comes before ABORT, ABORT before the
  // state table.
  class meas_ctrl_model;
    int state_now = IDLE;
    int n_arm = 0;
    bit win_seen = 1'b0;
    bit rec_seen = 1'b0;
    bit result_valid_now = 1'b0;
    bit publish_pending = 1'b0;  // a window result waiting for its publish clock
    bit trig_win_pending = 1'b0;  // a win_done on the trigger clock, counted from the next
    bit sw_req = 1'b0;
    bit arm_pulse = 1'b0;
    bit abort_pulse = 1'b0;
    bit soft_pulse = 1'b0;
    bit done_pulse = 1'b0;
    // coverage of the table rows and of the orders of completion
    int transitions[4][4];
    int abort_from[4];
    int soft_from[4];
    int ignored_arm[4];
    int ignored_abort = 0;
    int auto_rearms = 0;
    int done_win_first = 0;
    int done_rec_first = 0;
    int done_together = 0;
    int last_kind[LAST_KINDS];
    int sw_set = 0;
    int sw_set_acquire = 0;
    int sw_fired = 0;
    int sw_ignored_idle = 0;
    bit waited_for_primed = 1'b0;
    bit arm_clock = 1'b0;  // the arm pulse is showing: its clock's sample is not counted
    int stray_win[4];  // win_done seen per state outside ACQUIRE, with no command acting
    int stray_rec[4];
    function void reset();
      state_now = IDLE;
      n_arm = 0;
      win_seen = 1'b0;
      rec_seen = 1'b0;
      result_valid_now = 1'b0;
      publish_pending = 1'b0;
      trig_win_pending = 1'b0;
      sw_req = 1'b0;
      arm_pulse = 1'b0;
      abort_pulse = 1'b0;
      soft_pulse = 1'b0;
      done_pulse = 1'b0;
      arm_clock = 1'b0;
    endfunction

    function void take_arm();
      arm_pulse = 1'b1;
      waited_for_primed = 1'b0;
    endfunction

    function void step(input bit in_arm, input bit in_abort, input bit in_soft, input bit in_sw,
                       input bit in_auto, input int holdoff, input int pretrig, input bit in_valid,
                       input bit in_trig, input bit in_primed, input bit in_win, input bit in_rec);
      bit publish;
      bit trig_win;
      int next_n_arm;
      int old_state;
      old_state   = state_now;
      arm_pulse   = 1'b0;
      abort_pulse = 1'b0;
      soft_pulse  = 1'b0;
      done_pulse  = 1'b0;
      next_n_arm  = (in_valid && !arm_clock && n_arm < N_ARM_MAX) ? n_arm + 1 : n_arm;
      arm_clock   = 1'b0;
      // result_valid is set only by win_done in ACQUIRE: one elsewhere (a window that should
      // not have run) changes nothing, nor does a rec_done. SOFT_RESET, an ABORT that meets a
      // measurement and an accepted ARM clear it and drop a pending publish.
      if (!in_soft && !(in_abort && state_now != IDLE) && state_now != ACQUIRE) begin
        if (in_win) stray_win[state_now]++;
        if (in_rec) stray_rec[state_now]++;
      end
      // A win_done in ACQUIRE publishes its result two clocks later: result_valid shows from
      // the clock after the next edge, unless a command taken on that edge clears it.
      publish = publish_pending;
      publish_pending = 1'b0;
      trig_win = trig_win_pending;
      trig_win_pending = 1'b0;
      if (in_soft) begin
        soft_from[state_now]++;
        state_now = IDLE;
        soft_pulse = 1'b1;
        result_valid_now = 1'b0;
        publish = 1'b0;
        sw_req = 1'b0;
      end else if (in_abort && state_now != IDLE) begin
        abort_from[state_now]++;
        state_now = IDLE;
        abort_pulse = 1'b1;
        result_valid_now = 1'b0;
        publish = 1'b0;
        sw_req = 1'b0;
      end else begin
        if (in_abort) ignored_abort++;
        if (in_arm && state_now != IDLE) ignored_arm[state_now]++;
        case (state_now)
          IDLE: begin
            if (in_sw) sw_ignored_idle++;
            if (in_arm) begin
              state_now = ARMED;
              take_arm();
              next_n_arm = 0;
              result_valid_now = 1'b0;
              publish = 1'b0;
            end
          end
          ARMED: begin
            if (n_arm >= holdoff && n_arm >= pretrig && !in_primed) waited_for_primed = 1'b1;
            if (n_arm >= holdoff && n_arm >= pretrig && in_primed) begin
              state_now = WAIT_TRIG;
              if (waited_for_primed) last_kind[LAST_PRIMED]++;
              else if (holdoff == 0 && pretrig == 0) last_kind[LAST_AT_ONCE]++;
              else if (holdoff > pretrig) last_kind[LAST_HOLDOFF]++;
              else if (pretrig > holdoff) last_kind[LAST_PRETRIG]++;
              else last_kind[LAST_BOTH_COUNTS]++;
            end
          end
          WAIT_TRIG: begin
            if (in_valid && in_trig) begin
              state_now = ACQUIRE;
              if (sw_req) sw_fired++;
              // Completions count from the trigger clock on: a rec_done at once, a win_done
              // (no result: it is not in ACQUIRE) from the next clock.
              win_seen = 1'b0;
              rec_seen = in_rec;
              trig_win_pending = in_win;
            end
          end
          default: begin
            // The window counts as done from the clock after win_done, the publish clock; the
            // record from the clock of rec_done.
            if (in_win) publish_pending = 1'b1;
            if ((win_seen || publish || trig_win) && (rec_seen || in_rec)) begin
              if ((publish || trig_win) && in_rec) done_together++;
              else if (in_rec) done_win_first++;
              else done_rec_first++;
              done_pulse = 1'b1;
              win_seen   = 1'b0;
              rec_seen   = 1'b0;
              if (in_auto) begin
                state_now = ARMED;
                take_arm();
                next_n_arm = 0;
                auto_rearms++;
              end else begin
                state_now = IDLE;
              end
            end else begin
              win_seen = win_seen || publish || trig_win;
              rec_seen = rec_seen || in_rec;
            end
          end
        endcase
      end
      if (publish) result_valid_now = 1'b1;
      // The software trigger request is set by SW_TRIG in any armed state (it serves the next
      // enabled sample, which after an automatic re-arm is the next measurement's), cleared
      // when the trigger fires unless a new request comes on that clock, and never left
      // pending in IDLE.
      if (state_now == IDLE) sw_req = 1'b0;
      else if (in_sw && old_state != IDLE) begin
        sw_req = 1'b1;
        sw_set++;
        if (old_state == ACQUIRE) sw_set_acquire++;
      end else if (old_state == WAIT_TRIG && state_now == ACQUIRE) sw_req = 1'b0;
      n_arm = next_n_arm;
      arm_clock = arm_pulse;
      if (!abort_pulse && !soft_pulse) transitions[old_state][state_now]++;
    endfunction
  endclass

  meas_ctrl_model model = new();

  // ---------------------------------------------------------------------------------------
  // Checking: the model steps on the inputs the DUT sampled at each edge; the outputs are
  // compared in the cycle after it.
  int unsigned cycle = 0;
  int unsigned cycle_limit = CYCLE_LIMIT;
  int fail_count = 0;
  bit checking = 1'b0;
  int samples_since_arm = 0;
  bit arm_pulse_clock = 1'b0;
  task automatic fail(input string msg);
    fail_count++;
    if (fail_count <= FAIL_PRINT_MAX) $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > cycle_limit) begin
      $display("FAIL watchdog: %0d cycles without finishing", cycle_limit);
      $finish;
    end  // Samples from the clock after the arm pulse on, the ones the record holds.
    if (cmd_arm) begin
      samples_since_arm = 0;
      arm_pulse_clock   = 1'b1;
    end else begin
      if (s_valid && !arm_pulse_clock) samples_since_arm++;
      arm_pulse_clock = 1'b0;
    end
    if (!rst_n) begin
      model.reset();
      checking = 1'b1;
    end else begin
      model.step(cmd_arm, cmd_abort, cmd_soft_reset, cmd_sw_trig, cfg_auto_rearm, int'(cfg_holdoff),
                 int'(cfg_pretrig), s_valid, s_trig, primed, win_done, rec_done);
    end
  end

  task automatic check_outputs();
    logic [1:0] exp_state;
    exp_state = 2'(model.state_now);
    if (state !== exp_state || armed !== (exp_state != IDLE) ||
        trig_enable !== (exp_state == WAIT_TRIG) || sw_trig_req !== model.sw_req ||
        result_valid !== model.result_valid_now || arm !== model.arm_pulse ||
        abort !== model.abort_pulse || soft_reset !== model.soft_pulse ||
        meas_done !== model.done_pulse)
      fail($sformatf(
           {
             "got state %0d armed %b trig_enable %b sw_trig_req %b result_valid %b ",
             "arm %b abort %b soft_reset %b meas_done %b; expected state %0d sw_trig_req %b ",
             "result_valid %b arm %b abort %b soft_reset %b meas_done %b (n_arm %0d, ",
             "HOLDOFF %0d PRETRIG %0d primed %b)"
           },
           state,
           armed,
           trig_enable,
           sw_trig_req,
           result_valid,
           arm,
           abort,
           soft_reset,
           meas_done,
           exp_state,
           model.sw_req,
           model.result_valid_now,
           model.arm_pulse,
           model.abort_pulse,
           model.soft_pulse,
           model.done_pulse,
           model.n_arm,
           cfg_holdoff,
           cfg_pretrig,
           primed
           ));
  endtask

  // ---------------------------------------------------------------------------------------
  // Stimulus. Inputs change at the falling edge after the outputs were checked.
  cmd_e queued_cmd = CMD_NONE;
  int   sample_countdown = SPACING_MIN;
  int   spacing_max = 700;
  bit   trig_next_sample = 1'b0;  // directed: tag the next sample with trig
  bit   random_trig = 1'b0;  // random: tag samples while WAIT_TRIG at random
  bit   auto_dones = 1'b0;  // schedule win_done and rec_done on entry to ACQUIRE
  int   win_at = -1;
  int   rec_at = -1;
  int   prime_countdown = -1;  // samples until primed rises after a soft reset (-1: manual)
  int   clock_index = 0;
  int   sample_count = 0;
  int   last_state = IDLE;
  bit   stray_win_next = 1'b0;  // a win_done on the next clock whatever the state
  bit   stray_rec_next = 1'b0;
  bit   random_strays = 1'b0;  // random: completions outside ACQUIRE too

  // Advance one clock: the inputs set now are sampled at the next edge.
  task automatic tick();
    cmd_e cmd;
    @(negedge clk);
    clock_index++;
    if (checking) check_outputs();
    // Primed falls with the soft reset the history sees, and rises after some samples.
    if (model.soft_pulse && prime_countdown >= 0) begin
      primed = 1'b0;
      prime_countdown = int'($urandom_range(0, 3));
    end
    // Completion events come only in ACQUIRE, and not before the clock after the trigger.
    if (model.state_now == ACQUIRE && last_state != ACQUIRE && auto_dones) begin
      win_at = clock_index + int'($urandom_range(0, 2500));
      rec_at = ($urandom_range(0, 5) == 0) ? win_at : clock_index + int'($urandom_range(0, 2500));
    end
    if (model.state_now != ACQUIRE) begin
      win_at = -1;
      rec_at = -1;
    end
    last_state = model.state_now;
    cmd_arm = 1'b0;
    cmd_abort = 1'b0;
    cmd_soft_reset = 1'b0;
    cmd_sw_trig = 1'b0;
    // Not in WAIT_TRIG: whether a completion seen there counts towards leaving ACQUIRE is
    // not specified.
    if (random_strays && (model.state_now == IDLE || model.state_now == ARMED)) begin
      if ($urandom_range(0, 2999) == 0) stray_win_next = 1'b1;
      if ($urandom_range(0, 2999) == 0) stray_rec_next = 1'b1;
    end
    win_done = (clock_index == win_at) || stray_win_next;
    rec_done = (clock_index == rec_at) || stray_rec_next;
    stray_win_next = 1'b0;
    stray_rec_next = 1'b0;
    // Tagged stream at a spacing of SPACING_MIN clocks or more.
    s_valid = 1'b0;
    s_trig = 1'b0;
    sample_countdown--;
    if (sample_countdown <= 0) begin
      s_valid = 1'b1;
      sample_count++;
      sample_countdown = int'($urandom_range(SPACING_MIN, spacing_max));
      if ($urandom_range(0, 3) == 0) sample_countdown = SPACING_MIN;
      // A trigger tag never reaches ARMED: trig is enabled only in WAIT_TRIG.
      if (trig_next_sample) begin
        if (model.state_now != ARMED) begin
          s_trig = 1'b1;
          trig_next_sample = 1'b0;
        end
      end else if (random_trig) begin
        if (model.state_now == WAIT_TRIG) s_trig = ($urandom_range(0, 2) == 0);
        else if (model.state_now != ARMED && !model.sw_req) s_trig = ($urandom_range(0, 9) == 0);
      end
      if (prime_countdown > 0) prime_countdown--;
    end
    if (prime_countdown == 0 && !primed && $urandom_range(0, 1) == 0) primed = 1'b1;
    cmd = queued_cmd;
    queued_cmd = CMD_NONE;
    case (cmd)
      CMD_ARM: cmd_arm = 1'b1;
      CMD_ABORT: cmd_abort = 1'b1;
      CMD_SOFT_RESET: cmd_soft_reset = 1'b1;
      CMD_SW_TRIG: cmd_sw_trig = 1'b1;
      default: ;
    endcase
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  // One command on the next clock, then one clock with no command (as an APB write gives).
  task automatic command(input cmd_e cmd);
    queued_cmd = cmd;
    tick();
    tick();
  endtask

  task automatic wait_state(input int wanted, input int clocks_max, input string what);
    int waited = 0;
    while (model.state_now != wanted && waited < clocks_max) begin
      tick();
      waited++;
    end
    if (model.state_now != wanted)
      fail($sformatf("%s: model never reached state %0d", what, wanted));
  endtask

  task automatic wait_samples(input int count);
    int target;
    target = sample_count + count;
    while (sample_count < target) tick();
    tick();
  endtask

  // Explicit checks of the named rules, besides the every-clock model comparison.
  task automatic expect_state(input int wanted, input string what);
    if (state !== 2'(wanted)) fail($sformatf("%s: state %0d, expected %0d", what, state, wanted));
  endtask

  task automatic hard_reset(input int clocks);
    @(negedge clk);
    rst_n  = 1'b0;
    primed = 1'b0;
    repeat (clocks) tick();
    rst_n = 1'b1;
  endtask

  task automatic configure(input int holdoff, input int pretrig, input bit auto_rearm);
    cfg_holdoff = 16'(holdoff);
    cfg_pretrig = 11'(pretrig);
    cfg_auto_rearm = auto_rearm;
  endtask

  // ARM, wait for WAIT_TRIG, trigger, and finish with the two completions in the given order.
  task automatic measurement(input int order);
    command(CMD_ARM);
    wait_state(WAIT_TRIG, 200000, "measurement enable");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "measurement trigger");
    ticks(int'($urandom_range(1, 20)));
    case (order)
      0: begin
        win_at = clock_index + 1;
        ticks(int'($urandom_range(2, 900)));
        rec_at = clock_index + 1;
      end
      1: begin
        rec_at = clock_index + 1;
        ticks(int'($urandom_range(2, 900)));
        win_at = clock_index + 1;
      end
      default: begin
        // rec_done on the clock after win_done: both count from that clock
        win_at = clock_index + 1;
        rec_at = clock_index + 2;
      end
    endcase
    ticks(4);
  endtask

  // win_done on clock t: the window counts as done from t + 1, and RESULT_VALID rises on the
  // publish clock t + 2. With the record complete before or on t, or on t + 1, the measurement
  // ends on t + 2 (IDLE, or ARMED with an arm pulse under AUTO_REARM, and meas_done); with a
  // later record, on the clock after rec_done. On t + 1 it is still in ACQUIRE. A soft reset or
  // an ABORT taken on t or t + 1 ends it at once and keeps RESULT_VALID from rising; an ARM
  // on either clock is ignored (ACQUIRE), and a SW_TRIG changes nothing of the result.
  task automatic run_result_clock();
    cmd_e cmds[5] = '{CMD_NONE, CMD_ABORT, CMD_SOFT_RESET, CMD_ARM, CMD_SW_TRIG};
    int record_at[5] = '{-4, -4, 0, 1, 4};  // rec_done relative to win_done
    int case_count = 0;
    for (int ending = 0; ending < 5; ending++) begin
      for (int when = 0; when < 2; when++) begin
        foreach (cmds[k]) begin
          bit stopped;
          bit rearm;
          int end_clock;
          string what;
          stopped = (cmds[k] == CMD_ABORT || cmds[k] == CMD_SOFT_RESET);
          rearm = (ending == 1);
          end_clock = (record_at[ending] <= 1) ? 2 : record_at[ending] + 1;
          what = $sformatf(
              "%s on clock t%s, rec_done on t%0s%0d%s",
              cmds[k].name(),
              (when == 0) ? "" : " + 1",
              (record_at[ending] < 0) ? " - " : " + ",
              (record_at[ending] < 0) ? -record_at[ending] : record_at[ending],
              rearm ? ", AUTO_REARM" : ""
          );
          command(CMD_SOFT_RESET);
          primed = 1'b1;
          configure(0, 0, rearm);
          command(CMD_ARM);
          wait_state(WAIT_TRIG, 100000, "enable before a result");
          trig_next_sample = 1'b1;
          wait_state(ACQUIRE, 5000, "trigger before a result");
          ticks(2);
          if (record_at[ending] < 0) begin
            rec_at = clock_index + 1;
            ticks(-record_at[ending]);
          end else begin
            rec_at = clock_index + 1 + record_at[ending];
          end
          win_at = clock_index + 1;
          if (when == 0) queued_cmd = cmds[k];
          tick();
          if (when == 1) queued_cmd = cmds[k];
          // After the j-th tick from here the outputs of clock t + j show.
          for (int j = 1; j <= 6; j++) begin
            int want_state;
            bit want_valid;
            bit want_done;
            tick();
            if (stopped) begin
              want_state = (j == 1 && when == 1) ? ACQUIRE : IDLE;
              want_valid = 1'b0;
              want_done  = 1'b0;
            end else begin
              want_state = (j < end_clock) ? ACQUIRE : rearm ? ARMED : IDLE;
              want_valid = (j >= 2);
              want_done  = (j == end_clock);
            end
            if ((j <= end_clock || stopped || !rearm) && state !== 2'(want_state))
              fail($sformatf(
                   "%s: state %0d on clock t + %0d, expected %0d", what, state, j, want_state));
            if (result_valid !== want_valid || meas_done !== want_done)
              fail($sformatf(
                   "%s: result_valid %b meas_done %b on clock t + %0d, expected %b %b",
                   what,
                   result_valid,
                   meas_done,
                   j,
                   want_valid,
                   want_done
                   ));
            if (!stopped && rearm && j == end_clock && arm !== 1'b1)
              fail($sformatf("%s: no arm pulse with the automatic re-arm", what));
          end
          case_count++;
        end
      end
    end
    cfg_auto_rearm = 1'b0;
    command(CMD_SOFT_RESET);
    $display("tb_meas_ctrl: %0d cases of the end and a command around the publish clock",
             case_count);
  endtask

  // win_done and rec_done count towards the end of ACQUIRE from the trigger clock on: one on
  // the trigger clock, then the other a few clocks later; the measurement ends on the clock
  // after the later one, as for any order.
  task automatic run_trigger_clock();
    hard_reset(2);
    primed = 1'b1;
    configure(0, 0, 1'b0);
    ticks(3);
    for (int kind = 0; kind < 2; kind++) begin
      string what;
      what = (kind == 0) ? "win_done on the trigger clock" : "rec_done on the trigger clock";
      command(CMD_ARM);
      wait_state(WAIT_TRIG, 100000, "enable before a completion on the trigger clock");
      while (sample_countdown != 1) tick();
      trig_next_sample = 1'b1;
      // Completions are scheduled in ACQUIRE only: this one is given whatever the state.
      if (kind == 0) stray_win_next = 1'b1;
      else stray_rec_next = 1'b1;
      tick();
      // Clock t: the trigger sample with the first completion. The other one on t + 4.
      if (kind == 0) rec_at = clock_index + 4;
      else win_at = clock_index + 4;
      for (int j = 1; j <= 7; j++) begin
        int end_clock;
        tick();
        // rec_done last: the clock after it; win_done last: it counts from the clock after.
        end_clock = (kind == 0) ? 5 : 6;
        if (state !== 2'((j < end_clock) ? ACQUIRE : IDLE) || meas_done !== (j == end_clock))
          fail($sformatf(
               "%s: state %0d meas_done %b on clock t + %0d, the end expected on t + %0d",
               what,
               state,
               meas_done,
               j,
               end_clock
               ));
      end
    end
    $display("tb_meas_ctrl: completions on the trigger clock");
  endtask

  int order_holdoff[] = '{3, 5, 2, 4, 6, 0, 1, 0};
  int order_pretrig[] = '{5, 3, 2, 4, 0, 6, 0, 1};

  task automatic run_directed();
    int samples_in_armed;
    hard_reset(3);
    // HOLDOFF = PRETRIG = 0 and primed: the trigger is enabled on the clock after ARMED.
    primed = 1'b1;
    configure(0, 0, 1'b0);
    ticks(10);
    command(CMD_ARM);
    expect_state(ARMED, "ARM from IDLE");
    tick();
    expect_state(WAIT_TRIG, "enable at once");
    measurement(0);
    expect_state(IDLE, "after completion");
    if (result_valid !== 1'b1) fail("result_valid not set by win_done");
    // Not primed: ARMED waits for primed alone.
    hard_reset(2);
    configure(0, 0, 1'b0);
    ticks(5);
    command(CMD_ARM);
    wait_samples(3);
    expect_state(ARMED, "waiting for primed");
    primed = 1'b1;
    ticks(3);
    expect_state(WAIT_TRIG, "primed last");
    command(CMD_ABORT);
    // Each order of HOLDOFF, PRETRIG and priming.
    foreach (order_holdoff[i]) begin
      configure(order_holdoff[i], order_pretrig[i], 1'b0);
      ticks(3);
      queued_cmd = CMD_ARM;
      tick();
      tick();
      while (state === 2'(ARMED)) tick();
      samples_in_armed = samples_since_arm;
      expect_state(WAIT_TRIG, "holdoff and pretrig met");
      if (samples_in_armed != (order_holdoff[i] > order_pretrig[i] ?
                               order_holdoff[i] : order_pretrig[i]))
        fail($sformatf(
             "HOLDOFF %0d PRETRIG %0d: trigger enabled after %0d samples",
             order_holdoff[i],
             order_pretrig[i],
             samples_in_armed
             ));
      measurement(i % 3);
    end
    // A sample on the clock of the ARM command or of the arm pulse is not written to the
    // record, so it does not count towards HOLDOFF and PRETRIG.
    for (int offset = 0; offset < 2; offset++) begin
      configure(2, 1, 1'b0);
      while (sample_countdown != 1 + offset) tick();
      queued_cmd = CMD_ARM;
      tick();
      tick();
      while (state === 2'(ARMED)) tick();
      expect_state(WAIT_TRIG, "sample on the arm clock");
      if (samples_since_arm != 2)
        fail($sformatf(
             "sample %0d clocks after ARM: trigger enabled after %0d samples",
             offset,
             samples_since_arm
             ));
      command(CMD_ABORT);
    end
    // Counts met before priming: a soft reset re-primes the history.
    configure(2, 3, 1'b0);
    command(CMD_SOFT_RESET);
    primed = 1'b0;
    command(CMD_ARM);
    wait_samples(6);
    expect_state(ARMED, "counts met, not primed");
    primed = 1'b1;
    ticks(2);
    expect_state(WAIT_TRIG, "primed after the counts");
    // ARM while armed is ignored in every armed state; SW_TRIG set in WAIT_TRIG.
    command(CMD_ARM);
    command(CMD_SW_TRIG);
    if (sw_trig_req !== 1'b1) fail("sw_trig_req not set in WAIT_TRIG");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "software trigger");
    if (sw_trig_req !== 1'b0) fail("sw_trig_req not cleared by the trigger");
    command(CMD_ARM);
    // A trigger tag in ACQUIRE is ignored.
    trig_next_sample = 1'b1;
    wait_samples(1);
    expect_state(ACQUIRE, "trig in ACQUIRE");
    // SW_TRIG in ACQUIRE is pending until the measurement ends in IDLE.
    command(CMD_SW_TRIG);
    if (sw_trig_req !== 1'b1) fail("sw_trig_req not set in ACQUIRE");
    win_at = clock_index + 1;
    ticks(30);
    rec_at = clock_index + 1;
    ticks(3);
    // In IDLE: SW_TRIG and ABORT ignored, a trigger tag ignored; result_valid kept.
    command(CMD_SW_TRIG);
    command(CMD_ABORT);
    trig_next_sample = 1'b1;
    wait_samples(1);
    expect_state(IDLE, "commands in IDLE");
    if (sw_trig_req !== 1'b0) fail("sw_trig_req left pending in IDLE");
    if (result_valid !== 1'b1) fail("result_valid lost in IDLE");
    // The ARM command clears result_valid; SW_TRIG in ARMED stays pending until it fires.
    configure(3, 1, 1'b0);
    command(CMD_ARM);
    if (result_valid !== 1'b0) fail("result_valid not cleared by ARM");
    command(CMD_SW_TRIG);
    wait_state(WAIT_TRIG, 100000, "enable with a pending request");
    if (sw_trig_req !== 1'b1) fail("sw_trig_req lost on the way to WAIT_TRIG");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "pending software trigger");
    // Auto re-arm: back to ARMED with an arm pulse, result_valid kept, counts restarted.
    cfg_auto_rearm = 1'b1;
    win_at = clock_index + 2;
    rec_at = clock_index + 200;
    ticks(205);
    expect_state(ARMED, "auto re-arm");
    if (result_valid !== 1'b1) fail("result_valid not kept by the automatic re-arm");
    wait_state(WAIT_TRIG, 100000, "re-armed enable");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "re-armed trigger");
    // A request given in ACQUIRE serves the next measurement after the re-arm.
    command(CMD_SW_TRIG);
    rec_at = clock_index + 2;
    win_at = clock_index + 2;
    ticks(5);
    expect_state(ARMED, "second auto re-arm");
    if (sw_trig_req !== 1'b1) fail("sw_trig_req from ACQUIRE lost across the re-arm");
    // ABORT from ARMED, WAIT_TRIG and ACQUIRE; it clears result_valid and sw_trig_req.
    command(CMD_SW_TRIG);
    command(CMD_ABORT);
    expect_state(IDLE, "abort in ARMED");
    if (result_valid !== 1'b0) fail("result_valid not cleared by ABORT");
    cfg_auto_rearm = 1'b0;
    configure(0, 0, 1'b0);
    command(CMD_ARM);
    command(CMD_SW_TRIG);
    command(CMD_ABORT);
    expect_state(IDLE, "abort in WAIT_TRIG");
    if (sw_trig_req !== 1'b0) fail("sw_trig_req not cleared by ABORT");
    command(CMD_ARM);
    wait_state(WAIT_TRIG, 100000, "enable before abort");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "trigger before abort");
    win_at = clock_index + 1;
    ticks(4);
    command(CMD_ABORT);
    expect_state(IDLE, "abort in ACQUIRE");
    ticks(4);
    // A win_done from the clock of the ABORT pulse on (a window that ended after the ABORT)
    // sets no result, nor does a rec_done end anything; nor do they in ARMED.
    configure(2, 2, 1'b0);
    command(CMD_ARM);
    wait_state(WAIT_TRIG, 100000, "enable before an abort");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "trigger before an abort");
    ticks(3);
    queued_cmd = CMD_ABORT;
    tick();
    stray_win_next = 1'b1;
    tick();
    expect_state(IDLE, "abort before win_done");
    tick();
    if (result_valid !== 1'b0) fail("result_valid set by a win_done after ABORT");
    stray_win_next = 1'b1;
    stray_rec_next = 1'b1;
    ticks(600);
    if (result_valid !== 1'b0) fail("result_valid set by a win_done in IDLE");
    if (state !== 2'(IDLE)) fail("a completion in IDLE left IDLE");
    command(CMD_ARM);
    stray_win_next = 1'b1;
    tick();
    expect_state(ARMED, "win_done in ARMED");
    ticks(2);
    if (result_valid !== 1'b0) fail("result_valid set by a win_done in ARMED");
    wait_state(WAIT_TRIG, 100000, "enable after stray completions");
    // An ABORT on the clock of win_done wins over it.
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "trigger before a coincident abort");
    ticks(2);
    queued_cmd = CMD_ABORT;
    tick();
    win_done = 1'b1;
    tick();
    if (result_valid !== 1'b0) fail("result_valid set by a win_done on the clock of ABORT");
    ticks(4);
    // SOFT_RESET from every state, IDLE included.
    command(CMD_SOFT_RESET);
    primed = 1'b1;
    configure(1, 0, 1'b1);
    command(CMD_ARM);
    command(CMD_SW_TRIG);
    command(CMD_SOFT_RESET);
    if (sw_trig_req !== 1'b0) fail("sw_trig_req not cleared by soft reset");
    primed = 1'b1;
    command(CMD_ARM);
    wait_state(WAIT_TRIG, 100000, "enable before soft reset");
    command(CMD_SOFT_RESET);
    primed = 1'b1;
    command(CMD_ARM);
    wait_state(WAIT_TRIG, 100000, "enable before soft reset");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "trigger before soft reset");
    win_at = clock_index + 1;
    ticks(3);
    if (result_valid !== 1'b1) fail("result_valid not set by win_done before completion");
    command(CMD_SOFT_RESET);
    if (result_valid !== 1'b0) fail("result_valid not cleared by soft reset");
    primed = 1'b1;
    cfg_auto_rearm = 1'b0;
    // Completion on the clock of the trigger's successor, and both completions at once.
    configure(1, 0, 1'b1);
    command(CMD_ARM);
    wait_state(WAIT_TRIG, 100000, "enable before a quick completion");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "quick trigger");
    win_at = clock_index + 1;
    rec_at = clock_index + 1;
    ticks(3);
    expect_state(ARMED, "auto re-arm on both at once");
    command(CMD_ABORT);
    // SW_TRIG on the clock of the trigger sample is a new request, kept for the next enable.
    command(CMD_ARM);
    wait_state(WAIT_TRIG, 100000, "enable before a coincident request");
    while (sample_countdown > 1) tick();
    trig_next_sample = 1'b1;
    queued_cmd = CMD_SW_TRIG;
    tick();
    tick();
    expect_state(ACQUIRE, "coincident request");
    if (sw_trig_req !== 1'b1) fail("SW_TRIG on the trigger clock lost");
    command(CMD_ABORT);
    // A hard reset in mid-measurement.
    command(CMD_ARM);
    wait_state(WAIT_TRIG, 100000, "enable before hard reset");
    trig_next_sample = 1'b1;
    wait_state(ACQUIRE, 5000, "trigger before hard reset");
    hard_reset(1);
    expect_state(IDLE, "hard reset");
    primed = 1'b1;
    ticks(10);
  endtask

  task automatic run_random(input int clocks);
    int end_clock;
    random_trig = 1'b1;
    auto_dones = 1'b1;
    random_strays = 1'b1;
    prime_countdown = 0;
    end_clock = clock_index + clocks;
    while (clock_index < end_clock) begin
      // About one command per 1500 clocks, at least two clocks apart.
      if (queued_cmd == CMD_NONE && $urandom_range(0, 1499) == 0) begin
        int pick;
        pick = int'($urandom_range(0, 99));
        if (pick < 40) queued_cmd = CMD_ARM;
        else if (pick < 55) queued_cmd = CMD_ABORT;
        else if (pick < 62) queued_cmd = CMD_SOFT_RESET;
        else queued_cmd = CMD_SW_TRIG;
        tick();
        tick();
        continue;
      end
      // Configuration changes only while idle, as the register locks allow.
      if (model.state_now == IDLE && $urandom_range(0, 299) == 0) begin
        int pick;
        pick = int'($urandom_range(0, 9));
        cfg_holdoff = (pick < 3) ?
            16'd0 : (pick < 8) ? 16'($urandom_range(1, 5)) : 16'($urandom_range(6, 25));
        pick = int'($urandom_range(0, 9));
        cfg_pretrig = (pick < 3) ?
            11'd0 : (pick < 8) ? 11'($urandom_range(1, 5)) : 11'($urandom_range(6, 25));
      end
      if ($urandom_range(0, 19999) == 0) cfg_auto_rearm = !cfg_auto_rearm;
      if ($urandom_range(0, 999999) == 0) begin
        hard_reset(int'($urandom_range(1, 4)));
        prime_countdown = int'($urandom_range(0, 3));
      end
      tick();
    end
  endtask

  // One sample at the shortest spacing, every clock compared against the model; returns on
  // the clock after the sample's edge. Commands, completions and tags stay off.
  task automatic lean_sample();
    repeat (SPACING_MIN - 1) begin
      @(negedge clk);
      clock_index++;
      check_outputs();
    end
    s_valid = 1'b1;
    sample_count++;
    @(negedge clk);
    clock_index++;
    check_outputs();
    s_valid = 1'b0;
    sample_countdown = SPACING_MIN;
  endtask

  // HOLDOFF = 65535, the largest: the trigger is enabled after exactly 65535 samples since the
  // arm pulse; and with the history not primed the count saturates at 65535 rather than
  // wrapping, so priming after 65835 samples enables the trigger on the next clock.
  task automatic run_holdoff_max();
    random_trig = 1'b0;
    auto_dones = 1'b0;
    random_strays = 1'b0;
    prime_countdown = -1;
    hard_reset(2);
    primed = 1'b1;
    configure(HOLDOFF_MAX, 0, 1'b0);
    ticks(3);
    command(CMD_ARM);
    while (state === 2'(ARMED) && samples_since_arm < HOLDOFF_MAX) lean_sample();
    expect_state(ARMED, "HOLDOFF 65535, last sample just counted");
    for (int wait_clock = 0; wait_clock < 2 && state === 2'(ARMED); wait_clock++) tick();
    expect_state(WAIT_TRIG, "HOLDOFF 65535 met");
    if (samples_since_arm != HOLDOFF_MAX)
      fail($sformatf(
           "HOLDOFF %0d: trigger enabled after %0d samples", HOLDOFF_MAX, samples_since_arm));
    command(CMD_ABORT);
    hard_reset(2);
    configure(HOLDOFF_MAX, PRETRIG_MAX, 1'b0);
    ticks(3);
    command(CMD_ARM);
    while (samples_since_arm < HOLDOFF_MAX + SATURATION_EXTRA) lean_sample();
    ticks(3);
    expect_state(ARMED, "HOLDOFF 65535 met, history not primed");
    primed = 1'b1;
    ticks(2);
    expect_state(WAIT_TRIG, "count saturated at 65535, then primed");
    command(CMD_ABORT);
    $display("tb_meas_ctrl: HOLDOFF %0d met after %0d samples; count held past it for %0d more",
             HOLDOFF_MAX, HOLDOFF_MAX, SATURATION_EXTRA);
  endtask

  task automatic report_coverage();
    string names[4] = '{"IDLE", "ARMED", "WAIT_TRIG", "ACQUIRE"};
    int rows[][2] = '{
        '{IDLE, ARMED},
        '{ARMED, WAIT_TRIG},
        '{WAIT_TRIG, ACQUIRE},
        '{ACQUIRE, IDLE},
        '{ACQUIRE, ARMED}
    };
    foreach (rows[i])
      if (model.transitions[rows[i][0]][rows[i][1]] == 0)
        fail($sformatf("transition %s -> %s never taken", names[rows[i][0]], names[rows[i][1]]));
    for (int s = ARMED; s <= ACQUIRE; s++) begin
      if (model.abort_from[s] == 0) fail($sformatf("ABORT never given in %s", names[s]));
      if (model.ignored_arm[s] == 0) fail($sformatf("ARM never ignored in %s", names[s]));
    end
    for (int s = IDLE; s <= ACQUIRE; s++)
      if (model.soft_from[s] == 0) fail($sformatf("SOFT_RESET never given in %s", names[s]));
    if (model.ignored_abort == 0) fail("ABORT never ignored in IDLE");
    if (model.done_win_first == 0 || model.done_rec_first == 0 || model.done_together == 0)
      fail("not every order of win_done and rec_done exercised");
    for (int k = 0; k < LAST_KINDS; k++)
      if (model.last_kind[k] == 0) fail($sformatf("enable order %0d never exercised", k));
    if (model.sw_set == 0 || model.sw_fired == 0 || model.sw_ignored_idle == 0 ||
        model.sw_set_acquire == 0)
      fail("software trigger request rules not exercised");
    if (model.auto_rearms == 0) fail("automatic re-arm never exercised");
    for (int s = IDLE; s <= ARMED; s++)
      if (model.stray_win[s] == 0 || model.stray_rec[s] == 0)
        fail($sformatf("win_done or rec_done never given in %s", names[s]));
    $display("tb_meas_ctrl: transitions IDLE>ARMED %0d ARMED>WAIT %0d WAIT>ACQ %0d ACQ>IDLE %0d ",
             model.transitions[IDLE][ARMED], model.transitions[ARMED][WAIT_TRIG],
             model.transitions[WAIT_TRIG][ACQUIRE], model.transitions[ACQUIRE][IDLE]);
    $display("tb_meas_ctrl: ACQ>ARMED %0d aborts %0d/%0d/%0d soft resets %0d/%0d/%0d/%0d",
             model.transitions[ACQUIRE][ARMED], model.abort_from[ARMED],
             model.abort_from[WAIT_TRIG], model.abort_from[ACQUIRE], model.soft_from[IDLE],
             model.soft_from[ARMED], model.soft_from[WAIT_TRIG], model.soft_from[ACQUIRE]);
    $display("tb_meas_ctrl: win_done in IDLE %0d ARMED %0d, rec_done in IDLE %0d ARMED %0d",
             model.stray_win[IDLE], model.stray_win[ARMED], model.stray_rec[IDLE],
             model.stray_rec[ARMED]);
  endtask

  initial begin
    string test_case;
    if (!$value$plusargs("case=%s", test_case)) test_case = "all";
    $display("tb_meas_ctrl: case %s", test_case);
    if (test_case == "holdoff_max") begin
      cycle_limit = HOLDOFF_CYCLE_LIMIT;
      run_holdoff_max();
    end else if (test_case == "trigger_clock") begin
      run_trigger_clock();
    end else begin
      run_directed();
      run_result_clock();
      run_random(3_000_000);
      report_coverage();
    end
    $display("MEASURE meas_ctrl model comparison: %0d clocks, %0d samples, %0d measurements",
             clock_index, sample_count,
             model.done_win_first + model.done_rec_first + model.done_together);
    if (fail_count == 0) $display("PASS tb_meas_ctrl %s", test_case);
    else $display("FAIL tb_meas_ctrl %s: %0d checks failed", test_case, fail_count);
    $finish;
  end

endmodule
