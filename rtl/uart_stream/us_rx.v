// uart_stream receiver: start detection on the 16x tick, each bit the majority of the samples
// at ticks 7, 8 and 9 of the bit, false start rejection, parity, framing and break; one entry
// a character, registered.
`include "uart_stream_defs.vh"

module us_rx (
    input  wire       clk,
    input  wire       rst_n,
    // soft reset, or an accepted LINE_CFG or BAUD_DIV write: back to hunting
    input  wire       restart,
    input  wire       tick,
    input  wire       line,
    input  wire [1:0] cfg_parity,
    output wire       rx_valid,
    output wire [7:0] rx_data,
    output wire       rx_fe,
    output wire       rx_pe,
    output wire       rx_be,
    output wire       rx_idle
);

  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_RECV = 2'd1;
  localparam [1:0] ST_WAIT_HIGH = 2'd2;

  localparam [3:0] SAMPLE_A = 4'd7;
  localparam [3:0] SAMPLE_B = 4'd8;
  localparam [3:0] SAMPLE_C = 4'd9;
  localparam [3:0] BIT_START = 4'd0;
  localparam [3:0] BIT_DATA_LAST = 4'd8;
  localparam [3:0] BIT_PARITY = 4'd9;

  reg [1:0] state_reg;
  reg [7:0] pos_reg;
  reg sample_a_reg;
  reg sample_b_reg;
  reg [7:0] shift_reg;
  reg parity_reg;
  reg zero_reg;
  reg valid_reg;
  reg [7:0] data_reg;
  reg fe_reg;
  reg pe_reg;
  reg be_reg;

  wire parity_en = (cfg_parity != `US_PARITY_NONE);
  wire [3:0] stop_bit = parity_en ? 4'd10 : 4'd9;
  // pos_reg is the index of the last tick handled inside the character
  wire [7:0] pos = pos_reg + 8'd1;
  wire [3:0] pos_tick = pos[3:0];
  wire [3:0] pos_bit = pos[7:4];
  wire majority = (sample_a_reg & sample_b_reg) | (sample_a_reg & line) | (sample_b_reg & line);
  wire in_recv = (state_reg == ST_RECV);
  wire decide = tick & in_recv & (pos_tick == SAMPLE_C);
  wire complete = decide & (pos_bit == stop_bit);
  wire parity_expect = (cfg_parity == `US_PARITY_ODD) ? ~(^shift_reg) : (^shift_reg);
  wire is_break = ~majority & zero_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      state_reg    <= ST_HUNT;
      pos_reg      <= 8'd0;
      sample_a_reg <= 1'b1;
      sample_b_reg <= 1'b1;
      shift_reg    <= 8'd0;
      parity_reg   <= 1'b0;
      zero_reg     <= 1'b0;
      valid_reg    <= 1'b0;
      data_reg     <= 8'd0;
      fe_reg       <= 1'b0;
      pe_reg       <= 1'b0;
      be_reg       <= 1'b0;
    end else begin
      valid_reg <= complete;
      if (complete) begin
        data_reg <= shift_reg;
        fe_reg   <= ~majority & ~zero_reg;
        be_reg   <= is_break;
        pe_reg   <= parity_en & (parity_reg != parity_expect) & ~is_break;
      end
      case (state_reg)
        ST_HUNT: begin
          if (tick & ~line) begin
            state_reg <= ST_RECV;
            pos_reg   <= 8'd0;
            zero_reg  <= 1'b1;
          end
        end
        ST_RECV: begin
          if (tick) begin
            pos_reg <= pos;
            if (pos_tick == SAMPLE_A) begin
              sample_a_reg <= line;
            end
            if (pos_tick == SAMPLE_B) begin
              sample_b_reg <= line;
            end
            if (decide) begin
              if (pos_bit == BIT_START) begin
                if (majority) begin
                  state_reg <= ST_HUNT;
                end
              end else if (pos_bit <= BIT_DATA_LAST) begin
                shift_reg <= {majority, shift_reg[7:1]};
                zero_reg  <= zero_reg & ~majority;
              end else if (parity_en && (pos_bit == BIT_PARITY)) begin
                parity_reg <= majority;
                zero_reg   <= zero_reg & ~majority;
              end else begin
                // first stop bit: a 0 here waits for the line to go high before hunting
                state_reg <= majority ? ST_HUNT : ST_WAIT_HIGH;
              end
            end
          end
        end
        default: begin
          if (tick & line) begin
            state_reg <= ST_HUNT;
          end
        end
      endcase
    end
  end

  assign rx_valid = valid_reg;
  assign rx_data  = data_reg;
  assign rx_fe    = fe_reg;
  assign rx_pe    = pe_reg;
  assign rx_be    = be_reg;
  assign rx_idle  = ~in_recv;

endmodule
