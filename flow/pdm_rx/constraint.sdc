# pdm_rx timing constraints: one 50 MHz clock, delays on every port, latest and earliest.
set clk_period 20.0
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Earliest arrivals (-min) take no credit for the other side's clock latency, wire or pad:
# an on-chip input may change right at the clock edge, and an on-chip receiver is a flop that
# may need its data held 0.2 ns after the edge (the slowest hold of the SG13G2 flops at the
# fast corner is 0.16 ns). An asynchronous pin may change at any time, the edge included.
set input_min    0.0
set receiver_min -0.2

# APB master and PRESETn synchronizer sit in the same clock domain on chip: budget 25 % of the
# period for their clock-to-output and the wire to this block. The register file decodes
# PADDR and PWDATA in the setup phase, so these inputs reach flops through the decode.
set apb_inputs [get_ports {rst_n s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* \
  s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set_input_delay -max 5.0 -clock clk $apb_inputs
set_input_delay -min $input_min -clock clk $apb_inputs
# APB outputs feed the master's decode and data capture: leave it 25 % of the period.
set_output_delay -max 5.0 -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]
set_output_delay -min $receiver_min -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]

# The PDM data lines are asynchronous to clk and land on a two-flop synchronizer; the delay
# keeps the pin-to-first-flop path short so the synchronizer gets nearly the whole period
# to resolve.
set_input_delay -max 10.0 -clock clk [get_ports {s_pdm_data*}]
set_input_delay -min $input_min -clock clk [get_ports {s_pdm_data*}]

# m_pdm_clk goes off chip to the microphones; the capture points are programmable in clock
# steps (doc/pdm_rx.rst, section 4.2), so a pad and board budget of 8 ns is ample.
# The microphones run off m_pdm_clk itself, so referred to clk the pin needs no hold beyond
# the edge.
set_output_delay -max 8.0 -clock clk [get_ports {m_pdm_clk}]
set_output_delay -min 0.0 -clock clk [get_ports {m_pdm_clk}]
# The sample stream and irq go to a consumer and an interrupt controller on chip.
set_output_delay -max 5.0 -clock clk [get_ports {m_valid m_ch* irq}]
set_output_delay -min $receiver_min -clock clk [get_ports {m_valid m_ch* irq}]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 [all_inputs]
