// Binds the register-file checker to every dm_regs instance.
bind dm_regs dm_regs_chk u_dm_regs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .irq_status (irq_status_reg),
    .irq_enable (irq_enable_reg),
    .irq_events (irq_events),
    .irq_clear  (irq_clear),
    .irq        (irq),
    .frame_count(frame_count_reg),
    .frame_bnd  (frame_bnd)
);
