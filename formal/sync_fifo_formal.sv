// Formal harness of the shared sync_fifo: level, flags and pointers against a counting model;
// dropped pushes, ignored pops and the flush; and order and contents, by following one word
// chosen freely by the solver from its push to its pop. All inputs are free.
module sync_fifo_formal #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,
    input wire             pick
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer LEVEL_W = $clog2(DEPTH + 1);
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH;
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;

  wire [  WIDTH-1:0] pop_data;
  wire               empty;
  wire               full;
  wire [LEVEL_W-1:0] level;

  sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .level    (level)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // Counting model of common.rst, section 3.
  reg  [LEVEL_W-1:0] count_reg;
  wire               take_pop = pop && (count_reg != 0);
  wire               take_push = push && ((count_reg != LEVEL_FULL) || take_pop);
  always @(posedge clk) begin
    if (!rst_n || clear) count_reg <= 0;
    else count_reg <= count_reg + (take_push ? LEVEL_ONE : 0) - (take_pop ? LEVEL_ONE : 0);
  end

  // One tracked word: picked on a taken push; its place counts the words ahead of it; it must
  // leave at place 0 with its value.
  reg               tracking_reg;
  reg [LEVEL_W-1:0] place_reg;
  reg [  WIDTH-1:0] value_reg;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking_reg <= 1'b0;
      place_reg    <= 0;
      value_reg    <= 0;
    end else if (!tracking_reg) begin
      if (take_push && pick) begin
        tracking_reg <= 1'b1;
        place_reg    <= count_reg - (take_pop ? LEVEL_ONE : 0);
        value_reg    <= push_data;
      end
    end else if (take_pop) begin
      if (place_reg == 0) tracking_reg <= 1'b0;
      else place_reg <= place_reg - LEVEL_ONE;
    end
  end

  // state of the previous clock, for the one-clock properties
  reg             past_valid_reg;
  reg             past_full_push_reg;
  reg             past_empty_pop_reg;
  reg             past_clear_reg;
  reg [PTR_W-1:0] past_wr_ptr_reg;
  reg [PTR_W-1:0] past_rd_ptr_reg;
  always @(posedge clk) begin
    past_valid_reg     <= rst_n;
    past_full_push_reg <= full && push && !pop && !clear;
    past_empty_pop_reg <= empty && pop && !push && !clear;
    past_clear_reg     <= clear;
    past_wr_ptr_reg    <= dut.wr_ptr_reg;
    past_rd_ptr_reg    <= dut.rd_ptr_reg;
  end

  wire [PTR_W-1:0] ptr_distance = dut.wr_ptr_reg - dut.rd_ptr_reg;

  always @* begin
    if (!init_reg && rst_n) begin
      a_level : assert (level == count_reg);
      a_level_bound : assert (level <= LEVEL_FULL);
      a_empty : assert (empty == (level == 0));
      a_full : assert (full == (level == LEVEL_FULL));
      a_pointer_distance : assert (ptr_distance == level[PTR_W-1:0]);
      a_order : assert (!(tracking_reg && take_pop && place_reg == 0) || pop_data == value_reg);
      l_place : assert (!tracking_reg || place_reg < count_reg);
      l_value : assert (!tracking_reg || dut.mem[dut.rd_ptr_reg+place_reg[PTR_W-1:0]] == value_reg);
    end
    if (!init_reg && rst_n && past_valid_reg) begin
      a_full_push_dropped :
      assert (!past_full_push_reg || (full && dut.wr_ptr_reg == past_wr_ptr_reg));
      a_empty_pop_ignored :
      assert (!past_empty_pop_reg || (empty && dut.rd_ptr_reg == past_rd_ptr_reg));
      a_clear_empties : assert (!past_clear_reg || empty);
    end
  end

endmodule
