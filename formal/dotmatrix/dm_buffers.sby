# dotmatrix: a back buffer is never written while its swap is pending, one text writer a
# clock, no text swap pending while the formatter writes (whole block, COLS 8, free APB).
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl -Irtl/dotmatrix rtl/apb_reg_if.v rtl/dotmatrix/dm_font.v rtl/dotmatrix/dm_bcd.v rtl/dotmatrix/dm_fmt.v rtl/dotmatrix/dm_textbuf.v rtl/dotmatrix/dm_pixbuf.v rtl/dotmatrix/dm_scroll.v rtl/dotmatrix/dm_render.v rtl/dotmatrix/dm_scan.v rtl/dotmatrix/dm_regs.v rtl/dotmatrix/dotmatrix.v formal/dotmatrix/dm_buffers_formal.sv --top dm_buffers_formal
prep -top dm_buffers_formal

[files]
rtl/dotmatrix/dotmatrix_defs.vh rtl/dotmatrix/dotmatrix_defs.vh
rtl/apb_reg_if.v rtl/apb_reg_if.v
rtl/dotmatrix/dm_font.v rtl/dotmatrix/dm_font.v
rtl/dotmatrix/dm_bcd.v rtl/dotmatrix/dm_bcd.v
rtl/dotmatrix/dm_fmt.v rtl/dotmatrix/dm_fmt.v
rtl/dotmatrix/dm_textbuf.v rtl/dotmatrix/dm_textbuf.v
rtl/dotmatrix/dm_pixbuf.v rtl/dotmatrix/dm_pixbuf.v
rtl/dotmatrix/dm_scroll.v rtl/dotmatrix/dm_scroll.v
rtl/dotmatrix/dm_render.v rtl/dotmatrix/dm_render.v
rtl/dotmatrix/dm_scan.v rtl/dotmatrix/dm_scan.v
rtl/dotmatrix/dm_regs.v rtl/dotmatrix/dm_regs.v
rtl/dotmatrix/dotmatrix.v rtl/dotmatrix/dotmatrix.v
formal/dotmatrix/dm_buffers_formal.sv formal/dotmatrix/dm_buffers_formal.sv
