// Horizontal scroll state of dotmatrix: the offset (character, glyph column) into the text
// followed by one blank cell, stepped once every RATE frame boundaries while the front text
// is wider than the display. doc/dotmatrix.rst, section 6.2.
`include "dotmatrix_defs.vh"

module dm_scroll #(
    parameter integer COLS = `DM_COLS
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       frame_bnd,
    input  wire [5:0] front_len,
    input  wire [5:0] front_len_next,
    input  wire [7:0] cfg_rate,
    output wire       scrolling,
    // the offset, and the value it takes at this edge (the walker starts from it)
    output wire [5:0] offset_char,
    output wire [2:0] offset_col,
    output wire       scrolling_next,
    output wire [5:0] offset_char_next,
    output wire [2:0] offset_col_next
);

  localparam [2:0] LAST_COL = `DM_CELL_COLS - 1;

  reg [5:0] char_reg;
  reg [2:0] col_reg;
  reg [7:0] count_reg;
  reg [5:0] char_next;
  reg [2:0] col_next;
  reg [7:0] count_next;

  // 6 L > COLS, with 6 L as two shifted copies (L is at most 32)
  function automatic wider(input [5:0] len);
    reg [8:0] width;
    begin
      width = {1'b0, len, 2'b00} + {2'b00, len, 1'b0};
      wider = ({23'd0, width} > COLS);
    end
  endfunction

  wire scroll_new = wider(front_len_next);

  always @* begin
    char_next  = char_reg;
    col_next   = col_reg;
    count_next = count_reg;
    if (frame_bnd) begin
      if (!scroll_new || (char_reg > front_len_next)) begin
        char_next  = 6'd0;
        col_next   = 3'd0;
        count_next = 8'd0;
      end else if (cfg_rate != 8'd0) begin
        if ({1'b0, count_reg} + 9'd1 >= {1'b0, cfg_rate}) begin
          count_next = 8'd0;
          if (col_reg != LAST_COL) begin
            col_next = col_reg + 3'd1;
          end else begin
            col_next  = 3'd0;
            char_next = (char_reg == front_len_next) ? 6'd0 : char_reg + 6'd1;
          end
        end else begin
          count_next = count_reg + 8'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      char_reg  <= 6'd0;
      col_reg   <= 3'd0;
      count_reg <= 8'd0;
    end else begin
      char_reg  <= char_next;
      col_reg   <= col_next;
      count_reg <= count_next;
    end
  end

  assign scrolling = wider(front_len);
  assign offset_char = char_reg;
  assign offset_col = col_reg;
  assign scrolling_next = scroll_new;
  assign offset_char_next = char_next;
  assign offset_col_next = col_next;

endmodule
