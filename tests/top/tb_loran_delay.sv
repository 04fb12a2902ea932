// Top-level bench of loran_delay: plays NumPy waveforms through two serial-ADC models and
// runs a plan annotated by the reference model with every expected value: registers,
// correlation and record read back over APB, output timing, sweep timing, APB protocol.
`include "loran_delay_defs.vh"

module tb_loran_delay #(
    // Clocks per sample period of the DUT; a legal shorter period runs long tests faster.
    parameter int SAMPLE_DIV = `LD_SAMPLE_DIV
);

  localparam int NUM_LAGS = `LD_NUM_LAGS;
  localparam int BUF_DEPTH = `LD_BUF_DEPTH;
  localparam int TAG_PHASE = 72;  // tagged stream: strobe phase + TRIG_LATENCY
  localparam int REG_PHASE = 500;  // register traffic well clear of strobe and sweep
  localparam int LATENCY_TARGET = 16;
  localparam int WAVE_MAX = 1 << 18;
  localparam int FAIL_PRINT_MAX = 60;
  localparam int POLL_CLOCKS = 200;
  localparam logic [31:0] STICKY_BITS = 32'h0007_0000;
  localparam logic [31:0] STATE_BITS = 32'h0000_0003;
  localparam logic [31:0] CTRL_MODE_BITS = 32'h0000_0310;
  localparam int CLOCK_NS = 20;

  // ---- clock, reset, DUT, converters ----------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLOCK_NS / 2) clk = ~clk;  // 50 MHz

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
  wire         m_adc_sclk;
  wire         m_adc0_start;
  wire         m_adc1_start;
  wire         m_adc0_sdata;
  wire         m_adc1_sdata;
  wire         adc0_model_sdata;
  wire         adc1_model_sdata;
  wire         irq;
  wire         trig_out;

  loran_delay #(
      .SAMPLE_DIV(SAMPLE_DIV)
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
      .m_adc_sclk   (m_adc_sclk),
      .m_adc0_start (m_adc0_start),
      .m_adc1_start (m_adc1_start),
      .m_adc0_sdata (m_adc0_sdata),
      .m_adc1_sdata (m_adc1_sdata),
      .irq          (irq),
      .trig_out     (trig_out)
  );

  adc_serial_model #(
      .LEAD_BITS(`LD_LEAD_BITS)
  ) u_adc0 (
      .sclk (m_adc_sclk),
      .start(m_adc0_start),
      .sdata(adc0_model_sdata)
  );

  adc_serial_model #(
      .LEAD_BITS(`LD_LEAD_BITS)
  ) u_adc1 (
      .sclk (m_adc_sclk),
      .start(m_adc1_start),
      .sdata(adc1_model_sdata)
  );

  // Pin faults of the plan: sdata held at a level for whole frames, or the converter's
  // access time stretched, from phase 0 of a frame to phase 0 of the next.
  localparam int TDO_NS = 15;
  localparam int SCLK_NS = 4 * CLOCK_NS;
  bit [1:0] pin_stuck = 2'b00;
  bit [1:0] pin_level = 2'b00;
  int       stuck_frames      [2][int];
  int       late_frames       [2][int];

  assign m_adc0_sdata = pin_stuck[0] ? pin_level[0] : adc0_model_sdata;
  assign m_adc1_sdata = pin_stuck[1] ? pin_level[1] : adc1_model_sdata;

  // Frames whose converter the plan makes slower than one sclk period, both channels.
  int slow_frames_asked = 0;

  // ---- failure reporting ------------------------------------------------------------------
  longint abs_cycle = 0;
  int    fail_count = 0;
  string test_name = "top";

  function automatic void fail(input string message);
    fail_count++;
    if (fail_count <= FAIL_PRINT_MAX) $display("FAIL %s (cycle %0d)", message, abs_cycle);
    else if (fail_count == FAIL_PRINT_MAX + 1) $display("FAIL more failures not printed");
  endfunction

  // ---- timebase as the specification defines it ------------------------------------------
  // seg_edges counts the edges at which rst_n was sampled high since the last hard reset,
  // so the last edge has index seg_edges - 1 and phase (seg_edges - 1) mod SAMPLE_DIV.
  int     seg_edges = 0;
  bit     reset_seen = 1'b0;
  bit     prev_rst_n = 1'b0;
  int     prev_edge = 0;
  longint limit_cycles = 64'd400_000_000;

  always @(posedge clk) begin
    abs_cycle  <= abs_cycle + 1;
    seg_edges  <= rst_n ? seg_edges + 1 : 0;
    prev_rst_n <= rst_n;
    prev_edge  <= seg_edges;
    if (!rst_n) reset_seen <= 1'b1;
    if (abs_cycle > limit_cycles) begin
      $display("FAIL watchdog: no end of plan after %0d cycles", abs_cycle);
      $finish;
    end
  end

  // Length of each reset as the block saw it: edges at which rst_n was sampled low in a row.
  int reset_low_run = 0;
  int reset_low_last = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_low_run <= reset_low_run + 1;
    end else if (reset_low_run != 0) begin
      reset_low_last <= reset_low_run;
      reset_low_run  <= 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_stuck <= 2'b00;
    end else if (seg_edges % SAMPLE_DIV == 0) begin
      int frame;
      frame = seg_edges / SAMPLE_DIV;
      for (int channel = 0; channel < 2; channel++) begin
        pin_stuck[channel] <= stuck_frames[channel].exists(frame);
        pin_level[channel] <= stuck_frames[channel].exists(
            frame
        ) && stuck_frames[channel][frame] != 0;
      end
      u_adc0.tdo_ns = late_frames[0].exists(frame) ? late_frames[0][frame] : TDO_NS;
      u_adc1.tdo_ns = late_frames[1].exists(frame) ? late_frames[1][frame] : TDO_NS;
      for (int channel = 0; channel < 2; channel++) begin
        if (late_frames[channel].exists(frame) && late_frames[channel][frame] > SCLK_NS)
          slow_frames_asked++;
      end
    end
  end

  // ---- event counts over the run, compared with the model's tally ---------------------------
  int trig_total = 0;
  int done_total = 0;
  int result_total = 0;
  int err_total[2] = '{0, 0};
  int refused_total = 0;
  int soft_reset_total = 0;
  int abort_total = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.meas_done) done_total++;
      if (dut.u_peak.done) result_total++;
      if (dut.soft_reset) soft_reset_total++;
      if (dut.meas_abort) abort_total++;
      if (dut.u_trig.m_valid) begin
        if (dut.tag_err[0]) err_total[0]++;
        if (dut.tag_err[1]) err_total[1]++;
      end
      if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr) refused_total++;
    end
  end

  // ---- output timing: sclk, start lines, trig_out, values during reset ----------------------
  int     trig_seen_count = 0;
  int     trig_seen_sample = -1;
  longint last_start_cycle = -1;
  bit     start_across_reset = 1'b0;
  int     period_min = 0;
  int     period_max = 0;
  int     period_count = 0;
  int     start_count = 0;
  int     starts_after_reset = 0;
  bit     prev_start = 1'b0;

  always @(posedge clk) begin
    if (reset_seen) begin
      if (!prev_rst_n) begin
        if (m_adc_sclk || m_adc0_start || m_adc1_start || trig_out || irq)
          fail("an ADC output, trig_out or irq is not 0 during reset");
      end else begin
        int phase;
        phase = prev_edge % SAMPLE_DIV;
        if (m_adc_sclk !== ((phase % 4) >= 2))
          fail($sformatf("sclk %b after an edge of phase %0d", m_adc_sclk, phase));
        if (m_adc0_start !== (phase < 4) || m_adc1_start !== (phase < 4))
          fail($sformatf(
               "start lines %b%b after an edge of phase %0d", m_adc1_start, m_adc0_start, phase));
        if (trig_out === 1'b1) begin
          trig_seen_count++;
          trig_total++;
          trig_seen_sample = prev_edge / SAMPLE_DIV;
          if (phase != TAG_PHASE) fail($sformatf("trig_out after an edge of phase %0d", phase));
        end else if (trig_out !== 1'b0) fail("trig_out unknown");
      end
    end
    // Start-pulse period, from rising edge to rising edge of the start line.
    if (!rst_n) start_across_reset <= 1'b1;
    prev_start <= m_adc0_start;
    if (reset_seen && m_adc0_start && !prev_start) begin
      start_count++;
      if (last_start_cycle >= 0 && !start_across_reset) begin
        int period;
        period = int'(abs_cycle - last_start_cycle);
        if (period_count == 0 || period < period_min) period_min = period;
        if (period_count == 0 || period > period_max) period_max = period;
        period_count++;
        if (period != SAMPLE_DIV) fail($sformatf("start period %0d clocks", period));
      end
      // After a hard reset the first start rises on edge 0, the first edge out of reset.
      if (start_across_reset) begin
        if (prev_edge == 0) starts_after_reset++;
        else fail($sformatf("first start after reset follows edge %0d, not edge 0", prev_edge));
      end
      last_start_cycle   <= abs_cycle;
      start_across_reset <= 1'b0;
    end
  end

  // ---- correlator sweeps: latency from the tagged strobe, 293 consecutive write-backs ------
  longint strobe_cycle = -1;
  longint last_wr_cycle = 0;
  int     sweep_pos = 0;
  int     sweep_count = 0;
  int     sweeps_total = 0;
  int     latency_min = 0;
  int     latency_max = 0;
  bit     stray_wr = 1'b0;  // the last clock had a write-back outside a measurement

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_pos <= 0;
      strobe_cycle <= -1;
    end else begin
      bit stray_now;
      if (dut.u_trig.m_valid) strobe_cycle <= abs_cycle;
      // A window runs only inside a measurement: accumulator write-backs come in ACQUIRE,
      // or on the clock of the ABORT or soft-reset pulse that stops the window, never after.
      stray_now = dut.u_corr.acc_wr_valid && dut.meas_state != `LD_STATE_ACQUIRE &&
          !(dut.u_corr.abort || dut.u_corr.soft_reset);
      if (stray_now && !stray_wr)
        fail($sformatf(
             "accumulator write-backs from lag index %0d in state %0d",
             dut.u_corr.acc_wr_index,
             dut.meas_state
             ));
      stray_wr <= stray_now;
      if (dut.u_corr.abort || dut.u_corr.soft_reset) begin
        // A stopped window: the sweep in progress ends here, the next starts at lag 0.
        sweep_pos <= 0;
      end else if (dut.u_corr.acc_wr_valid) begin
        if (dut.u_corr.acc_wr_index == 9'd0) begin
          int latency;
          latency = int'(abs_cycle - strobe_cycle);
          if (sweep_pos != 0) fail($sformatf("sweep restarted after %0d write-backs", sweep_pos));
          if (strobe_cycle < 0 || latency >= LATENCY_TARGET)
            fail($sformatf("sweep latency %0d clocks, target under %0d", latency, LATENCY_TARGET));
          if (sweeps_total == 0 || latency < latency_min) latency_min = latency;
          if (sweeps_total == 0 || latency > latency_max) latency_max = latency;
          sweep_pos <= 1;
        end else if (int'(dut.u_corr.acc_wr_index) != sweep_pos ||
                     abs_cycle != last_wr_cycle + 1) begin
          fail($sformatf(
               "write-back of lag index %0d out of order (expected %0d)",
               dut.u_corr.acc_wr_index,
               sweep_pos
               ));
          sweep_pos <= 0;
        end else if (sweep_pos == NUM_LAGS - 1) begin
          sweep_pos <= 0;
          sweep_count++;
          sweeps_total++;
        end else begin
          sweep_pos <= sweep_pos + 1;
        end
        last_wr_cycle <= abs_cycle;
      end else if (sweep_pos != 0) begin
        fail($sformatf("sweep broken after %0d consecutive write-backs", sweep_pos));
        sweep_pos <= 0;
      end
    end
  end

  // ---- APB monitor: response rules of the register map ----------------------------------------
  int apb_waits = 0;

  always @(posedge clk) begin
    // A reset that meets a readback ends its wait states with the transfer.
    if (!rst_n) apb_waits <= 0;
    if (reset_seen && prev_rst_n && rst_n) begin
      if (s_apb_psel && s_apb_penable) begin
        bit readback;
        readback = !s_apb_pwrite &&
            (s_apb_paddr == `LD_REG_BUF_DATA || s_apb_paddr == `LD_REG_CORR_DATA);
        if (!s_apb_pready) begin
          apb_waits <= apb_waits + 1;
          if (!readback) fail($sformatf("wait state on an access to %03h", s_apb_paddr));
        end else begin
          apb_waits <= 0;
          if (s_apb_pslverr && apb_waits != 0)
            fail($sformatf("refused access to %03h after %0d wait states", s_apb_paddr, apb_waits));
          if (!s_apb_pslverr && readback && (apb_waits < 1 || apb_waits > `LD_READ_WAIT_MAX))
            fail($sformatf("readback of %03h with %0d wait states", s_apb_paddr, apb_waits));
          if ((s_apb_pwrite || s_apb_pslverr) && s_apb_prdata != 32'd0)
            fail($sformatf("PRDATA %08h on a write or an error", s_apb_prdata));
        end
      end else begin
        if (s_apb_pslverr) fail("PSLVERR outside an access phase");
        if (!s_apb_pready) fail("PREADY low outside an access phase");
      end
    end
  end

  // ---- bench thread tasks: everything runs 1 ns after a rising edge ------------------------
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // From 1 ns after an edge to 1 ns after the edge `count` clocks later.
  task automatic wait_clocks(input int count);
    if (count > 0) #(CLOCK_NS * count);
  endtask

  // Wait for the edge of phase `phase` in sample period n (n counted from the hard reset).
  task automatic wait_edge(input int n, input int phase);
    int target;
    target = n * SAMPLE_DIV + phase;
    if (seg_edges - 1 > target)
      fail($sformatf("plan late: sample %0d phase %0d already passed", n, phase));
    // The clock runs free: one timed wait instead of a wake-up on every edge.
    if (seg_edges - 1 < target) wait_clocks(target - (seg_edges - 1));
    if (seg_edges - 1 != target) fail($sformatf("bench timebase off at sample %0d", n));
  endtask

  // One APB transfer; the setup phase starts now. With chain set, the bus is left selected
  // so the next transfer follows back to back.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                              input bit chain = 1'b0);
    int waits;
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = write ? wdata : $urandom;
    s_apb_pstrb = write ? strb : 4'b0000;
    s_apb_pprot = 3'($urandom);
    tick();
    s_apb_penable = 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (s_apb_pready === 1'b1) break;
      waits++;
      if (waits > 2 * `LD_READ_WAIT_MAX) begin
        fail($sformatf("access to %03h never completes", addr));
        break;
      end
    end
    rdata = s_apb_prdata;
    err   = s_apb_pslverr;
    tick();
    if (!chain) begin
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwdata = $urandom;
      s_apb_paddr = 12'($urandom);
    end
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0, input string what = "");
    logic [31:0] rdata;
    bit err;
    apb_transfer(1'b1, addr, data, 4'hF, rdata, err);
    if (err !== expect_err)
      fail($sformatf(
           "write %08h to %03h %s: PSLVERR %b, expected %b", data, addr, what, err, expect_err));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_transfer(1'b0, addr, 32'd0, 4'h0, data, err);
    if (err) fail($sformatf("read of %03h refused", addr));
  endtask

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] expected, input string what,
                           input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("%s: read %08h, expected %08h (mask %08h)", what, data, expected, mask));
  endtask

  // STATUS read back to back `count` times, from before a result's publish to after it: each
  // word is the model's STATUS before the publish or the one after it, in that order, so no
  // word but those before shows RESULT_VALID with an earlier result's OUT_OF_RANGE, and a
  // measurement that ends on the publish shows its end and the new result in one word; a
  // RESULT_LAG read back to back with the first word after the publish returns the new lag.
  task automatic status_poll(input int count, input logic [31:0] status_before,
                             input logic [31:0] status_after, input logic [31:0] lag);
    logic [31:0] word;
    logic [31:0] got_lag;
    bit err;
    int first_after;
    first_after = -1;
    for (int i = 0; i < count; i++) begin
      apb_transfer(1'b0, `LD_REG_STATUS, 32'd0, 4'h0, word, err, 1'b1);
      if (err) fail($sformatf("STATUS poll %0d refused", i));
      if (word !== status_before && word[`LD_STATUS_RESULT_VALID] &&
          word[`LD_STATUS_OUT_OF_RANGE] !== status_after[`LD_STATUS_OUT_OF_RANGE])
        fail($sformatf(
             "STATUS poll %0d: %08h shows RESULT_VALID with OUT_OF_RANGE %b, the new result's is %b",
             i,
             word,
             word[`LD_STATUS_OUT_OF_RANGE],
             status_after[`LD_STATUS_OUT_OF_RANGE]
             ));
      if (word === status_after && first_after < 0) begin
        first_after = i;
        apb_transfer(1'b0, `LD_REG_RESULT_LAG, 32'd0, 4'h0, got_lag, err, 1'b1);
        if (err || got_lag !== lag)
          fail($sformatf(
               "RESULT_LAG back to back with the first STATUS of the new result: %08h (PSLVERR %b), expected %08h",
               got_lag,
               err,
               lag
               ));
      end else if (word !== status_after && (word !== status_before || first_after >= 0)) begin
        fail($sformatf(
             "STATUS poll %0d: %08h, expected %08h before the publish or %08h after it",
             i,
             word,
             status_before,
             status_after
             ));
      end
    end
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwdata = $urandom;
    s_apb_paddr = 12'($urandom);
    if (first_after <= 0)
      fail($sformatf(
           "STATUS poll: the publish is not inside the %0d reads (first read after it: %0d)",
           count,
           first_after
           ));
    $display("STATUS poll of %0d reads: the new result from read %0d on, STATUS %08h then %08h",
             count, first_after, status_before, status_after);
  endtask

  // ---- waveform ---------------------------------------------------------------------------------
  logic [23:0] wave_mem[WAVE_MAX];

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

  int hard_resets = 0;
  bit tally_checked = 1'b0;
  int first_reset_clocks = 0;  // 0: the first reset lasts reset_pre_edges + 20 edges
  int reset_pre_edges = 3;  // edges of the first reset before the plan starts
  bit reset_check = 1'b0;  // pins and registers checked against their reset values
  int reset_checks = 0;
  int reset_low_asked = 0;  // edges of rst_n low that the plan asked for
  bit reset_in_access = 1'b0;  // an APB transfer is on the bus at the first reset edge

  task automatic hard_reset(input int low_clocks, input int offset, input int length);
    hard_resets++;
    reset_low_asked = low_clocks + (hard_resets == 1 ? reset_pre_edges : 0);
    rst_n = 1'b0;
    if (reset_in_access && low_clocks > 0) begin
      // PRESETn resets the master too: the transfer ends at the first reset edge.
      wait_clocks(1);
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b0;
      reset_in_access = 1'b0;
      wait_clocks(low_clocks - 1);
    end else begin
      wait_clocks(low_clocks);
    end
    // The next edge is edge 0: the converters' frame count starts with its start pulse.
    rst_n = 1'b1;
    load_segment(offset, length);
    for (int channel = 0; channel < 2; channel++) begin
      stuck_frames[channel].delete();
      late_frames[channel].delete();
    end
    if (reset_check) check_reset_values();
  endtask

  // An APB transfer on the bus at a hard reset: the reset's first edge, the one after the edge
  // of phase `phase` in period n, comes `clocks` edges after the setup phase, so it meets the
  // first access-phase edge (clocks 1) or a later one: a readback's wait state, or the clock
  // after a transfer that completed.
  task automatic start_access_before_reset(input int n, input int phase, input string spec);
    logic [31:0] write, addr, wdata, clocks;
    bit completed;
    string kind, note;
    if ($sscanf(
            spec, "%h:%h:%h:%h", write, addr, wdata, clocks
        ) != 4 || clocks < 1 || clocks > 1 + `LD_READ_WAIT_MAX) begin
      fail($sformatf("reset access '%s': expected write:address:data:clocks", spec));
      wait_edge(n, phase);
      return;
    end
    wait_edge(n, phase - int'(clocks));
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write[0];
    s_apb_paddr = addr[11:0];
    s_apb_pwdata = wdata;
    s_apb_pstrb = write[0] ? 4'hF : 4'h0;
    tick();
    s_apb_penable = 1'b1;
    completed = 1'b0;
    for (int edge_index = 1; edge_index < int'(clocks); edge_index++) begin
      @(negedge clk);
      if (s_apb_pready === 1'b1) completed = 1'b1;
      tick();
      if (completed) begin
        s_apb_psel = 1'b0;
        s_apb_penable = 1'b0;
      end
    end
    reset_in_access = !completed;
    if (seg_edges - 1 != n * SAMPLE_DIV + phase)
      fail($sformatf("reset access: edge %0d, not sample %0d phase %0d", seg_edges - 1, n, phase));
    kind = "read";
    if (write[0]) kind = "write";
    note = "";
    if (completed) note = ", completed on an earlier edge";
    $display("hard reset %0d (reset_access%0d): on access phase edge %0d of a %s of %03h%s",
             hard_resets + 1, hard_resets, clocks, kind, addr[11:0], note);
  endtask

  // ---- reset values: the register map's reset column, the pins in reset ----------------------
  // Every mapped offset is read in period 0 of the new timebase, before sample 0 is tagged
  // (phase 72), so that each register still holds what the reset left, SAMPLE_COUNT and LIVE
  // included; BUF_DATA and CORR_DATA are refused, with no complete record and no valid result.
  localparam int RESET_READS = `LD_REG_CORR_DATA / 4 + 1;
  localparam int RESET_READ_LAST_EDGE = 60;

  function automatic logic [31:0] reset_value(input logic [11:0] addr);
    case (addr)
      `LD_REG_ID: return 32'h4C44_0100;
      `LD_REG_CTRL: return 32'h0000_0300;
      `LD_REG_THRESH: return 32'h0004_0820;
      `LD_REG_PRETRIG: return 32'h0000_0100;
      `LD_REG_WINDOW: return 32'h0000_0400;
      default: return 32'h0;
    endcase
  endfunction

  task automatic check_reset_values();
    logic [31:0] rdata;
    bit err;
    int bad;
    string verdict;
    bad = fail_count;
    // The outputs in the cycle after the last reset edge.
    if (s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0)
      fail($sformatf("after reset: PREADY %b PSLVERR %b", s_apb_pready, s_apb_pslverr));
    if (irq !== 1'b0 || trig_out !== 1'b0 || m_adc_sclk !== 1'b0 || m_adc0_start !== 1'b0 ||
        m_adc1_start !== 1'b0)
      fail($sformatf(
           "after reset: irq %b trig_out %b sclk %b start %b%b",
           irq,
           trig_out,
           m_adc_sclk,
           m_adc1_start,
           m_adc0_start
           ));
    for (int i = 0; i < RESET_READS; i++) begin
      logic [11:0] addr;
      bit refused;
      addr = 12'(4 * i);
      refused = addr == `LD_REG_BUF_DATA || addr == `LD_REG_CORR_DATA;
      apb_transfer(1'b0, addr, 32'd0, 4'h0, rdata, err);
      if (err !== refused || rdata !== reset_value(addr))
        fail($sformatf(
             "after reset: read %03h gives %08h PSLVERR %b, reset value %08h PSLVERR %b",
             addr,
             rdata,
             err,
             reset_value(
                 addr
             ),
             refused
             ));
      if (irq !== 1'b0 || trig_out !== 1'b0)
        fail($sformatf("after reset: irq %b trig_out %b", irq, trig_out));
    end
    if (seg_edges - 1 > RESET_READ_LAST_EDGE)
      fail($sformatf(
           "reset values read up to edge %0d, after edge %0d", seg_edges - 1, RESET_READ_LAST_EDGE
           ));
    if (reset_low_last != reset_low_asked)
      fail($sformatf(
           "reset %0d: rst_n low at %0d edges, the plan asked for %0d",
           hard_resets,
           reset_low_last,
           reset_low_asked
           ));
    reset_checks++;
    verdict = "at their reset values";
    if (fail_count != bad) verdict = "NOT at their reset values";
    $display("hard reset %0d: rst_n low at %0d edges; pins and %0d registers after it %s",
             hard_resets, reset_low_last, RESET_READS, verdict);
  endtask

  // The converters' access times as delivered: the largest, and the frames later than one sclk
  // period, which must be the ones the plan asked for.
  function automatic void check_access_times();
    int unsigned long_frames;
    realtime longest;
    long_frames = u_adc0.long_access_frames + u_adc1.long_access_frames;
    longest = u_adc0.max_access_time > u_adc1.max_access_time ? u_adc0.max_access_time
        : u_adc1.max_access_time;
    $display(
        "MEASURE %s converter access time up to %0.1f ns; %0d frames later than one sclk period (%0d ns) delivered, %0d asked by the plan",
        test_name, longest, long_frames, SCLK_NS, slow_frames_asked);
    if (long_frames != slow_frames_asked)
      fail($sformatf(
           "%0d frames delivered later than one sclk period, the plan asked for %0d",
           long_frames,
           slow_frames_asked
           ));
  endfunction

  // ---- plan reader ------------------------------------------------------------------------------
  int fd;

  function automatic logic [31:0] next_hex();
    logic [31:0] value;
    if ($fscanf(fd, "%h", value) != 1) begin
      fail("expected-value file ends early");
      return 0;
    end
    return value;
  endfunction

  // ---- measurement check -------------------------------------------------------------------------
  bit          stats_mode = 1'b0;
  logic [31:0] ctrl_mode = `LD_CTRL_RESET;
  int          stats_cases = 0;
  int          stats_model_hits = 0;
  int          stats_delay_hits = 0;
  int          stats_delay_model = 0;
  int          corr_mismatch_cases = 0;
  int          sweep_count_at_arm = 0;

  task automatic arm_now(input int exp_count, input logic [31:0] exp_status, input bit b2b,
                         input logic [11:0] b2b_addr, input logic [31:0] b2b_data,
                         input bit b2b_err);
    logic [31:0] rdata;
    bit err;
    trig_seen_count = 0;
    trig_seen_sample = -1;
    sweep_count = 0;
    apb_transfer(1'b1, `LD_REG_CTRL, ctrl_mode | (32'd1 << `LD_CTRL_ARM), 4'hF, rdata, err, b2b);
    if (err) fail("ARM write refused");
    if (b2b) begin
      apb_transfer(1'b1, b2b_addr, b2b_data, 4'hF, rdata, err);
      if (err !== b2b_err)
        fail($sformatf(
             "write to %03h back to back with ARM: PSLVERR %b, expected %b", b2b_addr, err, b2b_err
             ));
    end
    reg_check(`LD_REG_SAMPLE_COUNT, exp_count, "SAMPLE_COUNT at ARM");
    // STATE may already have moved from ARMED to WAIT_TRIG: the rest is exact.
    reg_check(`LD_REG_STATUS, exp_status, "STATUS after ARM", ~STATE_BITS);
  endtask

  task automatic wait_measurement_end(input int case_id);
    logic [31:0] status;
    longint deadline;
    deadline = abs_cycle + longint'(3 * BUF_DEPTH) * SAMPLE_DIV;
    fork
      wait (irq === 1'b1);
      wait_clocks(3 * BUF_DEPTH * SAMPLE_DIV);
    join_any
    disable fork;
    tick();
    if (irq !== 1'b1) fail($sformatf("case %0d: no interrupt", case_id));
    forever begin
      reg_read(`LD_REG_STATUS, status);
      if (status[`LD_STATUS_ARMED] == 1'b0) break;
      if (abs_cycle >= deadline) begin
        fail($sformatf("case %0d: measurement does not end, STATUS %08h", case_id, status));
        break;
      end
      wait_clocks(POLL_CLOCKS);
    end
  endtask

  task automatic measure_case();
    int case_id, gen_delay, dump, exp_a0, exp_trig, exp_window;
    logic [31:0] exp_first, exp_lag, exp_value, exp_prev, exp_next, exp_oor;
    logic [31:0] exp_status, exp_irq_status, exp_irq;
    logic [31:0] exp_corr[ NUM_LAGS];
    logic [31:0] exp_rec [BUF_DEPTH];
    logic [31:0] got_lag, got_value, got_prev, got_next, got_status, data;
    logic [8*8-1:0] word;
    int corr_bad, rec_bad, dump_fd;
    bit peak_ok;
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
    foreach (exp_corr[i]) exp_corr[i] = next_hex();
    void'($fscanf(fd, "%s", word));
    if (word != "rec") fail("expected-value file: no rec line");
    foreach (exp_rec[i]) exp_rec[i] = next_hex();

    wait_measurement_end(case_id);
    // Status and results.
    reg_read(`LD_REG_STATUS, got_status);
    reg_read(`LD_REG_RESULT_LAG, got_lag);
    reg_read(`LD_REG_PEAK_VALUE, got_value);
    reg_read(`LD_REG_PEAK_PREV, got_prev);
    reg_read(`LD_REG_PEAK_NEXT, got_next);
    peak_ok = got_lag == exp_lag && got_value == exp_value && got_prev == exp_prev &&
        got_next == exp_next && got_status[`LD_STATUS_OUT_OF_RANGE] == exp_oor[0];
    if (stats_mode) begin
      stats_cases++;
      if (got_lag == exp_lag) stats_model_hits++;
      if (int'($signed(got_lag)) == gen_delay) stats_delay_hits++;
      if (int'($signed(exp_lag)) == gen_delay) stats_delay_model++;
      if (got_lag != exp_lag || int'($signed(exp_lag)) != gen_delay)
        $display(
            "MISS case %0d: generated delay %0d, model lag %0d, reported lag %0d",
            case_id,
            gen_delay,
            int'($signed(
                exp_lag
            )),
            int'($signed(
                got_lag
            ))
        );
      if (got_lag == exp_lag && !peak_ok)
        fail($sformatf(
             "case %0d: lag %0d right but value/prev/next/OOR %0d %0d %0d %b, expected %0d %0d %0d %b",
             case_id,
             int'($signed(
                 got_lag
             )),
             int'($signed(
                 got_value
             )),
             int'($signed(
                 got_prev
             )),
             int'($signed(
                 got_next
             )),
             got_status[`LD_STATUS_OUT_OF_RANGE],
             int'($signed(
                 exp_value
             )),
             int'($signed(
                 exp_prev
             )),
             int'($signed(
                 exp_next
             )),
             exp_oor[0]
             ));
      if ((got_status & ~(32'd1 << `LD_STATUS_OUT_OF_RANGE)) !==
          (exp_status & ~(32'd1 << `LD_STATUS_OUT_OF_RANGE)))
        fail($sformatf("case %0d: STATUS %08h, expected %08h", case_id, got_status, exp_status));
    end else begin
      if (!peak_ok)
        fail($sformatf(
             "case %0d: lag/value/prev/next %0d %0d %0d %0d, expected %0d %0d %0d %0d",
             case_id,
             int'($signed(
                 got_lag
             )),
             int'($signed(
                 got_value
             )),
             int'($signed(
                 got_prev
             )),
             int'($signed(
                 got_next
             )),
             int'($signed(
                 exp_lag
             )),
             int'($signed(
                 exp_value
             )),
             int'($signed(
                 exp_prev
             )),
             int'($signed(
                 exp_next
             ))
             ));
      if (got_status !== exp_status)
        fail($sformatf("case %0d: STATUS %08h, expected %08h", case_id, got_status, exp_status));
    end
    reg_check(`LD_REG_TRIG_TIME, exp_trig, $sformatf("case %0d: TRIG_TIME", case_id));
    if (trig_seen_count != 1 || trig_seen_sample != exp_trig)
      fail($sformatf(
           "case %0d: trig_out %0d times, last on sample %0d, expected once on %0d",
           case_id,
           trig_seen_count,
           trig_seen_sample,
           exp_trig
           ));
    if (sweep_count != exp_window)
      fail($sformatf(
           "case %0d: %0d complete sweeps, expected WINDOW = %0d", case_id, sweep_count, exp_window
           ));
    // Interrupts: causes seen, level, clear.
    reg_check(`LD_REG_IRQ_STATUS, exp_irq_status, $sformatf("case %0d: IRQ_STATUS", case_id));
    if (irq !== exp_irq[0])
      fail($sformatf("case %0d: irq %b, expected %b", case_id, irq, exp_irq[0]));
    reg_write(`LD_REG_IRQ_STATUS, 32'hF);
    reg_write(`LD_REG_STATUS, STICKY_BITS);
    reg_check(`LD_REG_IRQ_STATUS, 32'd0, $sformatf("case %0d: IRQ_STATUS after clear", case_id));
    reg_check(`LD_REG_STATUS, exp_status & ~STICKY_BITS, $sformatf(
              "case %0d: STATUS after clear", case_id),
              stats_mode ? ~(32'd1 << `LD_STATUS_OUT_OF_RANGE) : 32'hFFFF_FFFF);
    tick();
    if (irq !== 1'b0) fail($sformatf("case %0d: irq still high after clear", case_id));
    // All 293 correlation values.
    corr_bad = 0;
    reg_write(`LD_REG_CORR_INDEX, 32'd0);
    for (int kk = 0; kk < NUM_LAGS; kk++) begin
      reg_read(`LD_REG_CORR_DATA, data);
      if (data !== exp_corr[kk]) begin
        corr_bad++;
        fail($sformatf(
             "case %0d: R[%0d] = %0d, expected %0d",
             case_id,
             kk - `LD_MAX_LAG,
             int'($signed(
                 data
             )),
             int'($signed(
                 exp_corr[kk]
             ))
             ));
      end
    end
    reg_check(`LD_REG_CORR_INDEX, 32'd0, $sformatf("case %0d: CORR_INDEX after 293 reads", case_id
              ));
    if (corr_bad != 0) corr_mismatch_cases++;
    // The whole record.
    rec_bad = 0;
    dump_fd = 0;
    if (dump != 0) dump_fd = $fopen($sformatf("record_%0d.hex", case_id), "w");
    reg_write(`LD_REG_BUF_INDEX, 32'd0);
    for (int i = 0; i < BUF_DEPTH; i++) begin
      reg_read(`LD_REG_BUF_DATA, data);
      if (dump_fd != 0) $fdisplay(dump_fd, "%04h", data[15:0]);
      if (data !== exp_rec[i]) begin
        rec_bad++;
        if (rec_bad <= 8)
          fail($sformatf("case %0d: record[%0d] = %04h, expected %04h", case_id, i, data, exp_rec[i]
               ));
      end
    end
    if (dump_fd != 0) $fclose(dump_fd);
    if (rec_bad > 8) fail($sformatf("case %0d: %0d record words wrong", case_id, rec_bad));
    reg_check(`LD_REG_BUF_INDEX, 32'd0, $sformatf("case %0d: BUF_INDEX after 2048 reads", case_id));
    $display("case %0d: a0 %0d T %0d lag %0d (model %0d, generated %0d), %0d sweeps", case_id,
             exp_a0, exp_trig, int'($signed(got_lag)), int'($signed(exp_lag)), gen_delay,
             sweep_count);
  endtask

  // ---- the plan ------------------------------------------------------------------------------------
  initial begin
    string plan_file, wave_file, access_spec;
    logic [8*12-1:0] op;
    int n, phase, low, offset, length, channel;
    logic [31:0] a, b, c, d, e, f, g, rdata;
    bit err, finished;
    if (!$value$plusargs("plan=%s", plan_file)) plan_file = "expected.txt";
    if (!$value$plusargs("wave=%s", wave_file)) wave_file = "wave.hex";
    void'($value$plusargs("test=%s", test_name));
    // The first reset out of the random initial state: rst_n low at this many edges.
    if ($value$plusargs("first_reset_clocks=%d", first_reset_clocks) && first_reset_clocks > 0)
      reset_pre_edges = 1;
    reset_check = $test$plusargs("reset_check");
    u_adc0.sclk_period_ns = SCLK_NS;
    u_adc1.sclk_period_ns = SCLK_NS;
    $readmemh(wave_file, wave_mem);
    fd = $fopen(plan_file, "r");
    if (fd == 0) begin
      $display("FAIL cannot open the expected-value file %s", plan_file);
      $finish;
    end
    finished = 1'b0;
    repeat (reset_pre_edges) tick();
    while (!finished && $fscanf(
        fd, "%s", op
    ) == 1) begin
      case (op)
        "limit": limit_cycles = longint'(next_hex());
        "mode": stats_mode = next_hex() != 0;
        "segment": begin
          offset = next_hex();
          length = next_hex();
          hard_reset(hard_resets == 0 && first_reset_clocks > 0 ? first_reset_clocks - 1 : 20,
                     offset, length);
        end
        "hardreset": begin
          n = next_hex();
          phase = next_hex();
          low = next_hex();
          offset = next_hex();
          length = next_hex();
          if ($value$plusargs($sformatf("reset_access%0d=%%s", hard_resets), access_spec))
            start_access_before_reset(n, phase, access_spec);
          else wait_edge(n, phase);
          hard_reset(low, offset, length);
        end
        "badlead": begin
          channel = next_hex();
          n = next_hex();
          a = next_hex();
          if (channel == 0) u_adc0.force_lead(n, a[15:0]);
          else u_adc1.force_lead(n, a[15:0]);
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
          ctrl_mode = e & 32'h0000_0310;
          reg_write(`LD_REG_THRESH, a, 1'b0, "THRESH");
          reg_write(`LD_REG_HOLDOFF, b, 1'b0, "HOLDOFF");
          reg_write(`LD_REG_PRETRIG, c, 1'b0, "PRETRIG");
          reg_write(`LD_REG_WINDOW, d, 1'b0, "WINDOW");
          reg_write(`LD_REG_CTRL, ctrl_mode, 1'b0, "CTRL");
          reg_write(`LD_REG_IRQ_ENABLE, f, 1'b0, "IRQ_ENABLE");
          reg_check(`LD_REG_THRESH, a, "THRESH readback");
          reg_check(`LD_REG_HOLDOFF, b, "HOLDOFF readback");
          reg_check(`LD_REG_PRETRIG, c, "PRETRIG readback");
          reg_check(`LD_REG_WINDOW, d, "WINDOW readback");
          reg_check(`LD_REG_CTRL, ctrl_mode, "CTRL readback");
          reg_check(`LD_REG_IRQ_ENABLE, f, "IRQ_ENABLE readback");
        end
        "arm": begin
          n = next_hex();
          phase = next_hex();
          a = next_hex();
          b = next_hex();
          wait_edge(n, phase);
          arm_now(a, b, 1'b0, 12'h0, 32'h0, 1'b0);
        end
        "armb2b": begin
          n = next_hex();
          phase = next_hex();
          c = next_hex();
          d = next_hex();
          e = next_hex();
          a = next_hex();
          b = next_hex();
          wait_edge(n, phase);
          arm_now(a, b, 1'b1, c[11:0], d, e[0]);
        end
        "swtrig": reg_write(`LD_REG_CTRL, ctrl_mode | (32'd1 << `LD_CTRL_SW_TRIG), 1'b0, "SW_TRIG");
        "softreset": begin
          n = next_hex();
          phase = next_hex();
          wait_edge(n, phase);
          reg_write(`LD_REG_CTRL, ctrl_mode | (32'd1 << `LD_CTRL_SOFT_RESET), 1'b0, "SOFT_RESET");
        end
        "abort": begin
          // The write completes on the edge of the given phase: setup phase on the edge
          // before, access phase with PREADY on that edge.
          n = next_hex();
          phase = next_hex();
          wait_edge(n, phase - 2);
          reg_write(`LD_REG_CTRL, ctrl_mode | (32'd1 << `LD_CTRL_ABORT), 1'b0, "ABORT");
          if (seg_edges - 1 != n * SAMPLE_DIV + phase)
            fail($sformatf(
                 "ABORT write completed at edge %0d, not at sample %0d phase %0d",
                 seg_edges - 1,
                 n,
                 phase
                 ));
        end
        "softresetat": begin
          // The write completes on the edge of the given phase, as for "abort".
          n = next_hex();
          phase = next_hex();
          wait_edge(n, phase - 2);
          reg_write(`LD_REG_CTRL, ctrl_mode | (32'd1 << `LD_CTRL_SOFT_RESET), 1'b0, "SOFT_RESET");
          if (seg_edges - 1 != n * SAMPLE_DIV + phase)
            fail($sformatf(
                 "SOFT_RESET write completed at edge %0d, not at sample %0d phase %0d",
                 seg_edges - 1,
                 n,
                 phase
                 ));
        end
        "live": begin
          n = next_hex();
          a = next_hex();
          wait_edge(n, REG_PHASE);
          reg_check(`LD_REG_LIVE, a, $sformatf("LIVE after sample %0d", n));
        end
        "at": begin
          n = next_hex();
          wait_edge(n, REG_PHASE);
        end
        "apb": begin
          a = next_hex();
          b = next_hex();
          c = next_hex();
          d = next_hex();
          e = next_hex();
          f = next_hex();
          apb_transfer(a[0], b[11:0], c, d[3:0], rdata, err);
          // The mode fields a CTRL write leaves are kept for the command writes that follow.
          if (a[0] && b[11:0] == `LD_REG_CTRL && !err)
            for (int lane = 0; lane < 4; lane++)
            if (d[lane]) ctrl_mode[8*lane+:8] = c[8*lane+:8] & CTRL_MODE_BITS[8*lane+:8];
          if (err !== e[0])
            fail($sformatf(
                 "%s %03h data %08h strobes %h: PSLVERR %b, expected %b",
                 a[0] ? "write" : "read",
                 b[11:0],
                 c,
                 d[3:0],
                 err,
                 e[0]
                 ));
          else if (!a[0] && rdata !== f)
            fail($sformatf("read %03h: %08h, expected %08h", b[11:0], rdata, f));
        end
        "stuck", "late": begin
          channel = next_hex();
          n = next_hex();
          a = next_hex();
          b = next_hex();
          for (int frame = n; frame < n + int'(a); frame++) begin
            if (op == "stuck") stuck_frames[channel][frame] = int'(b);
            else late_frames[channel][frame] = int'(b);
          end
        end
        "cmd": begin
          // A command write at an edge with nothing after it: the bus stays idle.
          n = next_hex();
          phase = next_hex();
          a = next_hex();
          wait_edge(n, phase);
          if (a[`LD_CTRL_ARM]) begin
            trig_seen_count = 0;
            trig_seen_sample = -1;
            sweep_count = 0;
          end
          reg_write(`LD_REG_CTRL, ctrl_mode | a, 1'b0, "command");
        end
        "statuspoll", "endpoll": begin
          n = next_hex();
          phase = next_hex();
          a = next_hex();
          b = next_hex();
          c = next_hex();
          d = next_hex();
          wait_edge(n, phase);
          status_poll(int'(a), b, c, d);
        end
        "b2b": begin
          // A command write at an edge and any access back to back with it.
          n = next_hex();
          phase = next_hex();
          a = next_hex();
          b = next_hex();
          c = next_hex();
          d = next_hex();
          e = next_hex();
          f = next_hex();
          g = next_hex();
          wait_edge(n, phase);
          if (a[`LD_CTRL_ARM]) begin
            trig_seen_count = 0;
            trig_seen_sample = -1;
            sweep_count = 0;
          end
          apb_transfer(1'b1, `LD_REG_CTRL, ctrl_mode | a, 4'hF, rdata, err, 1'b1);
          if (err) fail("command write refused");
          apb_transfer(b[0], c[11:0], d, e[3:0], rdata, err);
          if (err !== f[0])
            fail($sformatf(
                 "%s %03h back to back with command %h: PSLVERR %b, expected %b",
                 b[0] ? "write" : "read",
                 c[11:0],
                 a,
                 err,
                 f[0]
                 ));
          else if (!b[0] && rdata !== g)
            fail($sformatf(
                 "read %03h back to back with command %h: %08h, expected %08h", c[11:0], a, rdata, g
                 ));
          a = next_hex();
          b = next_hex();
          reg_check(`LD_REG_SAMPLE_COUNT, a, "SAMPLE_COUNT after the command");
          reg_check(`LD_REG_STATUS, b, "STATUS after the command", ~STATE_BITS);
        end
        "irqpin": begin
          a = next_hex();
          if (irq !== a[0]) fail($sformatf("irq %b, expected %b", irq, a[0]));
        end
        "tally": begin
          a = next_hex();
          b = next_hex();
          c = next_hex();
          d = next_hex();
          e = next_hex();
          if (trig_total != int'(a) || done_total != int'(b) || result_total != int'(c) ||
              err_total[0] != int'(d) || err_total[1] != int'(e))
            fail($sformatf(
                 "triggers %0d, measurements ended %0d, results %0d, bad frames %0d/%0d; expected %0d %0d %0d %0d/%0d",
                 trig_total,
                 done_total,
                 result_total,
                 err_total[0],
                 err_total[1],
                 a,
                 b,
                 c,
                 d,
                 e
                 ));
          tally_checked = 1'b1;
        end
        "measure": measure_case();
        "end": finished = 1'b1;
        default: begin
          fail($sformatf("unknown operation '%0s' in the expected-value file", op));
          finished = 1'b1;
        end
      endcase
    end
    if (!finished) fail("expected-value file has no end");
    repeat (20) tick();
    if (test_name == "top_impulse")
      $display(
          "MEASURE %s sweep latency %0d..%0d clocks (target under %0d), %0d sweeps of 293 consecutive write-backs",
          test_name,
          latency_min,
          latency_max,
          LATENCY_TARGET,
          sweeps_total
      );
    if (test_name == "top_resets")
      $display(
          "MEASURE %s start period min %0d max %0d clocks over %0d periods (target exactly %0d)",
          test_name,
          period_min,
          period_max,
          period_count,
          SAMPLE_DIV
      );
    if (stats_mode) begin
      $display(
          "MEASURE %s reported lag equals the model's in %0d of %0d cases (%0d %%, target at least 95 %%)",
          test_name, stats_model_hits, stats_cases,
          stats_cases != 0 ? (100 * stats_model_hits) / stats_cases : 0);
      $display(
          "MEASURE %s reported lag equals the generated delay in %0d of %0d cases (model: %0d)",
          test_name, stats_delay_hits, stats_cases, stats_delay_model);
      if (stats_cases < 40) fail($sformatf("only %0d noisy cases", stats_cases));
      if (100 * stats_model_hits < 95 * stats_cases)
        fail($sformatf(
             "reported lag equals the model's in %0d of %0d cases, under 95 %%",
             stats_model_hits,
             stats_cases
             ));
      if (corr_mismatch_cases != 0)
        fail($sformatf("correlation values differ from the model in %0d cases", corr_mismatch_cases
             ));
    end
    if (test_name == "top_resets") begin
      $display("MEASURE %s first start on edge 0 after %0d of %0d hard reset releases", test_name,
               starts_after_reset, hard_resets);
      if (period_count == 0) fail("no start period measured");
    end
    if (starts_after_reset != hard_resets) fail("a hard reset release without its first start");
    if (reset_check && reset_checks != hard_resets)
      fail($sformatf("reset values checked after %0d of %0d resets", reset_checks, hard_resets));
    for (int k = hard_resets; k < hard_resets + 16; k++) begin
      if ($value$plusargs($sformatf("reset_access%0d=%%s", k), access_spec))
        fail($sformatf("reset_access%0d names a hard reset the plan does not have", k));
    end
    if (test_name.substr(0, 9) == "top_random") begin
      $display(
          "MEASURE %s %0d triggers, %0d measurements ended, %0d results, %0d aborts, %0d soft resets, %0d hard resets",
          test_name, trig_total, done_total, result_total, abort_total, soft_reset_total,
          hard_resets - 1);
      $display("MEASURE %s %0d refused accesses (PSLVERR), %0d/%0d bad ADC frames on ch0/ch1",
               test_name, refused_total, err_total[0], err_total[1]);
      if (!tally_checked) fail("no tally in the expected-value file");
    end
    if (test_name.substr(0, 9) == "top_random" || slow_frames_asked != 0) check_access_times();
    if (fail_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d failures", test_name, fail_count);
    $finish;
  end

endmodule
