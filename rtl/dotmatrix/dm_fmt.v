// Delay formatter of dotmatrix: turns a captured result into the display string (samples,
// microseconds or millimetres, sign, leading-zero blanking, fixed decimals, or a message)
// and writes it into the back text buffer, in a fixed 80 clocks. doc/dotmatrix.rst, section 7.
`include "dotmatrix_defs.vh"

module dm_fmt #(
    parameter integer COLS = `DM_COLS
) (
    input  wire        clk,
    input  wire        rst_n,
    // start conditions
    input  wire        res_new,
    input  wire        txt_src,
    input  wire        txt_pend,
    // the queued result and the format settings, taken on the start edge
    input  wire [ 8:0] res_lag,
    input  wire [ 1:0] res_flags,
    input  wire [ 1:0] cfg_mode,
    input  wire [ 1:0] cfg_dec,
    input  wire [15:0] cfg_sound,
    output wire        fmt_go,
    output wire        fmt_busy,
    // writes into the back text buffer; done marks the last one and carries the length
    output wire        wr_en,
    output wire [ 4:0] wr_pos,
    output reg  [ 7:0] wr_char,
    output wire        done,
    output wire [ 5:0] done_len
);

  localparam integer CH_FIT = COLS / `DM_CELL_COLS;
  localparam integer CH = (CH_FIT > `DM_TEXT_MAX) ? `DM_TEXT_MAX : CH_FIT;
  localparam [5:0] CH_LEN = CH[5:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_MUL = 3'd1;
  localparam [2:0] ST_SCALE = 3'd2;
  localparam [2:0] ST_SUM = 3'd3;
  localparam [2:0] ST_CONV = 3'd4;
  localparam [2:0] ST_ANALYZE = 3'd5;
  localparam [2:0] ST_WRITE = 3'd6;

  localparam [1:0] MSG_NONE = 2'd0;
  localparam [1:0] MSG_NO_RESULT = 2'd1;
  localparam [1:0] MSG_RANGE = 2'd2;
  localparam [5:0] MSG_NO_RESULT_LEN = 6'd9;
  localparam [5:0] MSG_RANGE_LEN = 6'd12;

  localparam [3:0] MUL_LAST = 4'd8;  // DM_MAG_W - 1: one step per bit of |lag|
  localparam [4:0] POS_LAST = 5'd31;  // DM_TEXT_MAX - 1
  localparam integer P_W = `DM_P_W;
  localparam integer PROD_W = `DM_PROD_W;
  localparam integer DIGITS = `DM_BCD_DIGITS;

  reg  [          2:0] state_reg;
  reg  [          2:0] state_next;
  reg  [          3:0] step_reg;
  reg  [`DM_MAG_W-1:0] mag_reg;
  reg                  neg_reg;
  reg  [          1:0] msg_reg;
  reg  [          1:0] mode_reg;
  reg  [          1:0] dec_reg;
  reg  [         15:0] mult_reg;
  reg  [   PROD_W-1:0] prod_reg;
  reg  [      P_W-1:0] term_a_reg;
  reg  [      P_W-1:0] term_b_reg;
  // digit selection, fixed in ST_ANALYZE
  reg                  sign_reg;
  reg  [          3:0] int_digits_reg;
  reg  [          3:0] exp_reg;
  reg  [          5:0] pad_reg;
  reg  [          5:0] frac_start_reg;
  reg  [          5:0] unit_start_reg;
  reg  [          5:0] len_reg;
  reg  [          4:0] pos_reg;

  wire [ 4*DIGITS-1:0] bcd_digits;
  wire                 bcd_last;
  wire                 bcd_load = (state_reg == ST_SUM);

  // The formatter waits while a rendered string is still to be swapped in, so each frame
  // shows at most one new result and a pending back buffer is never overwritten.
  assign fmt_go   = (state_reg == ST_IDLE) & res_new & txt_src & ~txt_pend;
  assign fmt_busy = (state_reg != ST_IDLE);

  // Rounding constant H = 5 x 10^(D-1), D = E - DEC digits dropped (doc section 7.2).
  reg [P_W-1:0] half_value;
  always @* begin
    case ({
      mode_reg, dec_reg
    })
      {`DM_FMT_MODE_US, 2'd0} : half_value = 36'd50;
      {`DM_FMT_MODE_US, 2'd1} : half_value = 36'd5;
      {`DM_FMT_MODE_MM, 2'd0} : half_value = 36'd500000;
      {`DM_FMT_MODE_MM, 2'd1} : half_value = 36'd50000;
      {`DM_FMT_MODE_MM, 2'd2} : half_value = 36'd5000;
      default: half_value = {P_W{1'b0}};
    endcase
  end

  // The multiply by 2272 = 2^11 + 2^7 + 2^6 + 2^5 is two shifted sums, added on the next
  // clock, so no stage holds more than one three-input add.
  wire [P_W-1:0] prod_wide = {{(P_W - PROD_W) {1'b0}}, prod_reg};
  wire is_samples = (mode_reg == `DM_FMT_MODE_SAMPLES);
  wire [P_W-1:0] term_a_next = is_samples ? prod_wide : (prod_wide << 11) + (prod_wide << 7);
  wire [P_W-1:0] term_b_next = is_samples ? {P_W{1'b0}} :
      (prod_wide << 6) + (prod_wide << 5) + half_value;
  wire [PROD_W-1:0] addend = mag_reg[step_reg] ? ({{(PROD_W - 16) {1'b0}}, mult_reg} << step_reg) :
      {PROD_W{1'b0}};

  dm_bcd #(
      .BIN_W (P_W),
      .DIGITS(DIGITS)
  ) u_bcd (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (bcd_load),
      .bin_in (term_a_reg + term_b_reg),
      .last   (bcd_last),
      .bcd_out(bcd_digits)
  );

  // Digit analysis: E is the decimal exponent of P's unit, the integer digits are E and up,
  // the shown fraction digits E-1 down to E-DEC.
  reg     [3:0] exp_value;
  reg     [3:0] int_digits;
  reg           nonzero;
  reg     [5:0] content_len;
  reg     [5:0] frac_start;
  reg     [5:0] unit_start;
  reg     [5:0] pad_value;
  reg     [1:0] unit_len;
  integer       index;
  always @* begin
    case (mode_reg)
      `DM_FMT_MODE_US: begin
        exp_value = 4'd2;
        unit_len  = 2'd2;
      end
      `DM_FMT_MODE_MM: begin
        exp_value = 4'd6;
        unit_len  = 2'd2;
      end
      default: begin
        exp_value = 4'd0;
        unit_len  = 2'd3;
      end
    endcase
    int_digits = 4'd1;
    nonzero    = 1'b0;
    for (index = 0; index < DIGITS; index = index + 1) begin
      if ((index >= exp_value) && (bcd_digits[4*index+:4] != 4'd0)) begin
        int_digits = index[3:0] - exp_value + 4'd1;
      end
      if (({28'd0, exp_value} <= index + {30'd0, dec_reg}) && (bcd_digits[4*index+:4] != 4'd0))
      begin
        nonzero = 1'b1;
      end
    end
    frac_start = {5'd0, neg_reg & nonzero} + {2'd0, int_digits} + 6'd1;
    unit_start = (dec_reg == 2'd0) ? frac_start - 6'd1 : frac_start + {4'd0, dec_reg};
    case (msg_reg)
      MSG_NO_RESULT: content_len = MSG_NO_RESULT_LEN;
      MSG_RANGE: content_len = MSG_RANGE_LEN;
      default: content_len = unit_start + {4'd0, unit_len};
    endcase
    pad_value = (CH_LEN > content_len) ? CH_LEN - content_len : 6'd0;
  end

  // Character at the written position.
  wire [5:0] pos_wide = {1'b0, pos_reg};
  wire [5:0] content_pos = pos_wide - pad_reg;
  wire [3:0] int_index = exp_reg + int_digits_reg - 4'd1 - (content_pos[3:0] - {3'd0, sign_reg});
  wire [3:0] frac_index = exp_reg - 4'd1 - (content_pos[3:0] - frac_start_reg[3:0]);
  wire [1:0] unit_index = content_pos[1:0] - unit_start_reg[1:0];
  reg  [7:0] message_char;
  reg  [7:0] unit_char;
  reg  [3:0] digit_value;
  reg  [3:0] digit_index;

  always @* begin
    case ({
      msg_reg, content_pos[3:0]
    })
      {MSG_NO_RESULT, 4'd0} : message_char = "N";
      {MSG_NO_RESULT, 4'd1} : message_char = "O";
      {MSG_NO_RESULT, 4'd3} : message_char = "R";
      {MSG_NO_RESULT, 4'd4} : message_char = "E";
      {MSG_NO_RESULT, 4'd5} : message_char = "S";
      {MSG_NO_RESULT, 4'd6} : message_char = "U";
      {MSG_NO_RESULT, 4'd7} : message_char = "L";
      {MSG_NO_RESULT, 4'd8} : message_char = "T";
      {MSG_RANGE, 4'd0} : message_char = "O";
      {MSG_RANGE, 4'd1} : message_char = "U";
      {MSG_RANGE, 4'd2} : message_char = "T";
      {MSG_RANGE, 4'd4} : message_char = "O";
      {MSG_RANGE, 4'd5} : message_char = "F";
      {MSG_RANGE, 4'd7} : message_char = "R";
      {MSG_RANGE, 4'd8} : message_char = "A";
      {MSG_RANGE, 4'd9} : message_char = "N";
      {MSG_RANGE, 4'd10} : message_char = "G";
      {MSG_RANGE, 4'd11} : message_char = "E";
      default: message_char = `DM_CHAR_SPACE;
    endcase
    case ({
      mode_reg, unit_index
    })
      {`DM_FMT_MODE_SAMPLES, 2'd0} : unit_char = `DM_CHAR_S;
      {`DM_FMT_MODE_SAMPLES, 2'd1} : unit_char = `DM_CHAR_M;
      {`DM_FMT_MODE_SAMPLES, 2'd2} : unit_char = `DM_CHAR_P;
      {`DM_FMT_MODE_US, 2'd0} : unit_char = `DM_CHAR_MICRO;
      {`DM_FMT_MODE_US, 2'd1} : unit_char = `DM_CHAR_S;
      {`DM_FMT_MODE_MM, 2'd0} : unit_char = `DM_CHAR_M;
      {`DM_FMT_MODE_MM, 2'd1} : unit_char = `DM_CHAR_M;
      default: unit_char = `DM_CHAR_SPACE;
    endcase
    digit_index = (content_pos < frac_start_reg) ? int_index : frac_index;
    digit_value = 4'd0;
    for (index = 0; index < DIGITS; index = index + 1) begin
      if (digit_index == index[3:0]) begin
        digit_value = bcd_digits[4*index+:4];
      end
    end
    if ((pos_wide < pad_reg) || (pos_wide >= len_reg)) begin
      wr_char = `DM_CHAR_SPACE;
    end else if (msg_reg != MSG_NONE) begin
      wr_char = message_char;
    end else if (content_pos < {5'd0, sign_reg}) begin
      wr_char = `DM_CHAR_MINUS;
    end else if (content_pos == frac_start_reg - 6'd1) begin
      wr_char = (dec_reg == 2'd0) ? unit_char : `DM_CHAR_POINT;
    end else if (content_pos < unit_start_reg) begin
      wr_char = `DM_CHAR_ZERO + {4'd0, digit_value};
    end else begin
      wr_char = unit_char;
    end
  end

  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:    if (fmt_go) state_next = ST_MUL;
      ST_MUL:     if (step_reg == MUL_LAST) state_next = ST_SCALE;
      ST_SCALE:   state_next = ST_SUM;
      ST_SUM:     state_next = ST_CONV;
      ST_CONV:    if (bcd_last) state_next = ST_ANALYZE;
      ST_ANALYZE: state_next = ST_WRITE;
      ST_WRITE:   if (pos_reg == POS_LAST) state_next = ST_IDLE;
      default:    state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      step_reg       <= 4'd0;
      mag_reg        <= {`DM_MAG_W{1'b0}};
      neg_reg        <= 1'b0;
      msg_reg        <= MSG_NONE;
      mode_reg       <= `DM_FMT_MODE_SAMPLES;
      dec_reg        <= 2'd0;
      mult_reg       <= 16'd0;
      prod_reg       <= {PROD_W{1'b0}};
      term_a_reg     <= {P_W{1'b0}};
      term_b_reg     <= {P_W{1'b0}};
      sign_reg       <= 1'b0;
      int_digits_reg <= 4'd1;
      exp_reg        <= 4'd0;
      pad_reg        <= 6'd0;
      frac_start_reg <= 6'd0;
      unit_start_reg <= 6'd0;
      len_reg        <= 6'd0;
      pos_reg        <= 5'd0;
    end else begin
      state_reg <= state_next;
      case (state_reg)
        ST_IDLE: begin
          if (fmt_go) begin
            // |lag| of a 9-bit two's complement value fits 9 unsigned bits (256 for -256)
            mag_reg <= res_lag[8] ? (~res_lag + 9'd1) : res_lag;
            neg_reg <= res_lag[8];
            msg_reg <= res_flags[`DM_RESULT_FLAG_NONE] ? MSG_NO_RESULT :
                res_flags[`DM_RESULT_FLAG_RANGE] ? MSG_RANGE : MSG_NONE;
            mode_reg <= cfg_mode;
            dec_reg <= (cfg_mode == `DM_FMT_MODE_SAMPLES) ? 2'd0 : cfg_dec;
            mult_reg <= (cfg_mode == `DM_FMT_MODE_MM) ? cfg_sound : 16'd1;
            prod_reg <= {PROD_W{1'b0}};
            step_reg <= 4'd0;
          end
        end
        ST_MUL: begin
          prod_reg <= prod_reg + addend;
          step_reg <= step_reg + 4'd1;
        end
        ST_SCALE: begin
          term_a_reg <= term_a_next;
          term_b_reg <= term_b_next;
        end
        ST_ANALYZE: begin
          sign_reg       <= neg_reg & nonzero;
          int_digits_reg <= int_digits;
          exp_reg        <= exp_value;
          pad_reg        <= pad_value;
          frac_start_reg <= frac_start;
          unit_start_reg <= unit_start;
          len_reg        <= pad_value + content_len;
          pos_reg        <= 5'd0;
        end
        ST_WRITE: begin
          pos_reg <= pos_reg + 5'd1;
        end
        default: begin
        end
      endcase
    end
  end

  assign wr_en    = (state_reg == ST_WRITE);
  assign wr_pos   = pos_reg;
  assign done     = (state_reg == ST_WRITE) & (pos_reg == POS_LAST);
  assign done_len = len_reg;

endmodule
