// uart_stream bench: host model on the UART pins, source model on the master port, a register
// model, a packet reference model with its own CRC-16 and a decoder, line timing monitors.
// One case per run (+case=NAME); every expected value comes from the specification.
`include "uart_stream_defs.vh"

module tb_uart_stream #(
    parameter int TX_DEPTH  = `US_TX_DEPTH,
    parameter int RX_DEPTH  = `US_RX_DEPTH,
    parameter int REC_PAIRS = `US_REC_PAIRS
);

  localparam int CLOCK_NS = 20;
  localparam int FAIL_PRINT_MAX = 60;
  localparam int BLOCKS = REC_PAIRS / 32;
  localparam int DUMP_LEN = 16 + 65 * BLOCKS + 2;
  localparam int DUMP_BYTES = DUMP_LEN + 8;

  // ---- clock, reset, pins ------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLOCK_NS / 2) clk = ~clk;

  logic        s_apb_psel = 1'b0;
  logic        s_apb_penable = 1'b0;
  logic        s_apb_pwrite = 1'b0;
  logic [11:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [ 3:0] s_apb_pstrb = '0;
  logic [ 2:0] s_apb_pprot = '0;
  wire  [31:0] s_apb_prdata;
  wire         s_apb_pready;
  wire         s_apb_pslverr;
  wire         m_apb_psel;
  wire         m_apb_penable;
  wire         m_apb_pwrite;
  wire  [31:0] m_apb_paddr;
  wire  [31:0] m_apb_pwdata;
  wire  [ 3:0] m_apb_pstrb;
  wire  [ 2:0] m_apb_pprot;
  wire  [31:0] m_apb_prdata;
  wire         m_apb_pready;
  wire         m_apb_pslverr;
  wire         m_uart_txd;
  wire         host_txd;
  logic        s_uart_cts_n = 1'b0;
  wire         m_uart_rts_n;
  logic        ev_record = 1'b0;
  wire         irq;
  logic        rxd_force_low = 1'b0;  // bench glitches on the receive pin
  wire         s_uart_rxd = host_txd & ~rxd_force_low;

  uart_stream #(
      .TX_DEPTH (TX_DEPTH),
      .RX_DEPTH (RX_DEPTH),
      .REC_PAIRS(REC_PAIRS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_apb_psel   (m_apb_psel),
      .m_apb_penable(m_apb_penable),
      .m_apb_pwrite (m_apb_pwrite),
      .m_apb_paddr  (m_apb_paddr),
      .m_apb_pwdata (m_apb_pwdata),
      .m_apb_pstrb  (m_apb_pstrb),
      .m_apb_pprot  (m_apb_pprot),
      .m_apb_prdata (m_apb_prdata),
      .m_apb_pready (m_apb_pready),
      .m_apb_pslverr(m_apb_pslverr),
      .m_uart_txd   (m_uart_txd),
      .s_uart_rxd   (s_uart_rxd),
      .s_uart_cts_n (s_uart_cts_n),
      .m_uart_rts_n (m_uart_rts_n),
      .ev_record    (ev_record),
      .irq          (irq)
  );

  us_host_model u_host (
      .line_in (m_uart_txd),
      .line_out(host_txd)
  );

  us_src_model #(
      .RECORD_MAX(REC_PAIRS)
  ) u_src (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (m_apb_psel),
      .penable(m_apb_penable),
      .pwrite (m_apb_pwrite),
      .paddr  (m_apb_paddr),
      .pwdata (m_apb_pwdata),
      .pstrb  (m_apb_pstrb),
      .pprot  (m_apb_pprot),
      .prdata (m_apb_prdata),
      .pready (m_apb_pready),
      .pslverr(m_apb_pslverr)
  );

  // ---- failure reporting ---------------------------------------------------------------------
  int    fail_count = 0;
  int    check_count = 0;
  string case_name = "basic";
  longint edge_n = 0;  // rising edges since time 0; a monitor sample at edge c is clock c-1

  function automatic void fail(input string message);
    fail_count++;
    if (fail_count <= FAIL_PRINT_MAX)
      $display("FAIL %s: %s (edge %0d, %0t)", case_name, message, edge_n, $realtime);
    else if (fail_count == FAIL_PRINT_MAX + 1) $display("FAIL more failures not printed");
  endfunction

  function automatic void check(input bit condition, input string message);
    check_count++;
    if (!condition) fail(message);
  endfunction

  // ---- monitors --------------------------------------------------------------------------
  longint watchdog_edges = 64'd20_000_000;
  bit reset_seen = 1'b0;
  bit prev_rst_n = 1'b0;
  logic prev_txd = 1'b1;
  bit cts_hist[longint];  // s_uart_cts_n sampled at each edge (last few kept)
  longint line_edges[$];  // edges at which a txd transition is first sampled
  bit line_edges_on = 1'b0;
  longint start_edges[$];  // start bits on m_uart_txd (first sampled low)
  real mon_bit_clocks = 434.0;  // bit period the start-bit tracker assumes
  int mon_char_bits = 10;  // bits of a character, start to last stop
  real char_end_edge = 0.0;  // a falling edge from here on is a start bit
  bit start_edges_on = 1'b0;
  bit cts_rule_on = 1'b0;
  int cts_rule_checks = 0;
  longint cpu_done_edge = 0;  // edge at which the last bench APB transfer completed
  longint irq_rise_edge = -1;
  logic prev_irq = 1'b0;
  bit cpu_monitor_on = 1'b1;

  always @(posedge clk) begin
    edge_n = edge_n + 1;
    if (edge_n > watchdog_edges) begin
      $display("FAIL watchdog: case %s not finished after %0d clocks", case_name, edge_n);
      $finish;
    end
    cts_hist[edge_n] = s_uart_cts_n;
    if (cts_hist.exists(edge_n - 8)) cts_hist.delete(edge_n - 8);
    if (reset_seen && !prev_rst_n) begin
      // the clock after an edge with reset sampled low: every control output at reset value
      if (m_uart_txd !== 1'b1 || m_uart_rts_n !== 1'b1 || irq !== 1'b0 || m_apb_psel !== 1'b0 ||
          m_apb_penable !== 1'b0 || s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0)
        fail($sformatf(
             "outputs in reset: txd %b rts_n %b irq %b psel %b penable %b pready %b pslverr %b",
             m_uart_txd,
             m_uart_rts_n,
             irq,
             m_apb_psel,
             m_apb_penable,
             s_apb_pready,
             s_apb_pslverr
             ));
    end
    if (reset_seen && prev_rst_n && rst_n) begin
      if (m_uart_txd !== prev_txd) begin
        if (line_edges_on) line_edges.push_back(edge_n);
        if (m_uart_txd === 1'b0 && real'(edge_n) >= char_end_edge) begin
          // a start bit: later falling edges of this character are data bits
          char_end_edge = real'(edge_n) + (mon_char_bits - 0.5) * mon_bit_clocks;
          if (start_edges_on) start_edges.push_back(edge_n);
          // A start bit first low in clock c-1 began on the tick of clock c-2, which saw
          // the pin sampled at edge c-3 through the two synchronizer flops.
          if (cts_rule_on) begin
            cts_rule_checks++;
            if (!cts_hist.exists(edge_n - 3) || cts_hist[edge_n-3] !== 1'b0)
              fail($sformatf(
                   "a character started while CTS was deasserted (pin at edges c-5..c-1: %b%b%b%b%b)",
                   cts_hist[edge_n-5],
                   cts_hist[edge_n-4],
                   cts_hist[edge_n-3],
                   cts_hist[edge_n-2],
                   cts_hist[edge_n-1]
                   ));
          end
        end
      end
      if (m_uart_txd !== 1'b0 && m_uart_txd !== 1'b1) fail("m_uart_txd unknown");
      if (irq !== 1'b0 && irq !== 1'b1) fail("irq unknown");
      if (irq === 1'b1 && prev_irq !== 1'b1) irq_rise_edge = edge_n;
      // bench-side APB slave rules
      if (cpu_monitor_on) begin
        if (s_apb_pready !== 1'b1) fail("s_apb_pready not 1");
        if (s_apb_psel && s_apb_penable) begin
          cpu_done_edge = edge_n;
          if ((s_apb_pwrite || s_apb_pslverr) && s_apb_prdata !== 32'h0)
            fail($sformatf("PRDATA %08h on a write or an error", s_apb_prdata));
        end else if (s_apb_pslverr !== 1'b0) fail("PSLVERR outside an access phase");
      end
    end
    if (!rst_n) reset_seen = 1'b1;
    prev_rst_n = rst_n;
    prev_txd   = m_uart_txd;
    prev_irq   = irq;
  end

  // ---- bench thread: everything is driven 1 ns after a rising edge ------------------------
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic clocks(input int count);
    repeat (count) tick();
  endtask

  // The simulator inlines every task at every call site: the heavy tasks run once each in a
  // server process, and the tasks the cases call hand them their arguments.
  bit          apb_req = 1'b0;
  bit          apb_arg_write;
  logic [11:0] apb_arg_addr;
  logic [31:0] apb_arg_wdata;
  logic [ 3:0] apb_arg_strb;
  logic [31:0] apb_res_rdata;
  bit          apb_res_error;

  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    apb_arg_write = write;
    apb_arg_addr  = addr;
    apb_arg_wdata = wdata;
    apb_arg_strb  = strb;
    apb_req       = 1'b1;
    wait (apb_req == 1'b0);
    rdata = apb_res_rdata;
    error = apb_res_error;
  endtask

  initial begin
    forever begin
      wait (apb_req == 1'b1);
      apb_transfer_body(apb_arg_write, apb_arg_addr, apb_arg_wdata, apb_arg_strb, apb_res_rdata,
                        apb_res_error);
      apb_req = 1'b0;
    end
  end

  task automatic apb_transfer_body(input bit write, input logic [11:0] addr,
                                   input logic [31:0] wdata, input logic [3:0] strb,
                                   output logic [31:0] rdata, output bit error);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    s_apb_pstrb = write ? strb : 4'h0;
    s_apb_pprot = 3'($urandom_range(7));
    tick();
    s_apb_penable = 1'b1;
    #(CLOCK_NS / 2 - 1);
    while (s_apb_pready !== 1'b1) #(CLOCK_NS);
    rdata = s_apb_prdata;
    error = s_apb_pslverr;
    @(posedge clk);
    #1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_pwdata = 32'h0;
  endtask

  bit          rw_req = 1'b0;
  logic [11:0] rw_addr;
  logic [31:0] rw_data;
  logic [ 3:0] rw_strb;
  bit          rw_exp_error;

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit exp_error = 1'b0);
    rw_addr = addr;
    rw_data = data;
    rw_strb = strb;
    rw_exp_error = exp_error;
    rw_req = 1'b1;
    wait (rw_req == 1'b0);
  endtask

  initial begin
    forever begin
      logic [31:0] rdata;
      bit error;
      wait (rw_req == 1'b1);
      apb_transfer(1'b1, rw_addr, rw_data, rw_strb, rdata, error);
      check(error == rw_exp_error, $sformatf(
            "write %08h strb %h to %03h: PSLVERR %0d, expected %0d",
            rw_data,
            rw_strb,
            rw_addr,
            error,
            rw_exp_error
            ));
      rw_req = 1'b0;
    end
  end

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, output bit error);
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error);
  endtask

  bit           rc_req = 1'b0;
  logic  [11:0] rc_addr;
  logic  [31:0] rc_expected;
  logic  [31:0] rc_mask;
  string        rc_what;

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
    rc_addr = addr;
    rc_expected = expected;
    rc_mask = mask;
    rc_what = what;
    rc_req = 1'b1;
    wait (rc_req == 1'b0);
  endtask

  initial begin
    forever begin
      logic [31:0] data;
      bit error;
      wait (rc_req == 1'b1);
      reg_read(rc_addr, data, error);
      check(!error, $sformatf("read of %03h refused %s", rc_addr, rc_what));
      check((data & rc_mask) === (rc_expected & rc_mask), $sformatf(
            "read %03h = %08h, expected %08h (mask %08h) %s",
            rc_addr,
            data,
            rc_expected,
            rc_mask,
            rc_what
            ));
      rc_req = 1'b0;
    end
  end

  task automatic read_status(output logic [31:0] status);
    bit error;
    reg_read(`US_REG_STATUS, status, error);
    check(!error, "STATUS read refused");
  endtask

  task automatic hard_reset(input int low_clocks = 4);
    rst_n = 1'b0;
    clocks(low_clocks);
    rst_n = 1'b1;
    clocks(4);
  endtask

  // ---- packet reference model --------------------------------------------------------------
  function automatic logic [15:0] crc_update(input logic [15:0] crc, input logic [7:0] data);
    logic [15:0] value;
    value = crc ^ {data, 8'h00};
    for (int bit_index = 0; bit_index < 8; bit_index++)
    value = value[15] ? ((value << 1) ^ 16'h1021) : (value << 1);
    return value;
  endfunction

  // A packet: sync, TYPE, SEQ, LEN, the given body, CRC over TYPE..body.
  function automatic void frame_packet(ref logic [7:0] packet[$], input logic [7:0] ptype,
                                       input logic [7:0] seq, input int length,
                                       ref logic [7:0] body[$]);
    logic [15:0] crc;
    packet.delete();
    packet.push_back(8'hA5);
    packet.push_back(8'h5A);
    packet.push_back(ptype);
    packet.push_back(seq);
    packet.push_back(8'(length));
    packet.push_back(8'(length >> 8));
    foreach (body[i]) packet.push_back(body[i]);
    crc = 16'hFFFF;
    for (int i = 2; i < packet.size(); i++) crc = crc_update(crc, packet[i]);
    packet.push_back(crc[15:8]);
    packet.push_back(crc[7:0]);
  endfunction

  function automatic void push_word(ref logic [7:0] body[$], input logic [31:0] word);
    for (int i = 0; i < 4; i++) body.push_back(word[8*i+:8]);
  endfunction

  // DUMP cut at pair cut (REC_PAIRS: complete) with trailer code.
  function automatic void expected_dump(ref logic [7:0] packet[$], input logic [7:0] seq,
                                        input int cut, input logic [7:0] code,
                                        input bit marked_block = 1'b0);
    logic [7:0] body[$];
    int padding;
    // An abort right after a block's MARK_DATA (cut on a multiple of 32) sends that block
    // as padding: a host reads a block after every MARK_DATA (question filed on 6.3/6.6).
    padding = (marked_block && cut % 32 == 0) ? 32 : (32 - cut % 32) % 32;
    for (int i = 0; i < 4; i++) push_word(body, u_src.result_words[i]);
    for (int pair = 0; pair < cut + padding; pair++) begin
      if (pair % 32 == 0) body.push_back(`US_MARK_DATA);
      if (pair < cut) begin
        body.push_back(u_src.record_words[pair][7:0]);
        body.push_back(u_src.record_words[pair][15:8]);
      end else begin
        body.push_back(8'h00);
        body.push_back(8'h00);
      end
    end
    body.push_back(`US_MARK_END);
    body.push_back(code);
    frame_packet(packet, `US_TYPE_DUMP, seq, DUMP_LEN, body);
  endfunction

  function automatic void expected_result(ref logic [7:0] packet[$], input logic [7:0] seq);
    logic [7:0] body[$];
    for (int i = 0; i < 4; i++) push_word(body, u_src.result_words[i]);
    frame_packet(packet, `US_TYPE_RESULT, seq, 16, body);
  endfunction

  function automatic void expected_pong(ref logic [7:0] packet[$], input logic [7:0] seq,
                                        input logic [7:0] token);
    logic [7:0] body[$];
    body.push_back(token);
    frame_packet(packet, `US_TYPE_PONG, seq, 1, body);
  endfunction

  function automatic void expected_error(ref logic [7:0] packet[$], input logic [7:0] seq,
                                         input logic [7:0] code, input logic [7:0] opcode);
    logic [7:0] body[$];
    body.push_back(code);
    body.push_back(opcode);
    frame_packet(packet, `US_TYPE_ERROR, seq, 2, body);
  endfunction

  // ---- host side: bytes, packet decoder ----------------------------------------------------
  real char_ns = 0.0;  // one character time on the line, for timeouts

  task automatic host_byte(output logic [7:0] data, output bit ok, input real timeout_ns);
    realtime limit;
    limit = $realtime + timeout_ns;
    ok = 1'b0;
    data = 8'h00;
    while (u_host.rx_queue.size() == 0 && $realtime < limit) #(CLOCK_NS * 4);
    if (u_host.rx_queue.size() != 0) begin
      bit frame_err;
      bit parity_err;
      u_host.pop_char(data, frame_err, parity_err);
      ok = 1'b1;
      if (frame_err) fail($sformatf("host saw a framing error on byte %02h", data));
      if (parity_err) fail($sformatf("host saw a parity error on byte %02h", data));
    end
  endtask

  typedef struct {
    bit          ok;
    logic [7:0]  ptype;
    logic [7:0]  seq;
    int          length;
    logic [31:0] header[4];
    int          blocks;
    logic [7:0]  code;
    logic [7:0]  arg;        // PONG token or ERROR opcode
    bit          crc_ok;
  } packet_t;

  // Decoder written from the packet table: reads one packet from the host receiver, keeps
  // its raw bytes, follows MARK_DATA / END for a DUMP and checks the CRC.
  bit            hp_req = 1'b0;
  real           hp_arg_timeout;
  packet_t       hp_res_packet;
  logic    [7:0] hp_res_raw     [$];

  task automatic host_packet(output packet_t packet, ref logic [7:0] raw[$],
                             input real first_timeout_ns);
    hp_arg_timeout = first_timeout_ns;
    hp_req = 1'b1;
    wait (hp_req == 1'b0);
    packet = hp_res_packet;
    raw = hp_res_raw;
  endtask

  initial begin
    forever begin
      wait (hp_req == 1'b1);
      host_packet_body(hp_res_packet, hp_res_raw, hp_arg_timeout);
      hp_req = 1'b0;
    end
  end

  task automatic host_packet_body(output packet_t packet, ref logic [7:0] raw[$],
                                  input real first_timeout_ns);
    logic [7:0] data;
    bit ok;
    logic [15:0] crc;
    int body_left;
    real gap_ns;
    gap_ns = 64.0 * char_ns + 200000.0;
    raw.delete();
    packet.ok = 1'b0;
    packet.blocks = 0;
    packet.code = 8'h00;
    packet.arg = 8'h00;
    packet.crc_ok = 1'b0;
    host_byte(data, ok, first_timeout_ns);
    if (!ok) return;
    raw.push_back(data);
    if (data != 8'hA5) begin
      fail($sformatf("packet starts with %02h, not SYNC0", data));
      return;
    end
    for (int i = 0; i < 5; i++) begin
      host_byte(data, ok, gap_ns);
      if (!ok) begin
        fail("packet cut inside its first bytes");
        return;
      end
      raw.push_back(data);
    end
    if (raw[1] != 8'h5A) fail($sformatf("SYNC1 %02h", raw[1]));
    packet.ptype  = raw[2];
    packet.seq    = raw[3];
    packet.length = {raw[5], raw[4]};
    case (packet.ptype)
      `US_TYPE_DUMP:   body_left = -1;
      `US_TYPE_RESULT: body_left = 16;
      `US_TYPE_PONG:   body_left = 1;
      `US_TYPE_ERROR:  body_left = 2;
      default: begin
        fail($sformatf("unknown packet type %02h", packet.ptype));
        return;
      end
    endcase
    if (body_left >= 0) begin
      if (packet.length != body_left)
        fail($sformatf("LEN %0d for type %0d", packet.length, packet.ptype));
      for (int i = 0; i < body_left; i++) begin
        host_byte(data, ok, gap_ns);
        if (!ok) begin
          fail("packet body cut");
          return;
        end
        raw.push_back(data);
      end
      if (packet.ptype == `US_TYPE_RESULT)
        for (int w = 0; w < 4; w++)
        packet.header[w] = {raw[9+4*w], raw[8+4*w], raw[7+4*w], raw[6+4*w]};
      if (packet.ptype == `US_TYPE_PONG) packet.arg = raw[6];
      if (packet.ptype == `US_TYPE_ERROR) begin
        packet.code = raw[6];
        packet.arg  = raw[7];
      end
    end else begin
      if (packet.length != DUMP_LEN)
        fail($sformatf("DUMP LEN %0d, expected %0d", packet.length, DUMP_LEN));
      for (int i = 0; i < 16; i++) begin
        host_byte(data, ok, gap_ns);
        if (!ok) begin
          fail("DUMP header cut");
          return;
        end
        raw.push_back(data);
      end
      for (int w = 0; w < 4; w++)
      packet.header[w] = {raw[9+4*w], raw[8+4*w], raw[7+4*w], raw[6+4*w]};
      forever begin
        host_byte(data, ok, gap_ns);
        if (!ok) begin
          fail("DUMP cut inside its payload");
          return;
        end
        raw.push_back(data);
        if (data == `US_MARK_DATA) begin
          packet.blocks++;
          for (int i = 0; i < 64; i++) begin
            host_byte(data, ok, gap_ns);
            if (!ok) begin
              fail("DUMP block cut");
              return;
            end
            raw.push_back(data);
          end
        end else if (data == `US_MARK_END) begin
          host_byte(data, ok, gap_ns);
          if (!ok) begin
            fail("DUMP trailer cut");
            return;
          end
          raw.push_back(data);
          packet.code = data;
          break;
        end else begin
          fail($sformatf("DUMP: byte %02h where MARK_DATA or END is expected", data));
          return;
        end
        if (packet.blocks > BLOCKS) begin
          fail("DUMP with more blocks than the record holds");
          return;
        end
      end
    end
    for (int i = 0; i < 2; i++) begin
      host_byte(data, ok, gap_ns);
      if (!ok) begin
        fail("CRC cut");
        return;
      end
      raw.push_back(data);
    end
    crc = 16'hFFFF;
    for (int i = 2; i < raw.size() - 2; i++) crc = crc_update(crc, raw[i]);
    packet.crc_ok = (crc == {raw[raw.size()-2], raw[raw.size()-1]});
    check(packet.crc_ok, $sformatf(
          "packet CRC %02h%02h, computed %04h", raw[raw.size()-2], raw[raw.size()-1], crc));
    packet.ok = 1'b1;
  endtask

  function automatic void compare_packet(ref logic [7:0] raw[$], ref logic [7:0] expected[$],
                                         input string what);
    int mismatches;
    mismatches = 0;
    check_count++;
    if (raw.size() != expected.size())
      fail($sformatf("%s: %0d bytes received, %0d expected", what, raw.size(), expected.size()));
    for (int i = 0; i < raw.size() && i < expected.size(); i++) begin
      if (raw[i] !== expected[i]) begin
        mismatches++;
        if (mismatches <= 4)
          fail($sformatf("%s: byte %0d is %02h, expected %02h", what, i, raw[i], expected[i]));
      end
    end
    if (mismatches > 4) fail($sformatf("%s: %0d byte mismatches in all", what, mismatches));
  endfunction

  // The cut pair of a cut DUMP, found from the data (record pairs are never 0x0000).
  function automatic int find_cut(ref logic [7:0] raw[$], input int blocks);
    int cut;
    cut = 32 * blocks;
    for (int pair = 32 * blocks - 1; pair >= 0 && pair >= 32 * (blocks - 1); pair--) begin
      int position;
      position = 22 + 65 * (pair / 32) + 1 + 2 * (pair % 32);
      if (position + 1 < raw.size() && raw[position] == 8'h00 && raw[position+1] == 8'h00)
        cut = pair;
    end
    return cut;
  endfunction

  // ---- source set-up ------------------------------------------------------------------------
  function automatic void fill_source(input int salt);
    for (int i = 0; i < 4; i++) u_src.result_words[i] = $urandom();
    u_src.record_length = REC_PAIRS;
    for (int i = 0; i < REC_PAIRS; i++) begin
      logic [15:0] pair;
      pair = 16'($urandom());
      if (pair == 16'h0) pair = 16'(i + salt + 1);
      if (pair == 16'h0) pair = 16'h1;
      u_src.record_words[i] = {16'($urandom()), pair};
    end
  endfunction

  // ---- block state the bench tracks ----------------------------------------------------------
  logic [7:0] next_seq = 8'h00;
  int         divisor = 6944;

  task automatic set_divisor(input int value, input real host_tx_error = 0.0,
                             input real host_rx_error = 0.0);
    divisor = value;
    mon_bit_clocks = value / 16.0;
    reg_write(`US_REG_BAUD_DIV, 32'(value));
    u_host.set_divisor(value, host_tx_error, host_rx_error);
    char_ns = 12.0 * value * CLOCK_NS / 16.0;
  endtask

  task automatic wait_idle(input int max_clocks, input string what);
    logic [31:0] status;
    int spent;
    spent = 0;
    forever begin
      read_status(status);
      if (!status[`US_STATUS_BUSY] && status[`US_STATUS_TX_IDLE]) break;
      clocks(20);
      spent += 22;
      if (spent > max_clocks) begin
        fail($sformatf("%s: not idle after %0d clocks (STATUS %08h)", what, max_clocks, status));
        break;
      end
    end
  endtask

  task automatic wait_not_busy(input int max_clocks, input string what);
    logic [31:0] status;
    int spent;
    spent = 0;
    forever begin
      read_status(status);
      if (!status[`US_STATUS_BUSY]) break;
      clocks(8);
      spent += 10;
      if (spent > max_clocks) begin
        fail($sformatf("%s: BUSY after %0d clocks", what, max_clocks));
        break;
      end
    end
  endtask

  // PKT_STATUS after a request ended.
  task automatic check_pkt_status(input logic [7:0] last_type, input logic [7:0] last_code,
                                  input string what);
    reg_check(`US_REG_PKT_STATUS, {8'h00, last_code, last_type, next_seq}, 32'hFFFF_FFFF, what);
  endtask

  // Start a request by register and check the packet that comes back.
  task automatic request_and_check(input int kind, input string what);
    logic [7:0] expected[$];
    logic [7:0] raw[$];
    packet_t packet;
    u_src.clear_log();
    if (kind == 0) begin
      reg_write(`US_REG_CTRL, 32'h0000_0100 | 32'h1);
      expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
    end else begin
      reg_write(`US_REG_CTRL, 32'h0000_0100 | 32'h2);
      expected_result(expected, next_seq);
    end
    host_packet(packet, raw, 200.0 * char_ns + 2.0e6);
    check(packet.ok, $sformatf("%s: no packet", what));
    compare_packet(raw, expected, what);
    next_seq++;
    wait_idle(20000, what);
  endtask

  // The source transfers of a request: result reads, index write, DATA reads.
  function automatic void check_fetch_log(input int pairs, input logic [31:0] base,
                                          input logic [2:0] prot, input string what);
    int expected_count;
    expected_count = (pairs > 0) ? 5 + pairs : 4;
    if (u_src.log_q.size() != expected_count) begin
      fail($sformatf(
           "%s: %0d source transfers, expected %0d", what, u_src.log_q.size(), expected_count));
      return;
    end
    foreach (u_src.log_q[i]) begin
      logic [31:0] addr;
      bit write;
      if (i < 4) begin
        logic [11:0] offsets[4];
        offsets = '{u_src.off_lag, u_src.off_peak, u_src.off_time, u_src.off_stat};
        addr = base + 32'(offsets[i]);
        write = 1'b0;
      end else if (i == 4) begin
        addr  = base + 32'(u_src.off_index);
        write = 1'b1;
      end else begin
        addr  = base + 32'(u_src.off_data);
        write = 1'b0;
      end
      check(u_src.log_q[i].addr == addr && u_src.log_q[i].write == write, $sformatf(
            "%s: transfer %0d to %08h write %0d, expected %08h write %0d",
            what,
            i,
            u_src.log_q[i].addr,
            u_src.log_q[i].write,
            addr,
            write
            ));
      check(u_src.log_q[i].strb == (write ? 4'hF : 4'h0) && u_src.log_q[i].wdata == 32'h0,
            $sformatf(
            "%s: transfer %0d PSTRB %h PWDATA %08h",
            what,
            i,
            u_src.log_q[i].strb,
            u_src.log_q[i].wdata
            ));
      check(u_src.log_q[i].prot == prot, $sformatf(
            "%s: transfer %0d PPROT %0d, expected %0d", what, i, u_src.log_q[i].prot, prot));
      check(!u_src.log_q[i].dropped && !u_src.log_q[i].error, $sformatf(
            "%s: transfer %0d ended in error", what, i));
    end
  endfunction

  // Clocks of the bench's first reset out of the random initial state (+first_reset=N).
  int first_reset_clocks = 5;

  `include "tb_uart_stream_cases.svh"

  // ---- main ----------------------------------------------------------------------------------
  initial begin
    logic [15:0] crc;
    string check_string;
    if (!$value$plusargs("case=%s", case_name)) case_name = "basic";
    if (!$value$plusargs("first_reset=%d", first_reset_clocks)) first_reset_clocks = 5;
    // the reference CRC against the check value of CRC-16/CCITT-FALSE
    check_string = "123456789";
    crc = 16'hFFFF;
    for (int i = 0; i < check_string.len(); i++) crc = crc_update(crc, check_string[i]);
    check(crc == 16'h29B1, $sformatf("reference CRC check value %04h", crc));
    fill_source(0);
    u_host.set_divisor(6944, 0.0, 0.0);
    char_ns = 12.0 * 6944 * CLOCK_NS / 16.0;
    hard_reset(first_reset_clocks);
    run_case(case_name);
    clocks(10);
    if (u_src.protocol_errors != 0) fail("source model saw protocol errors");
    if (fail_count == 0 && check_count > 0)
      $display("PASS %s: %0d checks, %0d clocks", case_name, check_count, edge_n);
    else $display("FAIL %s: %0d failures in %0d checks", case_name, fail_count, check_count);
    $finish;
  end

endmodule
