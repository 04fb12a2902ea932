// uart_stream transmitter: frames TX FIFO bytes (start, 8 data LSB first, optional parity,
// one or two stop bits) on the 16x tick, 16 ticks a bit; CTS is looked at only between
// characters, so a pause never cuts one.
`include "uart_stream_defs.vh"

module us_tx (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       clear,
    input  wire       tick,
    input  wire [1:0] cfg_parity,
    input  wire       cfg_stop2,
    input  wire       cfg_cts_en,
    input  wire       cfg_loopback,
    input  wire       cts_asserted,
    input  wire       fifo_empty,
    input  wire [7:0] fifo_data,
    output wire       fifo_pop,
    output wire       active,
    output wire       line,
    output wire       m_uart_txd
);

  localparam integer FRAME_W = 12;
  // start, 8 data and one stop bit; parity and the second stop bit add one each
  localparam [3:0] BASE_BITS = 4'd10;
  localparam [3:0] LAST_TICK = 4'd15;

  reg                active_reg;
  reg                line_reg;
  reg                txd_reg;
  reg  [FRAME_W-1:0] frame_reg;
  reg  [        3:0] tick_cnt_reg;
  reg  [        3:0] bit_idx_reg;
  reg  [        3:0] nbits_reg;

  wire               parity_en = (cfg_parity != `US_PARITY_NONE);
  wire               parity_bit = (cfg_parity == `US_PARITY_ODD) ? ~(^fifo_data) : (^fifo_data);
  // Frame LSB first: start 0, data, parity or stop, then stop bits; unused tail bits are 1.
  wire [FRAME_W-1:0] frame_new = {2'b11, parity_en ? parity_bit : 1'b1, fifo_data, 1'b0};
  wire [        3:0] nbits_new = BASE_BITS + {3'd0, parity_en} + {3'd0, cfg_stop2};

  wire               bit_end = active_reg & tick & (tick_cnt_reg == LAST_TICK);
  wire               char_end = bit_end & (bit_idx_reg == nbits_reg - 4'd1);
  wire               can_start = ~fifo_empty & (~cfg_cts_en | cts_asserted);
  wire               start = tick & (~active_reg | char_end) & can_start;

  reg                active_next;
  reg                line_next;
  reg  [FRAME_W-1:0] frame_next;
  reg  [        3:0] tick_cnt_next;
  reg  [        3:0] bit_idx_next;
  reg  [        3:0] nbits_next;

  always @* begin
    active_next   = active_reg;
    line_next     = line_reg;
    frame_next    = frame_reg;
    tick_cnt_next = tick_cnt_reg;
    bit_idx_next  = bit_idx_reg;
    nbits_next    = nbits_reg;
    if (start) begin
      active_next   = 1'b1;
      line_next     = 1'b0;
      frame_next    = frame_new;
      tick_cnt_next = 4'd0;
      bit_idx_next  = 4'd0;
      nbits_next    = nbits_new;
    end else if (char_end) begin
      active_next = 1'b0;
      line_next   = 1'b1;
    end else if (bit_end) begin
      tick_cnt_next = 4'd0;
      bit_idx_next  = bit_idx_reg + 4'd1;
      frame_next    = {1'b1, frame_reg[FRAME_W-1:1]};
      line_next     = frame_reg[1];
    end else if (active_reg & tick) begin
      tick_cnt_next = tick_cnt_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg   <= 1'b0;
      line_reg     <= 1'b1;
      txd_reg      <= 1'b1;
      frame_reg    <= {FRAME_W{1'b1}};
      tick_cnt_reg <= 4'd0;
      bit_idx_reg  <= 4'd0;
      nbits_reg    <= BASE_BITS;
    end else begin
      active_reg   <= active_next;
      line_reg     <= line_next;
      // In loopback the pin idles high and the line goes to the receiver only.
      txd_reg      <= line_next | cfg_loopback;
      frame_reg    <= frame_next;
      tick_cnt_reg <= tick_cnt_next;
      bit_idx_reg  <= bit_idx_next;
      nbits_reg    <= nbits_next;
    end
  end

  assign fifo_pop   = start;
  assign active     = active_reg;
  assign line       = line_reg;
  assign m_uart_txd = txd_reg;

endmodule
