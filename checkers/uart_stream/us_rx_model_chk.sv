// Receiver rules as a model bound beside us_rx: start at the first low tick, each bit the
// majority of ticks 7, 8 and 9, false start, first stop bit only, break, wait for high; every
// entry, flag and the idle state must match clock for clock (the us_rx proof's assertions).
`include "uart_stream_defs.vh"

module us_rx_model_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       restart,
    input logic       tick,
    input logic       line,
    input logic [1:0] cfg_parity,
    input logic       rx_valid,
    input logic [7:0] rx_data,
    input logic       rx_fe,
    input logic       rx_pe,
    input logic       rx_be,
    input logic       rx_idle
);

  // ---------------------------------------------------------------------------------------
  // Model of the receiver rules
  localparam [1:0] M_HUNT = 2'd0;
  localparam [1:0] M_RECV = 2'd1;
  localparam [1:0] M_WAIT = 2'd2;

  reg  [1:0] m_state_reg;
  reg  [7:0] m_idx_reg;
  reg        m_s7_reg;
  reg        m_s8_reg;
  reg  [7:0] m_bits_reg;
  reg        m_parity_reg;
  reg        m_zero_reg;
  reg        m_valid_reg;
  reg  [7:0] m_data_reg;
  reg        m_fe_reg;
  reg        m_pe_reg;
  reg        m_be_reg;

  wire       parity_en = (cfg_parity != `US_PARITY_NONE);
  wire [3:0] stop_bit = parity_en ? 4'd10 : 4'd9;
  wire [7:0] idx = m_idx_reg + 8'd1;
  wire [3:0] bit_of = idx[7:4];
  wire [3:0] tick_of = idx[3:0];
  // majority of the samples at ticks 7, 8 and 9 of the bit
  wire       value = (m_s7_reg + m_s8_reg + line) >= 2'd2;
  wire       decide = (m_state_reg == M_RECV) && tick && (tick_of == 4'd9);
  wire       complete = decide && (bit_of == stop_bit);
  wire       is_break = m_zero_reg && !value;
  wire       parity_want = (cfg_parity == `US_PARITY_ODD) ? ~(^m_bits_reg) : (^m_bits_reg);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      m_state_reg  <= M_HUNT;
      m_idx_reg    <= 8'd0;
      m_s7_reg     <= 1'b1;
      m_s8_reg     <= 1'b1;
      m_bits_reg   <= 8'd0;
      m_parity_reg <= 1'b0;
      m_zero_reg   <= 1'b0;
      m_valid_reg  <= 1'b0;
      m_data_reg   <= 8'd0;
      m_fe_reg     <= 1'b0;
      m_pe_reg     <= 1'b0;
      m_be_reg     <= 1'b0;
    end else begin
      m_valid_reg <= complete;
      if (complete) begin
        m_data_reg <= m_bits_reg;
        m_be_reg   <= is_break;
        m_fe_reg   <= !value && !is_break;
        m_pe_reg   <= parity_en && (m_parity_reg != parity_want) && !is_break;
      end
      case (m_state_reg)
        M_HUNT:
        if (tick && !line) begin
          m_state_reg <= M_RECV;
          m_idx_reg   <= 8'd0;
          m_zero_reg  <= 1'b1;
        end
        M_RECV:
        if (tick) begin
          m_idx_reg <= idx;
          if (tick_of == 4'd7) m_s7_reg <= line;
          if (tick_of == 4'd8) m_s8_reg <= line;
          if (decide) begin
            if (bit_of == 4'd0) begin
              if (value) m_state_reg <= M_HUNT;
            end else if (bit_of <= 4'd8) begin
              m_bits_reg <= {value, m_bits_reg[7:1]};
              m_zero_reg <= m_zero_reg && !value;
            end else if (parity_en && bit_of == 4'd9) begin
              m_parity_reg <= value;
              m_zero_reg   <= m_zero_reg && !value;
            end else begin
              m_state_reg <= value ? M_HUNT : M_WAIT;
            end
          end
        end
        default: if (tick && line) m_state_reg <= M_HUNT;
      endcase
    end
  end

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid == m_valid_reg)
  else $error("RX: entry where the receiver rules give none, or none where they give one");

  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |->
      (rx_data == m_data_reg && rx_fe == m_fe_reg && rx_pe == m_pe_reg && rx_be == m_be_reg))
  else
    $error(
        "RX: entry %h fe %b pe %b be %b, rules give %h %b %b %b",
        rx_data,
        rx_fe,
        rx_pe,
        rx_be,
        m_data_reg,
        m_fe_reg,
        m_pe_reg,
        m_be_reg
    );

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rx_idle == (m_state_reg != M_RECV))
  else $error("RX: idle state differs from the receiver rules");

endmodule
