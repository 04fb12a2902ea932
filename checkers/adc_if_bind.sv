// Binds the timing checker to every adc_if instance, with the unit's own parameters.
bind adc_if adc_if_chk #(
    .SAMPLE_DIV  (SAMPLE_DIV),
    .LEAD_BITS   (LEAD_BITS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_adc_if_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .soft_reset  (soft_reset),
    .sclk        (m_adc_sclk),
    .start0      (m_adc0_start),
    .start1      (m_adc1_start),
    .sample_valid(sample_valid),
    .sample_x0   (sample_x0),
    .sample_x1   (sample_x1),
    .sample_err  (sample_err),
    .phase       (phase_reg),
    .take_bit    (take_bit)
);
