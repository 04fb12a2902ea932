// Unit bench for sync_2ff: an input that changes at random points inside the clock period
// must reach the output exactly two clocks after the edge that first samples it (the
// specification's ADC frame: pin sampled at phase 7 + 4i, synchronized bit taken at 9 + 4i);
// both flops reset to 0, so the output reads 0 during reset and for two clocks after it.
`timescale 1ns / 1ps

module tb_sync_2ff;

  localparam int CLK_PERIOD = 20;
  localparam int LATENCY = 2;
  localparam int CHECK_CYCLES = 20_000;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int FAIL_PRINT_MAX = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic async_in = 1'b0;
  wire  sync_out;

  always #(CLK_PERIOD / 2) clk = ~clk;

  sync_2ff u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  int cycle = 0;
  int checks = 0;
  int fail_count = 0;
  int cycles_since_reset = 0;
  int reset_checks = 0;
  bit reset_taken = 1'b0;  // an edge has sampled rst_n low: the flops' state is defined
  // Input value at each of the last edges; index 0 is the edge just taken.
  logic sampled[LATENCY+1];

  task automatic fail(input string msg);
    fail_count++;
    if (fail_count <= FAIL_PRINT_MAX) $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  // Input changes land anywhere in the period but never on an edge, as a settled pin would.
  initial begin : drive_input
    forever begin
      #(($urandom % 2) ? 1 + $urandom % 8 : 11 + $urandom % 8);
      if (($urandom % 3) == 0) async_in = ~async_in;
      @(negedge clk);
    end
  end

  // The output sampled just before each edge was set by the edge before; it must equal the
  // input that the edge LATENCY edges earlier saw.
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: bench did not finish in %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
    // After an edge with rst_n low, and after the first edge out of reset, the output is the
    // reset value 0 whatever the pin does (cycles_since_reset counts the edges out of reset
    // before this one).
    if (reset_taken && cycles_since_reset < LATENCY) begin
      reset_checks++;
      if (sync_out !== 1'b0)
        fail($sformatf(
             "sync_out %b after %0d edges out of reset, expected 0", sync_out, cycles_since_reset));
    end
    if (!rst_n) reset_taken = 1'b1;
    if (rst_n && cycles_since_reset >= LATENCY) begin
      checks++;
      if (sync_out !== sampled[LATENCY-1])
        fail($sformatf(
             "sync_out %b, input %0d edges earlier %b", sync_out, LATENCY, sampled[LATENCY-1]));
    end
    for (int i = LATENCY; i > 0; i--) sampled[i] = sampled[i-1];
    sampled[0] = async_in;
    cycles_since_reset = rst_n ? cycles_since_reset + 1 : 0;
  end

  // Hard resets in operation, then a check that the output comes back to the input's delay.
  initial begin : run
    repeat (5) @(posedge clk);
    for (int segment = 0; segment < 4; segment++) begin
      @(negedge clk) rst_n = 1'b1;
      repeat (CHECK_CYCLES / 4) @(posedge clk);
      @(negedge clk) rst_n = 1'b0;
      repeat (1 + $urandom % 4) @(posedge clk);
    end
    if (checks < CHECK_CYCLES - 100) fail($sformatf("only %0d checks made", checks));
    if (reset_checks < 4 * (LATENCY + 1))
      fail($sformatf("only %0d reset checks made", reset_checks));
    if (fail_count == 0)
      $display(
          "PASS tb_sync_2ff: %0d latency checks, %0d reset-value checks", checks, reset_checks
      );
    else $display("FAIL tb_sync_2ff: %0d checks failed", fail_count);
    $finish;
  end

endmodule
