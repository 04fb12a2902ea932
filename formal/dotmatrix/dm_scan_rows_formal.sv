// Formal harness of dm_scan: one row line at a time, OE only with a row line, the latch only
// while the rows are dark and OE is high, no direct change between two lit rows, a lit row
// only after DEAD dark slot cycles, and the pins equal the slot state two clocks earlier.
`include "dotmatrix_defs.vh"

module dm_scan_rows_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        cfg_en,
    input wire        cfg_blank,
    input wire        cfg_mode,
    input wire [ 7:0] cfg_dead,
    input wire [ 2:0] cfg_shift_div,
    input wire [15:0] cfg_step,
    input wire [ 6:0] cfg_bright,
    input wire [ 5:0] front_len,
    input wire        scrolling,
    input wire        scrolling_next,
    input wire [ 5:0] offset_char_next,
    input wire [ 2:0] offset_col_next,
    input wire        pixel_bit
);

  localparam integer COLS = 8;

  wire [4:0] rd_char_index;
  wire [2:0] rd_col;
  wire       text_visible;
  wire [2:0] glyph_col;
  wire [2:0] shift_row;
  wire       mode_active;
  wire       frame_bnd;
  wire       underrun;
  wire       running;
  wire       m_col_sdata;
  wire       m_col_sclk;
  wire       m_col_latch;
  wire       m_col_oe_n;
  wire [7:0] m_row;

  dm_scan #(
      .COLS(COLS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_en          (cfg_en),
      .cfg_blank       (cfg_blank),
      .cfg_mode        (cfg_mode),
      .cfg_dead        (cfg_dead),
      .cfg_shift_div   (cfg_shift_div),
      .cfg_step        (cfg_step),
      .cfg_bright      (cfg_bright),
      .front_len       (front_len),
      .scrolling       (scrolling),
      .scrolling_next  (scrolling_next),
      .offset_char_next(offset_char_next),
      .offset_col_next (offset_col_next),
      .rd_char_index   (rd_char_index),
      .rd_col          (rd_col),
      .text_visible    (text_visible),
      .glyph_col       (glyph_col),
      .shift_row       (shift_row),
      .mode_active     (mode_active),
      .pixel_bit       (pixel_bit),
      .frame_bnd       (frame_bnd),
      .underrun        (underrun),
      .running         (running),
      .m_col_sdata     (m_col_sdata),
      .m_col_sclk      (m_col_sclk),
      .m_col_latch     (m_col_latch),
      .m_col_oe_n      (m_col_oe_n),
      .m_row           (m_row)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // Environment: SCAN as the register rules allow it (DEAD >= 1, STEP >= 1, DEAD >= H).
  always @* begin
    assume (cfg_dead != 8'd0);
    assume (cfg_step != 16'd0);
    assume (cfg_dead > {5'd0, cfg_shift_div});
  end

  // History: the previous pins, the slot-state decode one and two clocks back, the dark run
  // of the slot state (clocks without a lit row before this one).
  reg [1:0] valid_reg;
  reg [7:0] row_past_reg;
  reg latch_d1, latch_d2;
  reg sclk_d1, sclk_d2;
  reg oe_d1, oe_d2;
  reg row_on_d1, row_on_d2;
  reg [2:0] row_d1, row_d2;
  reg blank_d1, blank_d2;
  reg        row_on_past_reg;
  reg  [8:0] dark_reg;
  wire       row_on = dut.row_on_c;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= 2'd0;
      row_past_reg    <= 8'd0;
      row_on_past_reg <= 1'b0;
      dark_reg        <= 9'd0;
    end else begin
      valid_reg       <= (valid_reg == 2'd3) ? valid_reg : valid_reg + 2'd1;
      row_past_reg    <= m_row;
      row_on_past_reg <= row_on;
      dark_reg        <= row_on ? 9'd0 : (dark_reg == 9'h1FF) ? dark_reg : dark_reg + 9'd1;
    end
    latch_d1  <= dut.latch_c;
    latch_d2  <= latch_d1;
    sclk_d1   <= dut.sclk_c;
    sclk_d2   <= sclk_d1;
    oe_d1     <= dut.oe_on_c;
    oe_d2     <= oe_d1;
    row_on_d1 <= row_on;
    row_on_d2 <= row_on_d1;
    row_d1    <= dut.row_reg;
    row_d2    <= row_d1;
    blank_d1  <= cfg_blank;
    blank_d2  <= blank_d1;
  end

  wire [7:0] row_model = (row_on_d2 && !blank_d2) ? (8'd1 << row_d2) : 8'd0;

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      a_one_row : assert ((m_row & (m_row - 8'd1)) == 8'd0);
      a_oe_needs_row : assert (m_col_oe_n || (m_row != 8'd0));
      a_latch_dark : assert (!m_col_latch || ((m_row == 8'd0) && m_col_oe_n));
      a_no_direct_change :
      assert (!(valid_reg != 2'd0 && row_past_reg != 8'd0 && m_row != 8'd0) ||
              (m_row == row_past_reg));
      // a row line rises only after DEAD slot cycles without one
      a_dead_time :
      assert (!(row_on && !row_on_past_reg && valid_reg != 2'd0) ||
              (dark_reg >= {1'b0, dut.dead_reg}));
      // the pins are the slot state of two clocks earlier, OE and rows gated by BLANK
      a_pins_follow :
      assert (!(valid_reg == 2'd3) || ((m_col_latch == latch_d2) && (m_col_sclk == sclk_d2) &&
              (m_col_oe_n == !(oe_d2 && !blank_d2)) && (m_row == row_model)));
      // lemmas: the frame's SCAN values are legal; the PRE phase counts its own dark cycles
      l_dead_legal : assert ((dut.dead_reg != 8'd0) && (dut.dead_reg > {5'd0, dut.hdiv_reg}));
      l_step_legal : assert (dut.step_reg != 16'd0);
      l_pre_dark :
      assert (!(dut.state_reg == 2'd1 && valid_reg != 2'd0) ||
              (dark_reg >= {1'b0, dut.dcount_reg}));
    end
  end

endmodule
