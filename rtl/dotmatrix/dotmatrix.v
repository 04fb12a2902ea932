// dotmatrix: dot-matrix display driver for the measured delay. Scans an 8-row LED matrix of
// COLS columns through external shift-register drivers and shows the result port's lag as
// samples, microseconds or millimetres, software text, or raw pixels. doc/dotmatrix.rst.
`include "dotmatrix_defs.vh"

module dotmatrix #(
    parameter integer COLS = `DM_COLS
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    // result port (same clock as loran_delay)
    input  wire        s_res_valid,
    input  wire [ 8:0] s_res_lag,
    input  wire [ 1:0] s_res_flags,
    // display
    output wire        m_col_sdata,
    output wire        m_col_sclk,
    output wire        m_col_latch,
    output wire        m_col_oe_n,
    output wire [ 7:0] m_row,
    output wire        irq
);

  localparam integer IDX_W = $clog2(COLS);

  // COLS from 8 to 256: the pixel window (64 words), the 8-bit column index of the scroll
  // walker and the shift counter are sized for it.
  generate
    if ((COLS < `DM_COLS_MIN) || (COLS > `DM_COLS_MAX)) begin : g_bad_param
      dotmatrix_illegal_cols u_illegal ();
    end
  endgenerate

  // The setup strobe and the read-completion strobe of the front end are not needed: the
  // register file decides in the setup phase from PSEL/PENABLE-independent decode, and no
  // read has a side effect.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             reg_setup;
  wire             reg_rd_en;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     11:0] reg_addr;
  wire             reg_write;
  wire [     31:0] reg_wdata;
  wire [     31:0] reg_wmask;
  wire [     31:0] reg_rdata;
  wire             reg_refuse;
  wire             reg_wr_en;

  wire             cfg_en;
  wire             cfg_blank;
  wire             cfg_mode;
  wire             cfg_txt_src;
  wire [      7:0] cfg_dead;
  wire [      2:0] cfg_shift_div;
  wire [     15:0] cfg_step;
  wire [      6:0] cfg_bright;
  wire [      7:0] cfg_rate;
  wire [      1:0] cfg_fmt_mode;
  wire [      1:0] cfg_fmt_dec;
  wire [     15:0] cfg_sound;
  wire [      8:0] res_lag;
  wire [      1:0] res_flags;
  wire             res_new;
  wire             text_wr_en;
  wire [      2:0] text_word;
  wire             text_len_wr_en;
  wire [      5:0] text_len;
  wire             pix_wr_en;
  wire [      5:0] pix_word;
  wire [     31:0] wr_data;
  wire [     31:0] wr_mask;
  wire             pix_swap_req;
  wire             txt_swap_req;
  wire [     31:0] text_rd_data;
  wire [     31:0] pix_rd_data;

  wire             running;
  wire             pix_pend;
  wire             txt_pend;
  wire             fmt_go;
  wire             fmt_busy;
  wire             fmt_wr_en;
  wire [      4:0] fmt_pos;
  wire [      7:0] fmt_char;
  wire             fmt_done;
  wire [      5:0] fmt_len;
  wire             frame_bnd;
  wire             underrun;
  wire             mode_active;
  wire [      5:0] front_len;
  wire [      5:0] front_len_next;
  wire [      5:0] back_len;
  wire             scrolling;
  wire             scrolling_next;
  wire [      5:0] offset_char;
  wire [      2:0] offset_col;
  wire [      5:0] offset_char_next;
  wire [      2:0] offset_col_next;

  wire [      4:0] rd_char_index;
  wire [IDX_W-1:0] rd_col;
  wire             text_visible;
  wire [      2:0] glyph_col;
  wire [      2:0] shift_row;
  wire [      7:0] front_char;
  wire [      7:0] front_pixels;
  wire             pixel_bit;

  apb_reg_if u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .reg_setup      (reg_setup),
      .reg_addr       (reg_addr),
      .reg_write      (reg_write),
      .reg_wdata      (reg_wdata),
      .reg_wmask      (reg_wmask),
      .reg_rdata      (reg_rdata),
      .reg_refuse     (reg_refuse),
      .reg_fetch      (1'b0),
      .reg_fetch_valid(1'b0),
      .reg_fetch_data (32'd0),
      .reg_wr_en      (reg_wr_en),
      .reg_rd_en      (reg_rd_en)
  );

  dm_regs #(
      .COLS(COLS)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_addr      (reg_addr),
      .reg_write     (reg_write),
      .reg_wdata     (reg_wdata),
      .reg_wmask     (reg_wmask),
      .reg_wr_en     (reg_wr_en),
      .reg_rdata     (reg_rdata),
      .reg_refuse    (reg_refuse),
      .s_res_valid   (s_res_valid),
      .s_res_lag     (s_res_lag),
      .s_res_flags   (s_res_flags),
      .cfg_en        (cfg_en),
      .cfg_blank     (cfg_blank),
      .cfg_mode      (cfg_mode),
      .cfg_txt_src   (cfg_txt_src),
      .cfg_dead      (cfg_dead),
      .cfg_shift_div (cfg_shift_div),
      .cfg_step      (cfg_step),
      .cfg_bright    (cfg_bright),
      .cfg_rate      (cfg_rate),
      .cfg_fmt_mode  (cfg_fmt_mode),
      .cfg_fmt_dec   (cfg_fmt_dec),
      .cfg_sound     (cfg_sound),
      .res_lag       (res_lag),
      .res_flags     (res_flags),
      .res_new       (res_new),
      .text_wr_en    (text_wr_en),
      .text_word     (text_word),
      .text_len_wr_en(text_len_wr_en),
      .text_len      (text_len),
      .pix_wr_en     (pix_wr_en),
      .pix_word      (pix_word),
      .wr_data       (wr_data),
      .wr_mask       (wr_mask),
      .pix_swap_req  (pix_swap_req),
      .txt_swap_req  (txt_swap_req),
      .text_rd_data  (text_rd_data),
      .pix_rd_data   (pix_rd_data),
      .running       (running),
      .pix_pend      (pix_pend),
      .txt_pend      (txt_pend),
      .fmt_busy      (fmt_busy),
      .fmt_go        (fmt_go),
      .scrolling     (scrolling),
      .mode_active   (mode_active),
      .front_len     (front_len),
      .back_len      (back_len),
      .offset_char   (offset_char),
      .offset_col    (offset_col),
      .frame_bnd     (frame_bnd),
      .underrun      (underrun),
      .irq           (irq)
  );

  dm_fmt #(
      .COLS(COLS)
  ) u_fmt (
      .clk      (clk),
      .rst_n    (rst_n),
      .res_new  (res_new),
      .txt_src  (cfg_txt_src),
      .txt_pend (txt_pend),
      .res_lag  (res_lag),
      .res_flags(res_flags),
      .cfg_mode (cfg_fmt_mode),
      .cfg_dec  (cfg_fmt_dec),
      .cfg_sound(cfg_sound),
      .fmt_go   (fmt_go),
      .fmt_busy (fmt_busy),
      .wr_en    (fmt_wr_en),
      .wr_pos   (fmt_pos),
      .wr_char  (fmt_char),
      .done     (fmt_done),
      .done_len (fmt_len)
  );

  dm_textbuf u_textbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_wr_en     (text_wr_en),
      .apb_word      (text_word),
      .apb_wr_data   (wr_data),
      .apb_wr_mask   (wr_mask),
      .apb_len_wr_en (text_len_wr_en),
      .apb_len       (text_len),
      .apb_rd_data   (text_rd_data),
      .fmt_wr_en     (fmt_wr_en),
      .fmt_pos       (fmt_pos),
      .fmt_char      (fmt_char),
      .fmt_done      (fmt_done),
      .fmt_len       (fmt_len),
      .swap_req      (txt_swap_req),
      .frame_bnd     (frame_bnd),
      .rd_index      (rd_char_index),
      .rd_char       (front_char),
      .front_len     (front_len),
      .front_len_next(front_len_next),
      .back_len      (back_len),
      .txt_pend      (txt_pend)
  );

  dm_pixbuf #(
      .COLS(COLS)
  ) u_pixbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_wr_en  (pix_wr_en),
      .apb_word   (pix_word),
      .apb_wr_data(wr_data),
      .apb_wr_mask(wr_mask),
      .apb_rd_data(pix_rd_data),
      .swap_req   (pix_swap_req),
      .frame_bnd  (frame_bnd),
      .rd_col     (rd_col),
      .rd_byte    (front_pixels),
      .pix_pend   (pix_pend)
  );

  dm_scroll #(
      .COLS(COLS)
  ) u_scroll (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_bnd       (frame_bnd),
      .front_len       (front_len),
      .front_len_next  (front_len_next),
      .cfg_rate        (cfg_rate),
      .scrolling       (scrolling),
      .offset_char     (offset_char),
      .offset_col      (offset_col),
      .scrolling_next  (scrolling_next),
      .offset_char_next(offset_char_next),
      .offset_col_next (offset_col_next)
  );

  dm_scan #(
      .COLS(COLS)
  ) u_scan (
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

  dm_render u_render (
      .clk         (clk),
      .rst_n       (rst_n),
      .text_visible(text_visible),
      .glyph_col   (glyph_col),
      .row         (shift_row),
      .pixel_mode  (mode_active),
      .front_char  (front_char),
      .front_pixels(front_pixels),
      .pixel_bit   (pixel_bit)
  );

endmodule
