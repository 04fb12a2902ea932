// sync_fifo unit bench: random push, pop and clear against a queue model on every clock,
// with phases that hold the FIFO full and empty; dropped pushes and ignored pops counted.
module tb_sync_fifo #(
    parameter int WIDTH = 11,
    parameter int DEPTH = 16
);

  localparam int CLOCK_NS = 20;
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int CYCLES = 40000;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               clear = 1'b0;
  logic               push = 1'b0;
  logic [  WIDTH-1:0] push_data = '0;
  logic               pop = 1'b0;
  wire  [  WIDTH-1:0] pop_data;
  wire                empty;
  wire                full;
  wire  [LEVEL_W-1:0] level;

  always #(CLOCK_NS / 2) clk = ~clk;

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

  logic [WIDTH-1:0] model_q[$];
  int fail_count = 0;
  int check_count = 0;
  int dropped_pushes = 0;
  int ignored_pops = 0;
  int full_clocks = 0;
  int empty_clocks = 0;
  int clears = 0;
  int both_full = 0;  // push and pop together on a full FIFO
  int both_empty = 0;  // push and pop together on an empty FIFO
  int edges = 0;

  function automatic void fail(input string message);
    fail_count++;
    if (fail_count <= 40) $display("FAIL sync_fifo: %s (edge %0d)", message, edges);
  endfunction

  // Outputs against the model, sampled at every edge out of reset (values of the last clock),
  // then the model takes that clock's push, pop and clear.
  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > CYCLES + 1000) begin
      $display("FAIL watchdog: sync_fifo bench not finished after %0d clocks", edges);
      $finish;
    end
    if (!rst_n) begin
      model_q.delete();
    end else begin
      check_count++;
      if (int'(level) != model_q.size())
        fail($sformatf("level %0d, model %0d", level, model_q.size()));
      if (empty !== (model_q.size() == 0))
        fail($sformatf("empty %b at %0d", empty, model_q.size()));
      if (full !== (model_q.size() == DEPTH))
        fail($sformatf("full %b at %0d", full, model_q.size()));
      if (model_q.size() != 0 && pop_data !== model_q[0])
        fail($sformatf("head %h, model %h", pop_data, model_q[0]));
      if (model_q.size() == DEPTH) full_clocks++;
      if (model_q.size() == 0) empty_clocks++;
      if (clear) begin
        model_q.delete();
        clears++;
      end else begin
        bit was_empty;
        bit was_full;
        was_empty = (model_q.size() == 0);
        was_full  = (model_q.size() == DEPTH);
        if (push && pop && was_full) both_full++;
        if (push && pop && was_empty) both_empty++;
        if (pop && !was_empty) void'(model_q.pop_front());
        if (pop && was_empty) ignored_pops++;
        // a push into a full FIFO is stored only when a pop frees a slot on the same clock
        if (push && (!was_full || pop)) model_q.push_back(push_data);
        if (push && was_full && !pop) dropped_pushes++;
      end
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  initial begin
    int push_pct;
    int pop_pct;
    repeat (3) tick();
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of 500 clocks: filling, draining, balanced; rare clears and a reset
      case ((cycle / 500) % 4)
        0: begin
          push_pct = 90;
          pop_pct  = 20;
        end
        1: begin
          push_pct = 15;
          pop_pct  = 90;
        end
        2: begin
          push_pct = 50;
          pop_pct  = 50;
        end
        default: begin
          push_pct = 97;
          pop_pct  = 97;
        end
      endcase
      push = ($urandom_range(99) < push_pct);
      pop = ($urandom_range(99) < pop_pct);
      push_data = WIDTH'($urandom());
      clear = ($urandom_range(999) == 0);
      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n = 1'b1;
      tick();
    end
    push  = 1'b0;
    pop   = 1'b0;
    clear = 1'b0;
    tick();
    tick();
    if (dropped_pushes < 20 || ignored_pops < 20 || full_clocks < 100 || empty_clocks < 100 ||
        clears < 10 || both_full < 5 || both_empty < 5)
      fail($sformatf(
           "corners not reached: dropped %0d ignored %0d full %0d empty %0d clears %0d pp-full %0d pp-empty %0d",
           dropped_pushes,
           ignored_pops,
           full_clocks,
           empty_clocks,
           clears,
           both_full,
           both_empty
           ));
    if (fail_count == 0)
      $display(
          "PASS sync_fifo WIDTH %0d DEPTH %0d: %0d clocks checked, %0d dropped pushes, %0d ignored pops, %0d clears",
          WIDTH,
          DEPTH,
          check_count,
          dropped_pushes,
          ignored_pops,
          clears
      );
    else $display("FAIL sync_fifo: %0d failures", fail_count);
    $finish;
  end

endmodule
