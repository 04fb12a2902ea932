// Receiver invariants: an entry is a one-clock pulse on the clock after a tick, and a break
// entry carries neither a framing nor a parity error and has data 0.
module us_rx_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       restart,
    input logic       tick,
    input logic       rx_valid,
    input logic [7:0] rx_data,
    input logic       rx_fe,
    input logic       rx_pe,
    input logic       rx_be
);

  // rst_n of the previous edge: $past(tick) on the clock after a reset edge reads the clock
  // before it, so an entry there fails.
  logic rst_n_prev;
  always_ff @(posedge clk) rst_n_prev <= rst_n;

  a_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n || restart) rx_valid |-> $past(
      tick
  ) && rst_n_prev)
  else $error("RX: entry not on the clock after a tick");

  a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || restart) rx_valid |=> !rx_valid)
  else $error("RX: entry longer than one clock");

  a_break_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_valid && rx_be) |->
      (!rx_fe && !rx_pe && rx_data == 8'd0))
  else $error("RX: break entry with other flags or data");

  c_break :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_be);
  c_frame :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_fe);
  c_parity :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_pe);

endmodule
