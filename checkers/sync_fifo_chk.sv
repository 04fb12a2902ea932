// Invariants of the shared synchronous FIFO: level bounds and flags, pointer distance,
// dropped pushes and empty pops. Bound to every sync_fifo instance.
module sync_fifo_chk #(
    parameter int DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       push,
    input logic                       pop,
    input logic                       empty,
    input logic                       full,
    input logic [$clog2(DEPTH+1)-1:0] level,
    input logic [  $clog2(DEPTH)-1:0] wr_ptr,
    input logic [  $clog2(DEPTH)-1:0] rd_ptr
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);

  // The level never passes the depth, the flags follow it, and the pointers sit exactly
  // level entries apart (modulo the depth).
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_FULL)
  else $error("FIFO: level %0d above depth %0d", level, DEPTH);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty == (level == '0)) && (full == (level == LEVEL_FULL)))
  else $error("FIFO: empty or full disagrees with level %0d", level);

  wire [PTR_W-1:0] ptr_distance = wr_ptr - rd_ptr;
  a_pointer_distance :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_distance == level[PTR_W-1:0])
  else $error("FIFO: pointers %0d apart at level %0d", ptr_distance, level);

  // A push into a full FIFO without a pop is dropped; a pop of an empty FIFO does nothing.
  a_full_push_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full && push && !pop && !clear) |=> (full && $stable(
      wr_ptr
  )))
  else $error("FIFO: push into a full FIFO was taken");

  a_empty_pop_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty && pop && !push && !clear) |=> (empty && $stable(
      rd_ptr
  )))
  else $error("FIFO: pop of an empty FIFO moved the read pointer");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> empty)
  else $error("FIFO: not empty after clear");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);
  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && push && pop);
  c_push_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n) empty && push && pop);

endmodule
