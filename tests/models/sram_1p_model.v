// Behavioural one-port SRAM core shared by the macro models: one-cycle read latency, output
// held between reads, contents unknown at start (random under Verilator's random reset).
module sram_1p_model #(
    parameter ADDR_WIDTH = 8,
    parameter DATA_WIDTH = 32
) (
    input  wire                  clk,
    input  wire                  men,
    input  wire                  wen,
    input  wire                  ren,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [DATA_WIDTH-1:0] din,
    input  wire                  dly,
    input  wire [DATA_WIDTH-1:0] bm,
    input  wire                  bist_en,
    output wire [DATA_WIDTH-1:0] dout
);

  localparam DEPTH = 1 << ADDR_WIDTH;

  // No initial block: the array and the output register start unknown, as the macro does.
  reg [DATA_WIDTH-1:0] mem[0:DEPTH-1];
  reg [DATA_WIDTH-1:0] dout_reg;
  integer bit_index;

  always @(posedge clk) begin
    if (men && wen) begin
      for (bit_index = 0; bit_index < DATA_WIDTH; bit_index = bit_index + 1) begin
        if (bm[bit_index]) mem[addr][bit_index] <= din[bit_index];
      end
    end
    if (men && ren && !wen) dout_reg <= mem[addr];
  end

  assign dout = dout_reg;

  // Accesses the project never makes: write-through (read and write together), a low A_DLY,
  // BIST mode, or unknown controls on an enabled clock. In a four-state simulation started from
  // X (gate level), A_MEN comes from a flop that is unknown until the first reset clock, so an
  // unknown A_MEN counts from the first clock on which it was known.
  reg men_known_reg;

  always @(posedge clk) begin
    if ((men === 1'b0) || (men === 1'b1)) men_known_reg <= 1'b1;
    if (men && wen && ren) $error("sram_1p_model %m: read and write on one clock");
    if (men && (dly !== 1'b1)) $error("sram_1p_model %m: A_DLY is not tied high");
    if (bist_en !== 1'b0) $error("sram_1p_model %m: BIST port enabled");
    if ((men_known_reg === 1'b1) && (men !== 1'b0) && (men !== 1'b1))
      $error("sram_1p_model %m: unknown A_MEN");
    if (men && ((wen !== 1'b0 && wen !== 1'b1) || (^addr === 1'bx)))
      $error("sram_1p_model %m: unknown control or address on an access");
  end

endmodule
