// Formal stub of the SRAM macro of this name: its ports, read data left free on every clock
// so that a proof cannot depend on memory contents, and the access rules of the project
// asserted (never a read and a write together, A_DLY high, BIST port off).
module RM_IHPSG13_1P_256x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire [31:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM
);

  (* anyseq *) reg [31:0] dout_any;

  assign A_DOUT = dout_any;

  always @* begin
    a_one_kind : assert (!(A_WEN && A_REN));
    a_enabled : assert (!(A_WEN || A_REN) || A_MEN);
    a_dly_high : assert (!A_MEN || A_DLY);
    a_bist_off : assert (!A_BIST_EN && !A_BIST_MEN);
  end

endmodule
