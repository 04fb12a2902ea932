// Top-level bench of loran_delay4: plays four-channel NumPy waveforms through four serial-ADC
// models and runs a plan annotated by ld4_model.py: registers, the three pairs' results,
// correlations and the record read back over APB; output, sweep and publish timing; APB rules;
// STATUS polls around a publish; pins and registers against their reset values after a reset.
`include "loran_delay4_defs.vh"

module tb_loran_delay4 #(
    // Clocks per sample period; the statistics run uses the shortest legal period.
    parameter int SAMPLE_DIV = `L4_SAMPLE_DIV
);

  localparam int CHANNELS = `L4_NUM_CHANNELS;
  localparam int PAIRS = `L4_NUM_PAIRS;
  localparam int LAGS = `L4_NUM_LAGS;
  localparam int CORR_WORDS = PAIRS * LAGS;
  localparam int RECORD_WORDS = `L4_BUF_DEPTH;
  localparam int PAIR_REGS = 8;
  localparam int TAG_PHASE = 72;  // tagged stream: the strobe phase + TRIG_LATENCY
  localparam int REG_PHASE = 500;  // register traffic clear of the strobe, sweep and publish
  localparam int WAVE_MAX = 1 << 17;
  localparam int FAIL_PRINT_MAX = 60;
  localparam int CLOCK_NS = 20;
  localparam int TDO_NS = 15;
  localparam int FRAC_ONE = 1 << `L4_FRAC_BITS;
  localparam int RESET_CLOCKS = 5;
  localparam int CONFIG_REGS = 6;
  localparam logic [31:0] CTRL_MODE_BITS = 32'h0000_0F10;
  localparam logic [31:0] STICKY_CLEAR = 32'h001F_0000;
  localparam logic [31:0] IRQ_CLEAR = 32'h0000_000F;
  localparam real STATS_HIT_MIN = 0.95;
  localparam logic [31:0] NO_DELAY = 32'h8000_0000;  // a case with no true delay
  localparam int FIRST_WB_TARGET = `L4_FIRST_WB_TARGET;
  localparam int PUBLISH_TARGET = `L4_PUBLISH_TARGET;
  localparam int READ_WAIT_MAX = `L4_READ_WAIT_MAX;
  localparam int MAX_LAG = `L4_MAX_LAG;

  // ---- clock, reset, DUT, converters ------------------------------------------------------
  bit   clk;
  logic rst_n = 1'b0;
  initial forever #(CLOCK_NS / 2) clk = !clk;

  // DUT outputs, then the APB master's lines (driven by the bench thread)
  wire  [        31:0] s_apb_prdata;
  wire                 s_apb_pready;
  wire                 s_apb_pslverr;
  wire                 irq;
  wire                 trig_out;
  wire                 m_adc_sclk;
  wire                 m_adc_start;
  wire  [CHANNELS-1:0] m_adc_sdata;
  logic [        11:0] s_apb_paddr = '0;
  logic                s_apb_pwrite = 1'b0;
  logic [        31:0] s_apb_pwdata = '0;
  logic [         3:0] s_apb_pstrb = '0;
  logic [         2:0] s_apb_pprot = '0;
  logic                s_apb_psel = 1'b0;
  logic                s_apb_penable = 1'b0;

  loran_delay4 #(.SAMPLE_DIV(SAMPLE_DIV)) dut (.*);

  // Waveform tokens: the 12-bit code of channel c in bits 12c+11:12c.
  logic [12*CHANNELS-1:0] wave_mem[WAVE_MAX];
  int seg_offset = 0;
  int seg_length = 0;
  event segment_start;
  int lead_channel = 0;
  int lead_frame = 0;
  logic [15:0] lead_pattern = '0;
  event lead_fault;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_adc
    adc_serial_model #(
        .LEAD_BITS(`L4_LEAD_BITS)
    ) u_adc (
        .sclk (m_adc_sclk),
        .start(m_adc_start),
        .sdata(m_adc_sdata[c])
    );

    initial u_adc.tdo_ns = TDO_NS;

    always @(segment_start) begin
      automatic logic [11:0] codes[$];  // a fresh queue for every segment
      for (int i = 0; i < seg_length; i++) codes.push_back(wave_mem[seg_offset+i][12*c+:12]);
      u_adc.load(codes);
    end

    always @(lead_fault) if (lead_channel == c) u_adc.force_lead(lead_frame, lead_pattern);
  end

  // ---- failures and the watchdog -----------------------------------------------------------
  longint abs_cycle = 0;
  longint limit_cycles = 64'd50_000_000;
  int fail_count = 0;

  function automatic void fail(input string message);
    fail_count++;
    if (fail_count <= FAIL_PRINT_MAX) $display("FAIL %s (cycle %0d)", message, abs_cycle);
    else if (fail_count == FAIL_PRINT_MAX + 1) $display("FAIL more failures not printed");
  endfunction

  // seg_edges counts the edges with rst_n high since the last hard reset: the last edge has
  // index seg_edges - 1, sample period (seg_edges - 1) / SAMPLE_DIV.
  int seg_edges = 0;
  int prev_edge = 0;
  bit prev_rst_n = 1'b0;
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    abs_cycle  <= abs_cycle + 1;
    seg_edges  <= rst_n ? seg_edges + 1 : 0;
    prev_edge  <= seg_edges;
    prev_rst_n <= rst_n;
    if (!rst_n) reset_seen <= 1'b1;
    if (abs_cycle > limit_cycles) begin
      $display("FAIL watchdog: the plan has not ended after %0d cycles", abs_cycle);
      $finish;
    end
  end

  // ---- bench options ------------------------------------------------------------------------
  // +reset_check: after every hard reset, the pins and registers against the page's reset
  // values. +first_reset_clocks=N: clocks of the first reset out of the random initial state.
  // +cut_readback: a one-clock hard reset that follows a readback read of the plan falls in
  // the first wait state of one more read of that register.
  bit reset_check = 1'b0;
  bit cut_readback = 1'b0;
  int first_reset_clocks = RESET_CLOCKS;

  initial begin
    reset_check  = $test$plusargs("reset_check");
    cut_readback = $test$plusargs("cut_readback");
    void'($value$plusargs("first_reset_clocks=%d", first_reset_clocks));
  end

  // ---- hard resets: length and what the block was doing on the first low edge --------------
  int reset_low_edges = 0;
  int resets_seen = 0;
  int one_clock_resets = 0;
  longint ready_at = -1;
  string reset_scene = "the random initial state";
  string interp_scene = "";

  always @(posedge clk) begin
    if (dut.interp_ready) ready_at <= abs_cycle;
    if (!rst_n) begin
      reset_low_edges <= prev_rst_n || !reset_seen ? 1 : reset_low_edges + 1;
      if (prev_rst_n && reset_seen) begin
        reset_scene <= $sformatf(
            "phase %0d of sample %0d: STATE %0d, %0d write-backs into a sweep",
            seg_edges % SAMPLE_DIV,
            seg_edges / SAMPLE_DIV,
            dut.meas_state,
            sweep_pos
        );
        interp_scene <= $sformatf(
            ", ld4_interp busy %b, its ready %0d clocks earlier, RESULT_VALID %b",
            dut.u_interp.busy,
            dut.interp_ready ? 0 : (ready_at < 0 ? -1 : int'(abs_cycle - ready_at)),
            dut.result_valid
        );
      end
    end else if (!prev_rst_n && reset_seen) begin
      resets_seen <= resets_seen + 1;
      if (reset_low_edges == 1) one_clock_resets <= one_clock_resets + 1;
      if (reset_check)
        $display(
            "reset: rst_n low on %0d edge(s), from %s%s", reset_low_edges, reset_scene, interp_scene
        );
    end
  end

  // ---- outputs: values in reset, sclk and start phases, trig_out, the start period ---------
  longint last_start = -1;
  bit start_after_reset = 1'b1;
  bit prev_start = 1'b0;
  int period_min = 0;
  int period_max = 0;
  int periods = 0;

  always @(posedge clk) begin
    if (reset_seen && !prev_rst_n) begin
      if (m_adc_sclk || m_adc_start || trig_out || irq)
        fail("sclk, start, trig_out or irq is not 0 during reset");
      // The APB response flops in reset: no wait state, no error, no read data.
      if (reset_check && (s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0 || s_apb_prdata !== '0))
        fail($sformatf(
             "PREADY %b, PSLVERR %b, PRDATA %08h in reset, expected 1, 0, 0",
             s_apb_pready,
             s_apb_pslverr,
             s_apb_prdata
             ));
    end else if (reset_seen) begin
      int phase;
      phase = prev_edge % SAMPLE_DIV;
      if (m_adc_sclk !== ((phase % 4) >= 2))
        fail($sformatf("sclk %b after the edge of phase %0d", m_adc_sclk, phase));
      if (m_adc_start !== (phase < 4))
        fail($sformatf("start %b after the edge of phase %0d", m_adc_start, phase));
      if (trig_out !== 1'b0 && (trig_out !== 1'b1 || phase != TAG_PHASE))
        fail($sformatf("trig_out %b after the edge of phase %0d", trig_out, phase));
    end
    if (!rst_n) start_after_reset <= 1'b1;
    prev_start <= m_adc_start;
    if (reset_seen && rst_n && m_adc_start && !prev_start) begin
      if (!start_after_reset) begin
        int period;
        period = int'(abs_cycle - last_start);
        if (period != SAMPLE_DIV) fail($sformatf("start period %0d clocks", period));
        if (periods == 0 || period < period_min) period_min = period;
        if (periods == 0 || period > period_max) period_max = period;
        periods++;
      end else if (prev_edge != 0) begin
        fail($sformatf("first start after reset follows edge %0d, not edge 0", prev_edge));
      end
      last_start <= abs_cycle;
      start_after_reset <= 1'b0;
    end
  end

  // ---- sweeps: first write-back latency, 293 consecutive write-backs, publish latency ------
  longint strobe_at = -1;
  longint last_wb_at = -1;
  longint final_wb_at = -1;
  int sweep_pos = 0;
  int sweeps = 0;
  int latency_min = 0;
  int latency_max = 0;
  int publishes = 0;
  int publish_min = 0;
  int publish_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_pos   <= 0;
      strobe_at   <= -1;
      final_wb_at <= -1;
    end else begin
      if (dut.tag_valid) strobe_at <= abs_cycle;
      if (dut.u_corr.abort || dut.u_corr.soft_reset) begin
        sweep_pos   <= 0;
        final_wb_at <= -1;
      end else if (dut.acc_wr_valid) begin
        if (int'(dut.acc_wr_index) != sweep_pos || (sweep_pos != 0 && abs_cycle != last_wb_at + 1))
        begin
          fail($sformatf(
               "write-back of lag %0d, expected %0d on consecutive clocks",
               dut.acc_wr_index,
               sweep_pos
               ));
          sweep_pos <= 0;
        end else if (sweep_pos == 0) begin
          int latency;
          latency = int'(abs_cycle - strobe_at);
          if (strobe_at < 0 || latency >= FIRST_WB_TARGET)
            fail($sformatf(
                 "first write-back %0d clocks after the strobe, target under %0d",
                 latency,
                 FIRST_WB_TARGET
                 ));
          if (sweeps == 0 || latency < latency_min) latency_min = latency;
          if (sweeps == 0 || latency > latency_max) latency_max = latency;
          sweep_pos <= 1;
        end else if (sweep_pos == LAGS - 1) begin
          sweep_pos   <= 0;
          sweeps      <= sweeps + 1;
          final_wb_at <= abs_cycle;
        end else begin
          sweep_pos <= sweep_pos + 1;
        end
        last_wb_at <= abs_cycle;
      end else if (sweep_pos != 0) begin
        fail($sformatf("sweep broken after %0d consecutive write-backs", sweep_pos));
        sweep_pos <= 0;
      end
      if (dut.interp_done) begin
        int latency;
        latency = int'(abs_cycle - final_wb_at);
        if (final_wb_at < 0 || latency > PUBLISH_TARGET)
          fail($sformatf(
               "publish %0d clocks after the last write-back, target at most %0d",
               latency,
               PUBLISH_TARGET
               ));
        if (publishes == 0 || latency < publish_min) publish_min = latency;
        if (publishes == 0 || latency > publish_max) publish_max = latency;
        publishes++;
      end
    end
  end

  // ---- APB response rules (section 8) -------------------------------------------------------
  int apb_waits = 0;

  wire apb_readback = !s_apb_pwrite &&
      (s_apb_paddr == `L4_REG_BUF_DATA || s_apb_paddr == `L4_REG_CORR_DATA);

  always @(posedge clk) begin
    if (!rst_n) apb_waits <= 0;  // a reset cuts a transfer in its wait states
    if (reset_seen && prev_rst_n && rst_n) begin
      if (s_apb_psel && s_apb_penable) begin
        if (!s_apb_pready) begin
          apb_waits <= apb_waits + 1;
          if (!apb_readback) fail($sformatf("wait state on an access to %03h", s_apb_paddr));
        end else begin
          apb_waits <= 0;
          if (s_apb_pslverr && apb_waits != 0)
            fail($sformatf("access to %03h refused after %0d wait states", s_apb_paddr, apb_waits));
          if (apb_readback && !s_apb_pslverr && (apb_waits < 1 || apb_waits > READ_WAIT_MAX))
            fail($sformatf("readback of %03h with %0d wait states", s_apb_paddr, apb_waits));
          if ((s_apb_pwrite || s_apb_pslverr) && s_apb_prdata !== 32'd0)
            fail($sformatf("PRDATA %08h on a write or an error", s_apb_prdata));
        end
      end else if (s_apb_pslverr || !s_apb_pready) begin
        fail("PSLVERR high or PREADY low outside an access phase");
      end
    end
  end

  // ---- bus tasks: the bench thread runs 1 ns after a rising edge ----------------------------
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_edge(input int n, input int phase);
    int target;
    target = n * SAMPLE_DIV + phase;
    if (seg_edges - 1 > target) fail($sformatf("plan late at sample %0d phase %0d", n, phase));
    else if (seg_edges - 1 < target) #(CLOCK_NS * (target - (seg_edges - 1)));
    if (seg_edges - 1 != target) fail($sformatf("bench timebase off at sample %0d", n));
  endtask

  // One transfer, setup phase from now: a zero-wait access completes on the second edge.
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    s_apb_paddr = addr;
    s_apb_pwrite = write;
    s_apb_pstrb = write ? strb : 4'b0000;
    s_apb_pwdata = write ? wdata : $urandom;  // PWDATA and PPROT carry noise when unused
    s_apb_pprot = 3'($urandom);
    {s_apb_psel, s_apb_penable} = 2'b10;
    tick();
    s_apb_penable = 1'b1;
    for (waits = 0; waits <= 2 * READ_WAIT_MAX; waits++) begin
      @(negedge clk);
      if (s_apb_pready === 1'b1) break;
    end
    if (waits > 2 * READ_WAIT_MAX) fail($sformatf("access to %03h never completes", addr));
    rdata = s_apb_prdata;
    err   = s_apb_pslverr;
    tick();
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_paddr = 12'($urandom);
  endtask

  // An access checked against the model: PSLVERR and, for a read, the value.
  task automatic apb_expect(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input bit exp_err, input logic [31:0] exp_data,
                            input string what);
    logic [31:0] rdata;
    bit err;
    apb_access(write, addr, wdata, strb, rdata, err);
    if (err !== exp_err || (!write && rdata !== exp_data))
      fail($sformatf(
           "%s %s %03h (data %08h strb %h): PSLVERR %b data %08h, expected %b %08h",
           what,
           write ? "write" : "read",
           addr,
           wdata,
           strb,
           err,
           rdata,
           exp_err,
           exp_data
           ));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_access(1'b0, addr, 32'd0, 4'h0, data, err);
    if (err) fail($sformatf("read of %03h refused", addr));
  endtask

  // A write that completes on the edge of phase `phase` in period n.
  task automatic timed_ctrl(input int n, input int phase, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    wait_edge(n, phase - 2);
    apb_access(1'b1, `L4_REG_CTRL, data, 4'hF, rdata, err);
    if (err) fail($sformatf("CTRL write %08h refused", data));
  endtask

  // ---- expected-value file ----------------------------------------------------------------
  int fd;

  function automatic logic [31:0] next_hex();
    logic [31:0] field;
    if ($fscanf(fd, "%h", field) == 1) return field;
    fail("expected-value file ends early");
    return 32'd0;
  endfunction

  function automatic void expect_word(input string word);
    string got;
    if ($fscanf(fd, "%s", got) != 1 || got != word)
      fail($sformatf("expected-value file: '%s' where '%s' belongs", got, word));
  endfunction

  task automatic hard_reset(input int low_clocks, input int offset, input int length);
    rst_n = 1'b0;
    #(CLOCK_NS * low_clocks);
    rst_n = 1'b1;  // the next edge is edge 0, the first start pulse
    seg_offset = offset;
    seg_length = length;
    ->segment_start;
  endtask

  // A one-clock hard reset in the first wait state of a read of `addr`: the setup phase ends
  // on the edge of `phase` in period n and rst_n is low on the next edge, on which the master,
  // reset by the same PRESETn, drops PSEL and PENABLE. The master then idles for one clock.
  int cut_reads = 0;

  task automatic cut_read_reset(input int n, input int phase, input logic [11:0] addr,
                                input int offset, input int length);
    wait_edge(n, phase - 1);
    s_apb_paddr = addr;
    s_apb_pwrite = 1'b0;
    s_apb_pstrb = 4'b0000;
    s_apb_pwdata = $urandom;
    s_apb_pprot = 3'($urandom);
    {s_apb_psel, s_apb_penable} = 2'b10;
    tick();
    s_apb_penable = 1'b1;
    rst_n = 1'b0;
    @(negedge clk);
    if (s_apb_pready !== 1'b0)
      fail($sformatf("read of %03h has no wait state for the reset to cut", addr));
    tick();
    {s_apb_psel, s_apb_penable} = 2'b00;
    hard_reset(0, offset, length);
    cut_reads++;
    tick();
  endtask

  // The reset column of the register map (section 8.1) and the pair blocks (8.3). CONFIG's
  // value is the page's formula: NS_PER_SAMPLE = 20 x SAMPLE_DIV, FRAC_BITS 16, 4 channels
  // (0x041058C0 at the default SAMPLE_DIV).
  function automatic logic [31:0] page_reset_value(input logic [11:0] addr);
    case (addr)
      12'h000: page_reset_value = 32'h4C34_0100;  // ID: "L4", version 1.0
      12'h004: page_reset_value = 32'h0000_0F00;  // CTRL: CH_EN 1111, no AUTO_REARM
      12'h014: page_reset_value = 32'h0004_0820;  // THRESH: LEVEL 32, HYST 8, SHIFT 4
      12'h01C: page_reset_value = 32'h0000_0100;  // PRETRIG 256
      12'h020: page_reset_value = 32'h0000_0400;  // WINDOW 1024
      12'h054: page_reset_value = {8'h04, 8'd16, 16'(20 * SAMPLE_DIV)};  // CONFIG
      default: page_reset_value = 32'h0000_0000;
    endcase
  endfunction

  // Every register read right after a hard reset and checked against the page: SAMPLE_COUNT,
  // LIVE and LIVE_HI first, done before the first tagged sample (phase 72) changes them; STATUS
  // 0 (IDLE, unprimed, no trigger, result or record, sticky errors clear); BUF_DATA and
  // CORR_DATA refused with no record and no result, their indexes left at 0.
  int reset_checks = 0;

  task automatic check_reset_values();
    logic [11:0] order[$];
    order = '{12'h038, 12'h03C, 12'h050};
    for (int addr = 12'h000; addr <= 12'h054; addr += 4)
      if (addr != 12'h038 && addr != 12'h03C && addr != 12'h050 && addr != 12'h044 &&
        addr != 12'h04C)
        order.push_back(12'(addr));
    for (int addr = 12'h080; addr <= 12'h0DC; addr += 4) order.push_back(12'(addr));
    foreach (order[i])
      apb_expect(1'b0, order[i], 0, 0, 1'b0, page_reset_value(order[i]), "after a hard reset");
    apb_expect(1'b0, 12'h044, 0, 0, 1'b1, 0, "BUF_DATA with no record after a hard reset");
    apb_expect(1'b0, 12'h04C, 0, 0, 1'b1, 0, "CORR_DATA with no result after a hard reset");
    apb_expect(1'b0, 12'h040, 0, 0, 1'b0, 0, "BUF_INDEX after a refused BUF_DATA read");
    apb_expect(1'b0, 12'h048, 0, 0, 1'b0, 0, "CORR_INDEX after a refused CORR_DATA read");
    reset_checks++;
  endtask

  // ---- measurements -----------------------------------------------------------------------
  logic [31:0] ctrl_mode = `L4_CTRL_RESET;
  bit stats_mode = 1'b0;
  string test_name = "ld4_top";
  int cases = 0;
  int pairs_checked = 0;
  int lag_hits = 0;
  int frac_hits = 0;
  int error_pairs = 0;
  real error_sq_sum = 0.0;
  real error_worst = 0.0;
  int delay_pairs = 0;
  int delay_hits = 0;
  int plan_accesses = 0;

  task automatic check_pairs(input int case_id, input logic [31:0] true_delay[PAIRS]);
    for (int p = 0; p < PAIRS; p++) begin
      logic [31:0] exp_regs[PAIR_REGS];
      logic [31:0] got_regs[PAIR_REGS];
      logic [11:0] base;
      real error;
      expect_word("pair");
      void'(next_hex());
      foreach (exp_regs[i]) exp_regs[i] = next_hex();
      base = `L4_PAIR_BASE + `L4_PAIR_STRIDE * 12'(p);
      foreach (got_regs[i]) reg_read(base + 12'(4 * i), got_regs[i]);
      pairs_checked++;
      if (got_regs[0] == exp_regs[0]) lag_hits++;
      if (got_regs[4] == exp_regs[4]) frac_hits++;
      for (int i = 0; i < PAIR_REGS; i++)
      if (got_regs[i] !== exp_regs[i] && !(stats_mode && got_regs[0] != exp_regs[0] && i != 4))
        fail($sformatf(
             "case %0d pair %0d register %03h: %08h, expected %08h",
             case_id,
             p + 1,
             base + 12'(4 * i),
             got_regs[i],
             exp_regs[i]
             ));
      if (stats_mode && got_regs[0] != exp_regs[0]) begin
        int got_lag, exp_lag;
        got_lag = $signed(got_regs[0]);
        exp_lag = $signed(exp_regs[0]);
        $display("MISS case %0d pair %0d: lag %0d, model %0d, true delay %0.4f", case_id, p + 1,
                 got_lag, exp_lag, real'($signed(true_delay[p])) / FRAC_ONE);
      end
      if (true_delay[p] != NO_DELAY) begin
        delay_pairs++;
        if ($signed(got_regs[0]) == $rtoi($floor(real'($signed(true_delay[p])) / FRAC_ONE + 0.5)))
          delay_hits++;
      end
      if (exp_regs[7] == 0 && true_delay[p] != NO_DELAY) begin
        error = (real'($signed(got_regs[4])) - real'($signed(true_delay[p]))) / FRAC_ONE;
        error_sq_sum += error * error;
        if (error_pairs == 0 || (error < 0 ? -error : error) > error_worst)
          error_worst = error < 0 ? -error : error;
        error_pairs++;
      end
      if (p == 0) begin
        // The loran_delay words of pair 1.
        apb_expect(1'b0, `L4_REG_RESULT_LAG, 0, 0, 1'b0, exp_regs[0], "RESULT_LAG");
        apb_expect(1'b0, `L4_REG_PEAK_VALUE, 0, 0, 1'b0, exp_regs[1], "PEAK_VALUE");
        apb_expect(1'b0, `L4_REG_PEAK_PREV, 0, 0, 1'b0, exp_regs[2], "PEAK_PREV");
        apb_expect(1'b0, `L4_REG_PEAK_NEXT, 0, 0, 1'b0, exp_regs[3], "PEAK_NEXT");
      end
    end
  endtask

  task automatic measure_case();
    int case_id, dump, end_sample, corr_bad, rec_bad, dump_fd;
    logic [31:0] exp_trig, exp_first, exp_status, exp_irq_status, exp_irq, data;
    logic [31:0] true_delay[PAIRS];
    logic [31:0] exp_corr[CORR_WORDS];
    logic [31:0] exp_rec[RECORD_WORDS];
    case_id = next_hex();
    dump = next_hex();
    end_sample = next_hex();
    exp_trig = next_hex();
    exp_first = next_hex();
    exp_status = next_hex();
    exp_irq_status = next_hex();
    exp_irq = next_hex();
    foreach (true_delay[p]) true_delay[p] = next_hex();
    wait_edge(end_sample, REG_PHASE);
    cases++;
    if (irq !== exp_irq[0])
      fail($sformatf("case %0d: irq %b, expected %b", case_id, irq, exp_irq[0]));
    apb_expect(1'b0, `L4_REG_STATUS, 0, 0, 1'b0, exp_status, $sformatf("case %0d", case_id));
    apb_expect(1'b0, `L4_REG_IRQ_STATUS, 0, 0, 1'b0, exp_irq_status, $sformatf("case %0d", case_id
               ));
    apb_expect(1'b0, `L4_REG_TRIG_TIME, 0, 0, 1'b0, exp_trig, $sformatf("case %0d", case_id));
    if (exp_status[`L4_STATUS_FIRST_CH_MSB:`L4_STATUS_FIRST_CH_LSB] !== exp_first[3:0])
      fail($sformatf(
           "model: case %0d first mask %h against STATUS %08h", case_id, exp_first, exp_status));
    check_pairs(case_id, true_delay);
    apb_expect(1'b1, `L4_REG_IRQ_STATUS, IRQ_CLEAR, 4'hF, 1'b0, 0, "IRQ_STATUS clear");
    apb_expect(1'b1, `L4_REG_STATUS, STICKY_CLEAR, 4'hF, 1'b0, 0, "STATUS sticky clear");
    // The three correlations in CORR_INDEX order, then the record in index order.
    expect_word("corr");
    foreach (exp_corr[i]) exp_corr[i] = next_hex();
    expect_word("rec");
    foreach (exp_rec[i]) exp_rec[i] = next_hex();
    apb_expect(1'b1, `L4_REG_CORR_INDEX, 0, 4'hF, 1'b0, 0, "CORR_INDEX");
    corr_bad = 0;
    foreach (exp_corr[i]) begin
      reg_read(`L4_REG_CORR_DATA, data);
      if (data !== exp_corr[i]) begin
        corr_bad++;
        if (corr_bad <= 4)
          fail($sformatf(
               "case %0d: R_%0d[%0d] = %08h, expected %08h",
               case_id,
               i / LAGS + 1,
               i % LAGS - MAX_LAG,
               data,
               exp_corr[i]
               ));
      end
    end
    apb_expect(1'b1, `L4_REG_BUF_INDEX, 0, 4'hF, 1'b0, 0, "BUF_INDEX");
    rec_bad = 0;
    if (dump) dump_fd = $fopen($sformatf("record_%0d.hex", case_id), "w");
    foreach (exp_rec[i]) begin
      reg_read(`L4_REG_BUF_DATA, data);
      if (dump) $fdisplay(dump_fd, "%08h", data);
      if (data !== exp_rec[i]) begin
        rec_bad++;
        if (rec_bad <= 4)
          fail($sformatf(
               "case %0d: record index %0d = %08h, expected %08h", case_id, i, data, exp_rec[i]));
      end
    end
    if (dump) $fclose(dump_fd);
    if (corr_bad || rec_bad)
      fail(
          $sformatf(
          "case %0d: %0d correlation values and %0d record words differ", case_id, corr_bad, rec_bad
          ));
    $display("case %0d: T %0d, end %0d, STATUS %08h, %0d correlation values and %0d record words"
             , case_id, exp_trig, end_sample, exp_status, CORR_WORDS, RECORD_WORDS);
  endtask

  // STATUS polled back to back around a publish in period n. Each word must be the model's
  // word before the publish if the read's setup phase ends before the publish edge, its word
  // after it otherwise. Every word but the word before (which may hold a result kept by
  // AUTO_REARM) that shows RESULT_VALID shows the new set's OUT_OF_RANGE, and the first such
  // word is followed at once by a RESULT_LAG read of the new result. When the measurement
  // ends in the poll (its record complete), the first word that shows it out of ACQUIRE shows
  // RESULT_VALID and the new set's OUT_OF_RANGE with it.
  int poll_words = 0;
  int poll_ends = 0;

  task automatic poll_status(input int n, input int count, input int publish_phase,
                             input logic [31:0] word_before, input logic [31:0] word_after,
                             input logic [31:0] exp_lag);
    bit lag_read;
    bit end_seen;
    bit ends;
    lag_read = 1'b0;
    end_seen = 1'b0;
    ends = word_before[`L4_STATUS_STATE_MSB:`L4_STATUS_STATE_LSB] == `L4_STATE_ACQUIRE &&
        word_after[`L4_STATUS_STATE_MSB:`L4_STATUS_STATE_LSB] != `L4_STATE_ACQUIRE;
    for (int i = 0; i < count; i++) begin
      int setup_phase;
      logic [31:0] word, want;
      setup_phase = seg_edges - n * SAMPLE_DIV;  // the edge that ends this read's setup phase
      reg_read(`L4_REG_STATUS, word);
      poll_words++;
      want = setup_phase >= publish_phase ? word_after : word_before;
      if (word[`L4_STATUS_RESULT_VALID] && word !== word_before &&
          word[`L4_STATUS_OUT_OF_RANGE] !== word_after[`L4_STATUS_OUT_OF_RANGE])
        fail($sformatf(
             "STATUS %08h (setup phase %0d): RESULT_VALID with an earlier result's OUT_OF_RANGE",
             word,
             setup_phase
             ));
      if (ends && !end_seen &&
          word[`L4_STATUS_STATE_MSB:`L4_STATUS_STATE_LSB] != `L4_STATE_ACQUIRE) begin
        end_seen = 1'b1;
        if (!word[`L4_STATUS_RESULT_VALID] ||
            word[`L4_STATUS_OUT_OF_RANGE] !== word_after[`L4_STATUS_OUT_OF_RANGE])
          fail($sformatf(
               "STATUS %08h (setup phase %0d): the first word out of ACQUIRE lacks %s",
               word,
               setup_phase,
               "RESULT_VALID or the new set's OUT_OF_RANGE"
               ));
      end
      if (word !== want)
        fail($sformatf(
             "STATUS %08h (setup phase %0d of sample %0d), expected %08h (publish at %0d)",
             word,
             setup_phase,
             n,
             want,
             publish_phase
             ));
      if (word[`L4_STATUS_RESULT_VALID] && word !== word_before && !lag_read) begin
        apb_expect(1'b0, `L4_REG_RESULT_LAG, 0, 0, 1'b0, exp_lag, "RESULT_LAG after RESULT_VALID");
        lag_read = 1'b1;
      end
    end
    if (!lag_read) fail($sformatf("no STATUS word with RESULT_VALID in the poll of sample %0d", n));
    if (ends && !end_seen)
      fail($sformatf("no STATUS word shows the measurement ended in the poll of sample %0d", n));
    poll_ends += end_seen;
  endtask

  // ---- the plan ---------------------------------------------------------------------------
  initial begin
    string plan_path, wave_path, op;
    logic [11:0] readback_addr;
    bit readback_last;
    readback_last = 1'b0;
    if (!$value$plusargs("plan=%s", plan_path) || !$value$plusargs("wave=%s", wave_path)) begin
      $display("FAIL no +plan= or +wave= file");
      $finish;
    end
    void'($value$plusargs("test=%s", test_name));
    $readmemh(wave_path, wave_mem);
    fd = $fopen(plan_path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", plan_path);
      $finish;
    end
    #1;
    forever begin
      if ($fscanf(fd, "%s", op) != 1) begin
        fail("expected-value file has no end");
        break;
      end
      if (op == "end") break;
      case (op)
        "limit": limit_cycles = longint'(next_hex());
        "mode": stats_mode = next_hex() != 0;
        "segment": begin
          int offset, length;
          offset = next_hex();
          length = next_hex();
          hard_reset(first_reset_clocks, offset, length);
          if (reset_check) check_reset_values();
        end
        "hardreset": begin
          // sample, phase, clocks held low, then the new segment's offset and length
          int fields[5];
          foreach (fields[i]) fields[i] = next_hex();
          if (cut_readback && readback_last && fields[2] == 1) begin
            cut_read_reset(fields[0], fields[1], readback_addr, fields[3], fields[4]);
          end else begin
            wait_edge(fields[0], fields[1]);
            hard_reset(fields[2], fields[3], fields[4]);
          end
          ctrl_mode = `L4_CTRL_RESET;
          if (reset_check) check_reset_values();
        end
        "badlead": begin
          lead_channel = next_hex();
          lead_frame   = next_hex();
          lead_pattern = 16'(next_hex());
          ->lead_fault;
          #0;
        end
        "config": begin
          logic [31:0] value;
          int n;
          n = next_hex();
          wait_edge(n, REG_PHASE);
          for (int i = 0; i < CONFIG_REGS; i++) begin
            value = next_hex();
            apb_expect(1'b1, config_addr(i), value, 4'hF, 1'b0, 0, "config");
            if (config_addr(i) == `L4_REG_CTRL) ctrl_mode = value;
          end
        end
        "arm": begin
          int n, phase;
          n = next_hex();
          phase = next_hex();
          timed_ctrl(n, phase, ctrl_mode | (32'd1 << `L4_CTRL_ARM));
        end
        "swtrig":
        apb_expect(1'b1, `L4_REG_CTRL, ctrl_mode | (32'd1 << `L4_CTRL_SW_TRIG), 4'hF, 1'b0, 0,
                   "SW_TRIG");
        "softreset", "abort": begin
          int n, phase;
          n = next_hex();
          phase = next_hex();
          timed_ctrl(n, phase,
                     ctrl_mode | (32'd1 << (op == "abort" ? `L4_CTRL_ABORT : `L4_CTRL_SOFT_RESET)));
        end
        "at": wait_edge(next_hex(), REG_PHASE);
        "idle": repeat (next_hex()) tick();
        "poll": begin
          // sample, phase, STATUS reads, publish phase, words before and after, RESULT_LAG
          logic [31:0] fields[7];
          foreach (fields[i]) fields[i] = next_hex();
          wait_edge(fields[0], fields[1]);
          poll_status(fields[0], fields[2], fields[3], fields[4], fields[5], fields[6]);
        end
        "apb": begin
          logic [31:0] write, addr, wdata, strb, exp_err, exp_data;
          write = next_hex();
          addr = next_hex();
          wdata = next_hex();
          strb = next_hex();
          exp_err = next_hex();
          exp_data = next_hex();
          apb_expect(write[0], addr[11:0], wdata, strb[3:0], exp_err[0], exp_data, "plan");
          plan_accesses++;
          readback_addr = addr[11:0];
          readback_last = !write[0] && !exp_err[0] &&
              (addr[11:0] == `L4_REG_BUF_DATA || addr[11:0] == `L4_REG_CORR_DATA);
          if (write[0] && addr[11:0] == `L4_REG_CTRL && !exp_err[0]) begin
            logic [31:0] lanes;
            lanes = strb_mask(strb[3:0]) & CTRL_MODE_BITS;
            ctrl_mode = (ctrl_mode & ~lanes) | (wdata & lanes);
          end
        end
        "measure": measure_case();
        default: begin
          fail($sformatf("expected-value file: unknown op '%s'", op));
          break;
        end
      endcase
      if (op != "apb") readback_last = 1'b0;
    end
    report();
    $finish;
  end

  // The registers of a config op, in its order.
  function automatic logic [11:0] config_addr(input int index);
    case (index)
      0: config_addr = `L4_REG_THRESH;
      1: config_addr = `L4_REG_HOLDOFF;
      2: config_addr = `L4_REG_PRETRIG;
      3: config_addr = `L4_REG_WINDOW;
      4: config_addr = `L4_REG_CTRL;
      default: config_addr = `L4_REG_IRQ_ENABLE;
    endcase
  endfunction

  function automatic logic [31:0] strb_mask(input logic [3:0] strb);
    for (int lane = 0; lane < 4; lane++) strb_mask[8*lane+:8] = {8{strb[lane]}};
  endfunction

  task automatic report();
    real hit_ratio;
    $display(
        "MEASURE %s: first write-back: %0d..%0d clocks after the strobe, %0d sweeps (target < %0d)",
        test_name, latency_min, latency_max, sweeps, FIRST_WB_TARGET);
    $display("MEASURE %s: consecutive write-backs: %0d sweeps of %0d", test_name, sweeps, LAGS);
    $display(
        "MEASURE %s: publish: %0d..%0d clocks after the last write-back, %0d runs (target <= %0d)",
        test_name, publish_min, publish_max, publishes, PUBLISH_TARGET);
    $display("MEASURE %s: start period: %0d..%0d clocks over %0d periods (target exactly %0d)",
             test_name, period_min, period_max, periods, SAMPLE_DIV);
    if (pairs_checked > 0) begin
      hit_ratio = real'(lag_hits) / pairs_checked;
      $display("MEASURE %s: integer lag equal to the model's: %0d of %0d pairs (%0.1f %%)",
               test_name, lag_hits, pairs_checked, 100.0 * hit_ratio);
      $display("MEASURE %s: interpolated lag equal to the model's: %0d of %0d pairs", test_name,
               frac_hits, pairs_checked);
      if (delay_pairs > 0)
        $display(
            "MEASURE %s: integer lag equal to the true delay rounded: %0d of %0d pairs",
            test_name,
            delay_hits,
            delay_pairs
        );
      if (stats_mode && hit_ratio < STATS_HIT_MIN)
        fail($sformatf(
             "integer lag equal to the model's in %0.1f %% of pairs, target %0.0f %%",
             100.0 * hit_ratio,
             100.0 * STATS_HIT_MIN
             ));
      if (frac_hits != pairs_checked) fail("interpolated lag differs from the model's");
    end
    if (error_pairs > 0) begin
      real rms;
      rms = $sqrt(error_sq_sum / error_pairs);
      $display("MEASURE %s: interpolated-lag error: RMS %0.4f, worst %0.4f samples, %0d pairs",
               test_name, rms, error_worst, error_pairs);
    end
    if (cases == 0 && plan_accesses == 0 && poll_words == 0)
      fail("no measurement, access or poll checked");
    if (reset_check)
      $display(
          "%s: %0d hard resets (%0d of one clock, %0d in a read), %0d reset-value checks",
          test_name,
          resets_seen,
          one_clock_resets,
          cut_reads,
          reset_checks
      );
    if (reset_check && reset_checks == 0) fail("no reset values checked after a hard reset");
    if (fail_count == 0)
      $display(
          "PASS %0d measurements, %0d pairs, %0d plan accesses, %0d polled STATUS words (%0d %s)",
          cases,
          pairs_checked,
          plan_accesses,
          poll_words,
          poll_ends,
          "measurement ends polled"
      );
    else $display("FAIL %0d failures", fail_count);
  endtask

endmodule
