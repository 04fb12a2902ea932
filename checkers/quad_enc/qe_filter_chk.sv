// Bound checker of qe_filter: the output changes only the cycle after a sample tick, to the
// level sampled on it, after FILTER_LEN consecutive samples; the count stays below
// FILTER_LEN (doc/quad_enc.rst, section 4.2).
module qe_filter_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       sample_tick,
    input logic [7:0] filter_len,
    input logic       sync_in,
    input logic       level,
    input logic [7:0] count
);

  // rst_n of the previous edge: one clock of rst_n low is a complete reset, so at the first
  // edge after it $changed and $past compare the reset value with the state before.
  logic rst_n_prev;
  always_ff @(posedge clk) rst_n_prev <= rst_n;

  a_change_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && $changed(
      level
  )) |-> ($past(
      sample_tick
  ) && level == $past(
      sync_in
  )))
  else $error("qe_filter: output changed off a tick or to another level");

  a_change_after_n :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && $changed(
      level
  )) |-> ({1'b0, $past(
      count
  )} + 9'd1 >= {1'b0, $past(
      filter_len
  )}))
  else $error("qe_filter: output changed before FILTER_LEN samples");

  a_hold_off_tick :
  assert property (@(posedge clk) disable iff (!rst_n) !sample_tick |=> ($stable(
      level
  ) && $stable(
      count
  )))
  else $error("qe_filter: state changed without a tick");

  a_count_below_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sample_tick && filter_len != 8'd0) |=> count < $past(
      filter_len
  ))
  else $error("qe_filter: count reached FILTER_LEN");

  a_count_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sample_tick && sync_in == level) |=> count == 8'd0)
  else $error("qe_filter: count not restarted by a sample at the output level");

  c_accept :
  cover property (@(posedge clk) disable iff (!rst_n) sample_tick && sync_in != level);

endmodule
