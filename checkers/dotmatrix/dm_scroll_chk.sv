// Scroll checker of dotmatrix, bound to dm_scroll: the offset stays inside the text and its
// gap cell, is 0 while the text fits, and moves only at a frame boundary, by one column.
module dm_scroll_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       frame_bnd,
    input logic       scrolling,
    input logic [5:0] front_len,
    input logic [5:0] offset_char,
    input logic [2:0] offset_col
);

  // rst_n of the previous edge: one clock of rst_n low is a complete reset, so at the first
  // edge after it $past and $stable compare the reset value with the state before.
  logic rst_n_prev;
  always_ff @(posedge clk) rst_n_prev <= rst_n;

  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) offset_col <= 3'd5)
  else $error("dotmatrix: scroll glyph column %0d out of range", offset_col);

  a_in_text :
  assert property (@(posedge clk) disable iff (!rst_n) scrolling |-> (offset_char <= front_len))
  else $error("dotmatrix: scroll offset past the text and its gap");

  a_zero_when_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !scrolling |-> ((offset_char == 6'd0) &&
      (offset_col == 3'd0)))
  else $error("dotmatrix: scroll offset not 0 while the text fits");

  a_only_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && !$past(
      frame_bnd
  )) |-> ($stable(
      offset_char
  ) && $stable(
      offset_col
  )))
  else $error("dotmatrix: scroll offset moved outside a frame boundary");

  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_prev && $past(
      offset_char != 6'd0
  ) && (offset_char == 6'd0) && (offset_col == 3'd0) && scrolling);

endmodule
