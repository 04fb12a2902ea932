// Formal harness of us_rx: ticks, the line and the parity setting are free; a model written
// from the receiver rules (start at the first low tick, bits as the majority of ticks 7, 8
// and 9 of each bit, false start, first stop bit only, break, wait for high) must give the
// same entries, flags and idle state, clock for clock.
`include "uart_stream_defs.vh"

module us_rx_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       restart,
    input wire       tick,
    input wire       line,
    input wire [1:0] cfg_parity
);

  wire       rx_valid;
  wire [7:0] rx_data;
  wire       rx_fe;
  wire       rx_pe;
  wire       rx_be;
  wire       rx_idle;

  us_rx dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (restart),
      .tick      (tick),
      .line      (line),
      .cfg_parity(cfg_parity),
      .rx_valid  (rx_valid),
      .rx_data   (rx_data),
      .rx_fe     (rx_fe),
      .rx_pe     (rx_pe),
      .rx_be     (rx_be),
      .rx_idle   (rx_idle)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // LINE_CFG changes only with an accepted write, which also restarts the receiver.
  reg [1:0] parity_prev_reg;
  reg       restart_prev_reg;
  always @(posedge clk) begin
    parity_prev_reg  <= cfg_parity;
    restart_prev_reg <= restart || !rst_n;
  end
  always @* if (!init_reg && !restart_prev_reg) assume (cfg_parity == parity_prev_reg);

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

  always @(posedge clk) begin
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

  // Data bits already decided in the current character, 0..8.
  wire [3:0] dec_bits = (m_idx_reg[3:0] >= 4'd9) ? m_idx_reg[7:4] :
                        (m_idx_reg[7:4] == 4'd0) ? 4'd0 : m_idx_reg[7:4] - 4'd1;
  wire [3:0] data_bits = (dec_bits > 4'd8) ? 4'd8 : dec_bits;
  wire [7:0] received = m_bits_reg >> (4'd8 - data_bits);

  always @* begin
    if (!init_reg && rst_n) begin
      a_valid : assert (rx_valid == m_valid_reg);
      a_entry :
      assert (!rx_valid || (rx_data == m_data_reg && rx_fe == m_fe_reg &&
                        rx_pe == m_pe_reg && rx_be == m_be_reg));
      a_idle : assert (rx_idle == (m_state_reg != M_RECV));
      a_break_alone : assert (!(rx_valid && rx_be) || (!rx_fe && !rx_pe && rx_data == 8'd0));
      // Induction lemmas: the unit's state against the model's.
      l_state : assert (dut.state_reg == m_state_reg);
      l_idx : assert (dut.pos_reg == m_idx_reg);
      l_idx_range : assert (m_state_reg != M_RECV || m_idx_reg <= {stop_bit, 4'd8});
      l_samples : assert (dut.sample_a_reg == m_s7_reg && dut.sample_b_reg == m_s8_reg);
      l_shift : assert (dut.shift_reg == m_bits_reg);
      l_parity : assert (dut.parity_reg == m_parity_reg);
      l_zero : assert (m_state_reg != M_RECV || dut.zero_reg == m_zero_reg);
      l_zero_bits :
      assert (m_state_reg != M_RECV || !m_zero_reg || data_bits == 4'd0 || received == 8'd0);
      l_zero_parity :
      assert (m_state_reg != M_RECV || !m_zero_reg || !parity_en ||
                              m_idx_reg < 8'd153 || !m_parity_reg);
      l_break_entry : assert (!m_be_reg || (m_data_reg == 8'd0 && !m_fe_reg && !m_pe_reg));
      l_entry :
      assert (dut.data_reg == m_data_reg && dut.fe_reg == m_fe_reg &&
                        dut.pe_reg == m_pe_reg && dut.be_reg == m_be_reg);
    end
  end

endmodule
