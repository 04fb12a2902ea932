# dotmatrix: bound checkers and their binds, shared ones by path from the top of the tree
checkers/apb_slave_chk.sv
checkers/apb_reg_if_bind.sv
checkers/dotmatrix/dm_scan_chk.sv
checkers/dotmatrix/dm_scan_bind.sv
checkers/dotmatrix/dm_fmt_chk.sv
checkers/dotmatrix/dm_fmt_bind.sv
checkers/dotmatrix/dm_buffers_chk.sv
checkers/dotmatrix/dm_buffers_bind.sv
checkers/dotmatrix/dm_regs_chk.sv
checkers/dotmatrix/dm_regs_bind.sv
checkers/dotmatrix/dm_scroll_chk.sv
checkers/dotmatrix/dm_scroll_bind.sv
