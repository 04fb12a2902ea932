# sync_fifo unit tests: random push, pop and clear against a queue model, FIFO checker bound;
# the depths the companion blocks use and the smallest legal one.
SYNC_FIFO_FILES := rtl/sync_fifo.v checkers/sync_fifo_chk.sv checkers/sync_fifo_bind.sv \
                   tests/unit/sync_fifo/tb_sync_fifo.sv

TESTS += sync_fifo_d16 sync_fifo_d2 sync_fifo_d128
BLOCK_TESTS += sync_fifo_d16 sync_fifo_d2 sync_fifo_d128

sync_fifo_d16.top     := tb_sync_fifo
sync_fifo_d16.files   := $(SYNC_FIFO_FILES)
sync_fifo_d16.vflags  := -GWIDTH=11 -GDEPTH=16
sync_fifo_d16.seed    := 31
sync_fifo_d16.timeout := 60

sync_fifo_d2.top      := tb_sync_fifo
sync_fifo_d2.files    := $(SYNC_FIFO_FILES)
sync_fifo_d2.vflags   := -GWIDTH=1 -GDEPTH=2
sync_fifo_d2.seed     := 32
sync_fifo_d2.timeout  := 60

sync_fifo_d128.top     := tb_sync_fifo
sync_fifo_d128.files   := $(SYNC_FIFO_FILES)
sync_fifo_d128.vflags  := -GWIDTH=8 -GDEPTH=128
sync_fifo_d128.seed    := 33
sync_fifo_d128.timeout := 60
