// Bound checker of qe_regs: the refusal decision against the rules of doc/quad_enc.rst,
// section 5.4, written from the map; irq the registered OR of the enabled causes; the
// sticky global causes set by their events.
`include "quad_enc_defs.vh"

module qe_regs_chk #(
    parameter int NUM_AXES = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [           11:0] reg_addr,
    input logic                   reg_write,
    input logic [           31:0] reg_wdata,
    input logic [           31:0] reg_wmask,
    input logic                   reg_refuse,
    input logic [32*NUM_AXES-1:0] ax_ctrl,
    input logic [32*NUM_AXES-1:0] ax_cpr,
    input logic [   NUM_AXES-1:0] axis_pending,
    input logic [   NUM_AXES-1:0] irq_en_axis,
    input logic                   irq_en_snap,
    input logic                   irq_en_speed,
    input logic                   irq_st_snap,
    input logic                   irq_st_speed,
    input logic                   snap,
    input logic                   speed_tick,
    input logic                   irq
);

  // The rules, from the tables: which offsets exist, which are read-only, which values are
  // refused.
  logic expect_refuse;
  always_comb begin
    int          axis_index;
    logic        mapped;
    logic        read_only;
    logic        bad_value;
    logic [31:0] merged;
    logic [ 6:0] offset;
    mapped     = 1'b0;
    read_only  = 1'b0;
    bad_value  = 1'b0;
    merged     = 32'd0;
    offset     = reg_addr[6:0];
    axis_index = int'(reg_addr[11:7]) - 2;
    if (reg_addr < 12'h080) begin
      case (reg_addr)
        `QE_REG_ID, `QE_REG_STATUS, `QE_REG_TIMESTAMP, `QE_REG_SNAP_TIME, `QE_REG_SNAP_COUNT: begin
          mapped    = 1'b1;
          read_only = 1'b1;
        end
        `QE_REG_CTRL, `QE_REG_IRQ_ENABLE, `QE_REG_IRQ_STATUS, `QE_REG_PRESCALE,
            `QE_REG_SPEED_PERIOD:
        mapped = 1'b1;
        default: mapped = 1'b0;
      endcase
    end else if (axis_index >= 0 && axis_index < NUM_AXES) begin
      case (offset)
        `QE_AX_POS, `QE_AX_INDEX_POS, `QE_AX_INDEX_DELTA, `QE_AX_SPEED, `QE_AX_EDGE_PERIOD,
            `QE_AX_ERR_COUNT, `QE_AX_SNAP_POS, `QE_AX_SNAP_SPEED, `QE_AX_SNAP_PERIOD: begin
          mapped    = 1'b1;
          read_only = 1'b1;
        end
        `QE_AX_CTRL: begin
          mapped    = 1'b1;
          merged    = (ax_ctrl[32*axis_index+:32] & ~reg_wmask) | (reg_wdata & reg_wmask);
          bad_value = merged[23:16] == 8'd0 || merged[5:4] == 2'd3;
        end
        `QE_AX_CPR: begin
          mapped    = 1'b1;
          merged    = (ax_cpr[32*axis_index+:32] & ~reg_wmask) | (reg_wdata & reg_wmask);
          bad_value = merged == 32'd0 || merged > 32'h8000_0000;
        end
        `QE_AX_CMD, `QE_AX_STATUS, `QE_AX_IRQ_ENABLE, `QE_AX_IRQ_STATUS, `QE_AX_PRESET,
            `QE_AX_CMP0, `QE_AX_CMP1, `QE_AX_STALL_TIMEOUT:
        mapped = 1'b1;
        default: mapped = 1'b0;
      endcase
    end
    if (reg_addr[1:0] != 2'b00) mapped = 1'b0;
    expect_refuse = !mapped || (reg_write && (read_only || bad_value));
  end

  a_refuse_rules :
  assert property (@(posedge clk) disable iff (!rst_n) reg_refuse == expect_refuse)
  else $error("qe_regs: refusal %0d at %h, rules say %0d", reg_refuse, reg_addr, expect_refuse);

  wire irq_cause = |(axis_pending & irq_en_axis) || (irq_st_snap && irq_en_snap) ||
      (irq_st_speed && irq_en_speed);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq_cause |=> irq)
  else $error("qe_regs: enabled cause without irq");

  a_irq_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_cause |=> !irq)
  else $error("qe_regs: irq without an enabled cause");

  a_snap_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) snap |=> irq_st_snap)
  else $error("qe_regs: snapshot did not set IRQ_STATUS.SNAP");

  a_speed_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) speed_tick |=> irq_st_speed)
  else $error("qe_regs: speed tick did not set IRQ_STATUS.SPEED");

  c_refused_write :
  cover property (@(posedge clk) disable iff (!rst_n) reg_refuse && reg_write);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule
