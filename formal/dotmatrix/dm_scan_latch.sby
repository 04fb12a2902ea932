# dm_scan: the latch only after a full row (COLS shift-clock rises since its shift began),
# on the pins and on the slot state.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -Irtl/dotmatrix rtl/dotmatrix/dm_scan.v formal/dotmatrix/dm_scan_latch_formal.sv --top dm_scan_latch_formal
prep -top dm_scan_latch_formal

[files]
rtl/dotmatrix/dotmatrix_defs.vh rtl/dotmatrix/dotmatrix_defs.vh
rtl/dotmatrix/dm_scan.v rtl/dotmatrix/dm_scan.v
formal/dotmatrix/dm_scan_latch_formal.sv formal/dotmatrix/dm_scan_latch_formal.sv
