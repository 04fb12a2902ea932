# dotmatrix: RTL file list (simulation and synthesis), paths from the top of the tree
rtl/apb_reg_if.v
rtl/dotmatrix/dm_font.v
rtl/dotmatrix/dm_bcd.v
rtl/dotmatrix/dm_fmt.v
rtl/dotmatrix/dm_textbuf.v
rtl/dotmatrix/dm_pixbuf.v
rtl/dotmatrix/dm_scroll.v
rtl/dotmatrix/dm_render.v
rtl/dotmatrix/dm_scan.v
rtl/dotmatrix/dm_regs.v
rtl/dotmatrix/dotmatrix.v
