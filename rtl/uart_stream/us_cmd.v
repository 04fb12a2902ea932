// uart_stream host command parser: SOF, OPCODE, ARG, CHECK with a zero byte sum; drops and
// counts malformed frames (stray bytes, bad CHECK, errored characters, a pause over the gap
// limit); registered command pulse and saturating counters.
`include "uart_stream_defs.vh"

module us_cmd (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        count_clear,
    input  wire        cfg_cmd_en,
    input  wire [15:0] cfg_gap,
    input  wire        tick,
    input  wire        rx_idle,
    input  wire        rx_valid,
    input  wire [ 7:0] rx_data,
    input  wire        rx_error,
    output wire        cmd_valid,
    output wire [ 7:0] cmd_opcode,
    output wire [ 7:0] cmd_arg,
    output wire        cmd_good,
    output wire        cmd_bad,
    output wire [15:0] count_good,
    output wire [15:0] count_bad
);

  localparam [1:0] ST_SOF = 2'd0;
  localparam [1:0] ST_OPCODE = 2'd1;
  localparam [1:0] ST_ARG = 2'd2;
  localparam [1:0] ST_CHECK = 2'd3;
  localparam integer GAP_W = 20;
  localparam [GAP_W-1:0] GAP_CNT_MAX = {GAP_W{1'b1}};
  localparam [15:0] COUNT_MAX = 16'hFFFF;

  reg [1:0] state_reg;
  reg [7:0] sum_reg;
  reg [7:0] opcode_reg;
  reg [7:0] arg_reg;
  reg [GAP_W-1:0] gap_cnt_reg;
  reg gap_hit_reg;
  reg valid_reg;
  reg good_reg;
  reg bad_reg;
  reg [15:0] count_good_reg;
  reg [15:0] count_bad_reg;

  // Soft reset and CMD_EN = 0 hold the parser waiting for SOF and count nothing, a gap drop
  // registered on the clock before included.
  wire held = clear | ~cfg_cmd_en;
  wire in_frame = (state_reg != ST_SOF);
  wire take = cfg_cmd_en & rx_valid;
  wire [7:0] sum_next = sum_reg + rx_data;
  // The gap is counted in ticks on which the receiver is between characters. GAP may be
  // written while a frame waits, so the count is compared "at or past" the limit and holds
  // at its top instead of wrapping: a limit lowered below the count acts on the next tick.
  wire [GAP_W-1:0] gap_cnt_inc = (gap_cnt_reg == GAP_CNT_MAX) ? GAP_CNT_MAX :
                                 gap_cnt_reg + {{(GAP_W - 1) {1'b0}}, 1'b1};
  wire [GAP_W-1:0] gap_limit = {cfg_gap, 4'd0};
  // One hit a drop: the registered hit already ends the frame on the next clock.
  wire             gap_hit = cfg_cmd_en & in_frame & (cfg_gap != 16'd0) & tick & rx_idle &
                             ~take & ~gap_hit_reg & (gap_cnt_inc >= gap_limit);

  reg [1:0] state_next;
  reg good_next;
  reg bad_next;

  always @* begin
    state_next = state_reg;
    good_next  = 1'b0;
    bad_next   = 1'b0;
    if (take) begin
      if (rx_error) begin
        state_next = ST_SOF;
        bad_next   = 1'b1;
      end else begin
        case (state_reg)
          ST_SOF: begin
            if (rx_data == `US_CMD_SOF) begin
              state_next = ST_OPCODE;
            end else begin
              bad_next = 1'b1;
            end
          end
          ST_OPCODE: state_next = ST_ARG;
          ST_ARG:    state_next = ST_CHECK;
          default: begin
            state_next = ST_SOF;
            good_next  = (sum_next == 8'd0);
            bad_next   = (sum_next != 8'd0);
          end
        endcase
      end
    end else if (gap_hit_reg & in_frame) begin
      state_next = ST_SOF;
      bad_next   = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || held) begin
      state_reg   <= ST_SOF;
      sum_reg     <= 8'd0;
      opcode_reg  <= 8'd0;
      arg_reg     <= 8'd0;
      gap_cnt_reg <= {GAP_W{1'b0}};
      gap_hit_reg <= 1'b0;
      valid_reg   <= 1'b0;
      good_reg    <= 1'b0;
      bad_reg     <= 1'b0;
    end else begin
      state_reg   <= state_next;
      gap_hit_reg <= gap_hit;
      valid_reg   <= good_next;
      good_reg    <= good_next;
      bad_reg     <= bad_next;
      if (take) begin
        sum_reg <= (state_reg == ST_SOF) ? rx_data : sum_next;
        if (state_reg == ST_OPCODE) begin
          opcode_reg <= rx_data;
        end
        if (state_reg == ST_ARG) begin
          arg_reg <= rx_data;
        end
      end
      if (take | ~rx_idle | ~in_frame) begin
        gap_cnt_reg <= {GAP_W{1'b0}};
      end else if (tick) begin
        gap_cnt_reg <= gap_cnt_inc;
      end
    end
  end

  wire good_count = good_next & ~held;
  wire bad_count = bad_next & ~held;

  // Counters survive soft reset and CMD_EN = 0; only a hard reset or COUNT_CLEAR clears them.
  always @(posedge clk) begin
    if (!rst_n || count_clear) begin
      count_good_reg <= 16'd0;
      count_bad_reg  <= 16'd0;
    end else begin
      if (good_count & (count_good_reg != COUNT_MAX)) begin
        count_good_reg <= count_good_reg + 16'd1;
      end
      if (bad_count & (count_bad_reg != COUNT_MAX)) begin
        count_bad_reg <= count_bad_reg + 16'd1;
      end
    end
  end

  assign cmd_valid  = valid_reg;
  assign cmd_opcode = opcode_reg;
  assign cmd_arg    = arg_reg;
  assign cmd_good   = good_reg;
  assign cmd_bad    = bad_reg;
  assign count_good = count_good_reg;
  assign count_bad  = count_bad_reg;

endmodule
