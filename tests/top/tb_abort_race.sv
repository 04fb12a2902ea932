// Top-level directed bench: ABORT completed on each clock around a software trigger's tagged
// sample, then a measurement whose record completes before its window (PRETRIG above
// 2048 - WINDOW), checked against a model of the specification: record, correlation, peak.
`include "loran_delay_defs.vh"

module tb_abort_race;

  localparam int SAMPLE_DIV = `LD_SAMPLE_DIV;
  localparam int MAX_LAG = `LD_MAX_LAG;
  localparam int NUM_LAGS = `LD_NUM_LAGS;
  localparam int BUF_DEPTH = `LD_BUF_DEPTH;
  localparam int PRIME_SAMPLES = `LD_PRIME_SAMPLES;
  localparam int TAG_PHASE = 72;  // the tagged sample follows the edge of this phase
  localparam int REG_PHASE = 500;  // register traffic clear of the strobe and the sweep
  localparam int RACE_FIRST = -10;  // ABORT completion phases, relative to TAG_PHASE
  localparam int RACE_LAST = 8;
  localparam int FINAL_PRETRIG = 1500;  // record: 548 pairs from T on
  localparam int FINAL_WINDOW = 600;  // window: 600 sweeps, so the record is first
  localparam int DELAY = 61;  // channel 1 repeats channel 0 this many samples later
  localparam int WAVE_LENGTH = 4096;
  localparam longint CYCLE_LIMIT = 64'd6_000_000;
  localparam int CLOCK_NS = 20;
  localparam logic [31:0] CTRL_NO_CHANNELS = 32'h0000_0000;  // triggers by software only

  // ---- clock, reset, DUT, converters ----------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLOCK_NS / 2) clk = ~clk;

  logic        s_apb_psel = 1'b0;
  logic        s_apb_penable = 1'b0;
  logic        s_apb_pwrite = 1'b0;
  logic [11:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [ 3:0] s_apb_pstrb = '0;
  wire  [31:0] s_apb_prdata;
  wire         s_apb_pready;
  wire         s_apb_pslverr;
  wire         m_adc_sclk;
  wire         m_adc0_start;
  wire         m_adc1_start;
  wire         m_adc0_sdata;
  wire         m_adc1_sdata;
  wire         irq;
  wire         trig_out;

  loran_delay dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (3'b000),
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
      .sdata(m_adc0_sdata)
  );

  adc_serial_model #(
      .LEAD_BITS(`LD_LEAD_BITS)
  ) u_adc1 (
      .sclk (m_adc_sclk),
      .start(m_adc1_start),
      .sdata(m_adc1_sdata)
  );

  // ---- failures and watchdog ----------------------------------------------------------------
  longint cycle = 0;
  int fail_count = 0;

  function automatic void fail(input string message);
    fail_count++;
    if (fail_count <= 40) $display("FAIL %s (cycle %0d)", message, cycle);
  endfunction

  // edge_count: edges at which rst_n was sampled high since the hard reset; the last one has
  // index edge_count - 1 and phase (edge_count - 1) mod SAMPLE_DIV.
  int edge_count = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    edge_count <= rst_n ? edge_count + 1 : 0;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL watchdog: bench not finished after %0d cycles", cycle);
      $finish;
    end
  end

  // ---- stimulus and model: sample n of each channel is the code of frame n ------------------
  logic [11:0] codes0[$];
  logic [11:0] codes1[$];

  // Offset-binary code to the signed sample the specification keeps: {~code[11], code[10:4]}.
  function automatic int sample_of(input logic [11:0] code);
    return int'($signed({~code[11], code[10:4]}));
  endfunction

  function automatic int x0_of(input int n);
    return sample_of(codes0[n]);
  endfunction

  function automatic int x1_of(input int n);
    return sample_of(codes1[n]);
  endfunction

  // R[k] = sum over m = T-146 .. T-146+W-1 of x0[m] * x1[m+k]
  function automatic int corr_model(input int trig_n, input int window, input int lag);
    int sum = 0;
    for (int m = trig_n - MAX_LAG; m < trig_n - MAX_LAG + window; m++)
    sum += x0_of(m) * x1_of(m + lag);
    return sum;
  endfunction

  // ---- bench thread timing: everything runs 1 ns after a rising edge ------------------------
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_clocks(input int count);
    if (count > 0) #(CLOCK_NS * count);
  endtask

  // Wait for the edge of phase `phase` in sample period n.
  task automatic wait_edge(input int n, input int phase);
    int target = n * SAMPLE_DIV + phase;
    if (edge_count - 1 > target) fail($sformatf("bench late for sample %0d phase %0d", n, phase));
    wait_clocks(target - (edge_count - 1));
  endtask

  function automatic int current_sample();
    return (edge_count - 1) / SAMPLE_DIV;
  endfunction

  // ---- APB master -------------------------------------------------------------------------------
  // One transfer; the setup phase starts now, so a transfer without wait states completes at
  // the second edge from now.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit err);
    int waits = 0;
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    s_apb_pstrb = write ? 4'hF : 4'h0;
    tick();
    s_apb_penable = 1'b1;
    forever begin
      @(negedge clk);
      if (s_apb_pready === 1'b1) break;
      if (++waits > `LD_READ_WAIT_MAX) begin
        fail($sformatf("access to %03h has more than %0d wait states", addr, `LD_READ_WAIT_MAX));
        break;
      end
    end
    rdata = s_apb_prdata;
    err   = s_apb_pslverr;
    tick();
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb_transfer(1'b1, addr, data, rdata, err);
    if (err) fail($sformatf("write of %08h to %03h refused", data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_transfer(1'b0, addr, 32'd0, data, err);
    if (err) fail($sformatf("read of %03h refused", addr));
  endtask

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) fail($sformatf("%s: read %08h, expected %08h", what, data, expected));
  endtask

  task automatic expect_read_refused(input logic [11:0] addr, input string what);
    logic [31:0] data;
    bit err;
    apb_transfer(1'b0, addr, 32'd0, data, err);
    if (!err || data !== 32'd0) fail($sformatf("%s: PSLVERR %b PRDATA %08h", what, err, data));
  endtask

  task automatic wait_status_bit(input int bit_index, input int max_samples, input string what);
    logic [31:0] status;
    for (int i = 0; i <= max_samples; i++) begin
      wait_edge(current_sample() + 1, REG_PHASE);
      reg_read(`LD_REG_STATUS, status);
      if (status[bit_index]) return;
    end
    fail($sformatf("%s: STATUS bit %0d not set after %0d samples", what, bit_index, max_samples));
  endtask

  // ---- ABORT around the trigger tag ----------------------------------------------------------
  // The trigger fires on the first sample after the SW_TRIG write. An ABORT that reaches the
  // trigger before that sample is tagged stops it; one that comes later ends ACQUIRE. Either
  // way the measurement ends in IDLE with no result and no record, and TRIGGERED says which.
  task automatic abort_race();
    logic [31:0] status;
    logic [31:0] irq_status;
    int trig_n;
    int fired_first = 0;
    int fired_count = 0;
    bit fired_before = 1'b0;
    for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
      trig_n = current_sample() + 2;
      wait_edge(trig_n - 1, REG_PHASE);
      reg_write(`LD_REG_CTRL, CTRL_NO_CHANNELS | (32'd1 << `LD_CTRL_ARM));
      reg_write(`LD_REG_CTRL, CTRL_NO_CHANNELS | (32'd1 << `LD_CTRL_SW_TRIG));
      // The CTRL write completes two edges after its setup phase starts.
      wait_edge(trig_n, TAG_PHASE + offset - 2);
      reg_write(`LD_REG_CTRL, CTRL_NO_CHANNELS | (32'd1 << `LD_CTRL_ABORT));
      wait_edge(trig_n + 1, REG_PHASE);
      reg_read(`LD_REG_STATUS, status);
      reg_read(`LD_REG_IRQ_STATUS, irq_status);
      if (status[`LD_STATUS_STATE_MSB:`LD_STATUS_STATE_LSB] != `LD_STATE_IDLE ||
          status[`LD_STATUS_ARMED] || status[`LD_STATUS_RESULT_VALID] ||
          status[`LD_STATUS_RECORD_READY])
        fail($sformatf(
             "abort at tag phase %0d: STATUS %08h, expected IDLE with nothing held", offset, status
             ));
      if (irq_status[`LD_IRQ_TRIG] !== status[`LD_STATUS_TRIGGERED])
        fail($sformatf(
             "abort at tag phase %0d: TRIGGERED %b but IRQ_STATUS.TRIG %b",
             offset,
             status[`LD_STATUS_TRIGGERED],
             irq_status[`LD_IRQ_TRIG]
             ));
      if (status[`LD_STATUS_TRIGGERED]) begin
        reg_check(`LD_REG_TRIG_TIME, trig_n, $sformatf("abort at tag phase %0d: TRIG_TIME", offset
                  ));
        if (status[`LD_STATUS_FIRST_CH_MSB:`LD_STATUS_FIRST_CH_LSB] != 2'b00)
          fail($sformatf("abort at tag phase %0d: FIRST_CH of a software trigger not 0", offset));
        if (!fired_before) fired_first = offset;
        fired_before = 1'b1;
        fired_count++;
      end else if (fired_before) begin
        fail($sformatf("abort at tag phase %0d stopped the trigger; an earlier one did not", offset
             ));
      end
      expect_read_refused(`LD_REG_CORR_DATA, "CORR_DATA after an abort");
      expect_read_refused(`LD_REG_BUF_DATA, "BUF_DATA after an abort");
      reg_write(`LD_REG_IRQ_STATUS, 32'hF);
    end
    // The sweep must straddle the race: early aborts stop the trigger, late ones do not.
    if (fired_count == 0 || fired_count == RACE_LAST - RACE_FIRST + 1)
      fail($sformatf(
           "abort sweep did not straddle the trigger: %0d of %0d fired",
           fired_count,
           RACE_LAST - RACE_FIRST + 1
           ));
    else $display("abort race: trigger tagged from ABORT completion at tag phase %0d", fired_first);
  endtask

  // ---- record before window: a complete measurement against the model --------------------------
  task automatic record_first_measurement();
    logic [31:0] data;
    int trig_n;
    int best;
    int values[NUM_LAGS];
    int corr_bad = 0;
    int rec_bad = 0;
    reg_write(`LD_REG_PRETRIG, FINAL_PRETRIG);
    reg_write(`LD_REG_WINDOW, FINAL_WINDOW);
    wait_edge(current_sample() + 1, REG_PHASE);
    reg_write(`LD_REG_CTRL, CTRL_NO_CHANNELS | (32'd1 << `LD_CTRL_ARM));
    wait_status_bit(`LD_STATUS_STATE_MSB, FINAL_PRETRIG + 2, "WAIT_TRIG after PRETRIG samples");
    trig_n = current_sample() + 1;
    reg_write(`LD_REG_CTRL, CTRL_NO_CHANNELS | (32'd1 << `LD_CTRL_SW_TRIG));
    wait_status_bit(`LD_STATUS_RESULT_VALID, FINAL_WINDOW + 2, "result");
    reg_read(`LD_REG_STATUS, data);
    if (data[`LD_STATUS_STATE_MSB:`LD_STATUS_STATE_LSB] != `LD_STATE_IDLE ||
        !data[`LD_STATUS_TRIGGERED] || !data[`LD_STATUS_RECORD_READY])
      fail($sformatf("after the measurement: STATUS %08h", data));
    reg_check(`LD_REG_TRIG_TIME, trig_n, "TRIG_TIME");
    reg_read(`LD_REG_IRQ_STATUS, data);
    if (data[`LD_IRQ_RECORD:`LD_IRQ_TRIG] != 3'b111)
      fail($sformatf("IRQ_STATUS %08h: trigger, result and record causes not all set", data));

    // Correlation and peak: larger value wins, a tie goes to the smaller |k|, -k before +k.
    best = 0;
    for (int kk = 0; kk < NUM_LAGS; kk++) begin
      values[kk] = corr_model(trig_n, FINAL_WINDOW, kk - MAX_LAG);
      if (values[kk] > values[best] || (values[kk] == values[best] &&
          ((kk - MAX_LAG) * (kk - MAX_LAG) < (best - MAX_LAG) * (best - MAX_LAG))))
        best = kk;
    end
    if (best - MAX_LAG != DELAY)
      fail($sformatf("model peak at lag %0d, not the stimulus delay %0d", best - MAX_LAG, DELAY));
    reg_check(`LD_REG_RESULT_LAG, 32'(best - MAX_LAG), "RESULT_LAG");
    reg_check(`LD_REG_PEAK_VALUE, 32'(values[best]), "PEAK_VALUE");
    reg_check(`LD_REG_PEAK_PREV, (best > 0) ? 32'(values[best-1]) : 32'd0, "PEAK_PREV");
    reg_check(`LD_REG_PEAK_NEXT, (best < NUM_LAGS - 1) ? 32'(values[best+1]) : 32'd0, "PEAK_NEXT");
    reg_write(`LD_REG_CORR_INDEX, 32'd0);
    for (int kk = 0; kk < NUM_LAGS; kk++) begin
      reg_read(`LD_REG_CORR_DATA, data);
      if (data !== 32'(values[kk])) begin
        corr_bad++;
        if (corr_bad <= 5)
          fail($sformatf(
               "CORR_DATA lag %0d: %0d, expected %0d", kk - MAX_LAG, $signed(data), values[kk]));
      end
    end

    // Record index i holds sample T - PRETRIG + i.
    reg_write(`LD_REG_BUF_INDEX, 32'd0);
    for (int i = 0; i < BUF_DEPTH; i++) begin
      int n = trig_n - FINAL_PRETRIG + i;
      reg_read(`LD_REG_BUF_DATA, data);
      if (data !== {16'd0, 8'(x1_of(n)), 8'(x0_of(n))}) begin
        rec_bad++;
        if (rec_bad <= 5)
          fail($sformatf(
               "BUF_DATA index %0d: %08h, expected sample %0d = %02h %02h",
               i,
               data,
               n,
               8'(x1_of(
                   n
               )),
               8'(x0_of(
                   n
               ))
               ));
      end
    end
    $display("record first: T %0d, lag %0d, %0d correlation and %0d record mismatches", trig_n,
             best - MAX_LAG, corr_bad, rec_bad);
  endtask

  // ---- main --------------------------------------------------------------------------------
  initial begin
    automatic logic [31:0] seed = 32'h2545_F491;
    // Channel 1 repeats channel 0 DELAY samples later, so the peak lag is known.
    for (int n = 0; n < WAVE_LENGTH; n++) begin
      seed = seed * 32'd1_664_525 + 32'd1_013_904_223;
      codes0.push_back(seed[27:16]);
      codes1.push_back((n >= DELAY) ? codes0[n-DELAY] : 12'h800);
    end
    rst_n = 1'b0;
    wait_clocks(5);
    tick();
    rst_n = 1'b1;
    u_adc0.load(codes0);
    u_adc1.load(codes1);
    tick();
    reg_write(`LD_REG_CTRL, CTRL_NO_CHANNELS);
    reg_write(`LD_REG_PRETRIG, 32'd0);
    reg_write(`LD_REG_WINDOW, 32'd1);
    wait_status_bit(`LD_STATUS_PRIMED, PRIME_SAMPLES + 2, "history primed");
    abort_race();
    record_first_measurement();
    if (fail_count == 0) $display("PASS tb_abort_race");
    else $display("FAIL tb_abort_race: %0d failures", fail_count);
    $finish;
  end

endmodule
