// Cross-unit checker of loran_delay4: the three peak finders in lockstep, the measurement's
// end no earlier than the publish clock after the interpolator's ready, RESULT_VALID on the
// publish clock, the publish after the last write-back and the start period.
`include "loran_delay4_defs.vh"

module loran_delay4_chk #(
    parameter int SAMPLE_DIV = 1136,
    parameter int NUM_PAIRS  = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 m_adc_start,
    // measurement control
    input logic                 meas_abort,
    input logic                 soft_reset,
    input logic                 meas_win_done,
    input logic [          1:0] meas_state,
    input logic                 result_valid,
    input logic                 cmd_arm,
    input logic                 cmd_abort,
    input logic                 cmd_soft_reset,
    // STATUS.RESULT_VALID and RECORD_READY as a read in this setup phase returns them
    input logic                 status_result_valid,
    input logic                 status_record_ready,
    // correlator write-back and window end
    input logic                 acc_wr_valid,
    input logic [          8:0] acc_wr_index,
    input logic                 win_done,
    // peak finders and interpolator
    input logic [NUM_PAIRS-1:0] pk_done,
    input logic                 interp_ready,
    input logic                 interp_done
);

  localparam logic [8:0] LAST_LAG_INDEX = 9'(`L4_NUM_LAGS - 1);
  localparam int PUBLISH_MAX = `L4_PUBLISH_TARGET;
  localparam logic [1:0] ACQUIRE = `L4_STATE_ACQUIRE;

  localparam int GAP_WIDTH = $clog2(SAMPLE_DIV + 2);
  localparam logic [GAP_WIDTH-1:0] START_PERIOD = GAP_WIDTH'(SAMPLE_DIV);
  localparam int SINCE_WIDTH = $clog2(PUBLISH_MAX + 2);
  localparam logic [SINCE_WIDTH-1:0] SINCE_LIMIT = SINCE_WIDTH'(PUBLISH_MAX + 1);

  wire                    stop = meas_abort || soft_reset;
  wire                    last_write_back = acc_wr_valid && acc_wr_index == LAST_LAG_INDEX;

  // Clocks since the last write-back of a sweep (1 on the clock after it), saturating.
  logic                   wb_seen_reg;
  logic [SINCE_WIDTH-1:0] since_wb_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_seen_reg  <= 1'b0;
      since_wb_reg <= '0;
    end else if (last_write_back) begin
      wb_seen_reg  <= 1'b1;
      since_wb_reg <= SINCE_WIDTH'(1);
    end else if (since_wb_reg < SINCE_LIMIT) begin
      since_wb_reg <= since_wb_reg + 1'b1;
    end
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

  // A publish of the measurement in ACQUIRE, remembered until it leaves ACQUIRE.
  logic acquire_prev_reg;
  logic acquire_published_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acquire_prev_reg      <= 1'b0;
      acquire_published_reg <= 1'b0;
    end else begin
      acquire_prev_reg      <= meas_state == ACQUIRE;
      acquire_published_reg <= meas_state == ACQUIRE && (acquire_published_reg || interp_done);
    end
  end
  wire                  acquire_left = acquire_prev_reg && meas_state != ACQUIRE;

  // Clocks since the last rise of the start line (1 on the clock after it), saturating.
  logic                 start_prev_reg;
  logic                 start_seen_reg;
  logic [GAP_WIDTH-1:0] start_gap_reg;
  wire                  start_rise = m_adc_start && !start_prev_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_prev_reg <= 1'b0;
      start_seen_reg <= 1'b0;
      start_gap_reg  <= '0;
    end else begin
      start_prev_reg <= m_adc_start;
      if (start_rise) begin
        start_seen_reg <= 1'b1;
        start_gap_reg  <= GAP_WIDTH'(1);
      end else if (start_gap_reg <= START_PERIOD) begin
        start_gap_reg <= start_gap_reg + 1'b1;
      end
    end
  end

  // The three peak finders see one final-sweep stream: their done pulses fall on one clock.
  property p_peaks_together;
    @(posedge clk) disable iff (!rst_n) (pk_done == '0) || (pk_done == '1);
  endproperty
  a_peaks_together :
  assert property (p_peaks_together)
  else $error("loran_delay4: peak done pulses %b not on one clock", pk_done);

  // meas_ctrl ends the measurement on the interpolator's ready, not on the window's end.
  property p_win_done_is_ready;
    @(posedge clk) disable iff (!rst_n) meas_win_done == interp_ready;
  endproperty
  a_win_done_is_ready :
  assert property (p_win_done_is_ready)
  else $error("loran_delay4: meas_ctrl's win_done is not ld4_interp's ready");

  property p_ready_in_acquire;
    @(posedge clk) disable iff (!rst_n) interp_ready |-> meas_state == ACQUIRE;
  endproperty
  a_ready_in_acquire :
  assert property (p_ready_in_acquire)
  else $error("loran_delay4: interpolation ready with the measurement in state %0d", meas_state);

  // RESULT_VALID rises on the publish clock, 2 clocks after ready, on which every result and
  // so STATUS.OUT_OF_RANGE change: no STATUS word pairs it with an earlier result's flags. A
  // ready before a reset edge is not this run's: a rise within 2 clocks of one fails.
  property p_result_valid_on_publish;
    @(posedge clk) disable iff (!rst_n) $rose(
        result_valid
    ) |-> interp_done && $past(
        interp_ready, 2
    ) && clocks_since_reset_reg >= 2;
  endproperty
  a_result_valid_on_publish :
  assert property (p_result_valid_on_publish)
  else $error("loran_delay4: RESULT_VALID rose off the publish clock 2 clocks after ready");

  // A publish 2 clocks after ready shows RESULT_VALID, unless an ARM, ABORT or soft reset
  // command on the clock between cleared it.
  property p_publish_shows_result_valid;
    @(posedge clk) disable iff (!rst_n) interp_done && $past(
        interp_ready, 2
    ) && !$past(
        cmd_arm || cmd_abort || cmd_soft_reset
    ) |-> result_valid && clocks_since_reset_reg >= 2;
  endproperty
  a_publish_shows_result_valid :
  assert property (p_publish_shows_result_valid)
  else $error("loran_delay4: publish after ready without RESULT_VALID");

  // The window counts as done from the clock after ready: on that clock the measurement is
  // still in ACQUIRE unless an abort or soft reset taken on ready's clock ended it.
  property p_acquire_after_ready;
    @(posedge clk) disable iff (!rst_n) interp_ready |=> meas_state == ACQUIRE || stop;
  endproperty
  a_acquire_after_ready :
  assert property (p_acquire_after_ready)
  else $error("loran_delay4: the measurement left ACQUIRE on the clock after ready");

  // A measurement that ends, not by abort or soft reset, ends on its publish clock or later,
  // with RESULT_VALID.
  property p_end_after_publish;
    @(posedge clk) disable iff (!rst_n) acquire_left && !stop |->
      (interp_done || acquire_published_reg) && result_valid;
  endproperty
  a_end_after_publish :
  assert property (p_end_after_publish)
  else $error("loran_delay4: the measurement ended before its publish or without RESULT_VALID");

  // The first STATUS word that shows the measurement ended with its record (RECORD_READY)
  // shows RESULT_VALID with it.
  property p_record_ready_with_result;
    @(posedge clk) disable iff (!rst_n) $rose(
        status_record_ready
    ) |-> status_result_valid && clocks_since_reset_reg >= 1;
  endproperty
  a_record_ready_with_result :
  assert property (p_record_ready_with_result)
  else $error("loran_delay4: STATUS shows RECORD_READY without RESULT_VALID");

  // Publish within PUBLISH_MAX clocks of the last write-back of the final sweep, and a
  // publish for every window that ends unless an abort or soft reset drops it.
  property p_publish_bound;
    @(posedge clk) disable iff (!rst_n) interp_done |-> wb_seen_reg &&
      since_wb_reg <= SINCE_WIDTH'(PUBLISH_MAX);
  endproperty
  a_publish_bound :
  assert property (p_publish_bound)
  else $error("loran_delay4: publish %0d clocks after the last write-back", since_wb_reg);

  property p_window_gives_publish;
    @(posedge clk) disable iff (!rst_n || stop) win_done |-> ##[1:PUBLISH_MAX-1] interp_done;
  endproperty
  a_window_gives_publish :
  assert property (p_window_gives_publish)
  else $error("loran_delay4: completed window without a published result");

  // The shared start line rises exactly every SAMPLE_DIV clocks.
  property p_start_period;
    @(posedge clk) disable iff (!rst_n) start_seen_reg |->
      (start_rise == (start_gap_reg == START_PERIOD));
  endproperty
  a_start_period :
  assert property (p_start_period)
  else $error("loran_delay4: start line not exactly %0d clocks apart", SAMPLE_DIV);

  // Cover points: a publish, RESULT_VALID rising with it, an abort while the interpolation
  // runs, and a measurement that ends on its publish clock.
  c_publish :
  cover property (@(posedge clk) disable iff (!rst_n) interp_done);
  c_result_valid_rise :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      result_valid
  ) && clocks_since_reset_reg >= 1);
  c_abort_after_window :
  cover property (@(posedge clk) disable iff (!rst_n) stop && since_wb_reg < SINCE_LIMIT &&
      !interp_done);
  c_end_on_publish :
  cover property (@(posedge clk) disable iff (!rst_n) acquire_left && !stop && interp_done);

endmodule
