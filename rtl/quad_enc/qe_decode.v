// 4X quadrature decoder of one axis: compares the filtered A/B with their previous clock's
// levels; one change counts up or down, two changes are an illegal transition that does
// not count and increments a saturating error counter (doc/quad_enc.rst, section 4.3).
`include "quad_enc_defs.vh"

module qe_decode (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        swap,
    input  wire        err_clear,
    input  wire        filt_a,
    input  wire        filt_b,
    output wire        step,
    output wire        step_up,
    output wire        illegal,
    output wire [15:0] err_count
);

  reg         prev_a_reg;
  reg         prev_b_reg;
  reg  [15:0] err_count_reg;
  reg  [15:0] err_count_next;

  wire        change_a = filt_a ^ prev_a_reg;
  wire        change_b = filt_b ^ prev_b_reg;

  // Up sequence 00 -> 10 -> 11 -> 01 -> 00 ({A, B}): A leads B. When only A changed, the
  // move is up if the new A differs from B; when only B changed, up if the new B equals A.
  wire        forward = change_a ? (filt_a ^ filt_b) : ~(filt_a ^ filt_b);

  assign step = enable & (change_a ^ change_b);
  assign step_up = forward ^ swap;
  assign illegal = enable & change_a & change_b;

  always @* begin
    err_count_next = err_count_reg;
    if (err_clear) begin
      err_count_next = 16'd0;
    end else if (illegal && err_count_reg != `QE_ERR_COUNT_MAX) begin
      err_count_next = err_count_reg + 16'd1;
    end
  end

  // The history follows the filtered levels whatever ENABLE holds, so enabling an axis
  // never sees a stale transition.
  always @(posedge clk) begin
    if (!rst_n) begin
      prev_a_reg    <= 1'b0;
      prev_b_reg    <= 1'b0;
      err_count_reg <= 16'd0;
    end else begin
      prev_a_reg    <= filt_a;
      prev_b_reg    <= filt_b;
      err_count_reg <= err_count_next;
    end
  end

  assign err_count = err_count_reg;

endmodule
