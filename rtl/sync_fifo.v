// Shared synchronous FIFO in flops: one push and one pop a clock, first-word fall-through
// read, level output and synchronous flush. Conventions of doc/common.rst, section 3.
module sync_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    input  wire                       pop,
    output wire [          WIDTH-1:0] pop_data,
    output wire                       empty,
    output wire                       full,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer LEVEL_W = $clog2(DEPTH + 1);

  // Pointers wrap by overflow, so the depth must be a power of two of at least 2.
  generate
    if ((DEPTH < 2) || ((DEPTH & (DEPTH - 1)) != 0) || (WIDTH < 1)) begin : g_bad_param
      sync_fifo_illegal_parameter u_illegal ();
    end
  endgenerate

  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [LEVEL_W-1:0] level_reg;

  // A push into a full FIFO is dropped unless a pop frees the slot on the same clock; a pop
  // of an empty FIFO does nothing. The caller counts the dropped push as its overrun.
  wire               do_pop = pop & (level_reg != {LEVEL_W{1'b0}});
  wire               do_push = push & ((level_reg != DEPTH[LEVEL_W-1:0]) | do_pop);

  wire [  PTR_W-1:0] wr_ptr_next = wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
  wire [  PTR_W-1:0] rd_ptr_next = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
  reg  [LEVEL_W-1:0] level_next;

  always @* begin
    level_next = level_reg;
    if (do_push & ~do_pop) begin
      level_next = level_reg + {{(LEVEL_W - 1) {1'b0}}, 1'b1};
    end else if (do_pop & ~do_push) begin
      level_next = level_reg - {{(LEVEL_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_reg <= wr_ptr_next;
      end
      if (do_pop) begin
        rd_ptr_reg <= rd_ptr_next;
      end
      level_reg <= level_next;
    end
  end

  // Storage is data only: it needs no reset, and no word is read before it is written.
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (do_push & rst_n & ~clear) begin
      mem[wr_ptr_reg] <= push_data;
    end
  end

  assign pop_data = mem[rd_ptr_reg];
  assign empty    = (level_reg == {LEVEL_W{1'b0}});
  assign full     = (level_reg == DEPTH[LEVEL_W-1:0]);
  assign level    = level_reg;

endmodule
