// Bound checker of the quad_enc top: every APB access completes with no wait state
// (doc/quad_enc.rst, section 5); the twin of the qe_apb proof's no-wait property.
module qe_top_chk (
    input logic clk,
    input logic rst_n,
    input logic s_apb_pready
);

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready)
  else $error("quad_enc: PREADY low");

endmodule
