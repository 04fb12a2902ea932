# dm_scan: one row lit at a time, OE only with a row, latch only in the dark, no direct row
# change, DEAD dark cycles before a row lights, pins = slot state two clocks earlier.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -Irtl/dotmatrix rtl/dotmatrix/dm_scan.v formal/dotmatrix/dm_scan_rows_formal.sv --top dm_scan_rows_formal
prep -top dm_scan_rows_formal

[files]
rtl/dotmatrix/dotmatrix_defs.vh rtl/dotmatrix/dotmatrix_defs.vh
rtl/dotmatrix/dm_scan.v rtl/dotmatrix/dm_scan.v
formal/dotmatrix/dm_scan_rows_formal.sv formal/dotmatrix/dm_scan_rows_formal.sv
