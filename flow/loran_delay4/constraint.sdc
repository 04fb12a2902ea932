# loran_delay4 timing constraints: one 50 MHz clock, delays on every port, latest and earliest.
set clk_period 20.0
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Earliest arrivals (-min) take no credit for the other side's clock latency, wire or pad:
# an on-chip input may change right at the clock edge, and an on-chip receiver is a flop that
# may need its data held 0.2 ns after the edge (the slowest hold of the SG13G2 flops at the
# fast corner is 0.16 ns). An asynchronous pin may change at any time, the edge included.
set input_min    0.0
set receiver_min -0.2

# The APB master and the PRESETn synchronizer are on chip in this clock domain: their
# clock-to-output and the wire to this block get 25 % of the period, and so does the master's
# decode and capture of the response.
set_input_delay -max 5.0 -clock clk [get_ports {rst_n s_apb_psel s_apb_penable s_apb_pwrite \
  s_apb_paddr* s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set_input_delay -min $input_min -clock clk [get_ports {rst_n s_apb_psel s_apb_penable s_apb_pwrite \
  s_apb_paddr* s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set_output_delay -max 5.0 -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]
set_output_delay -min $receiver_min -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]

# The four sdata pins are asynchronous to clk and each lands on a two-flop synchronizer; a
# large input delay keeps the pin-to-first-flop path short, leaving the synchronizer nearly
# the whole period to resolve.
set_input_delay -max 10.0 -clock clk [get_ports {m_adc_sdata*}]
set_input_delay -min $input_min -clock clk [get_ports {m_adc_sdata*}]

# sclk and the shared start line go off chip to the four converters; the frame timing
# (doc/spec.rst, section 3.2) leaves 60 ns for the round trip, so 8 ns of pad and board is
# ample. irq and trig_out go to an interrupt controller and a timestamp input on chip.
# The converters take START on the sclk edge that leaves with it, so referred to clk the
# pins need no hold beyond the edge itself.
set_output_delay -max 8.0 -clock clk [get_ports {m_adc_sclk m_adc_start}]
set_output_delay -min 0.0 -clock clk [get_ports {m_adc_sclk m_adc_start}]
set_output_delay -max 5.0 -clock clk [get_ports {irq trig_out}]
set_output_delay -min $receiver_min -clock clk [get_ports {irq trig_out}]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 [all_inputs]
