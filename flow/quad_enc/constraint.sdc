# quad_enc timing constraints: one 50 MHz clock, delays on every port, latest and earliest.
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
# APB outputs feed the master's decode and data capture: leave it 25 % of the period.
set_output_delay -max 5.0 -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]
set_output_delay -min $receiver_min -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]

# The encoder pins and latch_in are asynchronous to clk and land on two-flop synchronizers;
# the delay keeps the pin-to-first-flop path short so the synchronizer gets nearly the whole
# period to resolve.
set_input_delay -max 10.0 -clock clk [get_ports {enc_a* enc_b* enc_z* latch_in}]
set_input_delay -min $input_min -clock clk [get_ports {enc_a* enc_b* enc_z* latch_in}]

# cmp_out goes to a motion controller's capture input and irq to an interrupt controller,
# both on chip in this clock domain: leave them 25 % of the period.
set_output_delay -max 5.0 -clock clk [get_ports {cmp_out* irq}]
set_output_delay -min $receiver_min -clock clk [get_ports {cmp_out* irq}]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 [all_inputs]
