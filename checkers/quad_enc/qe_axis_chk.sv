// Bound checker of qe_axis: the position moves by at most one count per filtered sample and
// never on an illegal transition (unless a command or an index reset sets it); OVF and UNF
// exactly on a wrapping step that sets POS; one compare match per crossing; cmp_out the
// registered OR of the matches (doc/quad_enc.rst, 4.3-4.6).
`include "quad_enc_defs.vh"

module qe_axis_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sample_tick,
    input logic [31:0] ax_ctrl,
    input logic [31:0] cpr,
    input logic [31:0] cpr_top,
    input logic [31:0] cpr_neg,
    input logic [31:0] preset,
    input logic [31:0] cmp0,
    input logic [31:0] cmp1,
    input logic        cmd_clear,
    input logic        cmd_load,
    input logic        idx_seen,
    input logic        filt_a,
    input logic        filt_b,
    input logic        step,
    input logic        step_up,
    input logic        illegal,
    input logic        ev_index,
    input logic [31:0] pos,
    input logic        ev_ovf,
    input logic        ev_unf,
    input logic        match0,
    input logic        match1,
    input logic        cmp_out
);

  wire enable = ax_ctrl[`QE_AX_CTRL_ENABLE];
  wire modulo = ax_ctrl[`QE_AX_CTRL_MODULO];
  wire [1:0] idx_mode = ax_ctrl[`QE_AX_CTRL_IDX_MODE_MSB:`QE_AX_CTRL_IDX_MODE_LSB];
  wire cmp0_en = ax_ctrl[`QE_AX_CTRL_CMP0_EN];
  wire cmp1_en = ax_ctrl[`QE_AX_CTRL_CMP1_EN];
  // The other AX_CTRL fields do not take part in these properties.
  wire unused_ctrl = &{1'b0, ax_ctrl};

  // Section 4.5: the index resets POS on every index, or on the first while IDX_SEEN is 0.
  wire index_reset = ev_index &&
      (idx_mode == `QE_IDX_MODE_EVERY || (idx_mode == `QE_IDX_MODE_FIRST && !idx_seen));
  wire override = cmd_clear || cmd_load || index_reset;
  wire crossing = step && !override;
  // One count never lands on the value it left, except modulo with CPR = 1 (TOP 0).
  wire steps_move = !modulo || cpr_top != 32'd0;

  // Section 4.4: the linear range of the signed 32-bit position, where a count wraps.
  localparam logic [31:0] POS_MAX = 32'h7FFF_FFFF;
  localparam logic [31:0] POS_MIN = 32'h8000_0000;

  // Section 4.4: a step that sets POS wraps up from POS_MAX (linear) or from TOP and above
  // (modulo), and down from POS_MIN (linear) or from 0 or above TOP (modulo). A step
  // replaced by a command or an index reset gives no wrap flag.
  wire wrap_up = crossing && step_up && (modulo ? pos >= cpr_top : pos == POS_MAX);
  wire wrap_down = crossing && !step_up &&
      (modulo ? (pos == 32'd0 || pos > cpr_top) : pos == POS_MIN);

  // Section 4.4: the position after a step.
  logic [31:0] step_value;
  always_comb begin
    if (step_up) begin
      if (modulo) step_value = (pos >= cpr_top) ? 32'd0 : pos + 32'd1;
      else step_value = pos + 32'd1;
    end else begin
      if (modulo) step_value = (pos == 32'd0 || pos > cpr_top) ? cpr_top : pos - 32'd1;
      else step_value = pos - 32'd1;
    end
  end

  // rst_n of the previous edge: one clock of rst_n low is a complete reset, so at the first
  // edge after it $changed and $past compare the reset value with the state before.
  logic rst_n_prev;
  always_ff @(posedge clk) rst_n_prev <= rst_n;

  // Filtered samples: a level changes only the cycle after a sample tick.
  a_filter_on_tick_a :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && $changed(
      filt_a
  )) |-> $past(
      sample_tick
  ))
  else $error("qe_axis: filtered A changed without a sample tick");

  a_filter_on_tick_b :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && $changed(
      filt_b
  )) |-> $past(
      sample_tick
  ))
  else $error("qe_axis: filtered B changed without a sample tick");

  // Decoder: a step is one changed channel, an illegal transition two.
  a_step_is_one_change :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_prev |-> (step == (enable && ($changed(
      filt_a
  ) != $changed(
      filt_b
  )))))
  else $error("qe_axis: step is not one filtered change");

  a_illegal_is_two_changes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> (illegal == (enable && $changed(
      filt_a
  ) && $changed(
      filt_b
  ))))
  else $error("qe_axis: illegal is not two filtered changes");

  a_step_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && step) |-> $past(sample_tick))
  else $error("qe_axis: step without a sample tick");

  a_no_step_on_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) !(step && illegal))
  else $error("qe_axis: step on an illegal transition");

  // Position: held, one count, or set by a command or an index reset.
  a_pos_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(override || step) |=> $stable(pos))
  else $error("qe_axis: POS changed without a step or command");

  a_pos_one_count :
  assert property (@(posedge clk) disable iff (!rst_n) crossing |=> pos == $past(step_value))
  else $error("qe_axis: POS moved by other than one count");

  a_pos_not_on_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) (illegal && !override) |=> $stable(pos))
  else $error("qe_axis: POS changed on an illegal transition");

  a_pos_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_clear |=> pos == 32'd0)
  else $error("qe_axis: CLEAR did not zero POS");

  a_pos_load :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_load && !cmd_clear) |=> pos == $past(
      preset
  ))
  else $error("qe_axis: LOAD did not set PRESET");

  // The derived CPR values the rules here and the index check rest on: TOP = CPR - 1
  // (section 4.4) and -CPR (section 4.5), in force in the same cycle as CPR.
  a_cpr_top :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_top == cpr - 32'd1)
  else $error("qe_axis: TOP is not CPR - 1");

  a_cpr_neg :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_neg == 32'd0 - cpr)
  else $error("qe_axis: the negated CPR is not -CPR");

  // Wrap flags: the OVF and UNF events (AX_IRQ_STATUS set at the next edge) come exactly in
  // the cycle of a wrapping step.
  a_ovf_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ev_ovf |-> wrap_up)
  else $error("qe_axis: OVF without an up step that wraps");

  a_ovf_every :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_up |-> ev_ovf)
  else $error("qe_axis: up step that wraps without OVF");

  a_unf_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ev_unf |-> wrap_down)
  else $error("qe_axis: UNF without a down step that wraps");

  a_unf_every :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_down |-> ev_unf)
  else $error("qe_axis: down step that wraps without UNF");

  // Compares: a match exactly the cycle after a crossing step lands on the enabled value.
  a_match0_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && match0) |-> ($past(
      crossing
  ) && cmp0_en && pos == cmp0))
  else $error("qe_axis: CMP0 match without a crossing");

  a_match1_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && match1) |-> ($past(
      crossing
  ) && cmp1_en && pos == cmp1))
  else $error("qe_axis: CMP1 match without a crossing");

  a_match0_every :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing ##1 (cmp0_en && pos == cmp0) |-> match0)
  else $error("qe_axis: crossing of CMP0 without a match");

  a_match1_every :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing ##1 (cmp1_en && pos == cmp1) |-> match1)
  else $error("qe_axis: crossing of CMP1 without a match");

  a_match0_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (match0 && steps_move) |=> !(match0 && $stable(
      cmp0
  )))
  else $error("qe_axis: two CMP0 matches for one crossing");

  a_match1_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (match1 && steps_move) |=> !(match1 && $stable(
      cmp1
  )))
  else $error("qe_axis: two CMP1 matches for one crossing");

  a_cmp_out :
  assert property (@(posedge clk) disable iff (!rst_n) (match0 || match1) |=> cmp_out)
  else $error("qe_axis: match without a cmp_out pulse");

  a_cmp_out_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !(match0 || match1) |=> !cmp_out)
  else $error("qe_axis: cmp_out without a match");

  c_step_up :
  cover property (@(posedge clk) disable iff (!rst_n) step && step_up);
  c_step_down :
  cover property (@(posedge clk) disable iff (!rst_n) step && !step_up);
  c_illegal :
  cover property (@(posedge clk) disable iff (!rst_n) illegal);
  c_index_reset :
  cover property (@(posedge clk) disable iff (!rst_n) index_reset);
  c_step_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) step && override);
  c_ovf_linear :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_up && !modulo);
  c_unf_linear :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_down && !modulo);
  c_ovf_modulo :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_up && modulo);
  c_unf_modulo :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_down && modulo);
  c_match0 :
  cover property (@(posedge clk) disable iff (!rst_n) match0);
  c_match1 :
  cover property (@(posedge clk) disable iff (!rst_n) match1);

endmodule
