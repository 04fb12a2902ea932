// Sub-sample peak interpolation of loran_delay4's three correlation pairs: per pair two
// prepare stages (u, v, then N, D, sign, flat), one restoring divider shared in turn, the
// rounding and sign stage and the nanosecond scale; every pair's results published together.
`include "loran_delay4_defs.vh"

module ld4_interp #(
    parameter integer NS_PER_SAMPLE = `L4_NS_PER_SAMPLE
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        soft_reset,
    // abort is a C++ keyword only to Verilator's model, which renames it; the name stays.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                                        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire                                        s_pk_done,
    input  wire [     `L4_NUM_PAIRS*`L4_LAG_WIDTH-1:0] s_pk_lag,
    input  wire [     `L4_NUM_PAIRS*`L4_ACC_WIDTH-1:0] s_pk_value,
    input  wire [     `L4_NUM_PAIRS*`L4_ACC_WIDTH-1:0] s_pk_prev,
    input  wire [     `L4_NUM_PAIRS*`L4_ACC_WIDTH-1:0] s_pk_next,
    input  wire [                   `L4_NUM_PAIRS-1:0] s_pk_oor,
    output wire                                        busy,
    output wire                                        ready,
    output wire                                        done,
    output wire [     `L4_NUM_PAIRS*`L4_LAG_WIDTH-1:0] result_lag,
    output wire [     `L4_NUM_PAIRS*`L4_ACC_WIDTH-1:0] result_value,
    output wire [     `L4_NUM_PAIRS*`L4_ACC_WIDTH-1:0] result_prev,
    output wire [     `L4_NUM_PAIRS*`L4_ACC_WIDTH-1:0] result_next,
    output wire [                   `L4_NUM_PAIRS-1:0] result_oor,
    output wire [                   `L4_NUM_PAIRS-1:0] result_flat,
    output wire [   `L4_NUM_PAIRS*`L4_DELTA_WIDTH-1:0] result_delta,
    output wire [`L4_NUM_PAIRS*`L4_FRAC_LAG_WIDTH-1:0] result_frac_lag,
    output wire [      `L4_NUM_PAIRS*`L4_NS_WIDTH-1:0] result_ns
);

  localparam integer NUM_PAIRS = `L4_NUM_PAIRS;
  localparam integer LAG_W = `L4_LAG_WIDTH;
  localparam integer ACC_W = `L4_ACC_WIDTH;
  localparam integer DIFF_W = `L4_DIFF_WIDTH;
  localparam integer NUM_W = `L4_NUM_WIDTH;
  localparam integer DIV_W = `L4_DIV_WIDTH;
  localparam integer TRIAL_W = `L4_TRIAL_WIDTH;
  localparam integer QUOT_W = `L4_QUOT_WIDTH;
  localparam integer DELTA_W = `L4_DELTA_WIDTH;
  localparam integer FRAC_BITS = `L4_FRAC_BITS;
  localparam integer FRAC_LAG_W = `L4_FRAC_LAG_WIDTH;
  localparam integer MAG_W = `L4_FRAC_LAG_MAG_WIDTH;
  localparam integer NS_W = `L4_NS_WIDTH;
  localparam integer SCALE_W = `L4_NS_SCALE_WIDTH;
  localparam integer PROD_W = `L4_NS_PRODUCT_WIDTH;
  localparam integer NS_SCALE_MAX = (1 << SCALE_W) - 1;
  localparam [SCALE_W-1:0] NS_SCALE = NS_PER_SAMPLE[SCALE_W-1:0];
  localparam [PROD_W-1:0] NS_ROUND = `L4_NS_ROUND;

  // Schedule: a pair takes two prepare clocks, DIV_CLOCKS divide clocks and three more
  // (round, scale, ns); the unit's stages must give the header's schedule.
  localparam integer DIV_CLOCKS = `L4_DIV_CLOCKS;
  localparam integer PAIR_CLOCKS = 2 + DIV_CLOCKS + 3;
  localparam integer READY_CLOCK = `L4_PAIR_FIRST_CLOCK + NUM_PAIRS * PAIR_CLOCKS - 1;

  generate
    if (NS_PER_SAMPLE < 1 || NS_PER_SAMPLE > NS_SCALE_MAX) begin : gen_bad_ns_per_sample
      ld4_interp_illegal_ns_per_sample u_illegal_ns_per_sample ();
    end
    if (DIV_CLOCKS != FRAC_BITS + 1 || DIV_CLOCKS != QUOT_W || PAIR_CLOCKS != `L4_PAIR_CLOCKS ||
        READY_CLOCK != `L4_READY_CLOCK || READY_CLOCK + 1 != `L4_PUBLISH_CLOCK ||
        READY_CLOCK + 2 != `L4_INTERP_CLOCKS) begin : gen_bad_schedule
      ld4_interp_schedule_mismatch u_schedule_mismatch ();
    end
  endgenerate

  localparam integer LAST_PAIR_INDEX = NUM_PAIRS - 1;
  localparam integer DIV_LAST_STEP = DIV_CLOCKS - 1;
  localparam [1:0] LAST_PAIR = LAST_PAIR_INDEX[1:0];
  localparam [4:0] DIV_LAST = DIV_LAST_STEP[4:0];

  // One pass over the pairs: PREP_UV .. NS once per pair, then PUBLISH.
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_PREP_UV = 3'd1;
  localparam [2:0] STATE_PREP_ND = 3'd2;
  localparam [2:0] STATE_DIVIDE = 3'd3;
  localparam [2:0] STATE_ROUND = 3'd4;
  localparam [2:0] STATE_SCALE = 3'd5;
  localparam [2:0] STATE_NS = 3'd6;
  localparam [2:0] STATE_PUBLISH = 3'd7;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [1:0] pair_reg;
  reg [1:0] pair_next;
  reg [4:0] div_count_reg;
  reg [4:0] div_count_next;
  reg ready_reg;
  reg done_reg;

  wire kill = abort | soft_reset;
  wire idle = (state_reg == STATE_IDLE);
  wire load = s_pk_done & ~kill & idle;
  wire last_pair = (pair_reg == LAST_PAIR);
  // div_load: the divider takes N and D at the end of this clock; div_done: its last
  // quotient bit is registered at the end of this clock.
  wire div_load = (state_reg == STATE_PREP_ND);
  wire div_done = (state_reg == STATE_DIVIDE) && (div_count_reg == DIV_LAST);
  wire publish = (state_reg == STATE_PUBLISH) & ~kill;

  // Peak results taken on the load, held for the run and republished with it.
  reg [NUM_PAIRS*LAG_W-1:0] in_lag_reg;
  reg [NUM_PAIRS*ACC_W-1:0] in_value_reg;
  reg [NUM_PAIRS*ACC_W-1:0] in_prev_reg;
  reg [NUM_PAIRS*ACC_W-1:0] in_next_reg;
  reg [NUM_PAIRS-1:0] in_oor_reg;

  // Prepare 1: the current pair's lanes and u = b - a, v = b - c.
  wire [LAG_W-1:0] sel_lag = in_lag_reg[pair_reg*LAG_W+:LAG_W];
  wire [ACC_W-1:0] sel_value = in_value_reg[pair_reg*ACC_W+:ACC_W];
  wire [ACC_W-1:0] sel_prev = in_prev_reg[pair_reg*ACC_W+:ACC_W];
  wire [ACC_W-1:0] sel_next = in_next_reg[pair_reg*ACC_W+:ACC_W];
  wire sel_oor = in_oor_reg[pair_reg];
  wire [DIFF_W-1:0] value_ext = {sel_value[ACC_W-1], sel_value};
  wire [DIFF_W-1:0] u_next = value_ext - {sel_prev[ACC_W-1], sel_prev};
  wire [DIFF_W-1:0] v_next = value_ext - {sel_next[ACC_W-1], sel_next};
  reg [DIFF_W-1:0] u_reg;
  reg [DIFF_W-1:0] v_reg;
  reg [LAG_W-1:0] lag_reg;
  reg oor_reg;

  // Prepare 2: u + v, u - v and v - u side by side, so N = |u - v| needs no negation after
  // the subtract. flat: the curvature a - 2b + c = -(u + v) is zero or positive.
  wire [DIV_W-1:0] u_wide = {u_reg[DIFF_W-1], u_reg};
  wire [DIV_W-1:0] v_wide = {v_reg[DIFF_W-1], v_reg};
  wire [DIV_W-1:0] sum_uv = u_wide + v_wide;
  wire [DIV_W-1:0] diff_uv = u_wide - v_wide;
  wire [NUM_W-1:0] diff_vu = v_reg[NUM_W-1:0] - u_reg[NUM_W-1:0];
  wire u_below_v = diff_uv[DIV_W-1];
  wire [NUM_W-1:0] numerator = u_below_v ? diff_vu : diff_uv[NUM_W-1:0];
  wire [DIV_W-1:0] divisor = {sum_uv[DIV_W-2:0], 1'b0};
  wire flat_next = sum_uv[DIV_W-1] | (sum_uv == {DIV_W{1'b0}});
  reg neg_reg;
  reg flat_reg;

  // Restoring divider: t = 2 rem - D; keep t when it is not negative.
  reg [DIV_W-1:0] rem_reg;
  reg [DIV_W-1:0] divisor_reg;
  reg [QUOT_W-1:0] quot_reg;
  wire [TRIAL_W-1:0] trial = {rem_reg, 1'b0} - {1'b0, divisor_reg};
  wire trial_fits = ~trial[TRIAL_W-1];
  wire [DIV_W-1:0] rem_step = trial_fits ? trial[DIV_W-1:0] : {rem_reg[DIV_W-2:0], 1'b0};

  // Round: mag = (Q1 + 1) >> 1, d = +-mag or 0, L = k 2^16 + d, and |L| formed beside L as
  // |k| 2^16 +- mag so that the scale stage starts from a register. |k| <= MAX_LAG < 2^8, so
  // |L| fits MAG_W bits; Q1 <= 2^16 whenever the quotient is used, so the carry out of the
  // increment is never set then.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUOT_W-1:0] quot_inc = quot_reg + {{(QUOT_W - 1) {1'b0}}, 1'b1};
  wire [LAG_W-1:0] lag_mag = lag_reg[LAG_W-1] ? ({LAG_W{1'b0}} - lag_reg) : lag_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUOT_W-2:0] mag = quot_inc[QUOT_W-1:1];
  wire [QUOT_W-2:0] mag_used = (oor_reg | flat_reg) ? {(QUOT_W - 1) {1'b0}} : mag;
  wire [DELTA_W-1:0] mag_signed = {1'b0, mag_used};
  wire [DELTA_W-1:0] delta_next = neg_reg ? ({DELTA_W{1'b0}} - mag_signed) : mag_signed;
  wire [FRAC_LAG_W-1:0] lag_scaled = {lag_reg, {FRAC_BITS{1'b0}}};
  wire [      FRAC_LAG_W-1:0] frac_lag_next =
      lag_scaled + {{(FRAC_LAG_W - DELTA_W) {delta_next[DELTA_W-1]}}, delta_next};
  // d points towards zero when its sign is opposite to k's; for k = 0, |L| = |d|.
  wire toward_zero = (lag_reg != {LAG_W{1'b0}}) && (neg_reg != lag_reg[LAG_W-1]);
  wire [MAG_W-1:0] lag_mag_scaled = {lag_mag[MAG_W-FRAC_BITS-1:0], {FRAC_BITS{1'b0}}};
  wire [MAG_W-1:0] mag_wide = {{(MAG_W - QUOT_W + 1) {1'b0}}, mag_used};
  wire [           MAG_W-1:0] abs_lag_next =
      toward_zero ? (lag_mag_scaled - mag_wide) : (lag_mag_scaled + mag_wide);
  reg [MAG_W-1:0] abs_lag_reg;
  reg lag_neg_reg;

  // Scale and ns: |L| x NS_PER_SAMPLE, then (|L| x NS_PER_SAMPLE + 2^15) >> 16 with the
  // sign of L.
  reg [PROD_W-1:0] product_reg;
  wire [PROD_W-1:0] product_next = abs_lag_reg * NS_SCALE;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] product_round = product_reg + NS_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NS_W-1:0] ns_mag = {1'b0, product_round[PROD_W-1:FRAC_BITS]};
  wire [NS_W-1:0] ns_next = lag_neg_reg ? ({NS_W{1'b0}} - ns_mag) : ns_mag;

  // Per-pair staging: each finished pair shifts in at the top, so after the third pair
  // lane p-1 holds pair p.
  reg [NUM_PAIRS*DELTA_W-1:0] stage_delta_reg;
  reg [NUM_PAIRS*FRAC_LAG_W-1:0] stage_frac_lag_reg;
  reg [NUM_PAIRS*NS_W-1:0] stage_ns_reg;
  reg [NUM_PAIRS-1:0] stage_oor_reg;
  reg [NUM_PAIRS-1:0] stage_flat_reg;

  // Published results.
  reg [NUM_PAIRS*LAG_W-1:0] result_lag_reg;
  reg [NUM_PAIRS*ACC_W-1:0] result_value_reg;
  reg [NUM_PAIRS*ACC_W-1:0] result_prev_reg;
  reg [NUM_PAIRS*ACC_W-1:0] result_next_reg;
  reg [NUM_PAIRS-1:0] result_oor_reg;
  reg [NUM_PAIRS-1:0] result_flat_reg;
  reg [NUM_PAIRS*DELTA_W-1:0] result_delta_reg;
  reg [NUM_PAIRS*FRAC_LAG_W-1:0] result_frac_lag_reg;
  reg [NUM_PAIRS*NS_W-1:0] result_ns_reg;

  // Sequencer. An abort or soft reset drops the run on any clock; a peak done that comes
  // while a run is in progress is not taken.
  always @* begin
    state_next     = state_reg;
    pair_next      = pair_reg;
    div_count_next = div_count_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (load) begin
          state_next = STATE_PREP_UV;
          pair_next  = 2'd0;
        end
      end
      STATE_PREP_UV: state_next = STATE_PREP_ND;
      STATE_PREP_ND: begin
        state_next     = STATE_DIVIDE;
        div_count_next = 5'd0;
      end
      STATE_DIVIDE: begin
        if (div_done) begin
          state_next = STATE_ROUND;
        end else begin
          div_count_next = div_count_reg + 5'd1;
        end
      end
      STATE_ROUND:   state_next = STATE_SCALE;
      STATE_SCALE:   state_next = STATE_NS;
      STATE_NS: begin
        if (last_pair) begin
          state_next = STATE_PUBLISH;
        end else begin
          state_next = STATE_PREP_UV;
          pair_next  = pair_reg + 2'd1;
        end
      end
      STATE_PUBLISH: state_next = STATE_IDLE;
    endcase
    if (kill) begin
      state_next     = STATE_IDLE;
      pair_next      = 2'd0;
      div_count_next = 5'd0;
    end
  end

  // ready falls in the third pair's ns clock and done on the clock after the publish; ready
  // is masked on the clock of an abort or soft reset, like the correlator's win_done.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      pair_reg      <= 2'd0;
      div_count_reg <= 5'd0;
      ready_reg     <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      state_reg     <= state_next;
      pair_reg      <= pair_next;
      div_count_reg <= div_count_next;
      ready_reg     <= (state_reg == STATE_SCALE) & last_pair & ~kill;
      done_reg      <= publish;
    end
  end

  // Datapath registers: each is written before it is read within a run, so none is reset.
  always @(posedge clk) begin
    if (load) begin
      in_lag_reg   <= s_pk_lag;
      in_value_reg <= s_pk_value;
      in_prev_reg  <= s_pk_prev;
      in_next_reg  <= s_pk_next;
      in_oor_reg   <= s_pk_oor;
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_PREP_UV) begin
      u_reg   <= u_next;
      v_reg   <= v_next;
      lag_reg <= sel_lag;
      oor_reg <= sel_oor;
    end
  end

  always @(posedge clk) begin
    if (div_load) begin
      rem_reg     <= {{(DIV_W - NUM_W) {1'b0}}, numerator};
      divisor_reg <= divisor;
      quot_reg    <= {QUOT_W{1'b0}};
      neg_reg     <= u_below_v;
      flat_reg    <= flat_next;
    end else if (state_reg == STATE_DIVIDE) begin
      rem_reg  <= rem_step;
      quot_reg <= {quot_reg[QUOT_W-2:0], trial_fits};
    end
  end

  // OOR takes precedence over FLAT: at the ends of the range the curvature has no meaning.
  always @(posedge clk) begin
    if (state_reg == STATE_ROUND) begin
      abs_lag_reg        <= abs_lag_next;
      lag_neg_reg        <= frac_lag_next[FRAC_LAG_W-1];
      stage_delta_reg    <= {delta_next, stage_delta_reg[NUM_PAIRS*DELTA_W-1:DELTA_W]};
      stage_frac_lag_reg <= {frac_lag_next, stage_frac_lag_reg[NUM_PAIRS*FRAC_LAG_W-1:FRAC_LAG_W]};
      stage_oor_reg      <= {oor_reg, stage_oor_reg[NUM_PAIRS-1:1]};
      stage_flat_reg     <= {flat_reg & ~oor_reg, stage_flat_reg[NUM_PAIRS-1:1]};
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_SCALE) begin
      product_reg <= product_next;
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_NS) begin
      stage_ns_reg <= {ns_next, stage_ns_reg[NUM_PAIRS*NS_W-1:NS_W]};
    end
  end

  // Results change only on the publish (seen as done on the next clock) and on a soft reset,
  // which wins over a publish on the same clock.
  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      result_lag_reg      <= {(NUM_PAIRS * LAG_W) {1'b0}};
      result_value_reg    <= {(NUM_PAIRS * ACC_W) {1'b0}};
      result_prev_reg     <= {(NUM_PAIRS * ACC_W) {1'b0}};
      result_next_reg     <= {(NUM_PAIRS * ACC_W) {1'b0}};
      result_oor_reg      <= {NUM_PAIRS{1'b0}};
      result_flat_reg     <= {NUM_PAIRS{1'b0}};
      result_delta_reg    <= {(NUM_PAIRS * DELTA_W) {1'b0}};
      result_frac_lag_reg <= {(NUM_PAIRS * FRAC_LAG_W) {1'b0}};
      result_ns_reg       <= {(NUM_PAIRS * NS_W) {1'b0}};
    end else if (publish) begin
      result_lag_reg      <= in_lag_reg;
      result_value_reg    <= in_value_reg;
      result_prev_reg     <= in_prev_reg;
      result_next_reg     <= in_next_reg;
      result_oor_reg      <= stage_oor_reg;
      result_flat_reg     <= stage_flat_reg;
      result_delta_reg    <= stage_delta_reg;
      result_frac_lag_reg <= stage_frac_lag_reg;
      result_ns_reg       <= stage_ns_reg;
    end
  end

  assign busy            = ~idle;
  assign ready           = ready_reg & ~kill;
  assign done            = done_reg;
  assign result_delta    = result_delta_reg;
  assign result_frac_lag = result_frac_lag_reg;
  assign result_ns       = result_ns_reg;
  assign result_flat     = result_flat_reg;
  assign result_oor      = result_oor_reg;
  assign result_lag      = result_lag_reg;
  assign result_value    = result_value_reg;
  assign result_prev     = result_prev_reg;
  assign result_next     = result_next_reg;

endmodule
