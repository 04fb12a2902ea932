// One byte on the line at a time: the transmitter pops the TX FIFO only on a tick, idle or
// at the end of a character; each character lasts exactly 16 ticks a bit; the line is high
// between characters; the line carries start, data LSB first, parity and stop bits as
// latched at the pop; the pin follows the line (high in loopback).
module us_tx_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       tick,
    input logic       fifo_pop,
    input logic       fifo_empty,
    input logic       active,
    input logic       line,
    input logic [3:0] nbits,
    input logic [7:0] fifo_data,
    input logic [1:0] cfg_parity,
    input logic       cfg_stop2,
    input logic       cfg_loopback,
    input logic       txd
);

  // Frame expected from the byte and the settings at the pop, LSB first.
  wire         parity_en = (cfg_parity != 2'd0);
  wire         parity_bit = (cfg_parity == 2'd2) ? ~(^fifo_data) : (^fifo_data);
  wire  [11:0] frame_new = {2'b11, parity_en ? parity_bit : 1'b1, fifo_data, 1'b0};
  wire  [ 3:0] nbits_new = 4'd10 + {3'd0, parity_en} + {3'd0, cfg_stop2};
  logic [11:0] frame_reg;
  logic        loopback_prev_reg;

  // The reset and the clear leave the transmitter idle with the line high: the frame reads all
  // ones until the next pop.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      loopback_prev_reg <= 1'b0;
      frame_reg         <= '1;
    end else begin
      loopback_prev_reg <= cfg_loopback;
      if (fifo_pop) frame_reg <= frame_new;
    end
  end

  // Ticks since the pop that started the current character.
  logic [7:0] ticks_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) ticks_reg <= '0;
    else if (fifo_pop) ticks_reg <= '0;
    else if (active && tick) ticks_reg <= ticks_reg + 8'd1;
  end

  wire char_over = active && tick && ({4'd0, nbits} * 8'd16 == ticks_reg + 8'd1);

  a_pop_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fifo_pop |-> tick)
  else $error("TX: FIFO popped off a tick");

  a_pop_when_data :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fifo_pop |-> !fifo_empty)
  else $error("TX: popped an empty FIFO");

  a_pop_between_chars :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (fifo_pop && active) |-> char_over)
  else $error("TX: a byte started while another was on the line");

  a_char_length :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (active && !char_over) |=> active)
  else $error("TX: character ended early");

  a_char_end :
  assert property (@(posedge clk) disable iff (!rst_n || clear) (char_over && !fifo_pop) |=> !active)
  else $error("TX: character ran past its last stop bit");

  a_idle_high :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> line)
  else $error("TX: line low while idle");

  a_start_low :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fifo_pop |=> !line)
  else $error("TX: no start bit after a pop");

  a_line_bit :
  assert property (@(posedge clk) disable iff (!rst_n || clear) active |-> (line == frame_reg[ticks_reg[7:4]]))
  else $error("TX: line does not carry the frame's bit");

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fifo_pop |=> (nbits == $past(
      nbits_new
  )))
  else $error("TX: wrong number of bits for the line settings");

  a_pin :
  assert property (@(posedge clk) disable iff (!rst_n) txd == (line || loopback_prev_reg))
  else $error("TX: pin does not follow the line");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_pop && active);
  c_two_stop :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_pop && nbits == 4'd12);

endmodule
