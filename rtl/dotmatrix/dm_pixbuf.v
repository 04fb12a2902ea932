// Double-buffered pixel store of dotmatrix: two buffers of one byte per column (bit r is row
// r); APB writes and reads the back one, the scanner reads the front one, and a pending swap
// is applied at the frame boundary. doc/dotmatrix.rst, sections 6.3 and 6.4.
`include "dotmatrix_defs.vh"

module dm_pixbuf #(
    parameter integer COLS = `DM_COLS
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    apb_wr_en,
    input  wire [             5:0] apb_word,
    input  wire [            31:0] apb_wr_data,
    input  wire [            31:0] apb_wr_mask,
    output wire [            31:0] apb_rd_data,
    input  wire                    swap_req,
    input  wire                    frame_bnd,
    input  wire [$clog2(COLS)-1:0] rd_col,
    output wire [             7:0] rd_byte,
    output wire                    pix_pend
);

  // The buffers padded to whole words so a word access never
  // reaches past the vector; the padding lanes are tied to 0.
  localparam integer WORDS = (COLS + 3) / 4;
  localparam integer BITS = 8 * COLS;
  localparam integer PAD_BITS = 32 * WORDS - BITS;

  reg  [    BITS-1:0] pix0_reg;
  reg  [    BITS-1:0] pix1_reg;
  reg                 front_reg;
  reg                 pend_reg;

  wire                swap_now = frame_bnd & pend_reg;
  wire [    BITS-1:0] back_pix = front_reg ? pix0_reg : pix1_reg;
  wire [    BITS-1:0] front_pix = front_reg ? pix1_reg : pix0_reg;
  wire [32*WORDS-1:0] back_words;

  generate
    if (PAD_BITS > 0) begin : g_pad
      assign back_words = {{PAD_BITS{1'b0}}, back_pix};
    end else begin : g_nopad
      assign back_words = back_pix;
    end
  endgenerate

  // The new back contents: the word's columns whose byte lane is strobed take PWDATA.
  reg     [BITS-1:0] back_next;
  integer            column;
  always @* begin
    back_next = back_pix;
    for (column = 0; column < COLS; column = column + 1) begin
      if (({26'd0, apb_word} == column / 4) && apb_wr_mask[8*(column%4)]) begin
        back_next[8*column+:8] = apb_wr_data[8*(column%4)+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pix0_reg  <= {BITS{1'b0}};
      pix1_reg  <= {BITS{1'b0}};
      front_reg <= 1'b0;
      pend_reg  <= 1'b0;
    end else begin
      // Writes reach the back buffer only while no swap is pending (the register file
      // refuses them), so a write and a swap never meet on one clock.
      if (apb_wr_en) begin
        if (front_reg) pix0_reg <= back_next;
        else pix1_reg <= back_next;
      end
      if (swap_now) begin
        front_reg <= ~front_reg;
        pend_reg  <= 1'b0;
      end else if (swap_req) begin
        pend_reg <= 1'b1;
      end
    end
  end

  assign apb_rd_data = back_words[32*apb_word+:32];
  assign rd_byte = front_pix[8*rd_col+:8];
  assign pix_pend = pend_reg;

endmodule
