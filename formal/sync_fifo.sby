# sync_fifo: the shared FIFO's level, flags and pointers against a counting model, dropped
# pushes, ignored pops, flush, and the order and contents of the words (one word followed
# from push to pop), at DEPTH 16 and WIDTH 8.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang rtl/sync_fifo.v formal/sync_fifo_formal.sv --top sync_fifo_formal -G DEPTH=16
prep -top sync_fifo_formal

[files]
rtl/sync_fifo.v rtl/sync_fifo.v
formal/sync_fifo_formal.sv formal/sync_fifo_formal.sv
