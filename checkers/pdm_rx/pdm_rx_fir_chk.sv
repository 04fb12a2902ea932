// pdm_rx FIR checker: a delay line is never written while it rotates, a sweep never starts
// while one runs, and the accumulator stays within +-2^41. Bound to every pdm_rx_fir
// instance.
`include "pdm_rx_defs.vh"

module pdm_rx_fir_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     x_valid,
    input logic [              1:0] x_ch,
    input logic                     step_now,
    input logic [              1:0] cur_ch,
    input logic                     mac_go,
    input logic                     busy,
    input logic                     acc_valid,
    input logic [`PD_ACC_WIDTH-1:0] acc_out
);

  a_insert_not_rotating :
  assert property (@(posedge clk) disable iff (!rst_n) !(x_valid && step_now && x_ch == cur_ch))
  else $error("pdm_rx: delay line %0d written while it rotates", x_ch);

  a_sweep_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) mac_go |-> !busy)
  else $error("pdm_rx: FIR sweep started while one runs");

  wire signed [`PD_ACC_WIDTH-1:0] acc_signed = acc_out;
  a_acc_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid |-> (acc_signed < (44'sd1 <<< 41) && acc_signed > -(44'sd1 <<< 41)))
  else $error("pdm_rx: FIR sum %0d beyond 2^41", acc_signed);

endmodule
