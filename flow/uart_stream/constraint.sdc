# uart_stream timing constraints: one 50 MHz clock, delays on every port, latest and earliest.
set clk_period 20.0
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Earliest arrivals (-min) take no credit for the other side's clock latency, wire or pad:
# an on-chip input may change right at the clock edge, and an on-chip receiver is a flop that
# may need its data held 0.2 ns after the edge (the slowest hold of the SG13G2 flops at the
# fast corner is 0.16 ns). An asynchronous pin may change at any time, the edge included.
set input_min    0.0
set receiver_min -0.2

# The APB masters of both ports and the PRESETn synchronizer sit in the same clock domain on
# chip: budget 25 % of the period for their clock-to-output and the wire to this block.
set apb_inputs [get_ports {rst_n s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* \
  s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set_input_delay -max 5.0 -clock clk $apb_inputs
set_input_delay -min $input_min -clock clk $apb_inputs
# The source slave answers from flops (loran_delay does): the same 25 % budget.
set_input_delay -max 5.0 -clock clk [get_ports {m_apb_prdata* m_apb_pready m_apb_pslverr}]
set_input_delay -min $input_min -clock clk [get_ports {m_apb_prdata* m_apb_pready m_apb_pslverr}]
# Slave outputs feed the system master's capture, master outputs the source's decode: leave
# each 25 % of the period.
set_output_delay -max 5.0 -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]
set_output_delay -min $receiver_min -clock clk [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]
set_output_delay -max 5.0 -clock clk [get_ports {m_apb_psel m_apb_penable m_apb_pwrite \
  m_apb_paddr* m_apb_pwdata* m_apb_pstrb* m_apb_pprot*}]
set_output_delay -min $receiver_min -clock clk [get_ports {m_apb_psel m_apb_penable m_apb_pwrite \
  m_apb_paddr* m_apb_pwdata* m_apb_pstrb* m_apb_pprot*}]

# RX, CTS and the dump request are asynchronous to clk and land on two-flop synchronizers;
# the delay keeps the pin-to-first-flop path short so the synchronizer gets nearly the whole
# period to resolve.
set_input_delay -max 10.0 -clock clk [get_ports {s_uart_rxd s_uart_cts_n ev_record}]
set_input_delay -min $input_min -clock clk [get_ports {s_uart_rxd s_uart_cts_n ev_record}]

# TX and RTS go off chip through a pad to a UART at most 3.125 Mbaud (a bit is 16 clocks),
# so a pad and board budget of 8 ns is ample.
# A UART line is sampled mid-bit, so referred to clk the pins need no hold beyond the edge.
set_output_delay -max 8.0 -clock clk [get_ports {m_uart_txd m_uart_rts_n}]
set_output_delay -min 0.0 -clock clk [get_ports {m_uart_txd m_uart_rts_n}]
# irq goes to an interrupt controller on chip.
set_output_delay -max 5.0 -clock clk [get_ports irq]
set_output_delay -min $receiver_min -clock clk [get_ports irq]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 [all_inputs]
