// Formal harness of dm_scan: the latch only after a full row. On the pins, every rising edge
// of m_col_latch comes exactly COLS rising edges of m_col_sclk after the start of the shift
// of its row (an abandoned shift is never latched).
`include "dotmatrix_defs.vh"

module dm_scan_latch_formal (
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

  // Slot-state side: shift-clock rises counted from the start of each shift.
  reg        active_past_reg;
  reg        sclk_past_reg;
  reg  [8:0] count_reg;
  wire       shift_start = dut.shift_active_reg && !active_past_reg;
  wire       sclk_rise = dut.sclk_c && !sclk_past_reg;
  wire [8:0] count_now = shift_start ? {8'd0, sclk_rise} : count_reg + {8'd0, sclk_rise};
  // Pin side: the same count on m_col_sclk, from the shift start delayed to the pins.
  reg  [1:0] start_pipe;
  reg        pin_sclk_past_reg;
  reg        pin_latch_past_reg;
  reg  [8:0] pin_count_reg;
  reg [8:0] count_d1, count_d2;
  reg  [1:0] valid_reg;
  wire       pin_start = start_pipe[1];
  wire       pin_rise = m_col_sclk && !pin_sclk_past_reg;
  wire [8:0] pin_count_now = pin_start ? {8'd0, pin_rise} : pin_count_reg + {8'd0, pin_rise};
  wire       pin_latch_rise = m_col_latch && !pin_latch_past_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_past_reg    <= 1'b0;
      sclk_past_reg      <= 1'b0;
      count_reg          <= 9'd0;
      start_pipe         <= 2'd0;
      pin_sclk_past_reg  <= 1'b0;
      pin_latch_past_reg <= 1'b0;
      pin_count_reg      <= 9'd0;
      count_d1           <= 9'd0;
      count_d2           <= 9'd0;
      valid_reg          <= 2'd0;
    end else begin
      active_past_reg    <= dut.shift_active_reg;
      sclk_past_reg      <= dut.sclk_c;
      count_reg          <= count_now;
      start_pipe         <= {start_pipe[0], shift_start};
      pin_sclk_past_reg  <= m_col_sclk;
      pin_latch_past_reg <= m_col_latch;
      pin_count_reg      <= pin_count_now;
      count_d1           <= count_now;
      count_d2           <= count_d1;
      valid_reg          <= (valid_reg == 2'd3) ? valid_reg : valid_reg + 2'd1;
    end
  end

  wire [3:0] phase_last = {dut.hdiv_reg, 1'b1};
  wire [8:0] bit_count = {{(9 - 3) {1'b0}}, dut.bit_reg} +
      {8'd0, (dut.phase_reg > {1'b0, dut.hdiv_reg})};

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // the property, on the pins and on the slot state
      a_pin_full_row : assert (!(pin_latch_rise && valid_reg == 2'd3) || (pin_count_now == COLS));
      a_full_row : assert (!dut.latch_c || (count_now == COLS));
      // lemmas: the shifter's counters in range, the count following bit and phase, a
      // finished or latched row holding COLS rises, the pins two clocks behind
      l_range :
      assert (!dut.shift_active_reg || ((dut.phase_reg <= phase_last) &&
              ({6'd0, dut.bit_reg} <= COLS - 1)));
      l_count : assert (!dut.shift_active_reg || (count_now == bit_count));
      l_done : assert (!dut.shift_done_reg || (!dut.shift_active_reg && count_now == COLS));
      l_pre_idle :
      assert (!(dut.state_reg == 2'd1 || dut.state_reg == 2'd0) ||
                           (!dut.shift_active_reg && !dut.shift_done_reg));
      l_ready :
      assert (!(dut.state_reg == 2'd1 && dut.ready_reg && !dut.prime_reg) || (count_now == COLS));
      l_legal : assert ((dut.dead_reg != 8'd0) && (dut.dead_reg > {5'd0, dut.hdiv_reg}));
      l_pin_count : assert (!(valid_reg == 2'd3) || (pin_count_now == count_d2));
    end
  end

endmodule
