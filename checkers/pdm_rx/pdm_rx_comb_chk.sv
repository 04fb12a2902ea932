// pdm_rx comb checker: the CIC width against its growth (no overflow by construction), the
// comb output within +-2^(5 ceil(log2 R)) and the FIR input within +-2^22. Bound to every
// pdm_rx_comb instance.
`include "pdm_rx_defs.vh"

module pdm_rx_comb_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cic_valid,
    input logic [   `PD_CIC_WIDTH-1:0] cic_out,
    input logic [                 1:0] shift_sel,
    input logic                        x_valid,
    input logic [`PD_FIR_IN_WIDTH-1:0] x_data
);

  // The integrators wrap modulo 2^W; the comb output is exact when |c| <= R^5 fits in W bits:
  // W >= 5 log2(R_MAX) + 2 (a +-1 input).
  localparam int GROWTH = `PD_CIC_ORDER * $clog2(`PD_R_MAX) + 2;
  initial begin
    a_cic_width :
    assert (`PD_CIC_WIDTH >= GROWTH)
    else $error("pdm_rx: CIC width %0d below its growth %0d", `PD_CIC_WIDTH, GROWTH);
  end

  wire signed [`PD_CIC_WIDTH-1:0] cic_signed = cic_out;
  wire [`PD_CIC_WIDTH-1:0] cic_mag = cic_signed[`PD_CIC_WIDTH-1] ? -cic_out : cic_out;
  wire        [              5:0] growth_bits = (shift_sel == 2'd3) ? 6'd35 :
                                                (shift_sel == 2'd2) ? 6'd30 :
                                                (shift_sel == 2'd1) ? 6'd25 : 6'd20;
  wire [`PD_CIC_WIDTH-1:0] cic_limit = `PD_CIC_WIDTH'(1) << growth_bits;

  a_cic_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cic_valid |-> (cic_mag <= cic_limit))
  else $error("pdm_rx: CIC output %0d beyond 2^%0d", cic_signed, growth_bits);

  wire signed [`PD_FIR_IN_WIDTH-1:0] x_signed = x_data;
  a_fir_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      x_valid |-> (x_signed <= 24'sd4194304 && x_signed >= -24'sd4194304))
  else $error("pdm_rx: FIR input %0d beyond 2^22", x_signed);

endmodule
