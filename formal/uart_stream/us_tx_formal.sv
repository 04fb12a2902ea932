// Formal harness of us_tx: ticks, FIFO, flow control and line settings are free; asserted:
// one character on the line at a time (a pop only on a tick, idle or at the end of a
// character), each character exactly 16 ticks a bit, the line carrying start, data LSB
// first, parity and stop bits as latched at the pop, and the line high while idle.
`include "uart_stream_defs.vh"

module us_tx_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire       tick,
    input wire [1:0] cfg_parity,
    input wire       cfg_stop2,
    input wire       cfg_cts_en,
    input wire       cfg_loopback,
    input wire       cts_asserted,
    input wire       fifo_empty,
    input wire [7:0] fifo_data
);

  wire fifo_pop;
  wire active;
  wire line;
  wire txd;

  us_tx dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .tick        (tick),
      .cfg_parity  (cfg_parity),
      .cfg_stop2   (cfg_stop2),
      .cfg_cts_en  (cfg_cts_en),
      .cfg_loopback(cfg_loopback),
      .cts_asserted(cts_asserted),
      .fifo_empty  (fifo_empty),
      .fifo_data   (fifo_data),
      .fifo_pop    (fifo_pop),
      .active      (active),
      .line        (line),
      .m_uart_txd  (txd)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // ---------------------------------------------------------------------------------------
  // Model: the frame expected from the byte and settings at the pop, and the ticks since.
  wire        parity_en = (cfg_parity != `US_PARITY_NONE);
  wire        parity_bit = (cfg_parity == `US_PARITY_ODD) ? ~(^fifo_data) : (^fifo_data);
  wire [11:0] frame_new = {2'b11, parity_en ? parity_bit : 1'b1, fifo_data, 1'b0};
  wire [ 3:0] nbits_new = 4'd10 + {3'd0, parity_en} + {3'd0, cfg_stop2};

  reg  [11:0] frame_reg;
  reg  [ 3:0] nbits_reg;
  reg  [ 7:0] ticks_reg;
  reg         active_reg;
  reg         cfg_loopback_prev_reg;

  wire [ 7:0] char_ticks = {nbits_reg, 4'd0};
  wire        char_over = active_reg && tick && (ticks_reg + 8'd1 == char_ticks);

  always @(posedge clk) begin
    cfg_loopback_prev_reg <= rst_n && !clear && cfg_loopback;
    if (!rst_n || clear) begin
      active_reg <= 1'b0;
      ticks_reg  <= 8'd0;
      frame_reg  <= 12'hFFF;
      nbits_reg  <= 4'd10;
    end else if (fifo_pop) begin
      active_reg <= 1'b1;
      ticks_reg  <= 8'd0;
      frame_reg  <= frame_new;
      nbits_reg  <= nbits_new;
    end else if (char_over) begin
      active_reg <= 1'b0;
      ticks_reg  <= 8'd0;
    end else if (active_reg && tick) begin
      ticks_reg <= ticks_reg + 8'd1;
    end
  end

  wire [ 3:0] bit_now = ticks_reg[7:4];
  wire [23:0] frame_left = {12'hFFF, frame_reg} >> bit_now;

  always @* begin
    if (!init_reg && rst_n && !clear) begin
      a_pop_on_tick : assert (!fifo_pop || tick);
      a_pop_between_chars : assert (!(fifo_pop && active_reg) || char_over);
      a_pop_when_data : assert (!fifo_pop || !fifo_empty);
      a_active : assert (active == active_reg);
      a_line_bit : assert (!active_reg || line == frame_reg[bit_now]);
      a_idle_high : assert (active_reg || (line && txd));
      a_pin : assert (txd == (line || cfg_loopback_prev_reg));
      // Induction lemmas: the unit's counters and frame against the model.
      l_tick : assert (!active_reg || dut.tick_cnt_reg == ticks_reg[3:0]);
      l_bit : assert (!active_reg || dut.bit_idx_reg == bit_now);
      l_nbits : assert (!active_reg || dut.nbits_reg == nbits_reg);
      l_bit_range : assert (!active_reg || bit_now < nbits_reg);
      l_nbits_range : assert (nbits_reg >= 4'd10 && nbits_reg <= 4'd12);
      l_frame : assert (!active_reg || dut.frame_reg == frame_left[11:0]);
      l_line : assert (!active_reg || dut.line_reg == frame_reg[bit_now]);
    end
  end

endmodule
