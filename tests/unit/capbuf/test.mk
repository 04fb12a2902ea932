# capbuf unit test: record contents against the bench's model, abort, soft reset, re-arm
TESTS += capbuf_unit
capbuf_unit.top     := tb_capbuf
capbuf_unit.files   := rtl/sram_1p_1024x16.v rtl/sram_1p_1024xw.v rtl/capbuf.v checkers/capbuf_chk.sv \
                       checkers/capbuf_bind.sv tests/unit/capbuf/tb_capbuf.sv
capbuf_unit.seed    := 22
capbuf_unit.timeout := 180
