# apb_regs: APB4 handshake (PSLVERR with PREADY in the access phase, at most 3 wait states,
# PRDATA 0 on errors and writes), no effect of a refused write, the WINDOW lock: refused
# while armed, taken back to back with a SOFT_RESET write, and the result events (RESULT
# cause, unread state, RESULT_OVERRUN) of a publish only with STATUS.RESULT_VALID 1.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl rtl/apb_regs.v formal/apb_regs_formal.sv --top apb_regs_formal
prep -top apb_regs_formal

[files]
rtl/loran_delay_defs.vh rtl/loran_delay_defs.vh
rtl/apb_regs.v rtl/apb_regs.v
formal/apb_regs_formal.sv formal/apb_regs_formal.sv
