// Formal harness of the quad_enc counting path (one qe_axis, every input free): the position
// moves by at most one count per filtered sample, to the step's value, and never on an
// illegal transition, unless a command or an index reset sets it; OVF and UNF come exactly
// with a wrapping step that sets POS (doc/quad_enc.rst, 4.3-4.5).
`include "quad_enc_defs.vh"

module qe_count_formal (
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

  // Section 4.4: the linear range of the signed 32-bit position, where a count wraps.
  localparam [31:0] POS_MAX = 32'h7FFF_FFFF;
  localparam [31:0] POS_MIN = 32'h8000_0000;

  // Observed levels: the filtered A and B (AX_STATUS bits), the decoder's step and illegal
  // flags; the index reset decided from the index event as section 4.5 gives it.
  wire        filt_a = status[`QE_AX_STATUS_A];
  wire        filt_b = status[`QE_AX_STATUS_B];
  wire        enable = ax_ctrl[`QE_AX_CTRL_ENABLE];
  wire        modulo = ax_ctrl[`QE_AX_CTRL_MODULO];
  wire        step = dut.step;
  wire        step_up = dut.step_up;
  wire        illegal = dut.illegal;
  wire [ 1:0] idx_mode = ax_ctrl[`QE_AX_CTRL_IDX_MODE_MSB:`QE_AX_CTRL_IDX_MODE_LSB];
  wire        reset_every = idx_mode == `QE_IDX_MODE_EVERY;
  wire        reset_first = (idx_mode == `QE_IDX_MODE_FIRST) & ~idx_seen;
  wire        index_reset = events[`QE_AX_IRQ_INDEX] & (reset_every | reset_first);
  wire        command = cmd_clear | cmd_load;
  wire        ev_ovf = events[`QE_AX_IRQ_OVF];
  wire        ev_unf = events[`QE_AX_IRQ_UNF];
  wire        crossing = step & ~(command | index_reset);

  // The specification's step value (section 4.4), from the position of the step's cycle.
  reg  [31:0] step_value;
  always @* begin
    if (step_up) begin
      if (modulo) step_value = (pos >= cpr_top) ? 32'd0 : pos + 32'd1;
      else step_value = pos + 32'd1;
    end else begin
      if (modulo) step_value = (pos == 32'd0 || pos > cpr_top) ? cpr_top : pos - 32'd1;
      else step_value = pos - 32'd1;
    end
  end

  // The previous cycle, tracked with no reset; checks run when that cycle was out of reset.
  reg        past_run_reg = 1'b0;
  reg [31:0] past_pos_reg;
  reg [31:0] past_step_value_reg;
  reg [31:0] past_preset_reg;
  reg        past_step_reg;
  reg        past_illegal_reg;
  reg        past_clear_reg;
  reg        past_load_reg;
  reg        past_index_reset_reg;
  reg        past_tick_reg;
  reg        past_filt_a_reg;
  reg        past_filt_b_reg;

  always @(posedge clk) begin
    past_run_reg         <= rst_n;
    past_pos_reg         <= pos;
    past_step_value_reg  <= step_value;
    past_preset_reg      <= preset;
    past_step_reg        <= step;
    past_illegal_reg     <= illegal;
    past_clear_reg       <= cmd_clear;
    past_load_reg        <= cmd_load;
    past_index_reset_reg <= index_reset;
    past_tick_reg        <= sample_tick;
    past_filt_a_reg      <= filt_a;
    past_filt_b_reg      <= filt_b;
  end

  wire check = !init_reg && past_run_reg;
  wire past_override = past_clear_reg | past_load_reg | past_index_reset_reg;
  wire changed_a = filt_a != past_filt_a_reg;
  wire changed_b = filt_b != past_filt_b_reg;

  // A step that sets POS (not replaced by a command or an index reset) wraps up from POS_MAX
  // (linear) or from TOP and above (modulo), down from POS_MIN (linear) or from 0 or above
  // TOP (modulo); only such a step gives a wrap flag.
  wire wraps_up_from = modulo ? pos >= cpr_top : pos == POS_MAX;
  wire wraps_down_from = modulo ? (pos == 32'd0 || pos > cpr_top) : pos == POS_MIN;
  wire wrap_up = crossing & step_up & wraps_up_from;
  wire wrap_down = crossing & ~step_up & wraps_down_from;

  // The wrap flags are rules of one cycle: they hold in every cycle out of reset, the first
  // after a reset of one clock included.
  wire running = !init_reg && rst_n;

  always @* begin
    if (running) begin
      a_ovf_cause : assert (!ev_ovf || wrap_up);
      a_ovf_every : assert (!wrap_up || ev_ovf);
      a_unf_cause : assert (!ev_unf || wrap_down);
      a_unf_every : assert (!wrap_down || ev_unf);
    end
  end

  always @* begin
    if (check) begin
      // A filtered level changes only the cycle after a sample tick: one sample, one change.
      a_filter_on_tick_a : assert (!changed_a || past_tick_reg);
      a_filter_on_tick_b : assert (!changed_b || past_tick_reg);
      // The decoder's step and illegal flags are the filtered sample's changes.
      a_step_is_one_change : assert (step == (enable && (changed_a != changed_b)));
      a_illegal_is_two_changes : assert (illegal == (enable && changed_a && changed_b));
      a_step_after_tick : assert (!step || past_tick_reg);
      a_no_step_on_illegal : assert (!(step && illegal));
      // The position: held, one count, or set by a command or an index reset.
      a_pos_held : assert (past_override || past_step_reg || pos == past_pos_reg);
      a_pos_one_count : assert (past_override || !past_step_reg || pos == past_step_value_reg);
      a_pos_not_on_illegal : assert (past_override || !past_illegal_reg || pos == past_pos_reg);
      a_pos_clear : assert (!past_clear_reg || pos == 32'd0);
      a_pos_load : assert (past_clear_reg || !past_load_reg || pos == past_preset_reg);
      // Induction lemma: the decoder's history is the previous filtered sample.
      l_history_a : assert (dut.u_decode.prev_a_reg == past_filt_a_reg);
      l_history_b : assert (dut.u_decode.prev_b_reg == past_filt_b_reg);
    end
  end

endmodule
