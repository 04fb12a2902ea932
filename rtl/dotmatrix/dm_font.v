// 5x7 glyph ROM of dotmatrix: character code to five column bytes, bit i of a byte is row i
// (bit 0 the top row). The table is the glyph table of doc/dotmatrix.rst, section 11; every
// code not listed shows the full block of code 0x7F.
module dm_font (
    input  wire [ 7:0] code,
    output reg  [39:0] glyph_cols
);

  // glyph_cols = {col4, col3, col2, col1, col0}
  always @* begin
    case (code)
      8'h20:   glyph_cols = {8'h00, 8'h00, 8'h00, 8'h00, 8'h00};  // space
      8'h21:   glyph_cols = {8'h00, 8'h00, 8'h5F, 8'h00, 8'h00};  // !
      8'h25:   glyph_cols = {8'h62, 8'h64, 8'h08, 8'h13, 8'h23};  // %
      8'h2B:   glyph_cols = {8'h08, 8'h08, 8'h3E, 8'h08, 8'h08};  // +
      8'h2D:   glyph_cols = {8'h08, 8'h08, 8'h08, 8'h08, 8'h08};  // -
      8'h2E:   glyph_cols = {8'h00, 8'h00, 8'h60, 8'h60, 8'h00};  // .
      8'h2F:   glyph_cols = {8'h02, 8'h04, 8'h08, 8'h10, 8'h20};  // /
      8'h30:   glyph_cols = {8'h3E, 8'h45, 8'h49, 8'h51, 8'h3E};  // 0
      8'h31:   glyph_cols = {8'h00, 8'h40, 8'h7F, 8'h42, 8'h00};  // 1
      8'h32:   glyph_cols = {8'h46, 8'h49, 8'h51, 8'h61, 8'h42};  // 2
      8'h33:   glyph_cols = {8'h31, 8'h4B, 8'h45, 8'h41, 8'h21};  // 3
      8'h34:   glyph_cols = {8'h10, 8'h7F, 8'h12, 8'h14, 8'h18};  // 4
      8'h35:   glyph_cols = {8'h39, 8'h45, 8'h45, 8'h45, 8'h27};  // 5
      8'h36:   glyph_cols = {8'h30, 8'h49, 8'h49, 8'h4A, 8'h3C};  // 6
      8'h37:   glyph_cols = {8'h03, 8'h05, 8'h09, 8'h71, 8'h01};  // 7
      8'h38:   glyph_cols = {8'h36, 8'h49, 8'h49, 8'h49, 8'h36};  // 8
      8'h39:   glyph_cols = {8'h1E, 8'h29, 8'h49, 8'h49, 8'h06};  // 9
      8'h3A:   glyph_cols = {8'h00, 8'h00, 8'h36, 8'h36, 8'h00};  // :
      8'h3C:   glyph_cols = {8'h00, 8'h41, 8'h22, 8'h14, 8'h08};  // <
      8'h3D:   glyph_cols = {8'h14, 8'h14, 8'h14, 8'h14, 8'h14};  // =
      8'h3E:   glyph_cols = {8'h08, 8'h14, 8'h22, 8'h41, 8'h00};  // >
      8'h3F:   glyph_cols = {8'h06, 8'h09, 8'h51, 8'h01, 8'h02};  // ?
      8'h41:   glyph_cols = {8'h7E, 8'h11, 8'h11, 8'h11, 8'h7E};  // A
      8'h42:   glyph_cols = {8'h36, 8'h49, 8'h49, 8'h49, 8'h7F};  // B
      8'h43:   glyph_cols = {8'h22, 8'h41, 8'h41, 8'h41, 8'h3E};  // C
      8'h44:   glyph_cols = {8'h1C, 8'h22, 8'h41, 8'h41, 8'h7F};  // D
      8'h45:   glyph_cols = {8'h41, 8'h49, 8'h49, 8'h49, 8'h7F};  // E
      8'h46:   glyph_cols = {8'h01, 8'h09, 8'h09, 8'h09, 8'h7F};  // F
      8'h47:   glyph_cols = {8'h7A, 8'h49, 8'h49, 8'h41, 8'h3E};  // G
      8'h48:   glyph_cols = {8'h7F, 8'h08, 8'h08, 8'h08, 8'h7F};  // H
      8'h49:   glyph_cols = {8'h00, 8'h41, 8'h7F, 8'h41, 8'h00};  // I
      8'h4A:   glyph_cols = {8'h01, 8'h3F, 8'h41, 8'h40, 8'h20};  // J
      8'h4B:   glyph_cols = {8'h41, 8'h22, 8'h14, 8'h08, 8'h7F};  // K
      8'h4C:   glyph_cols = {8'h40, 8'h40, 8'h40, 8'h40, 8'h7F};  // L
      8'h4D:   glyph_cols = {8'h7F, 8'h02, 8'h0C, 8'h02, 8'h7F};  // M
      8'h4E:   glyph_cols = {8'h7F, 8'h10, 8'h08, 8'h04, 8'h7F};  // N
      8'h4F:   glyph_cols = {8'h3E, 8'h41, 8'h41, 8'h41, 8'h3E};  // O
      8'h50:   glyph_cols = {8'h06, 8'h09, 8'h09, 8'h09, 8'h7F};  // P
      8'h51:   glyph_cols = {8'h5E, 8'h21, 8'h51, 8'h41, 8'h3E};  // Q
      8'h52:   glyph_cols = {8'h46, 8'h29, 8'h19, 8'h09, 8'h7F};  // R
      8'h53:   glyph_cols = {8'h31, 8'h49, 8'h49, 8'h49, 8'h46};  // S
      8'h54:   glyph_cols = {8'h01, 8'h01, 8'h7F, 8'h01, 8'h01};  // T
      8'h55:   glyph_cols = {8'h3F, 8'h40, 8'h40, 8'h40, 8'h3F};  // U
      8'h56:   glyph_cols = {8'h1F, 8'h20, 8'h40, 8'h20, 8'h1F};  // V
      8'h57:   glyph_cols = {8'h3F, 8'h40, 8'h38, 8'h40, 8'h3F};  // W
      8'h58:   glyph_cols = {8'h63, 8'h14, 8'h08, 8'h14, 8'h63};  // X
      8'h59:   glyph_cols = {8'h07, 8'h08, 8'h70, 8'h08, 8'h07};  // Y
      8'h5A:   glyph_cols = {8'h43, 8'h45, 8'h49, 8'h51, 8'h61};  // Z
      8'h6D:   glyph_cols = {8'h78, 8'h04, 8'h18, 8'h04, 8'h7C};  // m
      8'h70:   glyph_cols = {8'h08, 8'h14, 8'h14, 8'h14, 8'h7C};  // p
      8'h73:   glyph_cols = {8'h20, 8'h54, 8'h54, 8'h54, 8'h48};  // s
      8'h7F:   glyph_cols = {8'h7F, 8'h7F, 8'h7F, 8'h7F, 8'h7F};  // block
      8'hB5:   glyph_cols = {8'h20, 8'h1C, 8'h20, 8'h20, 8'h7C};  // micro
      default: glyph_cols = {8'h7F, 8'h7F, 8'h7F, 8'h7F, 8'h7F};  // block
    endcase
  end

endmodule
