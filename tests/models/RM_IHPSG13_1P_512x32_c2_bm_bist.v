// Behavioural simulation model of the IHP SG13G2 macro RM_IHPSG13_1P_512x32_c2_bm_bist, written for this project
// from the macro's datasheet port list; the kit's own model is not used.
module RM_IHPSG13_1P_512x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire [31:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM
);

  sram_1p_model #(
      .ADDR_WIDTH(9),
      .DATA_WIDTH(32)
  ) u_model (
      .clk    (A_CLK),
      .men    (A_MEN),
      .wen    (A_WEN),
      .ren    (A_REN),
      .addr   (A_ADDR),
      .din    (A_DIN),
      .dly    (A_DLY),
      .bm     (A_BM),
      .bist_en(A_BIST_EN),
      .dout   (A_DOUT)
  );

  // The BIST port is never used by the project; a use of it is caught in sram_1p_model.
  wire unused_bist = &{1'b0, A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR,
                       A_BIST_DIN, A_BIST_BM};

endmodule
