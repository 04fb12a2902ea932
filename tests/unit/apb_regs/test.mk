# apb_regs unit test: register map, PSTRB, commands, PSLVERR rules, readback wait states,
# interrupts, resets and reads back to back with commands against the bench's register
# model, APB protocol checker bound
TESTS += apb_regs_unit
apb_regs_unit.top     := tb_apb_regs
apb_regs_unit.files   := rtl/apb_regs.v checkers/apb_slave_chk.sv checkers/apb_regs_bind.sv \
                         checkers/apb_regs_rules_chk.sv checkers/apb_regs_rules_bind.sv \
                         tests/unit/apb_regs/tb_apb_regs.sv
apb_regs_unit.seed    := 23
apb_regs_unit.timeout := 120
