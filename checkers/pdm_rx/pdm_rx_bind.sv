// Binds the pdm_rx checkers to the block's top and units.
`include "pdm_rx_defs.vh"

bind pdm_rx pdm_rx_chk #(
    .NCH       (NCH),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_pdm_rx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (restart),
    .frame        (frame),
    .frame_compute(frame_compute),
    .d2_act       (d2_act),
    .mac_busy     (mac_busy),
    .set_load     (set_load),
    .m_valid      (m_valid),
    .m_ch         (m_ch),
    .fifo_clear   (fifo_clear),
    .fifo_pop     (fifo_pop),
    .fifo_empty   (fifo_empty),
    .fifo_data    (fifo_data),
    .fifo_level   (8'(fifo_level))
);

bind pdm_rx_timing pdm_rx_timing_chk #(
    .NCH(NCH)
) u_pdm_rx_timing_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .m_pdm_clk (m_pdm_clk),
    .running   (running_reg),
    .serve     (serve),
    .frame     (frame_reg),
    .phase     (phase_reg),
    .pcnt      (pcnt_reg),
    .div       (div_reg),
    .capt_a    (capt_a_reg),
    .capt_b    (capt_b_reg),
    .r         (r_reg),
    .bnd_phase (bnd_phase_reg),
    .cap_strobe(cap_strobe)
);

bind pdm_rx_comb pdm_rx_comb_chk u_pdm_rx_comb_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cic_valid(cic_valid),
    .cic_out  (cic_out),
    .shift_sel(shift_sel),
    .x_valid  (x_valid),
    .x_data   (x_data)
);

bind pdm_rx_fir pdm_rx_fir_chk u_pdm_rx_fir_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .x_valid  (x_valid),
    .x_ch     (x_ch),
    .step_now (step_now),
    .cur_ch   (cur_ch),
    .mac_go   (mac_go),
    .busy     (busy_reg),
    .acc_valid(acc_valid),
    .acc_out  (acc_out)
);

bind pdm_rx_post pdm_rx_post_chk u_pdm_rx_post_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .acc_valid(acc_valid),
    .acc_high (acc_shift[`PD_ACC_WIDTH-1:`PD_FIR_OUT_WIDTH-1]),
    .set_load (set_load),
    .a_valid  (a_valid_reg),
    .b_valid  (b_valid_reg)
);
