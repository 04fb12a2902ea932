// Two-flop synchronizer for a single asynchronous level input.
// The only synchronizer of the block; its flops are the first thing the sdata pins meet.
module sync_2ff (
    input  wire clk,
    input  wire rst_n,
    input  wire async_in,
    output wire sync_out
);

  // Two flops in series give the first one a full clock period to resolve metastability.
  reg meta_reg;
  reg sync_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_reg <= 1'b0;
      sync_reg <= 1'b0;
    end else begin
      meta_reg <= async_in;
      sync_reg <= meta_reg;
    end
  end

  assign sync_out = sync_reg;

endmodule
