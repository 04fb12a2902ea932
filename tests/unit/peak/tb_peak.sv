// Unit bench for peak: final-sweep streams of 293 lags against an argmax model with the tie
// rules of the specification; done latency, result hold between dones, soft and hard reset,
// ABORT in mid-sweep and on each clock from the last lag to done.
`include "loran_delay_defs.vh"

module tb_peak;

  localparam int MAX_LAG = `LD_MAX_LAG;
  localparam int NUM_LAGS = `LD_NUM_LAGS;
  localparam int VALUE_MAX = (1 << 25) - 1;
  localparam int VALUE_MIN = -(1 << 25);
  localparam int DONE_LATENCY_MAX = 4;
  localparam int DONE_CLOCKS = 3;  // done follows the last lag by 3 clocks
  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int FAIL_PRINT_MAX = 20;

  typedef struct {
    int lag;
    int value;
    int prev;
    int next;
    bit oor;
  } result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  logic abort = 1'b0;
  logic s_pk_valid = 1'b0;
  logic [8:0] s_pk_index = '0;
  logic [25:0] s_pk_value = '0;
  logic s_pk_first = 1'b0;
  logic s_pk_last = 1'b0;
  wire done;
  wire [8:0] result_lag;
  wire [25:0] result_value;
  wire [25:0] result_prev;
  wire [25:0] result_next;
  wire result_oor;

  always #10 clk = ~clk;

  peak dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .abort       (abort),
      .s_pk_valid  (s_pk_valid),
      .s_pk_index  (s_pk_index),
      .s_pk_value  (s_pk_value),
      .s_pk_first  (s_pk_first),
      .s_pk_last   (s_pk_last),
      .done        (done),
      .result_lag  (result_lag),
      .result_value(result_value),
      .result_prev (result_prev),
      .result_next (result_next),
      .result_oor  (result_oor)
  );

  // ---------------------------------------------------------------------------------------
  // Reference model: greater value wins; on a tie the smaller |k| wins, and of +k and -k the
  // one visited first (-k) stays.
  function automatic int abs_int(input int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic result_t peak_model(input int values[NUM_LAGS]);
    result_t result;
    int best;
    best = 0;
    for (int kk = 1; kk < NUM_LAGS; kk++) begin
      if (values[kk] > values[best] || (values[kk] == values[best] && abs_int(
              kk - MAX_LAG
          ) < abs_int(
              best - MAX_LAG
          )))
        best = kk;
    end
    result.lag   = best - MAX_LAG;
    result.value = values[best];
    result.prev  = (best > 0) ? values[best-1] : 0;
    result.next  = (best < NUM_LAGS - 1) ? values[best+1] : 0;
    result.oor   = (best == 0) || (best == NUM_LAGS - 1);
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Monitor: results hold except on done (or after a reset, when they read 0); done comes
  // 1 to 4 clocks after the last lag and carries the model's result.
  int unsigned cycle = 0;
  int fail_count = 0;
  int sweep_count = 0;
  int done_count = 0;
  int oor_count = 0;
  int aborts_dropped = 0;
  int aborts_after_done = 0;
  int latency_min = 0;
  int latency_max = 0;
  bit checking = 1'b0;
  bit pending = 1'b0;
  result_t pending_result;
  int pending_last_cycle = 0;
  bit reset_seen = 1'b0;  // rst_n low or soft_reset at the last edge
  logic [8:0] held_lag;
  logic [25:0] held_value;
  logic [25:0] held_prev;
  logic [25:0] held_next;
  logic held_oor;

  task automatic fail(input string msg);
    fail_count++;
    if (fail_count <= FAIL_PRINT_MAX) $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  function automatic string result_text(input logic [8:0] lag, input logic [25:0] value,
                                        input logic [25:0] prev, input logic [25:0] next,
                                        input logic oor);
    return $sformatf(
        "lag %0d value %0d prev %0d next %0d oor %b",
        $signed(
            lag
        ),
        $signed(
            value
        ),
        $signed(
            prev
        ),
        $signed(
            next
        ),
        oor
    );
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL watchdog: %0d cycles without finishing", CYCLE_LIMIT);
      $finish;
    end
    reset_seen = !rst_n || soft_reset;
    if (!rst_n) checking = 1'b1;
  end

  always @(negedge clk) begin
    if (checking) begin
      if (reset_seen) begin
        if (done !== 1'b0) fail("done during reset");
        if (result_lag !== 9'd0 || result_value !== 26'd0 || result_prev !== 26'd0 ||
            result_next !== 26'd0 || result_oor !== 1'b0)
          fail($sformatf(
               "after reset: %s, expected all 0",
               result_text(
                   result_lag, result_value, result_prev, result_next, result_oor
               )
               ));
        pending = 1'b0;
      end else if (done === 1'b1) begin
        int latency;
        done_count++;
        if (!pending) fail("done with no sweep outstanding");
        else begin
          latency = int'(cycle) - pending_last_cycle;
          if (done_count == 1 || latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (latency < 1 || latency > DONE_LATENCY_MAX)
            fail($sformatf("done %0d clocks after the last lag", latency));
          if ($signed(
                  result_lag
              ) !== pending_result.lag || $signed(
                  result_value
              ) !== pending_result.value || $signed(
                  result_prev
              ) !== pending_result.prev || $signed(
                  result_next
              ) !== pending_result.next || result_oor !== pending_result.oor)
            fail($sformatf(
                 "sweep %0d: got %s, expected lag %0d value %0d prev %0d next %0d oor %b",
                 sweep_count,
                 result_text(
                     result_lag, result_value, result_prev, result_next, result_oor
                 ),
                 pending_result.lag,
                 pending_result.value,
                 pending_result.prev,
                 pending_result.next,
                 pending_result.oor
                 ));
          if (pending_result.oor) oor_count++;
        end
        pending = 1'b0;
      end else begin
        if (done !== 1'b0) fail($sformatf("done is %b", done));
        if (result_lag !== held_lag || result_value !== held_value || result_prev !== held_prev ||
            result_next !== held_next || result_oor !== held_oor)
          fail($sformatf(
               "results changed without done: %s, held %s",
               result_text(
                   result_lag, result_value, result_prev, result_next, result_oor
               ),
               result_text(
                   held_lag, held_value, held_prev, held_next, held_oor
               )
               ));
        if (pending && int'(cycle) - pending_last_cycle > DONE_LATENCY_MAX) begin
          fail($sformatf("no done within %0d clocks of the last lag", DONE_LATENCY_MAX));
          pending = 1'b0;
        end
      end
      held_lag   = result_lag;
      held_value = result_value;
      held_prev  = result_prev;
      held_next  = result_next;
      held_oor   = result_oor;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus

  // Between sweeps the data lines carry junk that the unit must ignore.
  task automatic idle_bus();
    s_pk_valid = 1'b0;
    s_pk_first = 1'b0;
    s_pk_last  = 1'b0;
    s_pk_index = 9'($urandom);
    s_pk_value = 26'($urandom);
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) begin
      @(negedge clk);
      idle_bus();
    end
  endtask

  // One final sweep, kk = 0..292 on consecutive clocks; stop_after < NUM_LAGS cuts it short
  // with a soft reset in its place.
  task automatic sweep(input int values[NUM_LAGS], input int stop_after = NUM_LAGS);
    for (int kk = 0; kk < NUM_LAGS; kk++) begin
      @(negedge clk);
      if (kk == stop_after) begin
        idle_bus();
        soft_reset = 1'b1;
        @(negedge clk);
        soft_reset = 1'b0;
        return;
      end
      s_pk_valid = 1'b1;
      s_pk_index = 9'(kk);
      s_pk_value = 26'(values[kk]);
      s_pk_first = (kk == 0);
      s_pk_last  = (kk == NUM_LAGS - 1);
    end
    pending_result = peak_model(values);
    pending_last_cycle = int'(cycle);
    pending = 1'b1;
    sweep_count++;
    @(negedge clk);
    idle_bus();
  endtask

  // A final sweep with an ABORT pulse on clock abort_clock, counted from the clock of lag 0.
  // Up to the last lag (292) the pulse stands in for that lag and ends the stream, as corr
  // masks its final-sweep stream on the abort clock and stops; after it, the pulse lands
  // abort_clock - 292 clocks after the last lag. On the three clocks from the last lag to
  // done the sweep is still in the pipeline and is dropped: no done, the results held. On
  // the clock of done (3 clocks after the last lag) and later the sweep has been published.
  task automatic sweep_abort(input int values[NUM_LAGS], input int abort_clock);
    int after_last;
    after_last = abort_clock - (NUM_LAGS - 1);
    for (int kk = 0; kk < NUM_LAGS; kk++) begin
      @(negedge clk);
      if (kk == abort_clock) begin
        idle_bus();
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        aborts_dropped++;
        return;
      end
      s_pk_valid = 1'b1;
      s_pk_index = 9'(kk);
      s_pk_value = 26'(values[kk]);
      s_pk_first = (kk == 0);
      s_pk_last  = (kk == NUM_LAGS - 1);
    end
    if (after_last >= DONE_CLOCKS) begin
      pending_result = peak_model(values);
      pending_last_cycle = int'(cycle);
      pending = 1'b1;
      sweep_count++;
      aborts_after_done++;
    end else begin
      aborts_dropped++;
    end
    for (int d = 1; d <= after_last; d++) begin
      @(negedge clk);
      idle_bus();
    end
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    idle_bus();
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    idle_bus();
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
  endtask

  task automatic spaced_sweep(input int values[NUM_LAGS]);
    sweep(values);
    // Final sweeps are at least a sample period apart less one sweep.
    idle(int'($urandom_range(110, 300)));
  endtask

  task automatic pulse_soft_reset();
    @(negedge clk);
    idle_bus();
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
  endtask

  function automatic void fill(output int values[NUM_LAGS], input int value);
    foreach (values[kk]) values[kk] = value;
  endfunction

  function automatic int random_value(input int mode);
    case (mode)
      0: return int'($urandom_range(0, 6)) - 3;
      1: begin
        int choices[5] = '{VALUE_MIN, -1, 0, 1, VALUE_MAX};
        return choices[$urandom_range(0, 4)];
      end
      2: return int'($urandom_range(0, 1)) ? VALUE_MAX : VALUE_MIN;
      3: return int'($urandom_range(0, 2000)) - 1000;
      default: return $signed(26'($urandom));
    endcase
  endfunction

  int int_list_k[] = '{1, 2, 7, 73, 145, 146};
  // Abort clocks from lag 0 of a final sweep: lag 0, mid-sweep, the lag before the last, the
  // last lag (292), the two clocks after it, done (295) and the two clocks after done.
  int int_list_abort[] = '{0, 150, 291, 292, 293, 294, 295, 296, 297};

  task automatic run_directed();
    int values[NUM_LAGS];
    // All equal: k = 0 wins.
    fill(values, 0);
    spaced_sweep(values);
    fill(values, 1000);
    spaced_sweep(values);
    fill(values, VALUE_MIN);
    spaced_sweep(values);
    // +k against -k at equal value: -k wins, for several k.
    foreach (int_list_k[i]) begin
      fill(values, -5);
      values[MAX_LAG+int_list_k[i]] = 50;
      values[MAX_LAG-int_list_k[i]] = 50;
      if (int_list_k[i] < MAX_LAG) begin
        values[MAX_LAG-int_list_k[i]-1] = 7;
        values[MAX_LAG-int_list_k[i]+1] = -9;
      end
      spaced_sweep(values);
    end
    // Equal values at different |k|: the smaller |k| wins, whichever is visited first.
    fill(values, 0);
    values[MAX_LAG-10] = 50;
    values[MAX_LAG+3]  = 50;
    spaced_sweep(values);
    fill(values, 0);
    values[MAX_LAG+10] = 50;
    values[MAX_LAG-3]  = 50;
    spaced_sweep(values);
    fill(values, 0);
    values[MAX_LAG-140] = 50;
    values[MAX_LAG-20]  = 50;
    values[MAX_LAG+100] = 50;
    spaced_sweep(values);
    fill(values, 0);
    values[MAX_LAG+1] = 50;
    values[MAX_LAG+2] = 50;
    values[MAX_LAG-1] = 50;
    spaced_sweep(values);
    // A greater value at a larger |k| beats a smaller |k|.
    fill(values, 0);
    values[MAX_LAG]     = 10;
    values[MAX_LAG+100] = 11;
    spaced_sweep(values);
    // Peaks at the ends: out of range, the missing neighbour reads 0.
    fill(values, 3);
    values[0] = 100;
    values[1] = 77;
    spaced_sweep(values);
    fill(values, 3);
    values[NUM_LAGS-1] = 100;
    values[NUM_LAGS-2] = -77;
    spaced_sweep(values);
    fill(values, 3);
    values[0] = 100;
    values[NUM_LAGS-1] = 100;
    spaced_sweep(values);
    fill(values, 3);
    values[0] = 100;
    values[MAX_LAG] = 100;
    spaced_sweep(values);
    // Next to the ends: both neighbours real.
    fill(values, 3);
    values[1] = 100;
    values[0] = -31;
    values[2] = 29;
    spaced_sweep(values);
    fill(values, 3);
    values[NUM_LAGS-2] = 100;
    values[NUM_LAGS-1] = 41;
    values[NUM_LAGS-3] = -43;
    spaced_sweep(values);
    // Ramps: the peak at the far end of each.
    foreach (values[kk]) values[kk] = kk * 1000 - 100000;
    spaced_sweep(values);
    foreach (values[kk]) values[kk] = -kk * 1000 + 100000;
    spaced_sweep(values);
    // Signed compare at full scale.
    fill(values, VALUE_MIN);
    values[MAX_LAG+1] = VALUE_MAX;
    values[MAX_LAG]   = VALUE_MAX - 1;
    values[MAX_LAG+2] = VALUE_MIN + 1;
    spaced_sweep(values);
    fill(values, VALUE_MIN);
    values[MAX_LAG-77] = -1;
    values[MAX_LAG+77] = -2;
    spaced_sweep(values);
    // Soft reset clears the results; the next sweep is computed afresh.
    pulse_soft_reset();
    idle(50);
    fill(values, 5);
    values[MAX_LAG+60] = 900;
    spaced_sweep(values);
    // Soft reset in mid-sweep, then a full sweep whose best is below the cut sweep's.
    fill(values, 0);
    values[MAX_LAG-100] = VALUE_MAX;
    sweep(values, 120);
    idle(150);
    fill(values, -400);
    values[MAX_LAG+20] = -300;
    spaced_sweep(values);
    // Soft reset on the clock after done.
    fill(values, 8);
    values[MAX_LAG-5] = 12;
    sweep(values);
    repeat (3) @(negedge clk);
    pulse_soft_reset();
    idle(130);
    // ABORT while idle keeps the results; no done follows.
    pulse_abort();
    idle(150);
    // ABORT in mid-sweep, on the first and on the last lag, and on every clock from the last
    // lag to two clocks past done. Each dropped sweep holds a far better peak than the sweep
    // after it, which must be computed afresh.
    foreach (int_list_abort[i]) begin
      fill(values, 0);
      values[MAX_LAG+int_list_abort[i]%97-40] = VALUE_MAX - i;
      values[NUM_LAGS-1] = VALUE_MAX - 100;
      sweep_abort(values, int_list_abort[i]);
      idle(int'($urandom_range(110, 200)));
      fill(values, -7);
      values[MAX_LAG+i-5] = 300 + i;
      spaced_sweep(values);
    end
    // Back-to-back sweeps at the shortest spacing the stream allows.
    fill(values, 0);
    values[MAX_LAG+33] = 1;
    sweep(values);
    idle(110);
    values[MAX_LAG-33] = 1;
    sweep(values);
    idle(110);
  endtask

  task automatic run_random(input int count);
    int values[NUM_LAGS];
    for (int i = 0; i < count; i++) begin
      int mode;
      mode = i % 6;
      foreach (values[kk]) values[kk] = random_value(mode == 5 ? 0 : mode);
      // Symmetric sweeps put every maximum on a +k/-k tie.
      if (mode == 5) for (int kk = 0; kk < MAX_LAG; kk++) values[NUM_LAGS-1-kk] = values[kk];
      spaced_sweep(values);
      if (i % 37 == 36) begin
        pulse_soft_reset();
        idle(int'($urandom_range(110, 200)));
      end
      if (i % 23 == 11) begin
        sweep_abort(values, int'($urandom_range(NUM_LAGS - 4, NUM_LAGS + DONE_CLOCKS + 1)));
        idle(int'($urandom_range(110, 200)));
      end
    end
  endtask

  initial begin
    string test_case;
    if (!$value$plusargs("case=%s", test_case)) test_case = "directed";
    $display("tb_peak: case %s", test_case);
    idle_bus();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(20);
    if (test_case == "directed") run_directed();
    else run_random(300);
    // A hard reset clears the results too.
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    idle(10);
    if (pending) fail("sweep still without done at the end");
    if (done_count != sweep_count)
      fail($sformatf("%0d dones for %0d sweeps", done_count, sweep_count));
    if (sweep_count < 20) fail($sformatf("only %0d sweeps", sweep_count));
    if (test_case == "directed" && oor_count < 4) fail("out-of-range peaks not exercised");
    if (test_case == "directed" && (aborts_dropped != 6 || aborts_after_done != 3))
      fail($sformatf(
           "%0d sweeps dropped and %0d published around an ABORT, expected 6 and 3",
           aborts_dropped,
           aborts_after_done
           ));
    $display("tb_peak: %0d sweeps dropped by an ABORT, %0d published before it", aborts_dropped,
             aborts_after_done);
    $display(
        "MEASURE peak done latency (%s): min %0d max %0d clocks after the last lag over %0d sweeps",
        test_case, latency_min, latency_max, sweep_count);
    if (fail_count == 0) $display("PASS tb_peak %s", test_case);
    else $display("FAIL tb_peak %s: %0d checks failed", test_case, fail_count);
    $finish;
  end

endmodule
