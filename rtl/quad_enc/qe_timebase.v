// Shared time base of all axes: the filter sample tick, the speed period tick, the
// free-running timestamp, the latch_in synchronizer and edge, and the snapshot strobe with
// its timestamp and count (doc/quad_enc.rst, sections 4.1 and 4.8).
`include "quad_enc_defs.vh"

module qe_timebase (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [15:0] prescale,
    input  wire        prescale_load,
    input  wire [15:0] prescale_value,
    input  wire [31:0] speed_period,
    input  wire        speed_period_load,
    input  wire [31:0] speed_period_value,
    input  wire        latch_in,
    input  wire        latch_en,
    input  wire        cmd_snapshot,
    output wire        sample_tick,
    output wire        speed_tick,
    output wire        snap,
    output wire        latch_level,
    output wire [31:0] timestamp,
    output wire [31:0] snap_time,
    output wire [31:0] snap_count
);

  reg  [15:0] sample_cnt_reg;
  reg  [15:0] sample_cnt_next;
  reg  [31:0] speed_cnt_reg;
  reg  [31:0] speed_cnt_next;
  reg  [31:0] timestamp_reg;
  reg         latch_prev_reg;
  reg  [31:0] snap_time_reg;
  reg  [31:0] snap_count_reg;

  wire        latch_sync;

  sync_2ff u_sync_latch (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(latch_in),
      .sync_out(latch_sync)
  );

  assign sample_tick = sample_cnt_reg == 16'd0;
  assign speed_tick  = speed_cnt_reg == 32'd0;

  // Down-counters: a tick where the count reads 0, then a reload with the register value; a
  // register write restarts the count from its new value so the tick phase is known.
  always @* begin
    if (prescale_load) begin
      sample_cnt_next = prescale_value;
    end else if (sample_tick) begin
      sample_cnt_next = prescale;
    end else begin
      sample_cnt_next = sample_cnt_reg - 16'd1;
    end
  end

  always @* begin
    if (speed_period_load) begin
      speed_cnt_next = speed_period_value;
    end else if (speed_tick) begin
      speed_cnt_next = speed_period;
    end else begin
      speed_cnt_next = speed_cnt_reg - 32'd1;
    end
  end

  wire latch_rise = latch_sync & ~latch_prev_reg;
  assign snap = cmd_snapshot | (latch_en & latch_rise);

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_cnt_reg <= `QE_RST_PRESCALE;
      speed_cnt_reg  <= `QE_RST_SPEED_PERIOD;
      timestamp_reg  <= 32'd0;
      latch_prev_reg <= 1'b0;
      snap_time_reg  <= 32'd0;
      snap_count_reg <= 32'd0;
    end else begin
      sample_cnt_reg <= sample_cnt_next;
      speed_cnt_reg  <= speed_cnt_next;
      timestamp_reg  <= timestamp_reg + 32'd1;
      latch_prev_reg <= latch_sync;
      if (snap) begin
        snap_time_reg  <= timestamp_reg;
        snap_count_reg <= snap_count_reg + 32'd1;
      end
    end
  end

  assign latch_level = latch_sync;
  assign timestamp   = timestamp_reg;
  assign snap_time   = snap_time_reg;
  assign snap_count  = snap_count_reg;

endmodule
