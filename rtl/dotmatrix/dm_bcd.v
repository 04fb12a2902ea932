// Sequential binary-to-BCD converter (shift-and-add-3, double dabble): one bit a clock, so
// BIN_W clocks after the load the DIGITS BCD digits of the loaded value are on bcd_out.
module dm_bcd #(
    parameter integer BIN_W  = 36,
    parameter integer DIGITS = 11
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                load,
    input  wire [   BIN_W-1:0] bin_in,
    output wire                last,
    output wire [4*DIGITS-1:0] bcd_out
);

  localparam integer CNT_W = $clog2(BIN_W + 1);

  // The digits must hold every BIN_W-bit value: 2^BIN_W <= 10^DIGITS, that is BIN_W at most
  // DIGITS * log2(10), with log2(10) taken as 3.321 (rounded down).
  generate
    if ((BIN_W < 2) || (DIGITS < 1) || (BIN_W > (DIGITS * 3321) / 1000)) begin : g_bad_param
      dm_bcd_illegal_parameter u_illegal ();
    end
  endgenerate

  reg     [   BIN_W-1:0] bin_reg;
  reg     [4*DIGITS-1:0] bcd_reg;
  reg     [   CNT_W-1:0] count_reg;
  // The top digit's MSB is never shifted out: the digits are sized for BIN_W bits, so the
  // top digit never reaches 8 before its last shift.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [4*DIGITS-1:0] adjusted;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                digit;

  // Before each shift every digit of 5 or more gets 3 added, so that the shift carries it
  // into the next decade.
  always @* begin
    adjusted = bcd_reg;
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      if (bcd_reg[4*digit+:4] >= 4'd5) begin
        adjusted[4*digit+:4] = bcd_reg[4*digit+:4] + 4'd3;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_reg   <= {BIN_W{1'b0}};
      bcd_reg   <= {4 * DIGITS{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else if (load) begin
      bin_reg   <= bin_in;
      bcd_reg   <= {4 * DIGITS{1'b0}};
      count_reg <= BIN_W[CNT_W-1:0];
    end else if (count_reg != {CNT_W{1'b0}}) begin
      bin_reg   <= {bin_reg[BIN_W-2:0], 1'b0};
      bcd_reg   <= {adjusted[4*DIGITS-2:0], bin_reg[BIN_W-1]};
      count_reg <= count_reg - 1'b1;
    end
  end

  assign last    = (count_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});
  assign bcd_out = bcd_reg;

endmodule
