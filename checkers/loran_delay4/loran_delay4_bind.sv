// Binds the cross-unit checker to the loran_delay4 top level, on the wires between its units
// and two STATUS bits of the register file.
`include "loran_delay4_defs.vh"

bind loran_delay4 loran_delay4_chk #(
    .SAMPLE_DIV(SAMPLE_DIV),
    .NUM_PAIRS (NUM_PAIRS)
) u_loran_delay4_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_adc_start        (m_adc_start),
    .meas_abort         (meas_abort),
    .soft_reset         (soft_reset),
    .meas_win_done      (u_meas_ctrl.win_done),
    .meas_state         (meas_state),
    .result_valid       (result_valid),
    .cmd_arm            (cmd_arm),
    .cmd_abort          (cmd_abort),
    .cmd_soft_reset     (cmd_soft_reset),
    .status_result_valid(u_regs.status_word[`L4_STATUS_RESULT_VALID]),
    .status_record_ready(u_regs.status_word[`L4_STATUS_RECORD_READY]),
    .acc_wr_valid       (acc_wr_valid),
    .acc_wr_index       (acc_wr_index),
    .win_done           (win_done),
    .pk_done            (pk_done),
    .interp_ready       (interp_ready),
    .interp_done        (interp_done)
);
