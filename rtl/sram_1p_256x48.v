// One-port 256x48 SRAM wrapper (accumulator bank, bits 79:32 of the three-pair lag word)
// around the IHP SG13G2 macro RM_IHPSG13_1P_256x48_c2_bm_bist.
// A read's data appears on rdata in the cycle after the request and holds until the next read.
module sram_1p_256x48 (
    input  wire        clk,
    input  wire        req,
    input  wire        we,
    input  wire [ 7:0] addr,
    input  wire [47:0] wdata,
    output wire [47:0] rdata
);

  // The macro wants A_DLY tied high; the bit mask is unused (whole-word writes) and the BIST
  // port is held off so the functional port alone drives the array.
  RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (req),
      .A_WEN      (req & we),
      .A_REN      (req & ~we),
      .A_ADDR     (addr),
      .A_DIN      (wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata),
      .A_BM       ({48{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({8{1'b0}}),
      .A_BIST_DIN ({48{1'b0}}),
      .A_BIST_BM  ({48{1'b0}})
  );

endmodule
