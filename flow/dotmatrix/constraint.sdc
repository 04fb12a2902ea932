# dotmatrix timing constraints: one 50 MHz clock, delays on every port, latest and earliest.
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
# period for their clock-to-output and the wire to this block.
set apb_inputs [get_ports {rst_n s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* \
  s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set_input_delay -max 5.0 -clock clk $apb_inputs
set_input_delay -min $input_min -clock clk $apb_inputs
# The result port comes from the result registers of the delay meter on the same clock:
# the same 25 % budget as the APB inputs.
set_input_delay -max 5.0 -clock clk [get_ports {s_res_valid s_res_lag* s_res_flags*}]
set_input_delay -min $input_min -clock clk [get_ports {s_res_valid s_res_lag* s_res_flags*}]
# APB outputs feed the master's decode and data capture: leave it 25 % of the period.
set_output_delay -max 5.0 -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]
set_output_delay -min $receiver_min -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]

# The display pins go off chip to the column shift registers and the row drivers. Each
# column bit is set up H >= 1 clocks before its shift edge and held H clocks after it, the
# latch and OE move only in the dead time, so the pins need only leave the flops cleanly:
# a pad and board budget of 8 ns, as for the converter pins of the delay meter.
# Their receivers take each pin on an edge of another pin (m_col_sclk, the latch) clocks
# apart, so referred to clk the pins need no hold beyond the edge itself.
set_output_delay -max 8.0 -clock clk [get_ports {m_col_sdata m_col_sclk m_col_latch m_col_oe_n \
  m_row*}]
set_output_delay -min 0.0 -clock clk [get_ports {m_col_sdata m_col_sclk m_col_latch m_col_oe_n \
  m_row*}]
# irq goes to an interrupt controller on chip.
set_output_delay -max 5.0 -clock clk [get_ports {irq}]
set_output_delay -min $receiver_min -clock clk [get_ports {irq}]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 [all_inputs]
