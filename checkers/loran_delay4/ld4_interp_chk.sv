// Bound checker of ld4_interp (doc/loran_delay4.rst, section 6): the schedule of a run
// against a clock-count model (ready at 66, done at 68, busy 1..67, the divider loaded three
// times and done 17 clocks after each load), the input rules, and the published results:
// held between publishes, |d| <= 2^15, d = 0 for OOR or FLAT, L = k 2^16 + d, ns from L.
module ld4_interp_chk #(
    parameter int NS_PER_SAMPLE = 22720
) (
    input logic        clk,
    input logic        rst_n,
    input logic        soft_reset,
    input logic        abort,
    input logic        s_pk_done,
    input logic [26:0] s_pk_lag,
    input logic [77:0] s_pk_value,
    input logic [77:0] s_pk_prev,
    input logic [77:0] s_pk_next,
    input logic [ 2:0] s_pk_oor,
    input logic        busy,
    input logic        ready,
    input logic        done,
    input logic [26:0] result_lag,
    input logic [77:0] result_value,
    input logic [77:0] result_prev,
    input logic [77:0] result_next,
    input logic [ 2:0] result_oor,
    input logic [ 2:0] result_flat,
    input logic [50:0] result_delta,
    input logic [74:0] result_frac_lag,
    input logic [74:0] result_ns,
    // internal: the divider takes N and D at the end of this clock; its last quotient bit is
    // registered at the end of this clock
    input logic        div_load,
    input logic        div_done
);

  localparam int NUM_PAIRS = 3;
  localparam int LAG_W = 9;
  localparam int ACC_W = 26;
  localparam int DELTA_W = 17;
  localparam int FRAC_LAG_W = 25;
  localparam int NS_W = 25;
  localparam int FRAC_BITS = 16;
  localparam int MAX_LAG = 146;
  localparam int DELTA_MAX = 1 << (FRAC_BITS - 1);
  localparam int DIV_CLOCKS = FRAC_BITS + 1;
  localparam int PAIR_CLOCKS = 22;
  localparam int PAIR_FIRST = 1;
  localparam int READY_CLOCK = 66;
  localparam int PUBLISH_CLOCK = 67;
  localparam int DONE_CLOCK = 68;
  localparam int RESULTS_W = NUM_PAIRS * (LAG_W + 3 * ACC_W + 2 + DELTA_W + FRAC_LAG_W + NS_W);

  logic                  kill;
  logic                  load;
  logic                  run_live;
  // Clock of the run in progress counted from its load (the load clock is 0); 0 when none.
  logic [           6:0] run_clock;
  logic                  rst_n_prev;
  logic                  soft_reset_prev;
  logic [           1:0] div_loads;
  // div_load of the last DIV_CLOCKS clocks, bit i from i + 1 clocks ago
  logic [DIV_CLOCKS-1:0] div_load_history;
  logic [           1:0] div_dones;
  logic                  expect_ready;
  logic                  expect_done;
  logic                  expect_div_load;
  logic                  expect_div_done;

  assign kill = abort || soft_reset;
  assign run_live = (run_clock != 7'd0) && (run_clock <= 7'(PUBLISH_CLOCK));
  assign load = s_pk_done && !kill && !run_live;
  assign expect_ready = (run_clock == 7'(READY_CLOCK)) && !kill;
  assign expect_done = (run_clock == 7'(DONE_CLOCK));

  // Slot of pair p starts at PAIR_FIRST + PAIR_CLOCKS p: the divider loads at its second
  // clock and finishes DIV_CLOCKS later.
  always_comb begin
    expect_div_load = 1'b0;
    expect_div_done = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (int'(run_clock) == PAIR_FIRST + PAIR_CLOCKS * p + 1) expect_div_load = 1'b1;
      if (int'(run_clock) == PAIR_FIRST + PAIR_CLOCKS * p + 1 + DIV_CLOCKS) begin
        expect_div_done = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    rst_n_prev      <= rst_n;
    soft_reset_prev <= soft_reset;
    if (!rst_n) begin
      run_clock <= 7'd0;
    end else if (load) begin
      run_clock <= 7'd1;
    end else if (run_live && !kill) begin
      run_clock <= run_clock + 7'd1;
    end else begin
      run_clock <= 7'd0;
    end
  end

  // A hard reset cancels the divide in progress and the run: no load or finish before its edge
  // counts.
  always_ff @(posedge clk) begin
    if (!rst_n) div_load_history <= '0;
    else div_load_history <= {div_load_history[DIV_CLOCKS-2:0], div_load && !kill};
    if (!rst_n || load) begin
      div_loads <= 2'd0;
      div_dones <= 2'd0;
    end else begin
      if (div_load && !kill && div_loads != 2'd3) div_loads <= div_loads + 2'd1;
      if (div_done && !kill && div_dones != 2'd3) div_dones <= div_dones + 2'd1;
    end
  end

  // Schedule: exactly on the model's clocks and never otherwise.
  a_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ready == expect_ready)
  else $error("ld4_interp: ready %0d on run clock %0d", ready, run_clock);

  a_done_exact :
  assert property (@(posedge clk) disable iff (!rst_n) done == expect_done)
  else $error("ld4_interp: done %0d on run clock %0d", done, run_clock);

  a_busy_exact :
  assert property (@(posedge clk) disable iff (!rst_n) busy == run_live)
  else $error("ld4_interp: busy %0d on run clock %0d", busy, run_clock);

  a_ready_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) (load ##1 (!kill) [* READY_CLOCK]) |-> ready)
  else $error("ld4_interp: no ready %0d clocks after an uncut load", READY_CLOCK);

  a_done_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    (load ##1 (!kill) [* PUBLISH_CLOCK]) |=> done)
  else $error("ld4_interp: no done %0d clocks after an uncut load", DONE_CLOCK);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("ld4_interp: done longer than one clock");

  // The shared divider: loaded and finished on the schedule's clocks, 17 clocks apart,
  // three times a run.
  a_div_load_slot :
  assert property (@(posedge clk) disable iff (!rst_n) div_load == expect_div_load)
  else $error("ld4_interp: divider load %0d on run clock %0d", div_load, run_clock);

  a_div_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n) div_done == expect_div_done)
  else $error("ld4_interp: divider finish %0d on run clock %0d", div_done, run_clock);

  a_div_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((div_load && !kill) ##1 (!kill) [* DIV_CLOCKS - 1]) |=> div_done)
  else $error("ld4_interp: divider not finished %0d clocks after its load", DIV_CLOCKS);

  a_div_done_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) div_done |-> div_load_history[DIV_CLOCKS-1])
  else $error("ld4_interp: divider finished without a load %0d clocks before", DIV_CLOCKS);

  a_div_three :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (div_loads == 2'(NUM_PAIRS) && div_dones == 2'(NUM_PAIRS)))
  else $error("ld4_interp: %0d divider loads, %0d finishes in a run", div_loads, div_dones);

  // Inputs: no peak done while a run is in progress; u >= 0 and v >= 0 at an in-range load.
  a_no_load_busy :
  assert property (@(posedge clk) disable iff (!rst_n) s_pk_done |-> !busy)
  else $error("ld4_interp: peak done while a run is in progress");

  // Results: stable between publishes, cleared by a soft reset. A change is allowed on the
  // clock of done and on the clock after a hard or soft reset.
  logic [RESULTS_W-1:0] results;
  assign results = {
    result_lag,
    result_value,
    result_prev,
    result_next,
    result_oor,
    result_flat,
    result_delta,
    result_frac_lag,
    result_ns
  };

  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!done && rst_n_prev && !soft_reset_prev) |-> $stable(
      results
  ))
  else $error("ld4_interp: results changed without done or soft reset");

  a_soft_reset_clears :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset |=> results == '0)
  else $error("ld4_interp: soft reset did not clear the results");

  // Per pair: input rule at the load, and the arithmetic relations of the published set.
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    wire signed [     ACC_W-1:0] in_value = s_pk_value[p*ACC_W+:ACC_W];
    wire signed [     ACC_W-1:0] in_prev = s_pk_prev[p*ACC_W+:ACC_W];
    wire signed [     ACC_W-1:0] in_next = s_pk_next[p*ACC_W+:ACC_W];
    wire signed [     LAG_W-1:0] in_lag = s_pk_lag[p*LAG_W+:LAG_W];
    wire signed [     LAG_W-1:0] lag = result_lag[p*LAG_W+:LAG_W];
    wire signed [   DELTA_W-1:0] delta = result_delta[p*DELTA_W+:DELTA_W];
    wire signed [FRAC_LAG_W-1:0] frac_lag = result_frac_lag[p*FRAC_LAG_W+:FRAC_LAG_W];
    wire signed [      NS_W-1:0] ns = result_ns[p*NS_W+:NS_W];
    wire signed [     ACC_W-1:0] value = result_value[p*ACC_W+:ACC_W];
    wire signed [     ACC_W-1:0] prev = result_prev[p*ACC_W+:ACC_W];
    wire signed [     ACC_W-1:0] next = result_next[p*ACC_W+:ACC_W];
    longint                      u;
    longint                      v;
    longint                      quot;
    longint                      mag_expect;
    longint                      delta_expect;
    longint                      frac_abs;
    longint                      ns_abs;
    longint                      ns_expect;

    // An independent evaluation of section 6.2 from the published k, a, b, c.
    always_comb begin
      u = longint'(value) - longint'(prev);
      v = longint'(value) - longint'(next);
      quot = 0;
      if (u + v > 0) quot = ((u > v ? u - v : v - u) <<< (FRAC_BITS + 1)) / (2 * (u + v));
      mag_expect = (quot + 1) >>> 1;
      delta_expect = (result_oor[p] || u + v <= 0) ? 0 : (u < v) ? -mag_expect : mag_expect;
      frac_abs = (frac_lag < 0) ? -longint'(frac_lag) : longint'(frac_lag);
      ns_abs = (frac_abs * NS_PER_SAMPLE + longint'(DELTA_MAX)) >>> FRAC_BITS;
      ns_expect = (frac_lag < 0) ? -ns_abs : ns_abs;
    end

    a_in_range_peak :
    assert property (@(posedge clk) disable iff (!rst_n)
      (load && !s_pk_oor[p]) |-> (in_value >= in_prev && in_value >= in_next))
    else $error("ld4_interp: pair %0d loaded with a neighbour above the peak", p + 1);

    a_oor_input :
    assert property (@(posedge clk) disable iff (!rst_n)
      load |-> (s_pk_oor[p] == (in_lag == LAG_W'(MAX_LAG) || in_lag == -LAG_W'(MAX_LAG))))
    else $error("ld4_interp: pair %0d OOR %0d with lag %0d", p + 1, s_pk_oor[p], longint'(in_lag));

    a_delta_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (int'(delta) >= -DELTA_MAX && int'(delta) <= DELTA_MAX))
    else $error("ld4_interp: pair %0d |d| = %0d above 2^15", p + 1, longint'(delta));

    a_delta_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      (result_oor[p] || result_flat[p]) |-> delta == '0)
    else $error("ld4_interp: pair %0d d = %0d with OOR or FLAT", p + 1, longint'(delta));

    a_oor_flat_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(result_oor[p] && result_flat[p]))
    else $error("ld4_interp: pair %0d OOR and FLAT together", p + 1);

    a_frac_lag :
    assert property (@(posedge clk) disable iff (!rst_n)
      longint'(frac_lag) == longint'(lag) * (longint'(1) <<< FRAC_BITS) + longint'(delta))
    else
      $error(
          "ld4_interp: pair %0d L = %0d, k = %0d, d = %0d",
          p + 1,
          longint'(frac_lag),
          longint'(lag),
          longint'(delta)
      );

    a_flat_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (result_flat[p] == (!result_oor[p] && u + v <= 0)))
    else $error("ld4_interp: pair %0d FLAT %0d with u + v = %0d", p + 1, result_flat[p], u + v);

    a_delta_exact :
    assert property (@(posedge clk) disable iff (!rst_n) done |-> longint'(delta) == delta_expect)
    else
      $error(
          "ld4_interp: pair %0d d = %0d, section 6.2 gives %0d",
          p + 1,
          longint'(delta),
          delta_expect
      );

    a_ns_of_lag :
    assert property (@(posedge clk) disable iff (!rst_n) longint'(ns) == ns_expect)
    else
      $error(
          "ld4_interp: pair %0d ns = %0d for L = %0d, expected %0d",
          p + 1,
          longint'(ns),
          longint'(frac_lag),
          ns_expect
      );
  end

  // Cover points: each case of section 6.3 at a load, a result of each flag, and an abort or
  // soft reset in a run, on the clock of ready, of the publish and of done.
  logic load_oor;
  logic load_flat;
  logic load_symmetric;
  logic load_left_equal;
  logic load_right_equal;
  always_comb begin
    load_oor         = 1'b0;
    load_flat        = 1'b0;
    load_symmetric   = 1'b0;
    load_left_equal  = 1'b0;
    load_right_equal = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      logic signed [ACC_W-1:0] b_value;
      logic signed [ACC_W-1:0] a_value;
      logic signed [ACC_W-1:0] c_value;
      b_value = s_pk_value[p*ACC_W+:ACC_W];
      a_value = s_pk_prev[p*ACC_W+:ACC_W];
      c_value = s_pk_next[p*ACC_W+:ACC_W];
      if (s_pk_oor[p]) load_oor = 1'b1;
      else if (a_value == b_value && c_value == b_value) load_flat = 1'b1;
      else if (a_value == b_value) load_left_equal = 1'b1;
      else if (c_value == b_value) load_right_equal = 1'b1;
      else if (b_value - a_value == b_value - c_value) load_symmetric = 1'b1;
    end
  end

  c_load_oor :
  cover property (@(posedge clk) disable iff (!rst_n) load && load_oor);
  c_load_flat :
  cover property (@(posedge clk) disable iff (!rst_n) load && load_flat);
  c_load_symmetric :
  cover property (@(posedge clk) disable iff (!rst_n) load && load_symmetric);
  c_load_left_equal :
  cover property (@(posedge clk) disable iff (!rst_n) load && load_left_equal);
  c_load_right_equal :
  cover property (@(posedge clk) disable iff (!rst_n) load && load_right_equal);
  c_done_oor :
  cover property (@(posedge clk) disable iff (!rst_n) done && result_oor != '0);
  c_done_flat :
  cover property (@(posedge clk) disable iff (!rst_n) done && result_flat != '0);
  c_abort_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) abort && busy);
  c_soft_reset_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) soft_reset && busy);
  c_abort_on_ready :
  cover property (@(posedge clk) disable iff (!rst_n) abort && run_clock == 7'(READY_CLOCK));
  c_abort_on_publish :
  cover property (@(posedge clk) disable iff (!rst_n) abort && run_clock == 7'(PUBLISH_CLOCK));
  c_soft_reset_on_done :
  cover property (@(posedge clk) disable iff (!rst_n) soft_reset && done);

endmodule
