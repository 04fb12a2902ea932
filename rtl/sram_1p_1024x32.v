// One-port 1024x32 SRAM wrapper (four-channel capture record half)
// around the IHP SG13G2 macro RM_IHPSG13_1P_1024x32_c2_bm_bist.
// A read's data appears on rdata in the cycle after the request and holds until the next read.
module sram_1p_1024x32 (
    input  wire        clk,
    input  wire        req,
    input  wire        we,
    input  wire [ 9:0] addr,
    input  wire [31:0] wdata,
    output wire [31:0] rdata
);

  // The macro wants A_DLY tied high; the bit mask is unused (whole-word writes) and the BIST
  // port is held off so the functional port alone drives the array.
  RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (req),
      .A_WEN      (req & we),
      .A_REN      (req & ~we),
      .A_ADDR     (addr),
      .A_DIN      (wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata),
      .A_BM       ({32{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({10{1'b0}}),
      .A_BIST_DIN ({32{1'b0}}),
      .A_BIST_BM  ({32{1'b0}})
  );

endmodule
