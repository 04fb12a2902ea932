// Position counter of one axis: 32-bit linear or modulo-CPR count of the decoder's steps,
// software clear and preset, wrap flags, and the index event with its capture, position
// reset and distance check (doc/quad_enc.rst, sections 4.4 and 4.5).
`include "quad_enc_defs.vh"

module qe_position (
    input  wire        clk,
    input  wire        rst_n,
    // configuration (AX_CTRL fields, CPR and its derived values, PRESET)
    input  wire        enable,
    input  wire        modulo,
    input  wire [ 1:0] idx_mode,
    input  wire        idx_check,
    input  wire        qual_en,
    input  wire [ 1:0] quad,
    input  wire [31:0] cpr,
    input  wire [31:0] cpr_top,
    input  wire [31:0] cpr_neg,
    input  wire [31:0] preset,
    // commands, one clock each
    input  wire        cmd_clear,
    input  wire        cmd_load,
    input  wire        idx_seen,
    // filtered levels and the decoder's step
    input  wire        filt_a,
    input  wire        filt_b,
    input  wire        filt_z,
    input  wire        step,
    input  wire        step_up,
    // results
    output wire [31:0] pos,
    output wire        stepped,
    output wire        ev_ovf,
    output wire        ev_unf,
    output wire        ev_index,
    output wire        ev_idx_err,
    output wire [31:0] index_pos,
    output wire [31:0] index_delta
);

  localparam [31:0] POS_MAX = 32'h7FFF_FFFF;
  localparam [31:0] POS_MIN = 32'h8000_0000;

  reg [31:0] pos_reg;
  reg [31:0] pos_next;
  reg stepped_reg;
  reg stepped_next;
  reg [31:0] index_pos_reg;
  reg [31:0] index_delta_reg;
  reg [31:0] delta_acc_reg;
  reg [31:0] delta_acc_next;
  reg qual_prev_reg;
  reg idx_valid_reg;
  reg idx_valid_next;
  reg check_pending_reg;

  // The step's result: increment, decrement and both range compares run in parallel on
  // the registered position, then one select.
  wire [31:0] pos_inc = pos_reg + 32'd1;
  wire [31:0] pos_dec = pos_reg - 32'd1;
  wire at_top_or_above = pos_reg >= cpr_top;
  wire above_top = pos_reg > cpr_top;
  wire at_zero = pos_reg == 32'd0;
  wire wrap_up = modulo ? at_top_or_above : (pos_reg == POS_MAX);
  wire wrap_down = modulo ? (at_zero | above_top) : (pos_reg == POS_MIN);
  wire [31:0] up_value = (modulo & at_top_or_above) ? 32'd0 : pos_inc;
  wire [31:0] down_value = (modulo & (at_zero | above_top)) ? cpr_top : pos_dec;
  wire [31:0] pos_step = step_up ? up_value : down_value;

  // The qualified index and its rising edge; the previous level follows in every cycle.
  wire quad_match = {filt_a, filt_b} == quad;
  wire qual_index = filt_z & (~qual_en | quad_match);
  wire index_event = enable & qual_index & ~qual_prev_reg;
  wire        index_reset = index_event &
      ((idx_mode == `QE_IDX_MODE_EVERY) | ((idx_mode == `QE_IDX_MODE_FIRST) & ~idx_seen));
  wire command = cmd_clear | cmd_load;

  wire [31:0] step_delta = ~step ? 32'd0 : step_up ? 32'd1 : 32'hFFFF_FFFF;
  wire [31:0] delta_sum = delta_acc_reg + step_delta;

  always @* begin
    pos_next     = pos_reg;
    stepped_next = 1'b0;
    if (cmd_clear) begin
      pos_next = 32'd0;
    end else if (cmd_load) begin
      pos_next = preset;
    end else if (index_reset) begin
      pos_next = 32'd0;
    end else if (step) begin
      pos_next     = pos_step;
      stepped_next = 1'b1;
    end
  end

  // While the axis is disabled the distance restarts and no event counts as a previous one.
  always @* begin
    delta_acc_next = delta_sum;
    idx_valid_next = idx_valid_reg;
    if (!enable) begin
      delta_acc_next = 32'd0;
      idx_valid_next = 1'b0;
    end else if (index_event) begin
      delta_acc_next = 32'd0;
      idx_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg           <= 32'd0;
      stepped_reg       <= 1'b0;
      index_pos_reg     <= 32'd0;
      index_delta_reg   <= 32'd0;
      delta_acc_reg     <= 32'd0;
      qual_prev_reg     <= 1'b0;
      idx_valid_reg     <= 1'b0;
      check_pending_reg <= 1'b0;
    end else begin
      pos_reg           <= pos_next;
      stepped_reg       <= stepped_next;
      delta_acc_reg     <= delta_acc_next;
      qual_prev_reg     <= qual_index;
      idx_valid_reg     <= idx_valid_next;
      check_pending_reg <= index_event & idx_valid_reg;
      if (index_event) begin
        index_pos_reg   <= step ? pos_step : pos_reg;
        index_delta_reg <= delta_sum;
      end
    end
  end

  // The check runs the cycle after the event, on the registered distance, so the compare
  // against CPR and -CPR does not follow the accumulator's adder in one clock.
  wire distance_ok = (index_delta_reg == 32'd0) | (index_delta_reg == cpr) |
      (index_delta_reg == cpr_neg);

  assign pos = pos_reg;
  assign stepped = stepped_reg;
  assign ev_ovf = ~command & ~index_reset & step & step_up & wrap_up;
  assign ev_unf = ~command & ~index_reset & step & ~step_up & wrap_down;
  assign ev_index = index_event;
  assign ev_idx_err = check_pending_reg & idx_check & ~distance_ok;
  assign index_pos = index_pos_reg;
  assign index_delta = index_delta_reg;

endmodule
