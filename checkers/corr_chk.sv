// Checker of the correlator: one write-back of every lag per sample of a window, in order, on
// consecutive clocks and soon after the strobe; one access per bank a clock; in every pair's
// lane no accumulator overflow and a write-back that is the lane's own sum; readback only
// while idle; priming. Bound to corr with its internal bank controls and adder operands.
module corr_chk #(
    parameter int NUM_PAIRS    = 1,
    parameter int MAX_LAG      = 146,
    parameter int ACC_WIDTH    = 26,
    parameter int WINDOW_MAX   = 1024,
    parameter int PRIME        = 292,
    parameter int LATENCY_MAX  = 15,
    parameter int READ_LATENCY = 2,
    parameter int MIN_SPACING  = 400
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           soft_reset,
    input logic                           abort,
    input logic [                   10:0] cfg_window,
    input logic                           s_valid,
    input logic                           s_trig,
    input logic                           primed,
    input logic                           busy,
    input logic                           win_done,
    input logic                           m_pk_valid,
    input logic [                    8:0] m_pk_index,
    input logic [ACC_WIDTH*NUM_PAIRS-1:0] m_pk_value,
    input logic                           m_pk_first,
    input logic                           m_pk_last,
    input logic                           acc_wr_valid,
    input logic [                    8:0] acc_wr_index,
    input logic                           rd_req,
    input logic [                    8:0] rd_index,
    input logic                           rd_valid,
    // internal: history port, per-bank read, write and readback requests, every lane's adder
    // operands and write-back value (lane p-1 for pair p)
    input logic                           hist_req,
    input logic                           hist_we,
    input logic                           even_rd,
    input logic                           even_wr,
    input logic                           even_rb,
    input logic                           odd_rd,
    input logic                           odd_wr,
    input logic                           odd_rb,
    input logic                           add_valid,
    input logic [ACC_WIDTH*NUM_PAIRS-1:0] add_acc,
    input logic [       16*NUM_PAIRS-1:0] add_product,
    input logic [ACC_WIDTH*NUM_PAIRS-1:0] wb_value
);

  localparam int NUM_LAGS = 2 * MAX_LAG + 1;
  localparam int LAST_LAG = 2 * MAX_LAG;

  // Window model from the ports: which strobes launch a sweep, how many sweeps are left, how
  // many write-backs the current sweep has made.
  wire         kill = abort || soft_reset;
  wire         win_start = s_valid && s_trig && !busy && primed && !kill;
  logic [10:0] sweeps_left;
  wire         sweep_more = s_valid && busy && (sweeps_left != 11'd0) && !kill;
  wire         sweep_launch = win_start || sweep_more;
  logic        sweep_open;
  logic [ 9:0] wr_count;
  logic [10:0] window_w;
  logic [ 9:0] prime_count;
  logic        primed_seen;
  logic        strobe_seen;
  logic [ 9:0] strobe_gap;
  logic        window_live;
  wire         last_sweep = sweep_open && (sweeps_left == 11'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeps_left <= 11'd0;
      sweep_open  <= 1'b0;
      wr_count    <= 10'd0;
      window_w    <= 11'd0;
      prime_count <= 10'd0;
      primed_seen <= 1'b0;
      strobe_seen <= 1'b0;
      strobe_gap  <= 10'd0;
      window_live <= 1'b0;
    end else begin
      if (kill || win_done) window_live <= 1'b0;
      else if (win_start) window_live <= 1'b1;
      if (win_start) begin
        sweeps_left <= cfg_window - 11'd1;
        window_w    <= cfg_window;
      end else if (sweep_more) begin
        sweeps_left <= sweeps_left - 11'd1;
      end
      if (kill) sweep_open <= 1'b0;
      else if (s_valid) sweep_open <= sweep_launch;
      if (sweep_launch) wr_count <= 10'd0;
      else if (acc_wr_valid) wr_count <= wr_count + 10'd1;
      if (soft_reset) prime_count <= 10'd0;
      else if (s_valid && (prime_count < 10'(PRIME))) prime_count <= prime_count + 10'd1;
      if (soft_reset) primed_seen <= 1'b0;
      else if (s_valid && primed) primed_seen <= 1'b1;
      if (s_valid) begin
        strobe_seen <= 1'b1;
        strobe_gap  <= 10'd1;
      end else if (strobe_gap < 10'(MIN_SPACING)) begin
        strobe_gap <= strobe_gap + 10'd1;
      end
    end
  end

  // Edges with rst_n high since the last reset edge, saturating at RESET_REACH: $past(x, N)
  // reads a clock after that reset edge only while this is at least N. A property that looks
  // back past its own first clock requires it in its consequent, so that an event the reset
  // should have cleared fails instead of matching a sample from before the reset.
  localparam int RESET_REACH = READ_LATENCY;
  int clocks_since_reset_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) clocks_since_reset_reg <= 0;
    else if (clocks_since_reset_reg < RESET_REACH)
      clocks_since_reset_reg <= clocks_since_reset_reg + 1;
  end

  // Environment: the specified strobe spacing and window sizes.
  property p_strobe_spacing;
    @(posedge clk) disable iff (!rst_n)
      (s_valid && strobe_seen) |-> (strobe_gap >= 10'(MIN_SPACING));
  endproperty
  a_strobe_spacing :
  assert property (p_strobe_spacing)
  else $error("corr: sample strobes closer than %0d clocks", MIN_SPACING);

  property p_window_legal;
    @(posedge clk) disable iff (!rst_n)
      win_start |-> (cfg_window >= 11'd1) && (cfg_window <= 11'(WINDOW_MAX));
  endproperty
  a_window_legal :
  assert property (p_window_legal)
  else $error("corr: window started with cfg_window %0d", cfg_window);

  // Every sample enters the history on the clock after its strobe.
  property p_history_write;
    @(posedge clk) disable iff (!rst_n) s_valid |=> (hist_req && hist_we);
  endproperty
  a_history_write :
  assert property (p_history_write)
  else $error("corr: sample not written into the history");

  // Priming: 292 strobes since the hard or soft reset, then high until the next reset.
  property p_primed_count;
    @(posedge clk) disable iff (!rst_n) primed == (prime_count >= 10'(PRIME));
  endproperty
  a_primed_count :
  assert property (p_primed_count)
  else $error("corr: primed %0d after %0d samples", primed, prime_count);

  // busy: from the trigger sample to win_done, cut by abort and soft reset.
  property p_busy_on_trigger;
    @(posedge clk) disable iff (!rst_n) win_start |=> busy;
  endproperty
  a_busy_on_trigger :
  assert property (p_busy_on_trigger)
  else $error("corr: trigger sample did not start a window");

  property p_busy_rise;
    @(posedge clk) disable iff (!rst_n) $rose(
        busy
    ) |-> $past(
        win_start
    ) && clocks_since_reset_reg >= 1;
  endproperty
  a_busy_rise :
  assert property (p_busy_rise)
  else $error("corr: busy without a trigger sample");

  logic kill_prev_reg;
  always_ff @(posedge clk) kill_prev_reg <= kill;
  // A disjunction after a multi-clock antecedent is not evaluated by the simulator, so each
  // such consequent is a named signal.
  wire busy_end = win_done || kill || kill_prev_reg;

  property p_busy_fall;
    @(posedge clk) disable iff (!rst_n) busy ##1 !busy |-> busy_end;
  endproperty
  a_busy_fall :
  assert property (p_busy_fall)
  else $error("corr: busy fell without win_done, abort or soft reset");

  // The final-sweep stream and win_done belong to a live window: started, not yet done, and
  // not stopped, not even on the clock of the abort or soft reset that stops it (peak and
  // meas_ctrl would otherwise complete a stopped window).
  property p_results_in_live_window;
    @(posedge clk) disable iff (!rst_n)
      (m_pk_valid || m_pk_first || m_pk_last || win_done) |-> window_live && !kill;
  endproperty
  a_results_in_live_window :
  assert property (p_results_in_live_window)
  else $error("corr: final-sweep stream or win_done outside a live window");

  property p_kill_stops;
    @(posedge clk) disable iff (!rst_n) kill |=> !busy && !acc_wr_valid && !m_pk_valid && !win_done;
  endproperty
  a_kill_stops :
  assert property (p_kill_stops)
  else $error("corr: window still running the clock after abort or soft reset");

  // Write-backs: the first under 16 clocks after the strobe, then each lag once, in order, on
  // consecutive clocks, and nothing outside a sweep.
  property p_first_writeback;
    @(posedge clk) disable iff (!rst_n || kill)
      sweep_launch |-> ##[1:LATENCY_MAX] (acc_wr_valid && (acc_wr_index == 9'd0));
  endproperty
  a_first_writeback :
  assert property (p_first_writeback)
  else $error("corr: no write-back of lag 0 within %0d clocks of the strobe", LATENCY_MAX);

  property p_writeback_in_sweep;
    @(posedge clk) disable iff (!rst_n) acc_wr_valid |-> sweep_open && (wr_count < 10'(NUM_LAGS));
  endproperty
  a_writeback_in_sweep :
  assert property (p_writeback_in_sweep)
  else $error("corr: write-back outside a sweep or beyond the last lag");

  property p_writeback_in_order;
    @(posedge clk) disable iff (!rst_n) acc_wr_valid |-> (10'(acc_wr_index) == wr_count);
  endproperty
  a_writeback_in_order :
  assert property (p_writeback_in_order)
  else $error("corr: write-back of lag %0d, expected %0d", acc_wr_index, wr_count);

  property p_writeback_consecutive;
    @(posedge clk) disable iff (!rst_n || kill)
      (acc_wr_valid && (acc_wr_index != 9'(LAST_LAG))) |=> acc_wr_valid;
  endproperty
  a_writeback_consecutive :
  assert property (p_writeback_consecutive)
  else $error("corr: gap in the write-back stream after lag %0d", $past(acc_wr_index));

  property p_sweep_complete;
    @(posedge clk) disable iff (!rst_n || kill)
      (s_valid && sweep_open) |-> (wr_count == 10'(NUM_LAGS));
  endproperty
  a_sweep_complete :
  assert property (p_sweep_complete)
  else $error("corr: next sample after only %0d of %0d write-backs", wr_count, NUM_LAGS);

  // Final sweep: every write-back streamed to peak, win_done the clock after the last one.
  property p_pk_is_writeback;
    @(posedge clk) disable iff (!rst_n)
      m_pk_valid |-> acc_wr_valid && (m_pk_index == acc_wr_index) && (m_pk_value == wb_value);
  endproperty
  a_pk_is_writeback :
  assert property (p_pk_is_writeback)
  else $error("corr: m_pk stream differs from the write-back");

  property p_pk_in_last_sweep;
    @(posedge clk) disable iff (!rst_n) acc_wr_valid && !kill |-> (m_pk_valid == last_sweep);
  endproperty
  a_pk_in_last_sweep :
  assert property (p_pk_in_last_sweep)
  else $error("corr: m_pk_valid %0d in sweep with %0d sweeps left", m_pk_valid, sweeps_left);

  property p_pk_marks;
    @(posedge clk) disable iff (!rst_n)
      (m_pk_first == (m_pk_valid && (m_pk_index == 9'd0))) &&
      (m_pk_last == (m_pk_valid && (m_pk_index == 9'(LAST_LAG))));
  endproperty
  a_pk_marks :
  assert property (p_pk_marks)
  else $error("corr: m_pk_first or m_pk_last not on lag 0 or lag %0d", LAST_LAG);

  property p_done_after_last;
    @(posedge clk) disable iff (!rst_n || kill)
      (acc_wr_valid && (acc_wr_index == 9'(LAST_LAG)) && last_sweep) |=> win_done;
  endproperty
  a_done_after_last :
  assert property (p_done_after_last)
  else $error("corr: no win_done after the last write-back of the window");

  property p_done_only_after_last;
    @(posedge clk) disable iff (!rst_n) win_done |-> $past(
        acc_wr_valid && (acc_wr_index == 9'(LAST_LAG)) && last_sweep
    ) && clocks_since_reset_reg >= 1;
  endproperty
  a_done_only_after_last :
  assert property (p_done_only_after_last)
  else $error("corr: win_done not after the last write-back of the last sweep");

  // Banks: one access a clock each (a read and a write together would need a second port).
  property p_even_one_access;
    @(posedge clk) disable iff (!rst_n) 32'(even_rd) + 32'(even_wr) + 32'(even_rb) <= 1;
  endproperty
  a_even_one_access :
  assert property (p_even_one_access)
  else $error("corr: even bank read %0d write %0d readback %0d", even_rd, even_wr, even_rb);

  property p_odd_one_access;
    @(posedge clk) disable iff (!rst_n) 32'(odd_rd) + 32'(odd_wr) + 32'(odd_rb) <= 1;
  endproperty
  a_odd_one_access :
  assert property (p_odd_one_access)
  else $error("corr: odd bank read %0d write %0d readback %0d", odd_rd, odd_wr, odd_rb);

  for (genvar lane = 0; lane < NUM_PAIRS; lane++) begin : gen_lane
    wire [ACC_WIDTH-1:0] acc = add_acc[ACC_WIDTH*lane+:ACC_WIDTH];
    wire [15:0] product = add_product[16*lane+:16];
    wire [ACC_WIDTH-1:0] wb = wb_value[ACC_WIDTH*lane+:ACC_WIDTH];

    // Adder: the bank word plus the product stays inside ACC_WIDTH bits signed.
    wire [  ACC_WIDTH:0] add_full = {acc[ACC_WIDTH-1], acc} +
        {{(ACC_WIDTH - 15) {product[15]}}, product};

    property p_no_overflow;
      @(posedge clk) disable iff (!rst_n)
        add_valid |-> (add_full[ACC_WIDTH] == add_full[ACC_WIDTH-1]);
    endproperty
    a_no_overflow :
    assert property (p_no_overflow)
    else
      $error(
          "corr: lane %0d accumulator overflow, %0d + %0d", lane, $signed(acc), $signed(product)
      );

    // Write-back: the lane's own sum of the clock before, never another lane's. The sum is
    // kept in a register here rather than taken with $past of a net of the bound unit; like
    // a $past, it holds a sum of this run only from the second edge after a reset edge.
    logic [ACC_WIDTH-1:0] sum_expect;
    always_ff @(posedge clk) sum_expect <= add_full[ACC_WIDTH-1:0];

    property p_writeback_is_sum;
      @(posedge clk) disable iff (!rst_n) acc_wr_valid |-> wb == sum_expect &&
        clocks_since_reset_reg >= 1;
    endproperty
    a_writeback_is_sum :
    assert property (p_writeback_is_sum)
    else $error("corr: lane %0d write-back is not its own accumulator plus product", lane);
  end

  // Readback: only while no window runs, legal index, fixed latency.
  property p_read_idle;
    @(posedge clk) disable iff (!rst_n) rd_req |-> !busy && (rd_index <= 9'(LAST_LAG));
  endproperty
  a_read_idle :
  assert property (p_read_idle)
  else $error("corr: readback of lag %0d while busy %0d", rd_index, busy);

  property p_read_latency;
    @(posedge clk) disable iff (!rst_n) rd_req |-> ##READ_LATENCY rd_valid;
  endproperty
  a_read_latency :
  assert property (p_read_latency)
  else $error("corr: readback not answered after %0d clocks", READ_LATENCY);

  property p_read_answers_request;
    @(posedge clk) disable iff (!rst_n) rd_valid |-> $past(
        rd_req, READ_LATENCY
    ) && clocks_since_reset_reg >= READ_LATENCY;
  endproperty
  a_read_answers_request :
  assert property (p_read_answers_request)
  else $error("corr: rd_valid without a request");

  // Cover points: the shortest and longest windows, a window started on the first primed
  // sample, a trigger ignored while busy, abort and soft reset in a window, a readback.
  c_window_w1 :
  cover property (@(posedge clk) disable iff (!rst_n) win_done && (window_w == 11'd1));
  c_window_max :
  cover property (@(posedge clk) disable iff (!rst_n) win_done && (window_w == 11'(WINDOW_MAX)));
  c_first_primed :
  cover property (@(posedge clk) disable iff (!rst_n) win_start && !primed_seen);
  c_trig_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) s_valid && s_trig && busy);
  c_abort_in_window :
  cover property (@(posedge clk) disable iff (!rst_n) abort && busy && acc_wr_valid);
  c_soft_reset_in_window :
  cover property (@(posedge clk) disable iff (!rst_n) soft_reset && busy);
  c_readback :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid);

endmodule
