// Formal harness of the quad_enc compares (one qe_axis, every input free): a match exactly
// on the clock after a count step lands on an enabled compare value, one per crossing, and
// cmp_out is the registered OR of the matches (doc/quad_enc.rst, section 4.6).
`include "quad_enc_defs.vh"

module qe_cmp_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        enc_a,
    input wire        enc_b,
    input wire        enc_z,
    input wire        sample_tick,
    input wire        speed_tick,
    input wire        snap,
    input wire [31:0] ax_ctrl,
    input wire [31:0] preset,
    input wire [31:0] cpr,
    input wire [31:0] cpr_top,
    input wire [31:0] cpr_neg,
    input wire [31:0] cmp0,
    input wire [31:0] cmp1,
    input wire [31:0] stall_timeout,
    input wire        cmd_clear,
    input wire        cmd_load,
    input wire        cmd_err_clear,
    input wire        idx_seen
);

  wire [31:0] pos;
  wire [31:0] index_pos;
  wire [31:0] index_delta;
  wire [31:0] speed;
  wire [31:0] edge_period;
  wire [15:0] err_count;
  wire [31:0] snap_pos;
  wire [31:0] snap_speed;
  wire [31:0] snap_period;
  wire [ 4:0] status;
  wire [ 7:0] events;
  wire        cmp_out;

  qe_axis dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enc_a        (enc_a),
      .enc_b        (enc_b),
      .enc_z        (enc_z),
      .sample_tick  (sample_tick),
      .speed_tick   (speed_tick),
      .snap         (snap),
      .ax_ctrl      (ax_ctrl),
      .preset       (preset),
      .cpr          (cpr),
      .cpr_top      (cpr_top),
      .cpr_neg      (cpr_neg),
      .cmp0         (cmp0),
      .cmp1         (cmp1),
      .stall_timeout(stall_timeout),
      .cmd_clear    (cmd_clear),
      .cmd_load     (cmd_load),
      .cmd_err_clear(cmd_err_clear),
      .idx_seen     (idx_seen),
      .pos          (pos),
      .index_pos    (index_pos),
      .index_delta  (index_delta),
      .speed        (speed),
      .edge_period  (edge_period),
      .err_count    (err_count),
      .snap_pos     (snap_pos),
      .snap_speed   (snap_speed),
      .snap_period  (snap_period),
      .status       (status),
      .events       (events),
      .cmp_out      (cmp_out)
  );


  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  wire        modulo = ax_ctrl[`QE_AX_CTRL_MODULO];
  wire        cmp0_en = ax_ctrl[`QE_AX_CTRL_CMP0_EN];
  wire        cmp1_en = ax_ctrl[`QE_AX_CTRL_CMP1_EN];
  wire        match0 = events[`QE_AX_IRQ_CMP0];
  wire        match1 = events[`QE_AX_IRQ_CMP1];
  // A crossing: a cycle whose step set POS (no command or index reset took its place).
  wire        crossing_step = dut.step & ~cmd_clear & ~cmd_load & ~dut.u_position.index_reset;

  // One count never lands on the value it left, except in modulo mode with CPR = 1 (TOP 0),
  // where every step wraps onto 0; judged on the step's cycle.
  wire        steps_move = !modulo || cpr_top != 32'd0;

  // The previous cycle, tracked with no reset; checks run when that cycle was out of reset.
  reg         past_run_reg = 1'b0;
  reg         past_crossing_reg;
  reg         past_match0_reg;
  reg         past_match1_reg;
  reg  [31:0] past_cmp0_reg;
  reg  [31:0] past_cmp1_reg;
  reg         past_steps_move_reg;

  always @(posedge clk) begin
    past_run_reg        <= rst_n;
    past_crossing_reg   <= crossing_step;
    past_match0_reg     <= match0;
    past_match1_reg     <= match1;
    past_cmp0_reg       <= cmp0;
    past_cmp1_reg       <= cmp1;
    past_steps_move_reg <= steps_move;
  end

  wire check = !init_reg && past_run_reg;

  always @* begin
    if (check) begin
      // A match exactly when the previous cycle's step landed on the enabled value.
      a_match0_cause : assert (!match0 || (past_crossing_reg && cmp0_en && pos == cmp0));
      a_match1_cause : assert (!match1 || (past_crossing_reg && cmp1_en && pos == cmp1));
      a_match0_every : assert (!(past_crossing_reg && cmp0_en && pos == cmp0) || match0);
      a_match1_every : assert (!(past_crossing_reg && cmp1_en && pos == cmp1) || match1);
      // One pulse per crossing: never two matches of one compare on consecutive cycles.
      a_match0_once :
      assert (!(past_match0_reg && match0 && cmp0 == past_cmp0_reg && past_steps_move_reg));
      a_match1_once :
      assert (!(past_match1_reg && match1 && cmp1 == past_cmp1_reg && past_steps_move_reg));
      // cmp_out is the registered OR of the two matches.
      a_cmp_out : assert (cmp_out == (past_match0_reg || past_match1_reg));
      // Induction lemma: the position unit's step flag is the previous crossing.
      l_stepped : assert (dut.u_position.stepped_reg == past_crossing_reg);
    end
  end

endmodule
