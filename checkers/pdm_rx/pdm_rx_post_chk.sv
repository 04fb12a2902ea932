// pdm_rx output-stage checker: the FIR output within +-2^25 and the set loaded only after
// its last lane. Bound to every pdm_rx_post instance.
`include "pdm_rx_defs.vh"

module pdm_rx_post_chk (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       acc_valid,
    input logic [`PD_ACC_WIDTH-1:`PD_FIR_OUT_WIDTH-1] acc_high,
    input logic                                       set_load,
    input logic                                       a_valid,
    input logic                                       b_valid
);

  // y_f fits 26 bits: bits 43:25 of the shifted sum are all sign copies
  a_fir_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid |-> (acc_high == '0 || acc_high == '1))
  else $error("pdm_rx: FIR output beyond 2^25");

  a_lanes_done :
  assert property (@(posedge clk) disable iff (!rst_n) set_load |-> (!a_valid && !b_valid))
  else $error("pdm_rx: set loaded before its last lane");

endmodule
