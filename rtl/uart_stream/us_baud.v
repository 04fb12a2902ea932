// uart_stream 16x tick generator: a fractional accumulator adds 256 a clock against a divisor
// of 16 x clocks per bit, so 16 ticks make one bit and each tick is within a clock of ideal.
`include "uart_stream_defs.vh"

module us_baud (
    input  wire                         clk,
    input  wire                         rst_n,
    // soft reset or an accepted BAUD_DIV write: restart the accumulator
    input  wire                         restart,
    input  wire [`US_BAUD_DIV_BITS-1:0] cfg_div,
    output wire                         tick
);

  localparam integer ACC_W = `US_BAUD_DIV_BITS;
  localparam [ACC_W:0] STEP = 256;

  reg  [ACC_W-1:0] acc_reg;
  reg              tick_reg;

  // The accumulator stays below the divisor, and the divisor is at least 256, so one
  // subtraction a clock suffices and a tick never comes twice on one clock.
  wire [  ACC_W:0] sum = {1'b0, acc_reg} + STEP;
  wire             wrap = (sum >= {1'b0, cfg_div});
  wire [ACC_W-1:0] sum_wrapped = sum[ACC_W-1:0] - cfg_div;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      acc_reg  <= {ACC_W{1'b0}};
      tick_reg <= 1'b0;
    end else begin
      acc_reg  <= wrap ? sum_wrapped : sum[ACC_W-1:0];
      tick_reg <= wrap;
    end
  end

  assign tick = tick_reg;

endmodule
