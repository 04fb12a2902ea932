// Formal harness of ld4_interp: the shared divider finishes exactly 17 clocks after each
// load, three loads a run on the schedule's clocks; ready exactly 66 and done exactly 68
// clocks after a load that no abort or soft reset cut, never otherwise; no publish after an
// abort or soft reset in the run, and the results change only on a publish or soft reset.
// Every input is free, peak done pulses included (one that comes in a run is not taken).
module ld4_interp_div_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        soft_reset,
    input wire        abort,
    input wire        s_pk_done,
    input wire [26:0] s_pk_lag,
    input wire [77:0] s_pk_value,
    input wire [77:0] s_pk_prev,
    input wire [77:0] s_pk_next,
    input wire [ 2:0] s_pk_oor
);

  localparam [6:0] READY_CLOCK = 7'd66;
  localparam [6:0] PUBLISH_CLOCK = 7'd67;
  localparam [6:0] DONE_CLOCK = 7'd68;
  localparam [6:0] PAIR_CLOCKS = 7'd22;
  localparam [6:0] PAIR_FIRST = 7'd1;
  localparam [4:0] DIV_CLOCKS = 5'd17;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_PREP_UV = 3'd1;
  localparam [2:0] STATE_PREP_ND = 3'd2;
  localparam [2:0] STATE_DIVIDE = 3'd3;
  localparam [2:0] STATE_ROUND = 3'd4;
  localparam [2:0] STATE_SCALE = 3'd5;
  localparam [2:0] STATE_NS = 3'd6;
  localparam [2:0] STATE_PUBLISH = 3'd7;
  localparam integer RESULT_W = 27 + 3 * 78 + 3 + 3 + 51 + 75 + 75;

  wire                busy;
  wire                ready;
  wire                done;
  wire [        26:0] result_lag;
  wire [        77:0] result_value;
  wire [        77:0] result_prev;
  wire [        77:0] result_next;
  wire [         2:0] result_oor;
  wire [         2:0] result_flat;
  wire [        50:0] result_delta;
  wire [        74:0] result_frac_lag;
  wire [        74:0] result_ns;
  wire [RESULT_W-1:0] results;

  // Every port of the unit connects to the harness signal of its name.
  ld4_interp dut (.*);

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

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // Run model: the clock of the run in progress counted from its load (load clock 0), 0
  // when none. An abort or soft reset on clocks 1..67 ends the run; clock 68 is its last.
  wire                kill = abort || soft_reset;
  reg  [         6:0] run_clock_reg;
  wire                run_live = (run_clock_reg != 7'd0) && (run_clock_reg <= PUBLISH_CLOCK);
  wire                load = s_pk_done && !kill && !run_live;

  // Divider model: clocks since the divider last took N and D, 0 when it is not running.
  reg  [         4:0] div_age_reg;

  // The previous clock's results and whether they may have changed since.
  reg  [RESULT_W-1:0] results_prev_reg;
  reg                 hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_clock_reg <= 7'd0;
      div_age_reg   <= 5'd0;
    end else begin
      if (load) run_clock_reg <= 7'd1;
      else if (run_live && !kill) run_clock_reg <= run_clock_reg + 7'd1;
      else run_clock_reg <= 7'd0;
      if (dut.div_load && !kill) div_age_reg <= 5'd1;
      else if (div_age_reg != 5'd0 && div_age_reg < DIV_CLOCKS && !kill)
        div_age_reg <= div_age_reg + 5'd1;
      else div_age_reg <= 5'd0;
    end
    results_prev_reg <= results;
    hold_reg <= rst_n && !soft_reset;
  end

  // The schedule's step of the run clock: pair slot and clock within it.
  wire [6:0] step = run_clock_reg - PAIR_FIRST;
  wire [1:0] slot_pair = (step >= 2 * PAIR_CLOCKS) ? 2'd2 : (step >= PAIR_CLOCKS) ? 2'd1 : 2'd0;
  wire [6:0] slot_clock = step - PAIR_CLOCKS * slot_pair;
  reg  [2:0] expect_state;
  always @* begin
    if (!run_live) expect_state = STATE_IDLE;
    else if (run_clock_reg == PUBLISH_CLOCK) expect_state = STATE_PUBLISH;
    else if (slot_clock == 7'd0) expect_state = STATE_PREP_UV;
    else if (slot_clock == 7'd1) expect_state = STATE_PREP_ND;
    else if (slot_clock <= 7'd1 + DIV_CLOCKS) expect_state = STATE_DIVIDE;
    else if (slot_clock == 7'd2 + DIV_CLOCKS) expect_state = STATE_ROUND;
    else if (slot_clock == 7'd3 + DIV_CLOCKS) expect_state = STATE_SCALE;
    else expect_state = STATE_NS;
  end
  wire expect_div_load = (expect_state == STATE_PREP_ND);

  always @* begin
    if (!init_reg) begin
      // The divider: three loads a run on the schedule's clocks, each finished exactly
      // DIV_CLOCKS clocks later.
      a_div_load : assert (dut.div_load == expect_div_load);
      a_div_done : assert (dut.div_done == (div_age_reg == DIV_CLOCKS));
      // ready, publish and done on the run model's clocks only.
      a_ready : assert (ready == (run_clock_reg == READY_CLOCK && !kill));
      a_publish : assert (dut.publish == (run_clock_reg == PUBLISH_CLOCK && !kill));
      a_done : assert (done == (run_clock_reg == DONE_CLOCK));
      a_busy : assert (busy == run_live);
      a_hold : assert (!(hold_reg && !done) || results == results_prev_reg);
      // Induction lemmas: the sequencer's state against the model.
      l_state : assert (dut.state_reg == expect_state);
      l_pair : assert (!run_live || run_clock_reg == PUBLISH_CLOCK || dut.pair_reg == slot_pair);
      l_pair_last : assert (run_clock_reg != PUBLISH_CLOCK || dut.pair_reg == 2'd2);
      l_div_age :
      assert (div_age_reg == ((expect_state == STATE_DIVIDE) ? slot_clock[4:0] - 5'd1 : 5'd0));
      l_div_count :
      assert (expect_state != STATE_DIVIDE || dut.div_count_reg == div_age_reg - 5'd1);
      l_done_reg : assert (dut.done_reg == (run_clock_reg == DONE_CLOCK));
      l_ready_reg : assert (dut.ready_reg == (run_clock_reg == READY_CLOCK));
      l_run_range : assert (run_clock_reg <= DONE_CLOCK);
    end
  end

endmodule
