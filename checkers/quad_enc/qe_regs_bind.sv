// Binds the register-rule checker to the quad_enc register file.
bind qe_regs qe_regs_chk #(
    .NUM_AXES(NUM_AXES)
) u_qe_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .reg_addr    (reg_addr),
    .reg_write   (reg_write),
    .reg_wdata   (reg_wdata),
    .reg_wmask   (reg_wmask),
    .reg_refuse  (reg_refuse),
    .ax_ctrl     (ax_ctrl),
    .ax_cpr      (ax_cpr),
    .axis_pending(axis_pending),
    .irq_en_axis (irq_en_axis_reg),
    .irq_en_snap (irq_en_snap_reg),
    .irq_en_speed(irq_en_speed_reg),
    .irq_st_snap (irq_st_snap_reg),
    .irq_st_speed(irq_st_speed_reg),
    .snap        (snap),
    .speed_tick  (speed_tick),
    .irq         (irq)
);
