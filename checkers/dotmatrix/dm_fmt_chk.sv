// Formatter checker of dotmatrix, bound to dm_fmt: a fixed 80-clock run, no start while a
// swap is pending, 32 writes in position order, the last one with done.
module dm_fmt_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       txt_pend,
    input logic       fmt_go,
    input logic       fmt_busy,
    input logic       wr_en,
    input logic [4:0] wr_pos,
    input logic       done
);

  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_go |=> fmt_busy [* 79] ##1 (
      fmt_busy && done) ##1 !fmt_busy)
  else $error("dotmatrix: formatter run is not 80 clocks");

  a_no_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_go |-> !txt_pend)
  else $error("dotmatrix: formatter started with a text swap pending");

  a_no_pend_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_busy |-> !txt_pend)
  else $error("dotmatrix: text swap pending while the formatter writes the back buffer");

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_en && (wr_pos != 5'd31)) |=> (wr_en
      && (wr_pos == $past(
      wr_pos
  ) + 5'd1)))
  else $error("dotmatrix: formatter writes out of order");

  a_done_last :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (wr_en && (wr_pos == 5'd31)))
  else $error("dotmatrix: formatter done without its last write");

  c_run :
  cover property (@(posedge clk) disable iff (!rst_n) done);

endmodule
