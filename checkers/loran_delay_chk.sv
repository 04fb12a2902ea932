// Cross-unit checker of loran_delay: the tagged stream against the ADC strobe, the
// measurement state against the trigger, correlator, capture record and peak finder, and
// RESULT_VALID and the end of a measurement against the results they announce.
`include "loran_delay_defs.vh"

module loran_delay_chk #(
    parameter int SAMPLE_DIV   = 1136,
    parameter int TRIG_LATENCY = 2
) (
    input logic       clk,
    input logic       rst_n,
    // sample stream from adc_if
    input logic       sample_valid,
    input logic [7:0] sample_x0,
    input logic [7:0] sample_x1,
    input logic [1:0] sample_err,
    // tagged stream from trig
    input logic       tag_valid,
    input logic [7:0] tag_x0,
    input logic [7:0] tag_x1,
    input logic [1:0] tag_err,
    input logic       tag_trig,
    // measurement control
    input logic [1:0] meas_state,
    input logic       meas_arm,
    input logic       meas_abort,
    input logic       soft_reset,
    // unit status
    input logic       corr_busy,
    input logic       win_done,
    input logic       capturing,
    input logic       rec_done,
    input logic       rec_valid,
    input logic       pk_done,
    input logic       result_valid
);

  localparam logic [1:0] IDLE = `LD_STATE_IDLE;
  localparam logic [1:0] WAIT_TRIG = `LD_STATE_WAIT_TRIG;
  localparam logic [1:0] ACQUIRE = `LD_STATE_ACQUIRE;
  // The correlator's last lag reaches peak one clock before win_done; done follows that lag
  // by at most 4 clocks.
  localparam int RESULT_MAX_LATENCY = 3;

  localparam int GAP_WIDTH = $clog2(SAMPLE_DIV + 2);
  localparam logic [GAP_WIDTH-1:0] GAP_PERIOD = GAP_WIDTH'(SAMPLE_DIV);

  wire  stop = meas_abort || soft_reset;
  wire  tagged_trigger = tag_valid && tag_trig;

  // The two halves of an acquisition, as seen in ACQUIRE since it was entered, and the peak's
  // publish of its result.
  logic win_seen_reg;
  logic rec_seen_reg;
  logic pk_seen_reg;
  logic acquire_prev_reg;

  always_ff @(posedge clk) begin
    acquire_prev_reg <= rst_n && meas_state == ACQUIRE;
    if (!rst_n || meas_state != ACQUIRE) begin
      win_seen_reg <= 1'b0;
      rec_seen_reg <= 1'b0;
      pk_seen_reg  <= 1'b0;
    end else begin
      if (win_done) win_seen_reg <= 1'b1;
      if (rec_done) rec_seen_reg <= 1'b1;
      if (pk_done) pk_seen_reg <= 1'b1;
    end
  end

  // The window counts towards the end from the clock after win_done (the clock its result is
  // published), the record from the clock of rec_done.
  wire  both_seen = win_seen_reg && (rec_seen_reg || rec_done);
  // ACQUIRE left by its window and record, not by an abort or soft reset.
  wire  acquire_completed = acquire_prev_reg && meas_state != ACQUIRE && !stop;
  logic both_seen_prev_reg;
  always_ff @(posedge clk) both_seen_prev_reg <= both_seen;
  // A disjunction after a multi-clock antecedent is not evaluated by the simulator, so the
  // consequent that needs one is a named signal.
  wire                  acquire_may_end = stop || both_seen_prev_reg;

  // Clocks since the last tagged sample (1 on the clock after it), saturating past a period.
  logic                 tag_seen_reg;
  logic [GAP_WIDTH-1:0] tag_gap_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_seen_reg <= 1'b0;
      tag_gap_reg  <= '0;
    end else if (tag_valid) begin
      tag_seen_reg <= 1'b1;
      tag_gap_reg  <= GAP_WIDTH'(1);
    end else if (tag_gap_reg <= GAP_PERIOD) begin
      tag_gap_reg <= tag_gap_reg + 1'b1;
    end
  end

  // Edges with rst_n high since the last reset edge, saturating at RESET_REACH: $past(x, N)
  // reads a clock after that reset edge only while this is at least N. A property that looks
  // back past its own first clock requires it in its consequent, so that an event the reset
  // should have cleared fails instead of matching a sample from before the reset.
  localparam int RESET_REACH =
      (TRIG_LATENCY > RESULT_MAX_LATENCY) ? TRIG_LATENCY : RESULT_MAX_LATENCY;
  int clocks_since_reset_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) clocks_since_reset_reg <= 0;
    else if (clocks_since_reset_reg < RESET_REACH)
      clocks_since_reset_reg <= clocks_since_reset_reg + 1;
  end

  // Sample stream: every strobe of adc_if comes out of trig TRIG_LATENCY clocks later with
  // the same sample, nothing else does, and the tagged stream keeps the sample period.
  property p_tag_after_strobe;
    @(posedge clk) disable iff (!rst_n) sample_valid |-> ##TRIG_LATENCY (tag_valid &&
      tag_x0 == $past(
        sample_x0, TRIG_LATENCY
    ) && tag_x1 == $past(
        sample_x1, TRIG_LATENCY
    ) && tag_err == $past(
        sample_err, TRIG_LATENCY
    ));
  endproperty
  a_tag_after_strobe :
  assert property (p_tag_after_strobe)
  else $error("loran_delay: strobe not on the tagged stream %0d clocks later", TRIG_LATENCY);

  property p_tag_has_strobe;
    @(posedge clk) disable iff (!rst_n) tag_valid |-> $past(
        sample_valid, TRIG_LATENCY
    ) && clocks_since_reset_reg >= TRIG_LATENCY;
  endproperty
  a_tag_has_strobe :
  assert property (p_tag_has_strobe)
  else $error("loran_delay: tagged sample without a strobe %0d clocks before", TRIG_LATENCY);

  property p_tag_period;
    @(posedge clk) disable iff (!rst_n) tag_seen_reg |-> tag_valid == (tag_gap_reg == GAP_PERIOD);
  endproperty
  a_tag_period :
  assert property (p_tag_period)
  else $error("loran_delay: tagged samples not exactly %0d clocks apart", SAMPLE_DIV);

  // Trigger: tagged only in WAIT_TRIG. The enable was sampled when the sample entered trig,
  // so a tag may still come out on the clock of an abort or soft-reset pulse that ends
  // WAIT_TRIG; the correlator and the record ignore it on that clock.
  property p_trig_in_wait_trig;
    @(posedge clk) disable iff (!rst_n) tagged_trigger |-> (meas_state == WAIT_TRIG) || ($past(
        meas_state
    ) == WAIT_TRIG && stop && clocks_since_reset_reg >= 1);
  endproperty
  a_trig_in_wait_trig :
  assert property (p_trig_in_wait_trig)
  else $error("loran_delay: tagged trigger with the measurement in state %0d", meas_state);

  // Correlator: a window runs exactly while the measurement acquires. busy falls the clock
  // after an abort or soft-reset pulse, on which the state is already IDLE.
  property p_busy_in_acquire;
    @(posedge clk) disable iff (!rst_n) corr_busy |-> (meas_state == ACQUIRE) || stop;
  endproperty
  a_busy_in_acquire :
  assert property (p_busy_in_acquire)
  else $error("loran_delay: correlator busy with the measurement in state %0d", meas_state);

  property p_acquire_has_window;
    @(posedge clk) disable iff (!rst_n)
      (meas_state == ACQUIRE && !win_seen_reg && !win_done) |-> corr_busy;
  endproperty
  a_acquire_has_window :
  assert property (p_acquire_has_window)
  else $error("loran_delay: ACQUIRE with no correlator window running or done");

  property p_win_done_in_acquire;
    @(posedge clk) disable iff (!rst_n) win_done |-> meas_state == ACQUIRE;
  endproperty
  a_win_done_in_acquire :
  assert property (p_win_done_in_acquire)
  else $error("loran_delay: win_done with the measurement in state %0d", meas_state);

  // Peak: a result only for a window that completed in ACQUIRE, and one for every such
  // window unless an abort or soft reset drops it in the pipeline.
  property p_result_after_window;
    @(posedge clk) disable iff (!rst_n) pk_done |-> ($past(
        win_done, 1
    ) && clocks_since_reset_reg >= 1) || ($past(
        win_done, 2
    ) && clocks_since_reset_reg >= 2) || ($past(
        win_done, 3
    ) && clocks_since_reset_reg >= 3);
  endproperty
  a_result_after_window :
  assert property (p_result_after_window)
  else $error("loran_delay: peak result without a completed window");

  property p_window_gives_result;
    @(posedge clk) disable iff (!rst_n || stop) win_done |-> ##[1:RESULT_MAX_LATENCY] pk_done;
  endproperty
  a_window_gives_result :
  assert property (p_window_gives_result)
  else $error("loran_delay: completed window without a peak result");

  // RESULT_VALID rises on the clock peak publishes the results, never before, so that no
  // STATUS word pairs it with an earlier result's OUT_OF_RANGE and a result register read
  // after it returns the new result.
  property p_result_valid_on_publish;
    @(posedge clk) disable iff (!rst_n) !result_valid ##1 result_valid |-> pk_done;
  endproperty
  a_result_valid_on_publish :
  assert property (p_result_valid_on_publish)
  else $error("loran_delay: RESULT_VALID rose without the peak's results published");

  // Record: capturing only while armed (it stops the clock after an abort or soft-reset
  // pulse), and the record completes only in ACQUIRE.
  property p_capture_while_armed;
    @(posedge clk) disable iff (!rst_n) capturing |-> (meas_state != IDLE) || stop;
  endproperty
  a_capture_while_armed :
  assert property (p_capture_while_armed)
  else $error("loran_delay: capbuf capturing while the measurement is IDLE");

  property p_capture_starts_on_arm;
    @(posedge clk) disable iff (!rst_n) !capturing ##1 capturing |-> $past(
        meas_arm
    );
  endproperty
  a_capture_starts_on_arm :
  assert property (p_capture_starts_on_arm)
  else $error("loran_delay: capbuf started capturing without an arm pulse");

  property p_rec_done_in_acquire;
    @(posedge clk) disable iff (!rst_n) rec_done |-> meas_state == ACQUIRE;
  endproperty
  a_rec_done_in_acquire :
  assert property (p_rec_done_in_acquire)
  else $error("loran_delay: record completed with the measurement in state %0d", meas_state);

  // ACQUIRE ends by abort, soft reset, or once both the window and the record are done, on
  // the clock after both count.
  property p_acquire_end;
    @(posedge clk) disable iff (!rst_n) meas_state == ACQUIRE ##1 meas_state != ACQUIRE |->
      acquire_may_end;
  endproperty
  a_acquire_end :
  assert property (p_acquire_end)
  else $error("loran_delay: ACQUIRE left before both win_done and rec_done");

  property p_acquire_ends_when_done;
    @(posedge clk) disable iff (!rst_n) (meas_state == ACQUIRE && both_seen) |=>
      (meas_state != ACQUIRE);
  endproperty
  a_acquire_ends_when_done :
  assert property (p_acquire_ends_when_done)
  else $error("loran_delay: ACQUIRE kept after both win_done and rec_done");

  // A measurement ends by its window no earlier than the clock peak publishes the result,
  // and the status changes with it: from the first clock out of ACQUIRE RESULT_VALID is 1 and
  // the record is ready (rec_valid; STATUS.RECORD_READY once nothing is armed), so no STATUS
  // word shows the end with the previous result or no result.
  property p_end_after_publish;
    @(posedge clk) disable iff (!rst_n) acquire_completed |-> pk_done || pk_seen_reg;
  endproperty
  a_end_after_publish :
  assert property (p_end_after_publish)
  else $error("loran_delay: ACQUIRE ended before the peak published its result");

  property p_end_result_valid;
    @(posedge clk) disable iff (!rst_n) acquire_completed |-> result_valid;
  endproperty
  a_end_result_valid :
  assert property (p_end_result_valid)
  else $error("loran_delay: ACQUIRE ended with RESULT_VALID 0");

  property p_end_record_ready;
    @(posedge clk) disable iff (!rst_n) acquire_completed && meas_state == IDLE |-> rec_valid;
  endproperty
  a_end_record_ready :
  assert property (p_end_record_ready)
  else $error("loran_delay: ACQUIRE ended to IDLE with no complete record");

  // Cover points: a window that ends before its record, one that ends after it, a trigger
  // tag dropped by an abort on its own clock, a measurement that ends on its publish clock.
  c_window_first :
  cover property (@(posedge clk) disable iff (!rst_n) win_done && !rec_seen_reg);
  c_record_first :
  cover property (@(posedge clk) disable iff (!rst_n) rec_done && !win_seen_reg);
  c_trig_on_stop :
  cover property (@(posedge clk) disable iff (!rst_n) tagged_trigger && stop);
  c_end_on_publish :
  cover property (@(posedge clk) disable iff (!rst_n) acquire_completed && pk_done);

endmodule
