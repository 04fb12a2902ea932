// Checker for peak: the incoming final-sweep stream as assumptions made visible, and the
// result rules: stable except on done, lag in range, OOR iff the lag is at an end, done only
// after a sweep's last lag, the reported lag the sweep's argmax under the tie rule (smaller
// |k| wins, -k before +k) with its value and neighbours R[k+-1].
module peak_chk #(
    parameter int MAX_LAG = 146
) (
    input logic        clk,
    input logic        rst_n,
    input logic        soft_reset,
    input logic        abort,
    input logic        s_pk_valid,
    input logic [ 8:0] s_pk_index,
    input logic [25:0] s_pk_value,
    input logic        s_pk_first,
    input logic        s_pk_last,
    input logic        done,
    input logic [ 8:0] result_lag,
    input logic [25:0] result_value,
    input logic [25:0] result_prev,
    input logic [25:0] result_next,
    input logic        result_oor,
    // internal: a compared lag, and the outcome of its value and magnitude compares
    input logic        compare_valid,
    input logic        value_equal,
    input logic        closer
);

  // The specification's bound on the latency from the last lag to done.
  localparam int DONE_MAX_LATENCY = 4;
  localparam logic [8:0] LAST_INDEX = 9'(2 * MAX_LAG);
  localparam logic signed [8:0] LAG_MIN = -9'(MAX_LAG);
  localparam logic signed [8:0] LAG_MAX = 9'(MAX_LAG);
  localparam int NUM_LAGS = 2 * MAX_LAG + 1;

  // Largest value of the sweep in progress and of the last complete one; a sweep counts as
  // complete when its first lag came after the last soft reset or abort.
  logic               rst_n_prev;
  logic               soft_reset_prev;
  logic               sweep_open;
  logic signed [25:0] sweep_max;
  logic signed [25:0] sweep_max_final;
  logic               lag_at_end;
  // Values of the sweep in progress, and a copy of the last complete one taken with its last
  // lag, so that a following sweep cannot overwrite them before done.
  logic        [25:0] sweep_values    [NUM_LAGS];
  logic        [25:0] final_values    [NUM_LAGS];
  int                 winner_index;
  logic        [25:0] winner_value;
  logic        [25:0] winner_prev;
  logic        [25:0] winner_next;
  // The winner so far of the sweep in progress, and of the last complete sweep, under the
  // tie rule.
  int                 run_index;
  logic        [25:0] run_value;
  int                 expected_index;

  assign lag_at_end = ($signed(result_lag) == LAG_MIN) || ($signed(result_lag) == LAG_MAX);

  always_ff @(posedge clk) begin
    rst_n_prev      <= rst_n;
    soft_reset_prev <= soft_reset;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || abort) begin
      sweep_open <= 1'b0;
    end else if (s_pk_valid && s_pk_first) begin
      sweep_open <= 1'b1;
    end else if (s_pk_valid && s_pk_last) begin
      sweep_open <= 1'b0;
    end
  end

  // Edges with rst_n high since the last reset edge, saturating at RESET_REACH: $past(x, N)
  // reads a clock after that reset edge only while this is at least N. A property that looks
  // back past its own first clock requires it in its consequent, so that an event the reset
  // should have cleared fails instead of matching a sample from before the reset.
  localparam int RESET_REACH = DONE_MAX_LATENCY;
  int clocks_since_reset_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) clocks_since_reset_reg <= 0;
    else if (clocks_since_reset_reg < RESET_REACH)
      clocks_since_reset_reg <= clocks_since_reset_reg + 1;
  end

  always_comb begin
    winner_index = int'($signed(result_lag)) + MAX_LAG;
    winner_value = '0;
    winner_prev  = '0;
    winner_next  = '0;
    if (winner_index >= 0 && winner_index < NUM_LAGS) winner_value = final_values[winner_index];
    if (winner_index >= 1 && winner_index < NUM_LAGS) winner_prev = final_values[winner_index-1];
    if (winner_index >= 0 && winner_index < NUM_LAGS - 1) begin
      winner_next = final_values[winner_index+1];
    end
  end

  function automatic int lag_magnitude(input int index);
    return (index < MAX_LAG) ? MAX_LAG - index : index - MAX_LAG;
  endfunction

  // Lags in sweep order: a later lag wins only with a larger value, or an equal one at a
  // strictly smaller |k|; so of -k and +k with equal values, -k (visited first) stays.
  wire run_replace = s_pk_first || ($signed(
      s_pk_value
  ) > $signed(
      run_value
  )) || (s_pk_value == run_value && lag_magnitude(
      int'(s_pk_index)
  ) < lag_magnitude(
      run_index
  ));

  always_ff @(posedge clk) begin
    if (s_pk_valid) begin
      if (run_replace) begin
        run_index <= int'(s_pk_index);
        run_value <= s_pk_value;
      end
      if (s_pk_last) expected_index <= run_replace ? int'(s_pk_index) : run_index;
    end
  end

  always_ff @(posedge clk) begin
    if (s_pk_valid && int'(s_pk_index) < NUM_LAGS) begin
      sweep_values[s_pk_index] <= s_pk_value;
      if (s_pk_last) begin
        for (int i = 0; i < NUM_LAGS - 1; i++) final_values[i] <= sweep_values[i];
        final_values[NUM_LAGS-1] <= s_pk_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_pk_valid) begin
      if (s_pk_first || $signed(s_pk_value) > sweep_max) sweep_max <= $signed(s_pk_value);
      if (s_pk_last) begin
        sweep_max_final <= ($signed(s_pk_value) > sweep_max) ? $signed(s_pk_value) : sweep_max;
      end
    end
  end

  // Incoming stream: indices 0..2*MAX_LAG in order on consecutive clocks, first with 0 and
  // last with 2*MAX_LAG. A sweep may be cut short, never resumed after a gap or a reset edge.
  property p_index_range;
    @(posedge clk) disable iff (!rst_n) s_pk_valid |-> (s_pk_index <= LAST_INDEX);
  endproperty
  a_index_range :
  assert property (p_index_range)
  else $error("peak: stream index %0d out of range", s_pk_index);

  property p_first_index;
    @(posedge clk) disable iff (!rst_n) s_pk_first |-> (s_pk_valid && s_pk_index == 9'd0);
  endproperty
  a_first_index :
  assert property (p_first_index)
  else $error("peak: s_pk_first without index 0");

  property p_last_index;
    @(posedge clk) disable iff (!rst_n) s_pk_last |-> (s_pk_valid && s_pk_index == LAST_INDEX);
  endproperty
  a_last_index :
  assert property (p_last_index)
  else $error("peak: s_pk_last without index %0d", LAST_INDEX);

  property p_consecutive;
    @(posedge clk) disable iff (!rst_n) (s_pk_valid && !s_pk_first) |-> ($past(
        s_pk_valid
    ) && s_pk_index == $past(
        s_pk_index
    ) + 9'd1 && clocks_since_reset_reg >= 1);
  endproperty
  a_consecutive :
  assert property (p_consecutive)
  else $error("peak: stream index %0d does not follow the previous clock's", s_pk_index);

  // Results: updated only with done, cleared by hard and soft reset, lag inside the range,
  // OOR exactly at the ends of the range.
  property p_results_hold;
    @(posedge clk) disable iff (!rst_n) (!done && rst_n_prev && !soft_reset_prev) |-> ($stable(
        result_lag
    ) && $stable(
        result_value
    ) && $stable(
        result_prev
    ) && $stable(
        result_next
    ) && $stable(
        result_oor
    ));
  endproperty
  a_results_hold :
  assert property (p_results_hold)
  else $error("peak: results changed without done");

  property p_soft_reset_clears;
    @(posedge clk) disable iff (!rst_n) soft_reset |=> (!done && result_lag == '0 &&
      result_value == '0 && result_prev == '0 && result_next == '0 && !result_oor);
  endproperty
  a_soft_reset_clears :
  assert property (p_soft_reset_clears)
  else $error("peak: soft reset did not clear the results");

  // The clock after a hard reset edge, which p_results_hold leaves out, shows the cleared
  // results.
  property p_hard_reset_clears;
    @(posedge clk) disable iff (!rst_n) !rst_n_prev |-> (!done && result_lag == '0 &&
      result_value == '0 && result_prev == '0 && result_next == '0 && !result_oor);
  endproperty
  a_hard_reset_clears :
  assert property (p_hard_reset_clears)
  else $error("peak: hard reset did not clear the results");

  property p_lag_range;
    @(posedge clk) disable iff (!rst_n) ($signed(
        result_lag
    ) >= LAG_MIN) && ($signed(
        result_lag
    ) <= LAG_MAX);
  endproperty
  a_lag_range :
  assert property (p_lag_range)
  else $error("peak: result_lag %0d outside -%0d..%0d", $signed(result_lag), MAX_LAG, MAX_LAG);

  property p_oor_iff_end;
    @(posedge clk) disable iff (!rst_n) result_oor == lag_at_end;
  endproperty
  a_oor_iff_end :
  assert property (p_oor_iff_end)
  else $error("peak: result_oor %0d with lag %0d", result_oor, $signed(result_lag));

  // done: a one-clock pulse, only within DONE_MAX_LATENCY clocks after a last lag, and after
  // every complete sweep, carrying the sweep's largest value.
  property p_done_pulse;
    @(posedge clk) disable iff (!rst_n) done |=> !done;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse)
  else $error("peak: done longer than one clock");

  property p_done_after_last;
    @(posedge clk) disable iff (!rst_n) done |-> (($past(
        s_pk_last, 1
    ) && clocks_since_reset_reg >= 1) || ($past(
        s_pk_last, 2
    ) && clocks_since_reset_reg >= 2) || ($past(
        s_pk_last, 3
    ) && clocks_since_reset_reg >= 3) || ($past(
        s_pk_last, 4
    ) && clocks_since_reset_reg >= 4));
  endproperty
  a_done_after_last :
  assert property (p_done_after_last)
  else $error("peak: done without s_pk_last in the %0d clocks before", DONE_MAX_LATENCY);

  property p_done_for_sweep;
    @(posedge clk) disable iff (!rst_n || soft_reset || abort)
      (s_pk_valid && s_pk_last && sweep_open) |-> ##[1:DONE_MAX_LATENCY] done;
  endproperty
  a_done_for_sweep :
  assert property (p_done_for_sweep)
  else $error("peak: no done within %0d clocks of a complete sweep", DONE_MAX_LATENCY);

  property p_done_value_is_max;
    @(posedge clk) disable iff (!rst_n) done |-> ($signed(
        result_value
    ) == sweep_max_final);
  endproperty
  a_done_value_is_max :
  assert property (p_done_value_is_max)
  else
    $error(
        "peak: result_value %0d is not the sweep maximum %0d",
        $signed(
            result_value
        ),
        sweep_max_final
    );

  property p_done_tie_rule;
    @(posedge clk) disable iff (!rst_n) done |-> (int'($signed(
        result_lag
    )) + MAX_LAG == expected_index);
  endproperty
  a_done_tie_rule :
  assert property (p_done_tie_rule)
  else
    $error(
        "peak: result_lag %0d, the sweep's winner under the tie rule is lag %0d",
        $signed(
            result_lag
        ),
        expected_index - MAX_LAG
    );

  property p_done_neighbours;
    @(posedge clk) disable iff (!rst_n) done |-> (result_value == winner_value &&
      result_prev == winner_prev && result_next == winner_next);
  endproperty
  a_done_neighbours :
  assert property (p_done_neighbours)
  else
    $error(
        "peak: value %0d, prev %0d, next %0d; the sweep has %0d, %0d, %0d at lag %0d",
        $signed(
            result_value
        ),
        $signed(
            result_prev
        ),
        $signed(
            result_next
        ),
        $signed(
            winner_value
        ),
        $signed(
            winner_prev
        ),
        $signed(
            winner_next
        ),
        $signed(
            result_lag
        )
    );

  // Cover points: a peak at each end, a peak inside, a tie won by the smaller |lag|, a tie kept
  // by the earlier lag.
  c_peak_at_min :
  cover property (@(posedge clk) disable iff (!rst_n) done && $signed(result_lag) == LAG_MIN);
  c_peak_at_max :
  cover property (@(posedge clk) disable iff (!rst_n) done && $signed(result_lag) == LAG_MAX);
  c_peak_inside :
  cover property (@(posedge clk) disable iff (!rst_n) done && !result_oor);
  c_tie_closer :
  cover property (@(posedge clk) disable iff (!rst_n) compare_valid && value_equal && closer);
  c_tie_kept :
  cover property (@(posedge clk) disable iff (!rst_n) compare_valid && value_equal && !closer);

endmodule
