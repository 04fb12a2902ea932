# dotmatrix proofs: the scanner's row and blanking rules, the latch after a full row, and the
# double-buffer locks.
FORMAL_PROOFS += dm_scan_rows dm_scan_latch dm_buffers
dm_scan_rows.sby := formal/dotmatrix/dm_scan_rows.sby
dm_scan_latch.sby := formal/dotmatrix/dm_scan_latch.sby
dm_buffers.sby := formal/dotmatrix/dm_buffers.sby
