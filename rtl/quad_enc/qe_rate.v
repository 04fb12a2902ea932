// Rate measurements of one axis: signed steps per speed period, clocks between the last two
// steps (saturating), the stall flag and the last direction (doc/quad_enc.rst, section 4.7).
`include "quad_enc_defs.vh"

module qe_rate (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        step,
    input  wire        step_up,
    input  wire        speed_tick,
    input  wire [31:0] stall_timeout,
    output wire [31:0] speed,
    output wire [31:0] edge_period,
    output wire        stall,
    output wire        ev_stall,
    output wire        dir
);

  localparam [31:0] ACC_MAX = 32'h7FFF_FFFF;
  localparam [31:0] ACC_MIN = 32'h8000_0000;
  localparam [31:0] TIMER_MAX = 32'hFFFF_FFFF;

  reg [31:0] acc_reg;
  reg [31:0] acc_next;
  reg [31:0] speed_reg;
  reg [31:0] timer_reg;
  reg [31:0] timer_next;
  reg [31:0] edge_period_reg;
  reg        stall_reg;
  reg        dir_reg;

  // The accumulator including this cycle's step, saturated at both ends.
  reg [31:0] acc_sum;
  always @* begin
    acc_sum = acc_reg;
    if (step && step_up && acc_reg != ACC_MAX) begin
      acc_sum = acc_reg + 32'd1;
    end else if (step && !step_up && acc_reg != ACC_MIN) begin
      acc_sum = acc_reg - 32'd1;
    end
  end

  always @* begin
    acc_next = speed_tick ? 32'd0 : acc_sum;
  end

  always @* begin
    if (step) begin
      timer_next = 32'd1;
    end else if (timer_reg != TIMER_MAX) begin
      timer_next = timer_reg + 32'd1;
    end else begin
      timer_next = timer_reg;
    end
  end

  wire stall_next = enable & (stall_timeout != 32'd0) & (timer_reg >= stall_timeout) & ~step;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg         <= 32'd0;
      speed_reg       <= 32'd0;
      timer_reg       <= TIMER_MAX;
      edge_period_reg <= `QE_RST_EDGE_PERIOD;
      stall_reg       <= 1'b0;
      dir_reg         <= 1'b0;
    end else begin
      acc_reg   <= acc_next;
      timer_reg <= timer_next;
      stall_reg <= stall_next;
      if (speed_tick) speed_reg <= acc_sum;
      if (step) begin
        edge_period_reg <= timer_reg;
        dir_reg         <= step_up;
      end
    end
  end

  assign speed = speed_reg;
  assign edge_period = edge_period_reg;
  assign stall = stall_reg;
  assign ev_stall = stall_next & ~stall_reg;
  assign dir = dir_reg;

endmodule
