// Gate-level bench of loran_delay for Icarus Verilog: the synthesized netlist started from X.
// Case 1: from the first clock after reset release every output is 0 or 1, to the end of the run.
// Case 2: the first measurement of a top-level plan (tests/cases) against the reference model's
// expected-value file: registers, lag, peak, 293 correlation values, record; start period.
`timescale 1ns / 1ps
`include "loran_delay_defs.vh"

module tb_gls;

  localparam CLOCK_NS = 20;
  localparam RESET_CLOCKS = 20;  // clocks with rst_n low before the first edge of operation
  localparam SAMPLE_DIV = `LD_SAMPLE_DIV;
  localparam NUM_LAGS = `LD_NUM_LAGS;
  localparam BUF_DEPTH = `LD_BUF_DEPTH;
  localparam TAG_PHASE = 72;  // tagged stream: strobe phase + TRIG_LATENCY
  localparam REG_PHASE = 500;  // register traffic well clear of strobe and sweep
  localparam POLL_CLOCKS = 200;
  localparam WAVE_MAX = 131072;
  localparam WATCHDOG_CYCLES = 8_000_000;
  localparam FAIL_PRINT_MAX = 40;
  localparam [31:0] STATE_BITS = 32'h0000_0003;

  // ---- clock, reset, DUT, converters: only the bench's own inputs have a start value -------
  reg         clk = 1'b0;
  reg         rst_n = 1'b0;
  reg         s_apb_psel = 1'b0;
  reg         s_apb_penable = 1'b0;
  reg         s_apb_pwrite = 1'b0;
  reg  [11:0] s_apb_paddr = 12'd0;
  reg  [31:0] s_apb_pwdata = 32'd0;
  reg  [ 3:0] s_apb_pstrb = 4'd0;
  reg  [ 2:0] s_apb_pprot = 3'd0;
  wire [31:0] s_apb_prdata;
  wire        s_apb_pready;
  wire        s_apb_pslverr;
  wire        m_adc_sclk;
  wire        m_adc0_start;
  wire        m_adc1_start;
  wire        m_adc0_sdata;
  wire        m_adc1_sdata;
  wire        irq;
  wire        trig_out;

  always #(CLOCK_NS / 2) clk = ~clk;

  loran_delay dut (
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
      .m_adc_sclk   (m_adc_sclk),
      .m_adc0_start (m_adc0_start),
      .m_adc1_start (m_adc1_start),
      .m_adc0_sdata (m_adc0_sdata),
      .m_adc1_sdata (m_adc1_sdata),
      .irq          (irq),
      .trig_out     (trig_out)
  );

  gls_adc_model #(
      .LEAD_BITS(`LD_LEAD_BITS),
      .WAVE_MAX (WAVE_MAX)
  ) u_adc0 (
      .sclk (m_adc_sclk),
      .start(m_adc0_start),
      .sdata(m_adc0_sdata)
  );

  gls_adc_model #(
      .LEAD_BITS(`LD_LEAD_BITS),
      .WAVE_MAX (WAVE_MAX)
  ) u_adc1 (
      .sclk (m_adc_sclk),
      .start(m_adc1_start),
      .sdata(m_adc1_sdata)
  );

  // ---- failure reporting and the timebase of the specification ----------------------------
  // seg_edges counts the edges at which rst_n was sampled high, so the last edge has index
  // seg_edges - 1 and phase (seg_edges - 1) mod SAMPLE_DIV.
  integer fail_count = 0;
  integer cycle = 0;
  integer seg_edges = 0;

  task fail;
    input [8*120-1:0] message;
    begin
      fail_count = fail_count + 1;
      if (fail_count <= FAIL_PRINT_MAX) $display("FAIL %0s (cycle %0d)", message, cycle);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    seg_edges <= rst_n ? seg_edges + 1 : 0;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: the plan did not finish in %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // ---- case 1: outputs known from the first clock after reset release ----------------------
  // Checked in the middle of every cycle from the one after edge 0 (rst_n sampled high) on.
  integer x_checks = 0;
  integer reset_known_clock = -1;
  integer reset_clock = 0;

  task check_known;
    input value;
    input [8*16-1:0] name;
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        $display("FAIL from X: %0s is %b at %0d ns, %0d clocks after reset release (PRDATA %h)",
                 name, value, $time, seg_edges, s_apb_prdata);
        $finish;
      end
    end
  endtask

  always @(negedge clk) begin
    if (seg_edges >= 1) begin
      x_checks = x_checks + 1;
      check_known(^s_apb_prdata, "s_apb_prdata");
      check_known(s_apb_pready, "s_apb_pready");
      check_known(s_apb_pslverr, "s_apb_pslverr");
      check_known(m_adc_sclk, "m_adc_sclk");
      check_known(m_adc0_start, "m_adc0_start");
      check_known(m_adc1_start, "m_adc1_start");
      check_known(irq, "irq");
      check_known(trig_out, "trig_out");
    end else begin
      // Informative: the first reset clock after which every output is known.
      reset_clock = reset_clock + 1;
      if (reset_known_clock < 0 &&
          ^{s_apb_prdata, s_apb_pready, s_apb_pslverr, m_adc_sclk, m_adc0_start, m_adc1_start,
            irq, trig_out} !== 1'bx)
        reset_known_clock = reset_clock;
    end
  end

  // ---- case 2: start period, start and sclk phase, trig_out ----------------------------------
  integer last_start_cycle = -1;
  integer period_count = 0;
  integer period_min = 0;
  integer period_max = 0;
  integer trig_seen_count = 0;
  integer trig_seen_sample = -1;
  reg     prev_start = 1'b0;

  always @(negedge clk) begin
    if (seg_edges >= 1) begin : timing
      integer phase;
      integer period;
      phase = (seg_edges - 1) % SAMPLE_DIV;
      if (m_adc_sclk !== ((phase % 4) >= 2)) fail("sclk not high in phases 2 and 3 mod 4");
      if (m_adc0_start !== (phase < 4) || m_adc1_start !== (phase < 4))
        fail("start lines not high exactly in phases 0..3");
      if (m_adc0_start && !prev_start) begin
        if (last_start_cycle < 0) begin
          if (seg_edges != 1) fail("first start does not follow edge 0");
        end else begin
          period = cycle - last_start_cycle;
          if (period_count == 0 || period < period_min) period_min = period;
          if (period_count == 0 || period > period_max) period_max = period;
          period_count = period_count + 1;
          if (period != SAMPLE_DIV) begin
            $display("FAIL start period %0d clocks, expected %0d", period, SAMPLE_DIV);
            fail_count = fail_count + 1;
          end
        end
        last_start_cycle = cycle;
      end
      prev_start = m_adc0_start;
      if (trig_out) begin
        trig_seen_count  = trig_seen_count + 1;
        trig_seen_sample = (seg_edges - 1) / SAMPLE_DIV;
        if (phase != TAG_PHASE) fail("trig_out outside the tagged-stream phase");
      end
    end
  end

  // ---- bench thread: everything runs 1 ns after a rising edge -------------------------------
  task tick;
    begin
      @(posedge clk);
      #1;
    end
  endtask

  // Wait for the edge of phase `phase` in sample period n (n counted from reset release).
  task wait_edge;
    input integer n;
    input integer phase;
    integer target;
    begin
      target = n * SAMPLE_DIV + phase;
      if (seg_edges - 1 > target) fail("plan late: the edge has already passed");
      while (seg_edges - 1 < target) tick();
    end
  endtask

  // One APB transfer; the setup phase starts now.
  task apb_transfer;
    input write;
    input [11:0] addr;
    input [31:0] wdata;
    output [31:0] rdata;
    output err;
    integer waits;
    reg done;
    begin
      s_apb_psel    = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = write;
      s_apb_paddr   = addr;
      s_apb_pwdata  = write ? wdata : $random;
      s_apb_pstrb   = write ? 4'hF : 4'h0;
      s_apb_pprot   = $random;
      tick();
      s_apb_penable = 1'b1;
      waits = 0;
      done = 1'b0;
      while (!done) begin
        @(negedge clk);
        if (s_apb_pready === 1'b1) done = 1'b1;
        else begin
          waits = waits + 1;
          if (waits > 2 * `LD_READ_WAIT_MAX) begin
            fail("APB access never completes");
            done = 1'b1;
          end
        end
      end
      rdata = s_apb_prdata;
      err   = s_apb_pslverr;
      if (waits > `LD_READ_WAIT_MAX) fail("more wait states than the register map's bound");
      tick();
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwdata  = $random;
      s_apb_paddr   = $random;
    end
  endtask

  task reg_write;
    input [11:0] addr;
    input [31:0] data;
    reg [31:0] rdata;
    reg err;
    begin
      apb_transfer(1'b1, addr, data, rdata, err);
      if (err !== 1'b0) begin
        $display("FAIL write %08h to %03h: PSLVERR %b", data, addr, err);
        fail_count = fail_count + 1;
      end
    end
  endtask

  task reg_read;
    input [11:0] addr;
    output [31:0] data;
    reg err;
    begin
      apb_transfer(1'b0, addr, 32'd0, data, err);
      if (err !== 1'b0) begin
        $display("FAIL read of %03h: PSLVERR %b", addr, err);
        fail_count = fail_count + 1;
      end
    end
  endtask

  task reg_check;
    input [11:0] addr;
    input [31:0] expected;
    input [31:0] mask;
    reg [31:0] data;
    begin
      reg_read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        $display("FAIL read of %03h: %08h, expected %08h (mask %08h)", addr, data, expected, mask);
        fail_count = fail_count + 1;
      end
    end
  endtask

  // ---- expected-value file ---------------------------------------------------------------
  integer fd;
  reg [23:0] wave_mem[0:WAVE_MAX-1];

  function [31:0] next_hex;
    input dummy;
    reg [31:0] value;
    begin
      if ($fscanf(fd, "%h", value) != 1) begin
        $display("FAIL the expected-value file ends early");
        fail_count = fail_count + 1;
        value = 32'd0;
      end
      next_hex = value;
    end
  endfunction

  reg [31:0] ctrl_mode;

  task do_config;
    reg [31:0] n, thresh, holdoff, pretrig, window, ctrl, irq_enable;
    begin
      n          = next_hex(0);
      thresh     = next_hex(0);
      holdoff    = next_hex(0);
      pretrig    = next_hex(0);
      window     = next_hex(0);
      ctrl       = next_hex(0);
      irq_enable = next_hex(0);
      wait_edge(n, REG_PHASE);
      ctrl_mode = ctrl & 32'h0000_0310;
      reg_write(`LD_REG_THRESH, thresh);
      reg_write(`LD_REG_HOLDOFF, holdoff);
      reg_write(`LD_REG_PRETRIG, pretrig);
      reg_write(`LD_REG_WINDOW, window);
      reg_write(`LD_REG_CTRL, ctrl_mode);
      reg_write(`LD_REG_IRQ_ENABLE, irq_enable);
      reg_check(`LD_REG_THRESH, thresh, 32'hFFFF_FFFF);
      reg_check(`LD_REG_HOLDOFF, holdoff, 32'hFFFF_FFFF);
      reg_check(`LD_REG_PRETRIG, pretrig, 32'hFFFF_FFFF);
      reg_check(`LD_REG_WINDOW, window, 32'hFFFF_FFFF);
      reg_check(`LD_REG_CTRL, ctrl_mode, 32'hFFFF_FFFF);
      reg_check(`LD_REG_IRQ_ENABLE, irq_enable, 32'hFFFF_FFFF);
    end
  endtask

  task do_arm;
    reg [31:0] n, phase, exp_count, exp_status;
    begin
      n          = next_hex(0);
      phase      = next_hex(0);
      exp_count  = next_hex(0);
      exp_status = next_hex(0);
      wait_edge(n, phase);
      trig_seen_count  = 0;
      trig_seen_sample = -1;
      reg_write(`LD_REG_CTRL, ctrl_mode | (32'd1 << `LD_CTRL_ARM));
      reg_check(`LD_REG_SAMPLE_COUNT, exp_count, 32'hFFFF_FFFF);
      // STATE may already have moved from ARMED to WAIT_TRIG: the rest is exact.
      reg_check(`LD_REG_STATUS, exp_status, ~STATE_BITS);
    end
  endtask

  // Field order of a measure line as the reference model writes it.
  reg [31:0] exp_case, exp_delay, exp_dump, exp_a0, exp_trig, exp_first, exp_window;
  reg [31:0] exp_lag, exp_value, exp_prev, exp_next, exp_oor, exp_status, exp_irq_status;
  reg     [31:0] exp_irq;
  reg     [31:0] exp_corr     [ 0:NUM_LAGS-1];
  reg     [31:0] exp_rec      [0:BUF_DEPTH-1];
  integer        corr_bad = 0;
  integer        rec_bad = 0;

  task do_measure;
    reg [8*8-1:0] word;
    reg [31:0] status, lag, value, prev, next, data;
    integer i;
    integer deadline;
    begin
      exp_case       = next_hex(0);
      exp_delay      = next_hex(0);
      exp_dump       = next_hex(0);
      exp_a0         = next_hex(0);
      exp_trig       = next_hex(0);
      exp_first      = next_hex(0);
      exp_window     = next_hex(0);
      exp_lag        = next_hex(0);
      exp_value      = next_hex(0);
      exp_prev       = next_hex(0);
      exp_next       = next_hex(0);
      exp_oor        = next_hex(0);
      exp_status     = next_hex(0);
      exp_irq_status = next_hex(0);
      exp_irq        = next_hex(0);
      word           = 0;
      i              = $fscanf(fd, "%s", word);
      if (word != "corr") fail("expected-value file: no corr line");
      for (i = 0; i < NUM_LAGS; i = i + 1) exp_corr[i] = next_hex(0);
      i = $fscanf(fd, "%s", word);
      if (word != "rec") fail("expected-value file: no rec line");
      for (i = 0; i < BUF_DEPTH; i = i + 1) exp_rec[i] = next_hex(0);
      // The measurement ends with the interrupt, then STATUS.ARMED falls.
      deadline = cycle + 3 * BUF_DEPTH * SAMPLE_DIV;
      while (irq !== 1'b1 && cycle < deadline) tick();
      if (irq !== 1'b1) fail("no interrupt");
      reg_read(`LD_REG_STATUS, status);
      while (status[`LD_STATUS_ARMED] && cycle < deadline) begin
        repeat (POLL_CLOCKS) tick();
        reg_read(`LD_REG_STATUS, status);
      end
      reg_read(`LD_REG_STATUS, status);
      reg_read(`LD_REG_RESULT_LAG, lag);
      reg_read(`LD_REG_PEAK_VALUE, value);
      reg_read(`LD_REG_PEAK_PREV, prev);
      reg_read(`LD_REG_PEAK_NEXT, next);
      if (lag !== exp_lag || value !== exp_value || prev !== exp_prev || next !== exp_next) begin
        $display("FAIL case %0d: lag/value/prev/next %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                 exp_case, $signed(lag), $signed(value), $signed(prev), $signed(next),
                 $signed(exp_lag), $signed(exp_value), $signed(exp_prev), $signed(exp_next));
        fail_count = fail_count + 1;
      end
      if (status !== exp_status) begin
        $display("FAIL case %0d: STATUS %08h, expected %08h", exp_case, status, exp_status);
        fail_count = fail_count + 1;
      end
      reg_check(`LD_REG_TRIG_TIME, exp_trig, 32'hFFFF_FFFF);
      if (trig_seen_count != 1 || trig_seen_sample != exp_trig) begin
        $display("FAIL case %0d: trig_out %0d times, last on sample %0d, expected once on %0d",
                 exp_case, trig_seen_count, trig_seen_sample, exp_trig);
        fail_count = fail_count + 1;
      end
      reg_check(`LD_REG_IRQ_STATUS, exp_irq_status, 32'hFFFF_FFFF);
      if (irq !== exp_irq[0]) fail("irq level differs from the model's");
      // All 293 correlation values, then the whole record.
      reg_write(`LD_REG_CORR_INDEX, 32'd0);
      for (i = 0; i < NUM_LAGS; i = i + 1) begin
        reg_read(`LD_REG_CORR_DATA, data);
        if (data !== exp_corr[i]) begin
          corr_bad = corr_bad + 1;
          if (corr_bad <= 8)
            $display(
                "FAIL case %0d: R[%0d] = %0d, expected %0d",
                exp_case,
                i - `LD_MAX_LAG,
                $signed(
                    data
                ),
                $signed(
                    exp_corr[i]
                )
            );
        end
      end
      reg_write(`LD_REG_BUF_INDEX, 32'd0);
      for (i = 0; i < BUF_DEPTH; i = i + 1) begin
        reg_read(`LD_REG_BUF_DATA, data);
        if (data !== exp_rec[i]) begin
          rec_bad = rec_bad + 1;
          if (rec_bad <= 8)
            $display(
                "FAIL case %0d: record[%0d] = %04h, expected %04h", exp_case, i, data, exp_rec[i]
            );
        end
      end
      if (corr_bad != 0 || rec_bad != 0) begin
        $display("FAIL case %0d: %0d correlation values and %0d record words wrong", exp_case,
                 corr_bad, rec_bad);
        fail_count = fail_count + 1;
      end
      $display("case %0d: T %0d lag %0d (model %0d, generated %0d), peak %0d, %0d values",
               exp_case, exp_trig, $signed(lag), $signed(exp_lag), $signed(exp_delay),
               $signed(value), NUM_LAGS - corr_bad);
    end
  endtask

  // ---- the run: reset from X, then the plan up to its first measurement ----------------------
  initial begin : run
    reg [8*12-1:0] op;
    reg [31:0] offset, length;
    reg [1023:0] plan_file, wave_file;
    reg finished;
    reg measured;
    integer i;
    if (!$value$plusargs("plan=%s", plan_file)) plan_file = "expected.txt";
    if (!$value$plusargs("wave=%s", wave_file)) wave_file = "wave.hex";
    $readmemh(wave_file, wave_mem);
    fd = $fopen(plan_file, "r");
    if (fd == 0) begin
      $display("FAIL cannot open the expected-value file %0s", plan_file);
      $finish;
    end
    ctrl_mode = `LD_CTRL_RESET;
    // No value is forced into the design: every flop and macro output starts at X.
    repeat (RESET_CLOCKS) @(posedge clk);
    #1 rst_n = 1'b1;
    u_adc0.clear_wave;
    u_adc1.clear_wave;
    finished = 1'b0;
    measured = 1'b0;
    while (!finished && $fscanf(
        fd, "%s", op
    ) == 1) begin
      if (op == "limit") i = next_hex(0);
      else if (op == "mode") begin
        if (next_hex(0) != 0) fail("the bench runs directed plans only");
      end else if (op == "segment") begin
        offset = next_hex(0);
        length = next_hex(0);
        if (seg_edges > 1) fail("a segment after the first needs a hard reset the bench lacks");
        for (i = 0; i < length; i = i + 1) begin
          u_adc0.load_code(wave_mem[offset+i][11:0]);
          u_adc1.load_code(wave_mem[offset+i][23:12]);
        end
      end else if (op == "config") do_config;
      else if (op == "arm") do_arm;
      else if (op == "measure") begin
        do_measure;
        measured = 1'b1;
        finished = 1'b1;
      end else begin
        $display("FAIL operation '%0s' before the first measurement", op);
        fail_count = fail_count + 1;
        finished   = 1'b1;
      end
    end
    if (!measured) fail("no measurement in the expected-value file");
    repeat (20) tick();
    $display(
        "MEASURE gls from X: every output known from reset clock %0d of %0d, then 0 or 1 in all %0d clocks after release",
        reset_known_clock, RESET_CLOCKS, x_checks);
    $display(
        "MEASURE gls start period min %0d max %0d clocks over %0d periods (target exactly %0d)",
        period_min, period_max, period_count, SAMPLE_DIV);
    if (period_count < 1000) fail("fewer than 1000 start periods measured");
    if (fail_count == 0) $display("PASS gls: from X and one measurement on the netlist");
    else $display("FAIL gls: %0d failures", fail_count);
    $finish;
  end

endmodule
