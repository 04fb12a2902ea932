# meas_ctrl: the samples-since-ARM count saturates at 65535, the trigger is enabled
# exactly when HOLDOFF, PRETRIG and priming are met, RESULT_VALID rises exactly two
# clocks after win_done in ACQUIRE unless a command clears it, and ACQUIRE ends exactly on the
# clock after its window (counted from the clock after win_done) and its record are done.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -Irtl rtl/meas_ctrl.v formal/meas_ctrl_formal.sv --top meas_ctrl_formal
prep -top meas_ctrl_formal

[files]
rtl/loran_delay_defs.vh rtl/loran_delay_defs.vh
rtl/meas_ctrl.v rtl/meas_ctrl.v
formal/meas_ctrl_formal.sv formal/meas_ctrl_formal.sv
