// Double-buffer checker of dotmatrix, bound to dm_textbuf and dm_pixbuf: the back buffer is
// written only while no swap is pending, never by two writers at once, and a swap happens
// only at a frame boundary with its request pending.
module dm_buffers_chk (
    input logic clk,
    input logic rst_n,
    input logic apb_wr_en,
    input logic other_wr_en,
    input logic len_wr_en,
    input logic pend,
    input logic front,
    input logic frame_bnd
);

  // rst_n of the previous edge: one clock of rst_n low is a complete reset, so at the first
  // edge after it $past compares the reset value with the state before.
  logic rst_n_prev;
  always_ff @(posedge clk) rst_n_prev <= rst_n;

  a_no_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_wr_en || other_wr_en || len_wr_en)
      |-> !pend)
  else $error("dotmatrix: back buffer written while its swap is pending");

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_wr_en && other_wr_en))
  else $error("dotmatrix: APB and formatter write the back buffer on one clock");

  a_swap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && (front != $past(
      front
  ))) |-> $past(
      frame_bnd && pend
  ))
  else $error("dotmatrix: front buffer changed outside a frame boundary");

  a_pend_clears :
  assert property (@(posedge clk) disable iff (!rst_n) (frame_bnd && pend) |=> !pend)
  else $error("dotmatrix: pending swap not applied at the frame boundary");

  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) frame_bnd && pend);

endmodule
