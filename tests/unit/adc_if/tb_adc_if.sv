// Unit bench for adc_if: one behavioural converter per channel on the sdata pins; sclk, start
// and the strobe checked on every clock against the timebase of the specification, samples
// and error bits against the codes and leading bits played, across soft and hard resets.
`include "loran_delay_defs.vh"

module tb_adc_if #(
    parameter int LEAD_BITS    = `LD_LEAD_BITS,
    parameter int SAMPLE_DIV   = `LD_SAMPLE_DIV,
    parameter int NUM_CHANNELS = 2
);

  localparam int SAMPLE_PHASE = `LD_SAMPLE_PHASE_BASE + 4 * LEAD_BITS;
  localparam int START_CLOCKS = `LD_START_CLOCKS;
  localparam int START_SEEN_PHASE = 2;
  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int FAIL_PRINT_MAX = 20;
  localparam logic [15:0] LEAD_MASK = 16'((32'd1 << LEAD_BITS) - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_reset = 1'b0;
  wire sclk;
  wire start0;
  wire start1;
  wire [NUM_CHANNELS-1:0] sdata;
  wire sample_valid;
  wire [7:0] sample_x0;
  wire [8*(NUM_CHANNELS-1)-1:0] sample_x1;
  wire [NUM_CHANNELS-1:0] sample_err;

  always #10 clk = ~clk;

  adc_if #(
      .SAMPLE_DIV  (SAMPLE_DIV),
      .LEAD_BITS   (LEAD_BITS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .m_adc_sclk  (sclk),
      .m_adc0_start(start0),
      .m_adc1_start(start1),
      .m_adc0_sdata(sdata[0]),
      .m_adc1_sdata(sdata[NUM_CHANNELS-1:1]),
      .sample_valid(sample_valid),
      .sample_x0   (sample_x0),
      .sample_x1   (sample_x1),
      .sample_err  (sample_err)
  );

  // ---------------------------------------------------------------------------------------
  // Expected-value bookkeeping for the current hard-reset epoch, per channel
  logic [11:0] codes[NUM_CHANNELS][$];
  logic [15:0] lead[NUM_CHANNELS][int];
  bit soft_bad[int];
  logic [7:0] prev_sample[NUM_CHANNELS];
  int unsigned frame_count[NUM_CHANNELS];
  // The converters follow these: a new epoch reloads every waveform, a new plan of leading
  // bits or access time is copied into every converter.
  int epoch_version = 0;
  int lead_version = 0;
  int unsigned tdo_ns = 15;

  // Converter c on sdata bit c; channel 0 starts on m_adc0_start, the others on m_adc1_start.
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : gen_adc
    adc_serial_model #(
        .LEAD_BITS(LEAD_BITS)
    ) adc (
        .sclk (sclk),
        .start(ch == 0 ? start0 : start1),
        .sdata(sdata[ch])
    );
    int loaded_epoch = 0;
    always @(epoch_version or lead_version) begin
      if (loaded_epoch != epoch_version) begin
        adc.load(codes[ch]);
        loaded_epoch = epoch_version;
      end
      foreach (lead[ch][frame]) adc.force_lead(frame, lead[ch][frame]);
    end
    always @(tdo_ns) adc.tdo_ns = tdo_ns;
    always @(adc.frame_count) frame_count[ch] = adc.frame_count;
  end

  int unsigned cycle = 0;
  int unsigned edge_count = 0;  // edges with rst_n high since the last reset edge
  int last_phase = -1;  // phase of the last edge, -1 when rst_n was low at it
  int last_period = 0;
  bit checking = 1'b0;
  int fail_count = 0;
  int strobe_count = 0;
  int err_strobe_count = 0;
  int soft_bad_count = 0;
  int soft_good_count = 0;

  // Measurements
  int period_min = 0;
  int period_max = 0;
  int period_count = 0;
  int soft_period_min = 0;
  int soft_period_max = 0;
  int soft_period_count = 0;
  int high_min = 0;
  int high_max = 0;
  int first_start_max = -1;
  int first_start_count = 0;
  int strobe_phase_min = SAMPLE_DIV;
  int strobe_phase_max = -1;
  int last_rise_edge = -1;
  int rise_edge_now = 0;
  bit soft_since_rise = 1'b0;
  bit start_prev = 1'b0;
  int starts_in_epoch = 0;

  task automatic fail(input string msg);
    fail_count++;
    if (fail_count <= FAIL_PRINT_MAX) $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [7:0] to_sample(input logic [11:0] code);
    return {~code[11], code[10:4]};
  endfunction

  // The DUT samples rst_n and soft_reset at this edge; record what it saw.
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL watchdog: %0d cycles without finishing", CYCLE_LIMIT);
      $finish;
    end
    if (rst_n) begin
      last_phase  = int'(edge_count % SAMPLE_DIV);
      last_period = int'(edge_count / SAMPLE_DIV);
      if (soft_reset) begin
        soft_since_rise = 1'b1;
        if (last_phase < SAMPLE_PHASE) soft_bad[last_period] = 1'b1;
      end
      edge_count++;
    end else begin
      last_phase = -1;
      edge_count = 0;
      checking   = 1'b1;
    end
  end

  task automatic check_sample(input int period);
    logic [11:0] code;
    logic [15:0] lead_bits;
    logic [7:0] exp_x;
    logic [7:0] got_x;
    logic [NUM_CHANNELS-1:0] exp_err;
    string text;
    text = "";
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      code = (period < codes[ch].size()) ? codes[ch][period] : 12'h800;
      lead_bits = lead[ch].exists(period) ? (lead[ch][period] & LEAD_MASK) : 16'h0000;
      exp_err[ch] = (lead_bits != 16'h0000) || soft_bad.exists(period);
      exp_x = exp_err[ch] ? prev_sample[ch] : to_sample(code);
      got_x = (ch == 0) ? sample_x0 : sample_x1[8*(ch-1)+:8];
      prev_sample[ch] = exp_x;
      if (got_x !== exp_x)
        text = {
          text,
          $sformatf(
              " x%0d %02h, expected %02h (code %03h lead %h);", ch, got_x, exp_x, code, lead_bits
          )
        };
    end
    if (soft_bad.exists(period)) soft_bad_count++;
    if (exp_err != '0) err_strobe_count++;
    if (sample_err !== exp_err)
      text = {text, $sformatf(" err %b, expected %b", sample_err, exp_err)};
    if (text != "") fail($sformatf("sample %0d:%s", period, text));
  endtask

  // Outputs seen in the cycle after each edge, against the registered functions of its phase.
  always @(negedge clk) begin
    if (checking) begin
      if (last_phase < 0) begin
        if (sclk !== 1'b0 || start0 !== 1'b0 || start1 !== 1'b0 || sample_valid !== 1'b0)
          fail($sformatf(
               "in reset: sclk %b start %b%b sample_valid %b, expected all 0",
               sclk,
               start1,
               start0,
               sample_valid
               ));
        start_prev = 1'b0;
      end else begin
        logic exp_sclk;
        logic exp_start;
        logic exp_valid;
        exp_sclk  = (last_phase % 4) >= 2;
        exp_start = last_phase < START_CLOCKS;
        exp_valid = last_phase == SAMPLE_PHASE;
        if (sclk !== exp_sclk)
          fail($sformatf("phase %0d: sclk %b, expected %b", last_phase, sclk, exp_sclk));
        if (start0 !== exp_start || start1 !== exp_start)
          fail($sformatf(
               "phase %0d: start0 %b start1 %b, expected %b", last_phase, start0, start1, exp_start
               ));
        if (sample_valid !== exp_valid)
          fail($sformatf(
               "phase %0d: sample_valid %b, expected %b", last_phase, sample_valid, exp_valid));
        // Start period and high time, measured from the pins alone.
        rise_edge_now = int'(edge_count) - 1;
        if (start0 === 1'b1 && !start_prev) begin
          starts_in_epoch++;
          if (last_rise_edge < 0) begin
            first_start_count++;
            if (rise_edge_now > first_start_max) first_start_max = rise_edge_now;
          end else begin
            int period_clocks;
            period_clocks = rise_edge_now - last_rise_edge;
            if (period_count == 0 || period_clocks < period_min) period_min = period_clocks;
            if (period_count == 0 || period_clocks > period_max) period_max = period_clocks;
            period_count++;
            if (soft_since_rise) begin
              if (soft_period_count == 0 || period_clocks < soft_period_min)
                soft_period_min = period_clocks;
              if (soft_period_count == 0 || period_clocks > soft_period_max)
                soft_period_max = period_clocks;
              soft_period_count++;
            end
          end
          last_rise_edge  = rise_edge_now;
          soft_since_rise = 1'b0;
        end
        if (start0 !== 1'b1 && start_prev && last_rise_edge >= 0) begin
          int high_clocks;
          high_clocks = rise_edge_now - last_rise_edge;
          if (high_min == 0 || high_clocks < high_min) high_min = high_clocks;
          if (high_clocks > high_max) high_max = high_clocks;
        end
        start_prev = (start0 === 1'b1);
        if (sample_valid === 1'b1) begin
          strobe_count++;
          if (last_phase < strobe_phase_min) strobe_phase_min = last_phase;
          if (last_phase > strobe_phase_max) strobe_phase_max = last_phase;
          check_sample(last_period);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus

  // Codes that catch bit order and conversion faults, then random codes.
  function automatic void make_wave(output logic [11:0] wave[$], input int length, input int salt);
    logic [11:0] special[$];
    special = '{12'h000, 12'hFFF, 12'h800, 12'h7FF, 12'h801, 12'h7F0, 12'h80F, 12'hA5A, 12'h5A5};
    for (int i = 0; i < 12; i++) special.push_back(12'(1 << ((i + salt) % 12)));
    for (int i = 0; i < 12; i++) special.push_back(~12'(1 << ((i + 5 * salt) % 12)));
    wave.delete();
    for (int i = 0; i < length; i++)
    wave.push_back(i < special.size() ? special[(i+salt)%special.size()] : 12'($urandom));
  endfunction

  // Channel c's waveform starts at salt 3c of the special codes.
  task automatic start_epoch(input int length);
    logic [11:0] wave[$];
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      make_wave(wave, length, 3 * ch);
      codes[ch] = wave;
      lead[ch].delete();
      prev_sample[ch] = 8'h00;
    end
    epoch_version++;
    soft_bad.delete();
    last_rise_edge  = -1;
    soft_since_rise = 1'b0;
    starts_in_epoch = 0;
  endtask

  // Every start pulse must have begun exactly one converter frame; a converter takes the start
  // on the first sclk rise of the pulse (phase 2), so a pulse of phases 0 and 1 has not yet.
  task automatic check_frame_counts();
    int begun;
    begun = starts_in_epoch;
    if (last_phase >= 0 && last_phase < START_SEEN_PHASE) begun--;
    foreach (frame_count[ch])
      if (frame_count[ch] != begun)
        fail($sformatf(
             "converter %0d saw %0d frames for %0d start pulses (phase %0d)",
             ch,
             frame_count[ch],
             begun,
             last_phase
             ));
  endtask

  // Hold rst_n low for the given clocks; the new epoch's waveform is loaded at release.
  task automatic hard_reset(input int clocks, input int length);
    if (checking) check_frame_counts();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
    start_epoch(length);
  endtask

  // Return at the negedge after the next edge of the given phase.
  task automatic wait_edge_phase(input int phase);
    do @(negedge clk); while (last_phase != phase);
  endtask

  task automatic run_periods(input int count);
    repeat (count) wait_edge_phase(SAMPLE_PHASE);
  endtask

  // One-clock soft reset pulse that the DUT samples at an edge of the given phase.
  task automatic soft_reset_at(input int phase);
    wait_edge_phase((phase + SAMPLE_DIV - 1) % SAMPLE_DIV);
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
  endtask

  task automatic set_tdo(input int unsigned access_ns);
    tdo_ns = access_ns;
  endtask

  task automatic force_lead(input int ch, input int frame, input logic [15:0] pattern);
    lead[ch][frame] = pattern;
    lead_version++;
  endtask

  // Leading-bit faults on frames first..last: every single-bit position, random patterns and
  // all ones, on channel 0, channel 1 or both; with more channels, channels 2 and up also
  // take a single-bit pattern on a random choice of frames, alone or with the first two.
  task automatic plan_lead_errors(input int first, input int last);
    int position = 0;
    for (int frame = first; frame <= last; frame++) begin
      int pick;
      logic [15:0] pattern;
      pick = int'($urandom_range(0, 9));
      case ($urandom_range(
          0, 2
      ))
        0: pattern = 16'(1 << (position++ % LEAD_BITS));
        1: pattern = 16'($urandom) | 16'h0001;
        default: pattern = 16'hFFFF;
      endcase
      pattern = pattern & LEAD_MASK;
      if (pattern == 16'h0000) pattern = 16'h0001;
      if (pick < 2 || pick == 4) force_lead(0, frame, pattern);
      if (pick == 2 || pick == 3 || pick == 4) begin
        // Channel 1 takes a single-bit pattern at a random position.
        force_lead(1, frame, 16'(1 << ($urandom_range(0, LEAD_BITS - 1))));
      end
      for (int ch = 2; ch < NUM_CHANNELS; ch++)
      if ($urandom_range(0, 2) == 0)
        force_lead(ch, frame, 16'(1 << ($urandom_range(0, LEAD_BITS - 1))));
    end
  endtask

  task automatic run_basic();
    hard_reset(5, 400);
    set_tdo(15);
    run_periods(80);
    // Data launched late (close to the 60 ns the sampling point allows) and early.
    set_tdo(55);
    run_periods(60);
    set_tdo(1);
    run_periods(60);
    set_tdo(15);
    // Clean restarts at random phases, to measure the first start again.
    for (int i = 0; i < 4; i++) begin
      wait_edge_phase(int'($urandom_range(0, SAMPLE_DIV - 1)));
      hard_reset(1 + i * 7, 400);
      run_periods(20);
    end
  endtask

  task automatic run_errors();
    int phases[$];
    hard_reset(3, 2000);
    // Leading-bit errors on either channel and both.
    plan_lead_errors(2, 70);
    run_periods(75);
    // Soft reset at the edges of the frame window and at random phases; the leading-bit
    // errors keep running on some frames meanwhile.
    plan_lead_errors(140, 200);
    phases = '{
        0,
        1,
        3,
        4,
        5,
        SAMPLE_PHASE - 2,
        SAMPLE_PHASE - 1,
        SAMPLE_PHASE,
        SAMPLE_PHASE + 1,
        SAMPLE_PHASE + 2,
        SAMPLE_DIV - 1,
        SAMPLE_DIV - 2
    };
    for (int i = 0; i < 30; i++) phases.push_back(int'($urandom_range(0, SAMPLE_DIV - 1)));
    for (int i = 0; i < 20; i++) phases.push_back(int'($urandom_range(0, SAMPLE_PHASE - 1)));
    foreach (phases[i]) begin
      soft_reset_at(phases[i]);
      if ($urandom_range(0, 2) == 0) run_periods(1);
    end
    // Two pulses in one period, inside and outside the window, and pulses two clocks apart.
    soft_reset_at(10);
    soft_reset_at(SAMPLE_PHASE + 300);
    soft_reset_at(SAMPLE_PHASE + 40);
    soft_reset_at(SAMPLE_PHASE + 42);
    soft_reset_at(20);
    soft_reset_at(22);
    run_periods(3);
    if (soft_bad_count < 20) fail($sformatf("only %0d frames cut by soft reset", soft_bad_count));
    // Hard reset in mid-frame: a clean restart, a normal first sample, previous value 0
    // (seen on a frame 0 made bad by a leading bit).
    for (int i = 0; i < 10; i++) begin
      int phase;
      phase = (i == 0) ? 4 : (i == 1) ? SAMPLE_PHASE - 1 : int'($urandom_range(0, SAMPLE_PHASE));
      wait_edge_phase(phase);
      hard_reset(int'($urandom_range(1, 40)), 400);
      if (i % 2 == 1) begin
        case (i % 3)
          0: force_lead(0, 0, 16'h0001);
          1: force_lead(NUM_CHANNELS - 1, 0, LEAD_MASK);
          default: begin
            force_lead(0, 0, 16'(1 << (LEAD_BITS - 1)));
            force_lead(1, 0, 16'h0001);
          end
        endcase
      end
      if (i == 4) soft_reset_at(30);
      run_periods(4);
    end
  endtask

  initial begin
    string test_case;
    if (!$value$plusargs("case=%s", test_case)) test_case = "basic";
    $display("tb_adc_if: case %s, LEAD_BITS %0d, SAMPLE_PHASE %0d, NUM_CHANNELS %0d", test_case,
             LEAD_BITS, SAMPLE_PHASE, NUM_CHANNELS);
    if (test_case == "basic" || test_case == "all") run_basic();
    if (test_case == "errors" || test_case == "all") run_errors();
    check_frame_counts();
    if (strobe_count < 100) fail($sformatf("only %0d sample strobes seen", strobe_count));
    if ((test_case != "basic") && err_strobe_count < 50)
      fail($sformatf("only %0d bad frames exercised", err_strobe_count));
    $display("MEASURE adc_if start period (LEAD_BITS %0d): min %0d max %0d clocks over %0d periods",
             LEAD_BITS, period_min, period_max, period_count);
    $display(
        "MEASURE adc_if first start after reset (LEAD_BITS %0d): %0d clocks, worst of %0d resets",
        LEAD_BITS, first_start_max, first_start_count);
    $display("MEASURE adc_if start high (LEAD_BITS %0d): min %0d max %0d clocks", LEAD_BITS,
             high_min, high_max);
    $display("MEASURE adc_if strobe phase (LEAD_BITS %0d): min %0d max %0d over %0d strobes",
             LEAD_BITS, strobe_phase_min, strobe_phase_max, strobe_count);
    if (soft_period_count > 0)
      $display(
          "MEASURE adc_if start period across soft reset (LEAD_BITS %0d): min %0d max %0d clocks over %0d periods",
          LEAD_BITS,
          soft_period_min,
          soft_period_max,
          soft_period_count
      );
    if (period_min != SAMPLE_DIV || period_max != SAMPLE_DIV)
      fail($sformatf("start period %0d..%0d, expected %0d", period_min, period_max, SAMPLE_DIV));
    if (first_start_max != 0)
      fail($sformatf("first start %0d clocks after reset", first_start_max));
    if (test_case != "basic" && (soft_period_count == 0 || soft_period_min != SAMPLE_DIV ||
                                 soft_period_max != SAMPLE_DIV))
      fail("start period across soft reset not exactly SAMPLE_DIV");
    if (fail_count == 0) $display("PASS tb_adc_if %s", test_case);
    else $display("FAIL tb_adc_if %s: %0d checks failed", test_case, fail_count);
    $finish;
  end

endmodule
