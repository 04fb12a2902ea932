// System bench: loran_delay measures a generated impulse pair, uart_stream dumps its record
// and result over its APB master and UART, the host model decodes the packet, and header and
// pairs are compared with the reference model's expected values (pre step).
`include "loran_delay_defs.vh"

module tb_us_system #(
    parameter int SAMPLE_DIV = `LD_SAMPLE_DIV
);

  localparam int CLOCK_NS = 20;
  localparam int BUF_DEPTH = `LD_BUF_DEPTH;
  localparam int NUM_LAGS = `LD_NUM_LAGS;
  localparam int REG_PHASE = 500;
  localparam int WAVE_MAX = 1 << 16;
  localparam int DIVISOR = 256;  // 3.125 Mbaud
  localparam int DUMP_LEN = 16 + 65 * BUF_DEPTH / 32 + 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLOCK_NS / 2) clk = ~clk;

  // bench APB masters: one on loran_delay (shared with uart_stream's master), one on uart_stream
  logic        cpu_owns_source = 1'b1;
  logic        ld_cpu_psel = 1'b0;
  logic        ld_cpu_penable = 1'b0;
  logic        ld_cpu_pwrite = 1'b0;
  logic [11:0] ld_cpu_paddr = '0;
  logic [31:0] ld_cpu_pwdata = '0;
  logic [ 3:0] ld_cpu_pstrb = '0;
  logic        us_psel = 1'b0;
  logic        us_penable = 1'b0;
  logic        us_pwrite = 1'b0;
  logic [11:0] us_paddr = '0;
  logic [31:0] us_pwdata = '0;
  logic [ 3:0] us_pstrb = '0;
  wire  [31:0] us_prdata;
  wire         us_pready;
  wire         us_pslverr;
  wire         m_apb_psel;
  wire         m_apb_penable;
  wire         m_apb_pwrite;
  wire  [31:0] m_apb_paddr;
  wire  [31:0] m_apb_pwdata;
  wire  [ 3:0] m_apb_pstrb;
  wire  [ 2:0] m_apb_pprot;
  wire  [31:0] ld_prdata;
  wire         ld_pready;
  wire         ld_pslverr;
  wire         m_adc_sclk;
  wire         m_adc0_start;
  wire         m_adc1_start;
  wire         m_adc0_sdata;
  wire         m_adc1_sdata;
  wire         ld_irq;
  wire         trig_out;
  wire         m_uart_txd;
  wire         host_txd;
  wire         m_uart_rts_n;
  wire         us_irq;

  wire         ld_psel = cpu_owns_source ? ld_cpu_psel : m_apb_psel;
  wire         ld_penable = cpu_owns_source ? ld_cpu_penable : m_apb_penable;
  wire         ld_pwrite = cpu_owns_source ? ld_cpu_pwrite : m_apb_pwrite;
  wire  [11:0] ld_paddr = cpu_owns_source ? ld_cpu_paddr : m_apb_paddr[11:0];
  wire  [31:0] ld_pwdata = cpu_owns_source ? ld_cpu_pwdata : m_apb_pwdata;
  wire  [ 3:0] ld_pstrb = cpu_owns_source ? ld_cpu_pstrb : m_apb_pstrb;
  wire  [ 2:0] ld_pprot = cpu_owns_source ? 3'd0 : m_apb_pprot;

  loran_delay #(
      .SAMPLE_DIV(SAMPLE_DIV)
  ) u_loran (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (ld_psel),
      .s_apb_penable(ld_penable),
      .s_apb_pwrite (ld_pwrite),
      .s_apb_paddr  (ld_paddr),
      .s_apb_pwdata (ld_pwdata),
      .s_apb_pstrb  (ld_pstrb),
      .s_apb_pprot  (ld_pprot),
      .s_apb_prdata (ld_prdata),
      .s_apb_pready (ld_pready),
      .s_apb_pslverr(ld_pslverr),
      .m_adc_sclk   (m_adc_sclk),
      .m_adc0_start (m_adc0_start),
      .m_adc1_start (m_adc1_start),
      .m_adc0_sdata (m_adc0_sdata),
      .m_adc1_sdata (m_adc1_sdata),
      .irq          (ld_irq),
      .trig_out     (trig_out)
  );

  adc_serial_model #(
      .LEAD_BITS(`LD_LEAD_BITS)
  ) u_adc0 (
      .sclk (m_adc_sclk),
      .start(m_adc0_start),
      .sdata(m_adc0_sdata)
  );

  adc_serial_model #(
      .LEAD_BITS(`LD_LEAD_BITS)
  ) u_adc1 (
      .sclk (m_adc_sclk),
      .start(m_adc1_start),
      .sdata(m_adc1_sdata)
  );

  uart_stream u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (us_psel),
      .s_apb_penable(us_penable),
      .s_apb_pwrite (us_pwrite),
      .s_apb_paddr  (us_paddr),
      .s_apb_pwdata (us_pwdata),
      .s_apb_pstrb  (us_pstrb),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (us_prdata),
      .s_apb_pready (us_pready),
      .s_apb_pslverr(us_pslverr),
      .m_apb_psel   (m_apb_psel),
      .m_apb_penable(m_apb_penable),
      .m_apb_pwrite (m_apb_pwrite),
      .m_apb_paddr  (m_apb_paddr),
      .m_apb_pwdata (m_apb_pwdata),
      .m_apb_pstrb  (m_apb_pstrb),
      .m_apb_pprot  (m_apb_pprot),
      .m_apb_prdata (ld_prdata),
      .m_apb_pready (ld_pready),
      .m_apb_pslverr(ld_pslverr),
      .m_uart_txd   (m_uart_txd),
      .s_uart_rxd   (host_txd),
      .s_uart_cts_n (1'b0),
      .m_uart_rts_n (m_uart_rts_n),
      .ev_record    (1'b0),
      .irq          (us_irq)
  );

  us_host_model u_host (
      .line_in (m_uart_txd),
      .line_out(host_txd)
  );

  // ---- failures, timebase, watchdog --------------------------------------------------------
  int     fail_count = 0;
  int     check_count = 0;
  longint abs_cycle = 0;
  longint limit_cycles = 64'd20_000_000;
  int     seg_edges = 0;
  int     master_errors = 0;
  int     master_reads = 0;

  function automatic void fail(input string message);
    fail_count++;
    if (fail_count <= 40) $display("FAIL us_system: %s (cycle %0d)", message, abs_cycle);
  endfunction

  function automatic void check(input bit condition, input string message);
    check_count++;
    if (!condition) fail(message);
  endfunction

  always @(posedge clk) begin
    abs_cycle <= abs_cycle + 1;
    seg_edges <= rst_n ? seg_edges + 1 : 0;
    if (abs_cycle > limit_cycles) begin
      $display("FAIL watchdog: us_system not finished after %0d cycles", abs_cycle);
      $finish;
    end
    // the streamer's master sees loran_delay: every completion is an error-free read or write
    if (!cpu_owns_source && m_apb_psel && m_apb_penable && ld_pready) begin
      if (ld_pslverr) master_errors++;
      if (!m_apb_pwrite) master_reads++;
      if (m_apb_paddr[31:12] != 20'h0) fail($sformatf("master address %08h", m_apb_paddr));
    end
    if (rst_n && seg_edges > 2 && cpu_owns_source && m_apb_psel)
      fail("the streamer's master is active on the CPU's bus");
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_edge(input int n, input int phase);
    int target;
    target = n * SAMPLE_DIV + phase;
    if (seg_edges - 1 > target) fail($sformatf("plan late at sample %0d phase %0d", n, phase));
    if (seg_edges - 1 < target) #(CLOCK_NS * (target - (seg_edges - 1)));
  endtask

  // One APB transfer to loran_delay (target 0) or uart_stream (target 1).
  task automatic apb(input int target, input bit write, input logic [11:0] addr,
                     input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    int waits;
    if (target == 0) begin
      ld_cpu_psel = 1'b1;
      ld_cpu_penable = 1'b0;
      ld_cpu_pwrite = write;
      ld_cpu_paddr = addr;
      ld_cpu_pwdata = wdata;
      ld_cpu_pstrb = write ? 4'hF : 4'h0;
    end else begin
      us_psel = 1'b1;
      us_penable = 1'b0;
      us_pwrite = write;
      us_paddr = addr;
      us_pwdata = wdata;
      us_pstrb = write ? 4'hF : 4'h0;
    end
    tick();
    if (target == 0) ld_cpu_penable = 1'b1;
    else us_penable = 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if ((target == 0 ? ld_pready : us_pready) === 1'b1) break;
      waits++;
      if (waits > 16) begin
        fail($sformatf("access to %03h never completes", addr));
        break;
      end
    end
    rdata = (target == 0) ? ld_prdata : us_prdata;
    error = (target == 0) ? ld_pslverr : us_pslverr;
    tick();
    ld_cpu_psel = 1'b0;
    ld_cpu_penable = 1'b0;
    us_psel = 1'b0;
    us_penable = 1'b0;
  endtask

  task automatic write_reg(input int target, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb(target, 1'b1, addr, data, rdata, error);
    check(!error, $sformatf("write %08h to %03h of block %0d refused", data, addr, target));
  endtask

  task automatic read_reg(input int target, input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(target, 1'b0, addr, 32'h0, data, error);
    check(!error, $sformatf("read of %03h of block %0d refused", addr, target));
  endtask

  // ---- stimulus and expected values -----------------------------------------------------------
  logic [23:0] wave_mem[WAVE_MAX];
  int fd;

  function automatic logic [31:0] next_hex();
    logic [31:0] value;
    if ($fscanf(fd, "%h", value) != 1) begin
      fail("expected-value file ends early");
      return 0;
    end
    return value;
  endfunction

  task automatic load_segment(input int offset, input int length);
    logic [11:0] codes0[$];
    logic [11:0] codes1[$];
    for (int i = 0; i < length; i++) begin
      codes0.push_back(wave_mem[offset+i][11:0]);
      codes1.push_back(wave_mem[offset+i][23:12]);
    end
    u_adc0.load(codes0);
    u_adc1.load(codes1);
  endtask

  function automatic logic [15:0] crc_update(input logic [15:0] crc, input logic [7:0] data);
    logic [15:0] value;
    value = crc ^ {data, 8'h00};
    for (int bit_index = 0; bit_index < 8; bit_index++)
    value = value[15] ? ((value << 1) ^ 16'h1021) : (value << 1);
    return value;
  endfunction

  task automatic host_byte(output logic [7:0] data, output bit ok);
    realtime limit;
    bit frame_err;
    bit parity_err;
    limit = $realtime + 2.0e6;
    ok = 1'b0;
    data = 8'h0;
    while (u_host.rx_queue.size() == 0 && $realtime < limit) #(CLOCK_NS * 8);
    if (u_host.rx_queue.size() != 0) begin
      u_host.pop_char(data, frame_err, parity_err);
      ok = 1'b1;
      if (frame_err) fail("host framing error");
    end
  endtask

  // Receive one packet of `count` bytes; check framing, CRC, type, sequence and length.
  task automatic receive_packet(input int count, input logic [7:0] ptype, input logic [7:0] seq,
                                input int length, ref logic [7:0] raw[$]);
    logic [7:0] data;
    logic [15:0] crc;
    bit ok;
    raw.delete();
    for (int i = 0; i < count; i++) begin
      host_byte(data, ok);
      if (!ok) begin
        fail($sformatf("packet type %0d cut after %0d bytes", ptype, i));
        return;
      end
      raw.push_back(data);
    end
    check(raw[0] == 8'hA5 && raw[1] == 8'h5A, "sync bytes");
    check(raw[2] == ptype && raw[3] == seq, $sformatf("TYPE %02h SEQ %02h", raw[2], raw[3]));
    check({raw[5], raw[4]} == 16'(length), $sformatf("LEN %0d", {raw[5], raw[4]}));
    crc = 16'hFFFF;
    for (int i = 2; i < count - 2; i++) crc = crc_update(crc, raw[i]);
    check(crc == {raw[count-2], raw[count-1]}, $sformatf(
          "CRC %02h%02h, computed %04h", raw[count-2], raw[count-1], crc));
  endtask

  function automatic logic [31:0] word_at(ref logic [7:0] raw[$], input int position);
    return {raw[position+3], raw[position+2], raw[position+1], raw[position]};
  endfunction

  // ---- one measurement, then its dump -------------------------------------------------------
  task automatic measure_and_dump();
    logic [31:0] case_id, gen_delay, dump, exp_a0, exp_trig, exp_first, exp_window;
    logic [31:0] exp_lag, exp_value, exp_prev, exp_next, exp_oor, exp_status;
    logic [31:0] exp_irq_status, exp_irq, status;
    logic [31:0] exp_rec[BUF_DEPTH];
    logic [7:0] raw[$];
    logic [8*8-1:0] word;
    int pair_bad;
    case_id = next_hex();
    gen_delay = next_hex();
    dump = next_hex();
    exp_a0 = next_hex();
    exp_trig = next_hex();
    exp_first = next_hex();
    exp_window = next_hex();
    exp_lag = next_hex();
    exp_value = next_hex();
    exp_prev = next_hex();
    exp_next = next_hex();
    exp_oor = next_hex();
    exp_status = next_hex();
    exp_irq_status = next_hex();
    exp_irq = next_hex();
    void'($fscanf(fd, "%s", word));
    if (word != "corr") fail("expected-value file: no corr line");
    for (int i = 0; i < NUM_LAGS; i++) void'(next_hex());
    void'($fscanf(fd, "%s", word));
    if (word != "rec") fail("expected-value file: no rec line");
    foreach (exp_rec[i]) exp_rec[i] = next_hex();
    // the end of the measurement: irq, then STATUS.ARMED low
    fork
      wait (ld_irq === 1'b1);
      #(CLOCK_NS * 3 * BUF_DEPTH * SAMPLE_DIV);
    join_any
    disable fork;
    check(ld_irq === 1'b1, "no loran_delay interrupt");
    forever begin
      read_reg(0, `LD_REG_STATUS, status);
      if (!status[`LD_STATUS_ARMED]) break;
      #(CLOCK_NS * 200);
    end
    // hand the source bus to the streamer and dump
    tick();
    cpu_owns_source = 1'b0;
    master_reads = 0;
    write_reg(1, 12'h004, 32'h0000_0101);  // CTRL: CMD_EN, DUMP
    receive_packet(DUMP_LEN + 8, 8'h01, 8'h00, DUMP_LEN, raw);
    if (raw.size() == DUMP_LEN + 8) begin
      check(word_at(raw, 6) == exp_lag, $sformatf(
            "RESULT_LAG %08h, model %08h", word_at(raw, 6), exp_lag));
      check(word_at(raw, 10) == exp_value, $sformatf(
            "PEAK_VALUE %08h, model %08h", word_at(raw, 10), exp_value));
      check(word_at(raw, 14) == exp_trig, $sformatf(
            "TRIG_TIME %08h, model %08h", word_at(raw, 14), exp_trig));
      check(word_at(raw, 18) == exp_status, $sformatf(
            "STATUS %08h, model %08h", word_at(raw, 18), exp_status));
      pair_bad = 0;
      for (int pair = 0; pair < BUF_DEPTH; pair++) begin
        int position;
        position = 22 + 65 * (pair / 32) + 1 + 2 * (pair % 32);
        if (pair % 32 == 0 && raw[position-1] != 8'h44)
          fail($sformatf("no MARK_DATA at block %0d", pair / 32));
        if ({raw[position+1], raw[position]} != exp_rec[pair][15:0]) begin
          pair_bad++;
          if (pair_bad <= 5)
            fail($sformatf(
                 "pair %0d is %02h%02h, model %04h",
                 pair,
                 raw[position+1],
                 raw[position],
                 exp_rec[pair][15:0]
                 ));
        end
      end
      check(pair_bad == 0, $sformatf("%0d record pairs differ from the model", pair_bad));
      check(raw[DUMP_LEN+4] == 8'h45 && raw[DUMP_LEN+5] == 8'h00, "END and CODE OK");
      $display(
          "MEASURE us_system lag %0d (model %0d, generated %0d), %0d record pairs compared, %0d differ",
          int'($signed(word_at(raw, 6))), int'($signed(exp_lag)), int'($signed(gen_delay)),
          BUF_DEPTH, pair_bad);
    end
    // a host RESULT command: the same four words
    u_host.send_command(8'h02, 8'h00);
    begin
      logic [7:0] result_raw[$];
      receive_packet(24, 8'h02, 8'h01, 16, result_raw);
      if (result_raw.size() == 24) begin
        check(word_at(result_raw, 6) == exp_lag, "RESULT packet: RESULT_LAG");
        check(word_at(result_raw, 10) == exp_value, "RESULT packet: PEAK_VALUE");
        check(word_at(result_raw, 14) == exp_trig, "RESULT packet: TRIG_TIME");
        check(word_at(result_raw, 18) == exp_status, "RESULT packet: STATUS");
      end
    end
    #(CLOCK_NS * 2000);
    read_reg(1, 12'h044, status);
    check(status == 32'h0000_0202, $sformatf("PKT_STATUS %08h after DUMP and RESULT", status));
    check(master_errors == 0, $sformatf("%0d master transfers answered PSLVERR", master_errors));
    check(master_reads == 4 + BUF_DEPTH + 4, $sformatf("%0d master reads", master_reads));
    cpu_owns_source = 1'b1;
  endtask

  initial begin
    string plan_file;
    string wave_file;
    logic [8*12-1:0] op;
    int n;
    int phase;
    int offset;
    int length;
    logic [31:0] a, b, c, d, e, f;
    bit finished;
    if (!$value$plusargs("plan=%s", plan_file)) plan_file = "expected.txt";
    if (!$value$plusargs("wave=%s", wave_file)) wave_file = "wave.hex";
    $readmemh(wave_file, wave_mem);
    fd = $fopen(plan_file, "r");
    if (fd == 0) begin
      $display("FAIL cannot open the expected-value file %s", plan_file);
      $finish;
    end
    u_host.set_divisor(DIVISOR, 0.0, 0.0);
    finished = 1'b0;
    repeat (3) tick();
    while (!finished && $fscanf(
        fd, "%s", op
    ) == 1) begin
      case (op)
        "limit": limit_cycles = longint'(next_hex()) + 64'd2_000_000;
        "mode": void'(next_hex());
        "segment": begin
          offset = next_hex();
          length = next_hex();
          rst_n  = 1'b0;
          #(CLOCK_NS * 20);
          rst_n = 1'b1;
          load_segment(offset, length);
        end
        "config": begin
          n = next_hex();
          a = next_hex();
          b = next_hex();
          c = next_hex();
          d = next_hex();
          e = next_hex();
          f = next_hex();
          wait_edge(n, REG_PHASE);
          write_reg(0, `LD_REG_THRESH, a);
          write_reg(0, `LD_REG_HOLDOFF, b);
          write_reg(0, `LD_REG_PRETRIG, c);
          write_reg(0, `LD_REG_WINDOW, d);
          write_reg(0, `LD_REG_CTRL, e & 32'h0000_0310);
          write_reg(0, `LD_REG_IRQ_ENABLE, f);
          // the streamer at 3.125 Mbaud, loran_delay's offsets (its reset values)
          write_reg(1, 12'h018, DIVISOR);
        end
        "arm": begin
          n = next_hex();
          phase = next_hex();
          a = next_hex();
          b = next_hex();
          wait_edge(n, phase);
          write_reg(0, `LD_REG_CTRL, (e & 32'h0000_0310) | 32'h1);
        end
        "measure": measure_and_dump();
        "end": finished = 1'b1;
        default: begin
          fail($sformatf("unknown operation '%0s' in the expected-value file", op));
          finished = 1'b1;
        end
      endcase
    end
    if (!finished) fail("expected-value file has no end");
    repeat (20) tick();
    if (fail_count == 0 && check_count > 20)
      $display("PASS us_system: %0d checks, %0d clocks", check_count, abs_cycle);
    else $display("FAIL us_system: %0d failures in %0d checks", fail_count, check_count);
    $finish;
  end

endmodule
