// Register file of dotmatrix behind apb_reg_if: decode, every refusal rule, CTRL and the
// configuration, RESULT capture and queue, interrupt status and enable, irq and the frame
// count. doc/dotmatrix.rst, section 8.
`include "dotmatrix_defs.vh"

module dm_regs #(
    parameter integer COLS = `DM_COLS
) (
    input  wire        clk,
    input  wire        rst_n,
    // apb_reg_if register interface
    input  wire [11:0] reg_addr,
    input  wire        reg_write,
    input  wire [31:0] reg_wdata,
    input  wire [31:0] reg_wmask,
    input  wire        reg_wr_en,
    output reg  [31:0] reg_rdata,
    output wire        reg_refuse,
    // result port
    input  wire        s_res_valid,
    input  wire [ 8:0] s_res_lag,
    input  wire [ 1:0] s_res_flags,
    // configuration
    output wire        cfg_en,
    output wire        cfg_blank,
    output wire        cfg_mode,
    output wire        cfg_txt_src,
    output wire [ 7:0] cfg_dead,
    output wire [ 2:0] cfg_shift_div,
    output wire [15:0] cfg_step,
    output wire [ 6:0] cfg_bright,
    output wire [ 7:0] cfg_rate,
    output wire [ 1:0] cfg_fmt_mode,
    output wire [ 1:0] cfg_fmt_dec,
    output wire [15:0] cfg_sound,
    // the queued result for the formatter
    output wire [ 8:0] res_lag,
    output wire [ 1:0] res_flags,
    output wire        res_new,
    // buffer accesses (back buffers)
    output wire        text_wr_en,
    output wire [ 2:0] text_word,
    output wire        text_len_wr_en,
    output wire [ 5:0] text_len,
    output wire        pix_wr_en,
    output wire [ 5:0] pix_word,
    output wire [31:0] wr_data,
    output wire [31:0] wr_mask,
    output wire        pix_swap_req,
    output wire        txt_swap_req,
    input  wire [31:0] text_rd_data,
    input  wire [31:0] pix_rd_data,
    // state of the other units
    input  wire        running,
    input  wire        pix_pend,
    input  wire        txt_pend,
    input  wire        fmt_busy,
    input  wire        fmt_go,
    input  wire        scrolling,
    input  wire        mode_active,
    input  wire [ 5:0] front_len,
    input  wire [ 5:0] back_len,
    input  wire [ 5:0] offset_char,
    input  wire [ 2:0] offset_col,
    input  wire        frame_bnd,
    input  wire        underrun,
    output wire        irq
);

  localparam integer PIX_WORDS = (COLS + 3) / 4;
  localparam [11:0] TEXT_BASE = `DM_TEXT_BASE;
  localparam [11:0] PIXEL_BASE = `DM_PIXEL_BASE;

  reg en_reg;
  reg blank_reg;
  reg mode_reg;
  reg txt_src_reg;
  reg [7:0] dead_reg;
  reg [2:0] shift_div_reg;
  reg [15:0] step_reg;
  reg [6:0] bright_reg;
  reg [7:0] rate_reg;
  reg [1:0] fmt_mode_reg;
  reg [1:0] fmt_dec_reg;
  reg [15:0] sound_reg;
  reg [8:0] lag_reg;
  reg [1:0] flags_reg;
  reg [8:0] queue_lag_reg;
  reg [1:0] queue_flags_reg;
  reg res_new_reg;
  reg [2:0] irq_enable_reg;
  reg [2:0] irq_status_reg;
  reg [31:0] frame_count_reg;
  reg irq_reg;

  // Decode of the transfer's address (held from setup to completion).
  wire aligned = (reg_addr[1:0] == 2'b00);
  wire hit_id = (reg_addr == `DM_REG_ID);
  wire hit_ctrl = (reg_addr == `DM_REG_CTRL);
  wire hit_status = (reg_addr == `DM_REG_STATUS);
  wire hit_irq_enable = (reg_addr == `DM_REG_IRQ_ENABLE);
  wire hit_irq_status = (reg_addr == `DM_REG_IRQ_STATUS);
  wire hit_scan = (reg_addr == `DM_REG_SCAN);
  wire hit_bright = (reg_addr == `DM_REG_BRIGHT);
  wire hit_scroll = (reg_addr == `DM_REG_SCROLL);
  wire hit_fmt = (reg_addr == `DM_REG_FMT);
  wire hit_sound = (reg_addr == `DM_REG_SOUND);
  wire hit_result = (reg_addr == `DM_REG_RESULT);
  wire hit_text_len = (reg_addr == `DM_REG_TEXT_LEN);
  wire hit_scroll_pos = (reg_addr == `DM_REG_SCROLL_POS);
  wire hit_frame_count = (reg_addr == `DM_REG_FRAME_COUNT);
  wire hit_text = aligned & (reg_addr[11:5] == TEXT_BASE[11:5]);
  wire pixel_word_ok = ({26'd0, reg_addr[7:2]} < PIX_WORDS);
  wire hit_pixel = aligned & (reg_addr[11:8] == PIXEL_BASE[11:8]) & pixel_word_ok;
  wire        hit_reg = hit_id | hit_ctrl | hit_status | hit_irq_enable | hit_irq_status |
      hit_scan | hit_bright | hit_scroll | hit_fmt | hit_sound | hit_result | hit_text_len |
      hit_scroll_pos | hit_frame_count;
  wire mapped = hit_reg | hit_text | hit_pixel;
  wire read_only = hit_id | hit_status | hit_scroll_pos | hit_frame_count;

  // Register values as read, and each one merged with the write by byte lanes.
  wire [31:0] ctrl_value = {28'd0, txt_src_reg, mode_reg, blank_reg, en_reg};
  wire [31:0] status_value = {
    18'd0,
    front_len,
    1'b0,
    mode_active,
    scrolling,
    res_new_reg,
    fmt_busy,
    txt_pend,
    pix_pend,
    running
  };
  wire [31:0] scan_value = {step_reg, 5'd0, shift_div_reg, dead_reg};
  wire [31:0] result_value = {14'd0, flags_reg, 7'd0, lag_reg};

  // Each field merged with the write by byte lanes (only the field bits are kept).
  wire [31:0] keep = ~reg_wmask;
  wire [31:0] take = reg_wdata & reg_wmask;
  wire [3:0] ctrl_merged = (ctrl_value[3:0] & keep[3:0]) | take[3:0];
  wire pix_swap_cmd = take[`DM_CTRL_PIX_SWAP];
  wire txt_swap_cmd = take[`DM_CTRL_TXT_SWAP];
  wire [7:0] dead_merged = (dead_reg & keep[7:0]) | take[7:0];
  wire [2:0] shift_div_merged = (shift_div_reg & keep[10:8]) | take[10:8];
  wire [15:0] step_merged = (step_reg & keep[31:16]) | take[31:16];
  wire [6:0] bright_merged = (bright_reg & keep[6:0]) | take[6:0];
  wire [7:0] rate_merged = (rate_reg & keep[7:0]) | take[7:0];
  wire [1:0] fmt_mode_merged = (fmt_mode_reg & keep[1:0]) | take[1:0];
  wire [1:0] fmt_dec_merged = (fmt_dec_reg & keep[5:4]) | take[5:4];
  wire [15:0] sound_merged = (sound_reg & keep[15:0]) | take[15:0];
  wire [8:0] lag_merged = (lag_reg & keep[8:0]) | take[8:0];
  wire [1:0] flags_merged = (flags_reg & keep[17:16]) | take[17:16];
  wire [5:0] text_len_merged = (back_len & keep[5:0]) | take[5:0];
  wire [2:0] irq_enable_merged = (irq_enable_reg & keep[2:0]) | take[2:0];
  wire [2:0] w1c_bits = take[2:0];

  // Refusal rules, decided in the setup phase (doc section 8.3).
  wire text_locked = txt_src_reg | txt_pend | fmt_busy;
  wire scan_bad = (dead_merged == 8'd0) | (step_merged == 16'd0) |
      (dead_merged <= {5'd0, shift_div_merged});
  wire bright_bad = ({25'd0, bright_merged} > `DM_BRIGHT_MAX);
  wire fmt_bad = (fmt_mode_merged == 2'd3) | (fmt_dec_merged == 2'd3);
  wire sound_bad = (sound_merged == 16'd0);
  wire text_len_bad = ({26'd0, text_len_merged} > `DM_TEXT_LEN_MAX) | text_locked;
  wire write_bad = read_only | (hit_scan & scan_bad) | (hit_bright & bright_bad) |
      (hit_fmt & fmt_bad) | (hit_sound & sound_bad) | (hit_text_len & text_len_bad) |
      (hit_text & text_locked) | (hit_pixel & pix_pend);
  assign reg_refuse = ~mapped | (reg_write & write_bad);

  always @* begin
    reg_rdata = 32'd0;
    if (hit_id) reg_rdata = `DM_ID_VALUE;
    if (hit_ctrl) reg_rdata = ctrl_value;
    if (hit_status) reg_rdata = status_value;
    if (hit_irq_enable) reg_rdata = {29'd0, irq_enable_reg};
    if (hit_irq_status) reg_rdata = {29'd0, irq_status_reg};
    if (hit_scan) reg_rdata = scan_value;
    if (hit_bright) reg_rdata = {25'd0, bright_reg};
    if (hit_scroll) reg_rdata = {24'd0, rate_reg};
    if (hit_fmt) reg_rdata = {26'd0, fmt_dec_reg, 2'd0, fmt_mode_reg};
    if (hit_sound) reg_rdata = {16'd0, sound_reg};
    if (hit_result) reg_rdata = result_value;
    if (hit_text_len) reg_rdata = {26'd0, back_len};
    if (hit_scroll_pos) reg_rdata = {18'd0, offset_char, 5'd0, offset_col};
    if (hit_frame_count) reg_rdata = frame_count_reg;
    if (hit_text) reg_rdata = text_rd_data;
    if (hit_pixel) reg_rdata = pix_rd_data;
  end

  // Writes act on completion; the refusal was settled in the setup phase.
  wire wr_ctrl = reg_wr_en & hit_ctrl;
  wire wr_result = reg_wr_en & hit_result;

  // Result capture: the port wins over a RESULT write on the same clock (the write is lost).
  wire capture = s_res_valid | wr_result;
  wire [8:0] capture_lag = s_res_valid ? s_res_lag : lag_merged;
  wire [1:0] capture_flags = s_res_valid ? s_res_flags : flags_merged;
  wire queue = capture & txt_src_reg;
  wire drop = (s_res_valid & wr_result) | (queue & res_new_reg & ~fmt_go);

  wire [2:0] irq_events;
  assign irq_events[`DM_IRQ_FRAME]    = frame_bnd;
  assign irq_events[`DM_IRQ_UNDERRUN] = underrun;
  assign irq_events[`DM_IRQ_DROP]     = drop;
  wire [2:0] irq_clear = (reg_wr_en & hit_irq_status) ? w1c_bits : 3'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      en_reg          <= 1'b1;
      blank_reg       <= 1'b0;
      mode_reg        <= 1'b0;
      txt_src_reg     <= 1'b1;
      dead_reg        <= `DM_SCAN_DEAD_RESET;
      shift_div_reg   <= `DM_SCAN_SHIFT_DIV_RESET;
      step_reg        <= `DM_SCAN_STEP_RESET;
      bright_reg      <= `DM_BRIGHT_RESET;
      rate_reg        <= `DM_SCROLL_RATE_RESET;
      fmt_mode_reg    <= `DM_FMT_MODE_RESET;
      fmt_dec_reg     <= `DM_FMT_DEC_RESET;
      sound_reg       <= `DM_SOUND_RESET;
      lag_reg         <= 9'd0;
      flags_reg       <= 2'b10;
      queue_lag_reg   <= 9'd0;
      queue_flags_reg <= 2'b10;
      res_new_reg     <= 1'b0;
      irq_enable_reg  <= 3'd0;
      irq_status_reg  <= 3'd0;
      frame_count_reg <= 32'd0;
      irq_reg         <= 1'b0;
    end else begin
      if (wr_ctrl) begin
        en_reg      <= ctrl_merged[`DM_CTRL_EN];
        blank_reg   <= ctrl_merged[`DM_CTRL_BLANK];
        mode_reg    <= ctrl_merged[`DM_CTRL_MODE];
        txt_src_reg <= ctrl_merged[`DM_CTRL_TXT_SRC];
      end
      if (reg_wr_en & hit_scan) begin
        dead_reg      <= dead_merged;
        shift_div_reg <= shift_div_merged;
        step_reg      <= step_merged;
      end
      if (reg_wr_en & hit_bright) bright_reg <= bright_merged;
      if (reg_wr_en & hit_scroll) rate_reg <= rate_merged;
      if (reg_wr_en & hit_fmt) begin
        fmt_mode_reg <= fmt_mode_merged;
        fmt_dec_reg  <= fmt_dec_merged;
      end
      if (reg_wr_en & hit_sound) sound_reg <= sound_merged;
      if (reg_wr_en & hit_irq_enable) irq_enable_reg <= irq_enable_merged;
      if (capture) begin
        lag_reg   <= capture_lag;
        flags_reg <= capture_flags;
      end
      // Queued on capture while the formatter takes results, taken on the start edge; the
      // queue keeps its own copy, so a capture while TXT_SRC is 0 updates RESULT only.
      if (queue) begin
        queue_lag_reg   <= capture_lag;
        queue_flags_reg <= capture_flags;
      end
      if (queue) res_new_reg <= 1'b1;
      else if (fmt_go) res_new_reg <= 1'b0;
      // a cause on the same clock as its clearing write wins
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_events;
      if (frame_bnd) frame_count_reg <= frame_count_reg + 32'd1;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign cfg_en = en_reg;
  assign cfg_blank = blank_reg;
  assign cfg_mode = mode_reg;
  assign cfg_txt_src = txt_src_reg;
  assign cfg_dead = dead_reg;
  assign cfg_shift_div = shift_div_reg;
  assign cfg_step = step_reg;
  assign cfg_bright = bright_reg;
  assign cfg_rate = rate_reg;
  assign cfg_fmt_mode = fmt_mode_reg;
  assign cfg_fmt_dec = fmt_dec_reg;
  assign cfg_sound = sound_reg;
  assign res_lag = queue_lag_reg;
  assign res_flags = queue_flags_reg;
  assign res_new = res_new_reg;
  assign text_wr_en = reg_wr_en & hit_text;
  assign text_word = reg_addr[4:2];
  assign text_len_wr_en = reg_wr_en & hit_text_len;
  assign text_len = text_len_merged[5:0];
  assign pix_wr_en = reg_wr_en & hit_pixel;
  assign pix_word = reg_addr[7:2];
  assign wr_data = reg_wdata;
  assign wr_mask = reg_wmask;
  assign pix_swap_req = wr_ctrl & pix_swap_cmd;
  // A text swap by software only when the formatter neither runs nor starts on this clock,
  // so a half-written string is never made pending.
  assign txt_swap_req   = wr_ctrl & txt_swap_cmd &
      ~ctrl_merged[`DM_CTRL_TXT_SRC] & ~fmt_busy & ~fmt_go;
  assign irq = irq_reg;

endmodule
