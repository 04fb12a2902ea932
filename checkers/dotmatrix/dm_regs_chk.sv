// Register-file checker of dotmatrix, bound to dm_regs: irq is the registered OR of status
// and enable, causes are sticky until a clearing write, the frame count steps once per
// boundary.
module dm_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] irq_status,
    input logic [ 2:0] irq_enable,
    input logic [ 2:0] irq_events,
    input logic [ 2:0] irq_clear,
    input logic        irq,
    input logic [31:0] frame_count,
    input logic        frame_bnd
);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  ))))
  else $error("dotmatrix: irq is not the registered OR of status and enable");

  a_status_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (irq_status == (($past(
      irq_status
  ) & ~$past(
      irq_clear
  )) | $past(
      irq_events
  ))))
  else $error("dotmatrix: IRQ_STATUS changed without a cause or a clearing write");

  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (frame_count == $past(
      frame_count
  ) + ($past(
      frame_bnd
  ) ? 32'd1 : 32'd0)))
  else $error("dotmatrix: FRAME_COUNT did not step once per frame boundary");

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule
