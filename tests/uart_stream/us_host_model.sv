// Host PC side of the UART, written from the uart_stream specification: a transmitter and a
// receiver with their own bit period (a baud error knob), line errors on demand, and the
// host command encoder. Received characters are queued with their start time.
module us_host_model (
    input  logic line_in,  // the block's m_uart_txd
    output logic line_out  // to the block's s_uart_rxd
);

  typedef struct {
    logic [7:0] data;
    bit         frame_err;
    bit         parity_err;
    realtime    start_time;
  } host_char_t;

  // Line settings of both directions: bit period in ns, parity 0 none / 1 even / 2 odd,
  // stop bits sent.
  real        tx_bit_ns = 8680.0;
  real        rx_bit_ns = 8680.0;
  int         parity = 0;
  int         tx_stop_bits = 1;
  bit         rx_enable = 1'b1;

  host_char_t rx_queue             [$];
  int         rx_count = 0;
  int         rx_frame_errors = 0;
  int         rx_parity_errors = 0;

  initial line_out = 1'b1;

  // Bit period of a divisor at 50 MHz (DIV / 16 clocks of 20 ns), scaled by 1 + error.
  task automatic set_divisor(input int divisor, input real tx_error, input real rx_error);
    tx_bit_ns = divisor * 20.0 / 16.0 * (1.0 + tx_error);
    rx_bit_ns = divisor * 20.0 / 16.0 * (1.0 + rx_error);
  endtask

  function automatic bit parity_bit(input logic [7:0] data, input int mode);
    // even parity: data and parity together hold an even number of ones
    return (mode == 2) ? ~(^data) : (^data);
  endfunction

  // One character: flip_parity sends the wrong parity bit, stop0 a 0 stop bit.
  task automatic send_char(input logic [7:0] data, input bit flip_parity = 1'b0,
                           input bit stop0 = 1'b0);
    line_out = 1'b0;
    #(tx_bit_ns);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      line_out = data[bit_index];
      #(tx_bit_ns);
    end
    if (parity != 0) begin
      line_out = parity_bit(data, parity) ^ flip_parity;
      #(tx_bit_ns);
    end
    line_out = ~stop0;
    #(tx_bit_ns);
    line_out = 1'b1;
    // after a 0 stop bit the line must be seen high before the next start bit
    if (tx_stop_bits == 2 || stop0) #(tx_bit_ns);
  endtask

  // Line held low for a number of bit periods, then high for one.
  task automatic send_break(input real bits);
    line_out = 1'b0;
    #(tx_bit_ns * bits);
    line_out = 1'b1;
    #(tx_bit_ns);
  endtask

  task automatic send_glitch(input real bits);
    line_out = 1'b0;
    #(tx_bit_ns * bits);
    line_out = 1'b1;
  endtask

  task automatic idle(input real bits);
    #(tx_bit_ns * bits);
  endtask

  // Host command frame: SOF, OPCODE, ARG, CHECK with (SOF + OPCODE + ARG + CHECK) mod 256 = 0.
  function automatic logic [7:0] cmd_check(input logic [7:0] opcode, input logic [7:0] arg);
    return 8'(0 - (8'h3C + opcode + arg));
  endfunction

  task automatic send_command(input logic [7:0] opcode, input logic [7:0] arg,
                              input logic [7:0] check_xor = 8'h00);
    send_char(8'h3C);
    send_char(opcode);
    send_char(arg);
    send_char(cmd_check(opcode, arg) ^ check_xor);
  endtask

  // Receiver: start on a falling edge, check the start bit at mid-bit, sample every bit at
  // its middle; a 0 stop bit waits for the line high before hunting again.
  initial begin
    forever begin
      logic    [7:0] data;
      bit            parity_seen;
      bit            stop_seen;
      realtime       start_time;
      @(negedge line_in);
      start_time = $realtime;
      #(rx_bit_ns / 2.0);
      if (line_in !== 1'b0) continue;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        #(rx_bit_ns);
        data[bit_index] = line_in;
      end
      parity_seen = 1'b0;
      if (parity != 0) begin
        #(rx_bit_ns);
        parity_seen = line_in;
      end
      #(rx_bit_ns);
      stop_seen = line_in;
      if (rx_enable) begin
        host_char_t entry;
        entry.data = data;
        entry.frame_err = (stop_seen !== 1'b1);
        entry.parity_err = (parity != 0) && (parity_seen !== parity_bit(data, parity));
        entry.start_time = start_time;
        rx_queue.push_back(entry);
        rx_count++;
        if (entry.frame_err) rx_frame_errors++;
        if (entry.parity_err) rx_parity_errors++;
      end
      if (stop_seen !== 1'b1) wait (line_in === 1'b1);
    end
  end

  function automatic void pop_char(output logic [7:0] data, output bit frame_err,
                                   output bit parity_err);
    host_char_t entry;
    entry = rx_queue.pop_front();
    data = entry.data;
    frame_err = entry.frame_err;
    parity_err = entry.parity_err;
  endfunction

  function automatic void flush();
    rx_queue.delete();
  endfunction

endmodule
