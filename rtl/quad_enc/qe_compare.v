// Two position compares of one axis: a match is the clock after a count step that landed on
// the compare value, so each crossing gives one match; cmp_out is the registered OR of the
// two matches (doc/quad_enc.rst, section 4.6).
module qe_compare (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        stepped,
    input  wire [31:0] pos,
    input  wire [31:0] cmp0,
    input  wire [31:0] cmp1,
    input  wire        cmp0_en,
    input  wire        cmp1_en,
    output wire        match0,
    output wire        match1,
    output wire        cmp_out
);

  reg cmp_out_reg;

  // stepped is the position unit's registered flag, so the equality runs on flops only.
  assign match0 = stepped & cmp0_en & (pos == cmp0);
  assign match1 = stepped & cmp1_en & (pos == cmp1);

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_out_reg <= 1'b0;
    end else begin
      cmp_out_reg <= match0 | match1;
    end
  end

  assign cmp_out = cmp_out_reg;

endmodule
