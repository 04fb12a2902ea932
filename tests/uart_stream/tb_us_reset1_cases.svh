// uart_stream bench cases, included inside tb_uart_stream: hard resets one clock long (rst_n
// sampled low at one edge only), in operation and out of the random initial state. Each is
// followed by the reset values of sections 2.3, 3 and 9, then normal operation checked
// against the packet reference model, the host model and the source model.

localparam int R1_LINE = 0;  // characters on the line both ways, plain UART, parity, 2 stop
localparam int R1_PACKET = 1;  // a DUMP being sent, TX FIFO filled by the packer
localparam int R1_COMMAND = 2;  // a host command being received, gap limit on
localparam int R1_FETCH = 3;  // a source transfer outstanding, with wait states
localparam int R1_PHASES = 4;
localparam int R1_ROUNDS = 3;  // resets per phase, each at another drawn clock
localparam logic [31:0] R1_SRC_BASE = 32'h0004_2000;

string r1_phase_names[R1_PHASES] = '{"line", "packet", "command", "fetch"};
int r1_host_busy = 0;  // host transmissions still running in forked processes
int r1_divisors[3] = '{256, 267, 400};

// A one-clock hard reset: rst_n low at the next edge only. The flops loaded at that edge
// hold their reset values in the clock after it (section 2.3); RTS follows section 5.4
// from the clock after that.
task automatic r1_hard_reset(input string what);
  if (irq !== 1'b1)
    fail($sformatf("%s: irq low before the reset (state not far from reset)", what));
  rst_n = 1'b0;
  tick();
  rst_n = 1'b1;
  check(
      m_uart_txd === 1'b1 && m_uart_rts_n === 1'b1 && irq === 1'b0 && m_apb_psel === 1'b0 &&
              m_apb_penable === 1'b0 && s_apb_pready === 1'b1 && s_apb_pslverr === 1'b0,
      $sformatf(
      "%s: clock after the reset edge: txd %b rts_n %b irq %b psel %b penable %b pready %b pslverr %b",
      what,
      m_uart_txd,
      m_uart_rts_n,
      irq,
      m_apb_psel,
      m_apb_penable,
      s_apb_pready,
      s_apb_pslverr
      ));
  tick();
  check(m_uart_rts_n === 1'b0 && m_uart_txd === 1'b1 && irq === 1'b0 && m_apb_psel === 1'b0,
        $sformatf(
        "%s: first clock with rst_n high: rts_n %b (RTS_EN 0: asserted), txd %b irq %b psel %b",
        what,
        m_uart_rts_n,
        m_uart_txd,
        irq,
        m_apb_psel
        ));
endtask

// The bench's copy of the block's settings back to the reset values of section 3.
task automatic r1_bench_reset_state();
  model_reset();
  ctrl_modes = `US_CTRL_RESET;
  next_seq = 0;
  divisor = 6944;
  mon_bit_clocks = 6944 / 16.0;
  mon_char_bits = 10;
  timeout_cfg = 64;
  prot_cfg = 3'd0;
  u_src.reset_map();
  u_src.clear_log();
  u_src.wait_min = 0;
  u_src.wait_max = 2;
endtask

// After a hard reset: the reset values of the page, a quiet line and an idle master, then a
// DUMP, a host PING and plain characters both ways, each checked against the models.
task automatic r1_after_reset(input string what);
  logic [7:0] data;
  logic [7:0] sent [2];
  bit         ok;
  // transitions on m_uart_txd and master transfers from the reset on
  line_edges.delete();
  line_edges_on = 1'b1;
  u_src.clear_log();
  r1_bench_reset_state();
  // STATUS, IRQ_STATUS and FIFO_LEVEL are read well before the receiver's first tick at the
  // reset divisor (27 clocks), so a character cut on the receive pin cannot show in them.
  check_reset_values(what);
  // the line, the host transmitter and a character cut on the receive pin come to rest
  wait (r1_host_busy == 0);
  clocks(2 * 11 * 6944 / 16);
  check(line_edges.size() == 0, $sformatf(
        "%s: %0d transitions on m_uart_txd after the reset with nothing to send",
        what,
        line_edges.size()
        ));
  line_edges_on = 1'b0;
  check(u_src.log_q.size() == 0 && u_src.outstanding == 0, $sformatf(
        "%s: %0d master transfers after the reset with no request", what, u_src.log_q.size()));
  u_host.parity = 0;
  u_host.tx_stop_bits = 1;
  set_divisor(256);
  host_drain();
  // the cut receive character may have reached the parser: counts and causes start over
  ctrl_command(`US_CTRL_COUNT_CLEAR);
  ctrl_command(`US_CTRL_RX_FLUSH);
  clear_sticky();
  reg_check(`US_REG_PKT_STATUS, 32'h0, 32'hFFFF_FFFF, {what, ": PKT_STATUS before the first packet"
            });
  // the first packet after the reset carries SEQ 0 and reads the source at the reset map
  run_and_check(KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h00, {what, ": DUMP"});
  run_and_check(KIND_PING, VIA_HOST, INJECT_NONE, 0, 8'(8'h5A + divisor), {what, ": host PING"});
  reg_check(`US_REG_CMD_COUNT, {16'd1, 16'd0}, 32'hFFFF_FFFF, {what, ": CMD_COUNT"});
  // plain UART, 8N1 at the reset LINE_CFG
  set_ctrl_modes(32'h0);
  sent[0] = 8'($urandom());
  sent[1] = 8'($urandom());
  u_host.send_char(sent[0]);
  u_host.send_char(sent[1]);
  wait_rx_level(2, 2000, what);
  rx_expect({3'b000, sent[0]}, {what, ": received character 0"});
  rx_expect({3'b000, sent[1]}, {what, ": received character 1"});
  reg_write(`US_REG_DATA, 32'(sent[1]));
  reg_write(`US_REG_DATA, 32'(sent[0]));
  host_byte(data, ok, 4.0 * char_ns + 10000.0);
  check(ok && data == sent[1], $sformatf(
        "%s: sent character 0: %02h, expected %02h", what, data, sent[1]));
  host_byte(data, ok, 4.0 * char_ns + 10000.0);
  check(ok && data == sent[0], $sformatf(
        "%s: sent character 1: %02h, expected %02h", what, data, sent[0]));
  wait_idle(4000, what);
  set_ctrl_modes(`US_CTRL_RESET);
endtask

// Settings and state away from their reset values, common to every phase: another divisor,
// thresholds, every interrupt enabled, a gap limit, a source map and protection, and one
// packet sent (NEXT_SEQ, LAST_TYPE, PKT_DONE).
task automatic r1_prepare_common(input string what);
  set_divisor(r1_divisors[$urandom_range(2)]);
  reg_write(`US_REG_FIFO_CFG, {8'h0, 8'(RX_DEPTH - 2), 8'h03, 8'h02});
  reg_write(`US_REG_IRQ_ENABLE, 32'h0000_07FF);
  reg_write(`US_REG_CMD_CFG, 32'd6);
  u_src.base = R1_SRC_BASE;
  reg_write(`US_REG_SRC_BASE, R1_SRC_BASE);
  set_timeout(300, 3'd5);
  u_src.wait_min = 0;
  u_src.wait_max = 2;
  run_and_check(KIND_RESULT, VIA_REG, INJECT_NONE, 0, 8'h00, {what, ": RESULT before the reset"});
endtask

// One phase: the state of the phase, a one-clock reset on a drawn clock of it, then the checks.
task automatic r1_phase(input int phase, input int round);
  string what;
  int    delay;
  int    char_clocks;
  what = $sformatf("reset1 %s %0d", r1_phase_names[phase], round);
  fill_source(100 + 4 * round + phase);
  r1_prepare_common(what);
  char_clocks = 12 * divisor / 16;
  case (phase)
    R1_LINE: begin
      // plain UART with even parity and two stop bits; RX FIFO holding characters, one with
      // a parity error; then characters on the line both ways when the reset comes
      set_ctrl_modes(32'h0);
      reg_write(`US_REG_LINE_CFG, 32'h0000_0005);
      u_host.parity = 1;
      u_host.tx_stop_bits = 2;
      mon_char_bits = 12;
      u_host.send_char(8'h3C);
      u_host.send_char(8'hA5);
      u_host.send_char(8'h81, 1'b1);
      wait_rx_level(3, 60 * divisor, what);
      for (int i = 0; i < 6; i++) reg_write(`US_REG_DATA, 32'($urandom()));
      r1_host_busy = 1;
      fork
        begin
          for (int i = 0; i < 4; i++) u_host.send_char(8'($urandom()));
          r1_host_busy = 0;
        end
      join_none
      delay = $urandom_range(4 * char_clocks, 2);
      clocks(delay);
    end
    R1_PACKET: begin
      // a DUMP on the line, a second start refused (START_IGNORED)
      ctrl_command(`US_CTRL_DUMP);
      ctrl_command(`US_CTRL_DUMP);
      delay = $urandom_range(DUMP_BYTES * 10 * divisor / 16 - 400, 20);
      clocks(delay);
    end
    R1_COMMAND: begin
      // good and malformed commands counted, then a RESULT command on the line
      run_and_check(KIND_PING, VIA_HOST, INJECT_NONE, 0, 8'h96, {what, ": host PING"});
      u_host.send_command(`US_OP_PING, 8'h11, 8'h01);
      clocks(40);
      r1_host_busy = 1;
      fork
        begin
          u_host.send_command(`US_OP_RESULT, 8'($urandom()));
          r1_host_busy = 0;
        end
      join_none
      delay = $urandom_range(4 * char_clocks, 2);
      clocks(delay);
    end
    default: begin
      // a DUMP whose source inserts 4 to 20 wait states; the reset lands inside transfer
      // number `delay` (result reads, index write or a DATA read)
      u_src.wait_min = 4;
      u_src.wait_max = 20;
      delay = $urandom_range(5 + REC_PAIRS - 2);
      ctrl_command(`US_CTRL_DUMP);
      wait (u_src.xfer_count > delay);
      clocks($urandom_range(3));
      wait (m_apb_psel === 1'b1);
      #1;
    end
  endcase
  $display(
      "reset1: %s, one-clock reset at edge %0d (drawn %0d): txd %b rts_n %b psel %b penable %b",
      what, edge_n + 1, delay, m_uart_txd, m_uart_rts_n, m_apb_psel, m_apb_penable);
  r1_hard_reset(what);
  r1_after_reset(what);
endtask

task automatic case_reset1();
  for (int round = 0; round < R1_ROUNDS; round++)
    for (int phase = 0; phase < R1_PHASES; phase++) r1_phase(phase, round);
endtask

// The bench's first reset (+first_reset=1: one clock out of the random initial state).
task automatic case_reset1_first();
  check(m_uart_txd === 1'b1 && m_uart_rts_n === 1'b0 && irq === 1'b0 && m_apb_psel === 1'b0,
        $sformatf(
        "after the first reset: txd %b rts_n %b irq %b psel %b",
        m_uart_txd,
        m_uart_rts_n,
        irq,
        m_apb_psel
        ));
  fill_source(3);
  r1_after_reset($sformatf("first reset (%0d clocks)", first_reset_clocks));
endtask
