# pdm_rx timing constraints: one 50 MHz clock, delays on every port.
set clk_period 20.0
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# APB master and PRESETn synchronizer sit in the same clock domain on chip: budget 25 % of the
# period for their clock-to-output and the wire to this block. The register file decodes
# PADDR and PWDATA in the setup phase, so these inputs reach flops through the decode.
set apb_inputs [get_ports {rst_n s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* \
  s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set_input_delay 5.0 -clock clk $apb_inputs
# APB outputs feed the master's decode and data capture: leave it 25 % of the period.
set_output_delay 5.0 -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]

# The PDM data lines are asynchronous to clk and land on a two-flop synchronizer; the delay
# keeps the pin-to-first-flop path short so the synchronizer gets nearly the whole period
# to resolve.
set_input_delay 10.0 -clock clk [get_ports {s_pdm_data*}]

# m_pdm_clk goes off chip to the microphones; the capture points are programmable in clock
# steps (doc/pdm_rx.rst, section 4.2), so a pad and board budget of 8 ns is ample.
set_output_delay 8.0 -clock clk [get_ports {m_pdm_clk}]
# The sample stream and irq go to a consumer and an interrupt controller on chip.
set_output_delay 5.0 -clock clk [get_ports {m_valid m_ch* irq}]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 [all_inputs]
