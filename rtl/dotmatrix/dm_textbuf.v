// Double-buffered text store of dotmatrix: two buffers of 32 character codes with their
// lengths; APB and the formatter write the back one, the scanner reads the front one, and a
// pending swap is applied at the frame boundary. doc/dotmatrix.rst, section 6.4.
`include "dotmatrix_defs.vh"

module dm_textbuf (
    input  wire        clk,
    input  wire        rst_n,
    // APB side: one word (4 characters) of the back buffer, merged by the byte mask
    input  wire        apb_wr_en,
    input  wire [ 2:0] apb_word,
    input  wire [31:0] apb_wr_data,
    input  wire [31:0] apb_wr_mask,
    input  wire        apb_len_wr_en,
    input  wire [ 5:0] apb_len,
    output wire [31:0] apb_rd_data,
    // formatter side: one character a clock, then the length with the swap request
    input  wire        fmt_wr_en,
    input  wire [ 4:0] fmt_pos,
    input  wire [ 7:0] fmt_char,
    input  wire        fmt_done,
    input  wire [ 5:0] fmt_len,
    // swap request from CTRL.TXT_SWAP, applied at the frame boundary
    input  wire        swap_req,
    input  wire        frame_bnd,
    // scanner side
    input  wire [ 4:0] rd_index,
    output wire [ 7:0] rd_char,
    output wire [ 5:0] front_len,
    output wire [ 5:0] front_len_next,
    output wire [ 5:0] back_len,
    output wire        txt_pend
);

  localparam integer BITS = 8 * `DM_TEXT_MAX;
  localparam [BITS-1:0] ALL_SPACES = {`DM_TEXT_MAX{`DM_CHAR_SPACE}};

  reg  [BITS-1:0] text0_reg;
  reg  [BITS-1:0] text1_reg;
  reg  [     5:0] len0_reg;
  reg  [     5:0] len1_reg;
  reg             front_reg;
  reg             pend_reg;

  wire            swap_now = frame_bnd & pend_reg;
  wire [BITS-1:0] back_text = front_reg ? text0_reg : text1_reg;
  wire [BITS-1:0] front_text = front_reg ? text1_reg : text0_reg;

  // The new back contents: an APB word merged by lanes, or one formatter character.
  reg  [BITS-1:0] back_next;
  always @* begin
    back_next = back_text;
    if (apb_wr_en) begin
      back_next[32*apb_word+:32] = (back_text[32*apb_word+:32] & ~apb_wr_mask) |
          (apb_wr_data & apb_wr_mask);
    end
    if (fmt_wr_en) begin
      back_next[8*fmt_pos+:8] = fmt_char;
    end
  end

  wire back_wr = apb_wr_en | fmt_wr_en;
  wire [5:0] back_len_next = fmt_done ? fmt_len : apb_len_wr_en ? apb_len : back_len;

  always @(posedge clk) begin
    if (!rst_n) begin
      text0_reg <= ALL_SPACES;
      text1_reg <= ALL_SPACES;
      len0_reg  <= 6'd0;
      len1_reg  <= 6'd0;
      front_reg <= 1'b0;
      pend_reg  <= 1'b0;
    end else begin
      // Writes reach the back buffer only while no swap is pending (the register file and
      // the formatter see to it), so a write and a swap never meet on one clock.
      if (back_wr) begin
        if (front_reg) text0_reg <= back_next;
        else text1_reg <= back_next;
      end
      if (fmt_done | apb_len_wr_en) begin
        if (front_reg) len0_reg <= back_len_next;
        else len1_reg <= back_len_next;
      end
      if (swap_now) begin
        front_reg <= ~front_reg;
      end
      if (swap_now) begin
        pend_reg <= 1'b0;
      end else if (fmt_done | swap_req) begin
        pend_reg <= 1'b1;
      end
    end
  end

  assign apb_rd_data = back_text[32*apb_word+:32];
  assign rd_char = front_text[8*rd_index+:8];
  assign front_len = front_reg ? len1_reg : len0_reg;
  assign back_len = front_reg ? len0_reg : len1_reg;
  assign front_len_next = swap_now ? back_len : front_len;
  assign txt_pend = pend_reg;

endmodule
