// Column renderer of dotmatrix: one pipeline stage from the walker's position (front text
// character and glyph column, or front pixel column) to the bit of the shifted row, through
// the font ROM. doc/dotmatrix.rst, sections 6.1 and 6.3.
`include "dotmatrix_defs.vh"

module dm_render (
    input  wire       clk,
    input  wire       rst_n,
    // walker position, stage 0
    input  wire       text_visible,
    input  wire [2:0] glyph_col,
    input  wire [2:0] row,
    input  wire       pixel_mode,
    input  wire [7:0] front_char,
    input  wire [7:0] front_pixels,
    // stage 1: the bit of the row
    output wire       pixel_bit
);

  reg         visible_reg;
  reg  [ 2:0] col_reg;
  reg  [ 2:0] row_reg;
  reg         pixel_mode_reg;
  reg  [ 7:0] char_reg;
  reg  [ 7:0] pixels_reg;
  wire [39:0] glyph_cols;

  always @(posedge clk) begin
    if (!rst_n) begin
      visible_reg    <= 1'b0;
      col_reg        <= 3'd0;
      row_reg        <= 3'd0;
      pixel_mode_reg <= 1'b0;
      char_reg       <= `DM_CHAR_SPACE;
      pixels_reg     <= 8'd0;
    end else begin
      visible_reg    <= text_visible;
      col_reg        <= glyph_col;
      row_reg        <= row;
      pixel_mode_reg <= pixel_mode;
      char_reg       <= front_char;
      pixels_reg     <= front_pixels;
    end
  end

  dm_font u_font (
      .code      (char_reg),
      .glyph_cols(glyph_cols)
  );

  // Glyph columns 0..4 come from the ROM; column 5, the gap cell and columns past the text
  // are blank (visible is low for them).
  reg [7:0] column_byte;
  always @* begin
    if (pixel_mode_reg) begin
      column_byte = pixels_reg;
    end else if (!visible_reg) begin
      column_byte = 8'd0;
    end else begin
      case (col_reg)
        3'd0:    column_byte = glyph_cols[7:0];
        3'd1:    column_byte = glyph_cols[15:8];
        3'd2:    column_byte = glyph_cols[23:16];
        3'd3:    column_byte = glyph_cols[31:24];
        default: column_byte = glyph_cols[39:32];
      endcase
    end
  end

  assign pixel_bit = column_byte[row_reg];

endmodule
