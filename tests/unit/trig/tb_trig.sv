// Unit bench for trig: a bit-exact model of the baseline and detector, the firing rules and
// the tagged stream timing, run over directed cases and random and impulse-like streams with
// random THRESH fields, channel enables, arm, software trigger and soft reset, and ABORT or
// soft reset pulses on the clocks around a sample's entry; with more channels, crossings on
// every subset of the channels on one sample.
`timescale 1ns / 1ps
`include "loran_delay_defs.vh"

module tb_trig #(
    parameter int NUM_CHANNELS = 2
);

  localparam int NC = NUM_CHANNELS;

  localparam int CLK_PERIOD = 20;
  localparam int GAP_MIN = 400;
  localparam int GAP_SPREAD = 40;
  localparam int WATCHDOG_CYCLES = 12_000_000;
  localparam int RANDOM_SEGMENTS = 36;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 soft_reset;
  logic                 abort;
  logic                 arm;
  logic [          7:0] cfg_level;
  logic [          7:0] cfg_hyst;
  logic [          3:0] cfg_shift;
  logic [       NC-1:0] cfg_ch_en;
  logic                 trig_enable;
  logic                 sw_trig_req;
  logic                 s_valid;
  logic [          7:0] s_x0;
  logic [ 8*(NC-1)-1:0] s_x1;
  logic [       NC-1:0] s_err;
  wire                  m_valid;
  wire  [          7:0] m_x0;
  wire  [ 8*(NC-1)-1:0] m_x1;
  wire  [       NC-1:0] m_err;
  wire                  m_trig;
  wire  [       NC-1:0] m_first;
  wire                  trig_out;
  wire  [         15:0] base0;
  wire  [16*(NC-1)-1:0] base1;
  wire  [       NC-1:0] active;

  always #(CLK_PERIOD / 2) clk = ~clk;

  trig #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_reset (soft_reset),
      .abort      (abort),
      .arm        (arm),
      .cfg_level  (cfg_level),
      .cfg_hyst   (cfg_hyst),
      .cfg_shift  (cfg_shift),
      .cfg_ch_en  (cfg_ch_en),
      .trig_enable(trig_enable),
      .sw_trig_req(sw_trig_req),
      .s_valid    (s_valid),
      .s_x0       (s_x0),
      .s_x1       (s_x1),
      .s_err      (s_err),
      .m_valid    (m_valid),
      .m_x0       (m_x0),
      .m_x1       (m_x1),
      .m_err      (m_err),
      .m_trig     (m_trig),
      .m_first    (m_first),
      .trig_out   (trig_out),
      .base0      (base0),
      .base1      (base1),
      .active     (active)
  );

  // ---------------------------------------------------------------------------------------
  // Reference model of the baseline, the detector and the fire-once-per-arm rule
  int model_base[NC];
  bit model_active[NC];
  bit model_fired;
  int error_count = 0;
  longint cycle = 0;

  // Cover counters: every directed situation must have been reached at least once.
  int cov_fire_ch0 = 0;
  int cov_fire_ch1 = 0;
  int cov_fire_both = 0;  // several channels on one sample
  int cov_fire_other = 0;  // one of channels 2 and up alone
  int cov_first_mask[int];  // first-channel masks seen on triggers
  int cov_fire_sw = 0;
  int cov_blocked_fired = 0;
  int cov_blocked_disabled = 0;
  int cov_blocked_masked = 0;
  int cov_release = 0;
  int cov_sample_count = 0;
  int cov_abort_dropped = 0;
  int cov_soft_dropped = 0;
  int cov_pulse_outside = 0;

  typedef struct {
    longint              due_cycle;
    logic [7:0]          x0;
    logic [8*(NC-1)-1:0] x1;
    logic [NC-1:0]       err;
    bit                  trig;
    logic [NC-1:0]       first;
  } tag_t;
  tag_t expected_q[$];

  function automatic void fail(input string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    error_count++;
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NC; c++) begin
      model_base[c]   = 0;
      model_active[c] = 1'b0;
    end
    model_fired = 1'b0;
  endfunction

  function automatic logic [7:0] channel_sample(input logic [7:0] x0, input logic [8*(NC-1)-1:0] x1,
                                                input int c);
    return (c == 0) ? x0 : x1[8*(c-1)+:8];
  endfunction

  // Directed cases give channels 0 and 1; channel c >= 2 repeats channel c mod 2.
  function automatic logic [8*(NC-1)-1:0] lanes_of(input logic [7:0] x0, input logic [7:0] x1);
    logic [8*(NC-1)-1:0] lanes;
    for (int c = 1; c < NC; c++) lanes[8*(c-1)+:8] = (c % 2 == 0) ? x0 : x1;
    return lanes;
  endfunction

  // One sample through the detector of section 5.1 and the firing rule of section 5.2.
  function automatic tag_t model_sample(input logic [7:0] x0, input logic [8*(NC-1)-1:0] x1,
                                        input logic [NC-1:0] err);
    tag_t          tag;
    logic [NC-1:0] rise;
    bit            crossing;
    for (int c = 0; c < NC; c++) begin
      int big;
      int diff;
      int dev;
      bit active_next;
      big  = int'($signed(channel_sample(x0, x1, c))) * 256;
      diff = big - model_base[c];
      dev  = (diff < 0) ? -diff : diff;
      if (model_active[c]) active_next = dev >= (int'(cfg_level) - int'(cfg_hyst)) * 256;
      else active_next = dev >= int'(cfg_level) * 256;
      if (!active_next) model_base[c] = model_base[c] + (diff >>> cfg_shift);
      if (model_base[c] < -32768 || model_base[c] > 32767)
        fail($sformatf("model baseline %0d left 16 bits", model_base[c]));
      rise[c] = !model_active[c] && active_next;
      if (model_active[c] && !active_next) cov_release++;
      model_active[c] = active_next;
    end
    crossing = |(rise & cfg_ch_en);
    tag.x0 = x0;
    tag.x1 = x1;
    tag.err = err;
    tag.trig = trig_enable && !model_fired && (crossing || sw_trig_req);
    tag.first = tag.trig ? (rise & cfg_ch_en) : '0;
    if (tag.trig) begin
      model_fired = 1'b1;
      cov_first_mask[int'(tag.first)] = 1;
      if (tag.first == NC'(1)) cov_fire_ch0++;
      else if (tag.first == NC'(2)) cov_fire_ch1++;
      else if ($countones(tag.first) > 1) cov_fire_both++;
      else if (tag.first != '0) cov_fire_other++;
      else cov_fire_sw++;
    end else if (crossing && !trig_enable) cov_blocked_disabled++;
    else if (crossing && model_fired) cov_blocked_fired++;
    if (trig_enable && !model_fired && !tag.trig && (|rise) && !crossing) cov_blocked_masked++;
    return tag;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Drivers. Every task starts and ends 1 ns after a rising edge.
  // Waits count rising edges and 1 ns; one timed wait after the first edge keeps long gaps
  // cheap in simulation.
  task automatic tick(input int count);
    if (count > 0) begin
      @(posedge clk);
      #((count - 1) * CLK_PERIOD + 1);
    end
  endtask

  task automatic check_state(input string where);
    logic [15:0] want0;
    logic [16*(NC-1)-1:0] want1;
    logic [NC-1:0] want_active;
    want0 = model_base[0][15:0];
    for (int c = 0; c < NC; c++) want_active[c] = model_active[c];
    for (int c = 1; c < NC; c++) want1[16*(c-1)+:16] = model_base[c][15:0];
    if (base0 !== want0 || base1 !== want1 || active !== want_active)
      fail($sformatf(
           "%s: base0 %h base1 %h active %b, model base0 %h base1 %h active %b",
           where,
           base0,
           base1,
           active,
           want0,
           want1,
           want_active
           ));
  endtask

  // One sample on the input stream, then a gap of at least GAP_MIN clocks. The state after
  // the previous sample is checked just before this one enters.
  task automatic send_sample(input logic [7:0] x0, input logic [8*(NC-1)-1:0] x1,
                             input logic [NC-1:0] err);
    tag_t tag;
    // Controls changed before the call settle for a few clocks before the sample enters.
    tick(4);
    check_state("before a sample");
    s_valid = 1'b1;
    s_x0 = x0;
    s_x1 = x1;
    s_err = err;
    tag = model_sample(x0, x1, err);
    // The negedge of this cycle is counted as cycle + 1; the tag is due two cycles later.
    tag.due_cycle = cycle + 3;
    expected_q.push_back(tag);
    cov_sample_count++;
    tick(1);
    s_valid = 1'b0;
    s_x0 = 8'($urandom);
    s_x1 = (8 * (NC - 1))'($urandom);
    s_err = NC'($urandom);
    tick(GAP_MIN - 5 + int'($urandom_range(0, GAP_SPREAD)));
  endtask

  task automatic send_quiet(input int count, input int level0, input int level1);
    for (int i = 0; i < count; i++) send_sample(8'(level0), lanes_of(8'(level0), 8'(level1)), '0);
  endtask

  task automatic pulse_arm();
    arm = 1'b1;
    tick(1);
    arm = 1'b0;
    model_fired = 1'b0;
    tick(3);
  endtask

  task automatic pulse_soft_reset();
    soft_reset = 1'b1;
    tick(1);
    soft_reset = 1'b0;
    model_reset();
    tick(3);
    check_state("after soft reset");
  endtask

  task automatic set_thresh(input int level, input int hyst, input int shift);
    cfg_level = 8'(level);
    cfg_hyst  = 8'(hyst);
    cfg_shift = 4'(shift);
  endtask

  task automatic random_thresh();
    int level;
    level = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 255) : $urandom_range(1, 48);
    set_thresh(level, $urandom_range(0, level - 1), $urandom_range(0, 15));
  endtask

  function automatic logic [7:0] clip8(input int value);
    if (value > 127) return 8'sd127;
    if (value < -128) return 8'h80;
    return 8'(value);
  endfunction

  // Impulse-like stream: a background offset with noise, impulses that decay over a few
  // samples on one channel or both, sometimes on the same sample.
  // Channels 2 and up (if any) take their own impulses, alone or on every channel at once.
  task automatic impulse_stream(input int count);
    int offset[NC];
    int noise;
    int amp[NC];
    offset[0] = $urandom_range(0, 80) - 40;
    offset[1] = $urandom_range(0, 80) - 40;
    noise = $urandom_range(0, 6);
    for (int c = 2; c < NC; c++) offset[c] = $urandom_range(0, 80) - 40;
    for (int c = 0; c < NC; c++) amp[c] = 0;
    for (int i = 0; i < count; i++) begin
      int value[NC];
      int pick;
      logic [8*(NC-1)-1:0] lanes;
      pick = $urandom_range(0, 99);
      if (pick < 4) amp[0] = ($urandom_range(0, 1) ? 1 : -1) * $urandom_range(10, 127);
      else if (pick < 8) amp[1] = ($urandom_range(0, 1) ? 1 : -1) * $urandom_range(10, 127);
      else if (pick < 10) begin
        amp[0] = ($urandom_range(0, 1) ? 1 : -1) * $urandom_range(10, 127);
        amp[1] = amp[0];
      end else if (NC > 2 && pick < 16) begin
        amp[2+$urandom_range(0, NC-3)] = ($urandom_range(0, 1) ? 1 : -1) * $urandom_range(10, 127);
      end else if (NC > 2 && pick < 18) begin
        amp[0] = ($urandom_range(0, 1) ? 1 : -1) * $urandom_range(10, 127);
        for (int c = 1; c < NC; c++) amp[c] = amp[0];
      end
      for (int c = 0; c < NC; c++) begin
        value[c] = offset[c] + amp[c] + $urandom_range(0, 2 * noise) - noise;
        amp[c]   = (amp[c] * 5) / 8;
      end
      if ($urandom_range(0, 49) == 0) sw_trig_req = ~sw_trig_req;
      if ($urandom_range(0, 39) == 0) pulse_arm();
      for (int c = 1; c < NC; c++) lanes[8*(c-1)+:8] = clip8(value[c]);
      send_sample(clip8(value[0]), lanes, NC'($urandom));
    end
  endtask

  task automatic random_stream(input int count);
    for (int i = 0; i < count; i++)
      send_sample(8'($urandom), (8 * (NC - 1))'($urandom), NC'($urandom));
  endtask

  // ---------------------------------------------------------------------------------------
  // Tagged stream monitor: sampled on the falling edge, where every output is settled.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (trig_out !== (m_valid & m_trig))
        fail($sformatf("trig_out %b with m_valid %b m_trig %b", trig_out, m_valid, m_trig));
      if (expected_q.size() != 0 && expected_q[0].due_cycle < cycle + 1) begin
        fail("tagged sample missing 2 clocks after s_valid");
        void'(expected_q.pop_front());
      end
      if (m_valid === 1'b1) begin
        if (expected_q.size() == 0 || expected_q[0].due_cycle != cycle + 1) begin
          fail("m_valid with no sample due on this cycle (latency is not 2 clocks)");
          if (expected_q.size() != 0) void'(expected_q.pop_front());
        end else begin
          tag_t want;
          want = expected_q.pop_front();
          if (m_x0 !== want.x0 || m_x1 !== want.x1 || m_err !== want.err)
            fail($sformatf(
                 "forwarded data x0 %h x1 %h err %b, sent x0 %h x1 %h err %b",
                 m_x0,
                 m_x1,
                 m_err,
                 want.x0,
                 want.x1,
                 want.err
                 ));
          if (m_trig !== want.trig) fail($sformatf("m_trig %b, model %b", m_trig, want.trig));
          else if (want.trig && m_first !== want.first)
            fail($sformatf("m_first %b, model %b", m_first, want.first));
        end
      end else if (m_valid !== 1'b0) fail("m_valid unknown");
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: bench did not finish in %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // ---------------------------------------------------------------------------------------
  // Directed cases
  task automatic case_both_channels();
    set_thresh(20, 5, 4);
    cfg_ch_en   = '1;
    trig_enable = 1'b0;
    send_quiet(8, 0, 0);
    pulse_arm();
    trig_enable = 1'b1;
    send_sample(8'sd100, lanes_of(8'sd100, -8'sd100), NC'(2'b00));
    send_quiet(4, 0, 0);
    if (!model_fired) fail("directed: both-channel impulse did not fire in the model");
  endtask

  task automatic case_channel_mask();
    set_thresh(16, 4, 3);
    trig_enable = 1'b1;
    cfg_ch_en   = NC'(2'b01);
    send_quiet(8, 0, 0);
    pulse_arm();
    send_sample(8'sd0, lanes_of(8'sd0, 8'sd90), NC'(2'b00));
    send_quiet(4, 0, 0);
    send_sample(8'sd90, lanes_of(8'sd90, 8'sd0), NC'(2'b00));
    send_quiet(4, 0, 0);
    cfg_ch_en = NC'(2'b10);
    pulse_arm();
    send_sample(8'sd90, lanes_of(8'sd90, -8'sd90), NC'(2'b00));
    send_quiet(4, 0, 0);
    cfg_ch_en = '0;
    pulse_arm();
    send_sample(8'sd90, lanes_of(8'sd90, -8'sd90), NC'(2'b00));
    send_quiet(4, 0, 0);
    cfg_ch_en = '1;
  endtask

  // A level held above the threshold while the trigger is enabled does not fire; only the
  // next crossing after a release does.
  task automatic case_level_not_crossing();
    set_thresh(24, 8, 15);
    cfg_ch_en   = '1;
    trig_enable = 1'b0;
    send_quiet(6, 0, 0);
    send_quiet(3, 80, 0);
    pulse_arm();
    trig_enable = 1'b1;
    send_quiet(12, 80, 0);
    if (model_fired) fail("directed: model fired on a held level");
    send_quiet(4, 0, 0);
    send_quiet(2, 80, 0);
    send_quiet(4, 0, 0);
  endtask

  task automatic case_sw_trigger();
    set_thresh(40, 10, 2);
    cfg_ch_en   = '1;
    trig_enable = 1'b1;
    send_quiet(6, 3, -3);
    pulse_arm();
    sw_trig_req = 1'b1;
    send_quiet(3, 3, -3);
    pulse_arm();
    send_quiet(2, 3, -3);
    sw_trig_req = 1'b0;
    // Enabled but nothing pending and no crossing: no trigger.
    pulse_arm();
    send_quiet(3, 3, -3);
  endtask

  task automatic case_once_per_arm_and_enable();
    set_thresh(12, 3, 5);
    cfg_ch_en   = '1;
    trig_enable = 1'b0;
    send_quiet(4, 0, 0);
    pulse_arm();
    send_sample(8'sd60, lanes_of(8'sd60, 8'sd0), NC'(2'b00));
    send_quiet(3, 0, 0);
    trig_enable = 1'b1;
    send_sample(8'sd0, lanes_of(8'sd0, 8'sd60), NC'(2'b01));
    send_quiet(3, 0, 0);
    send_sample(8'sd60, lanes_of(8'sd60, 8'sd60), NC'(2'b10));
    send_quiet(3, 0, 0);
  endtask

  task automatic case_soft_reset();
    set_thresh(30, 6, 1);
    cfg_ch_en   = '1;
    trig_enable = 1'b1;
    send_quiet(6, 50, -50);
    send_sample(-8'sd70, lanes_of(-8'sd70, 8'sd0), NC'(2'b00));
    send_quiet(2, 50, -50);
    send_quiet(2, 120, -50);
    pulse_soft_reset();
    // Fired flag cleared: a crossing now fires without an arm.
    send_quiet(3, 0, 0);
    send_sample(8'sd0, lanes_of(8'sd0, -8'sd80), NC'(2'b00));
    send_quiet(3, 0, 0);
  endtask

  // One sample with an ABORT or soft-reset pulse on the clock `offset` from its entry clock
  // (-1 the clock before, 0 the entry clock, 1 the clock after, 2 the clock its tag is out).
  // On the entry clock or the one after, a soft reset drops the sample's baseline update and
  // trigger and an ABORT drops the trigger only; the sample is forwarded either way. With
  // drop_enable, trig_enable falls with the pulse, as meas_ctrl leaves WAIT_TRIG on ABORT.
  task automatic send_sample_pulsed(input logic [7:0] x0, input logic [8*(NC-1)-1:0] x1,
                                    input logic [NC-1:0] err, input bit is_abort, input int offset,
                                    input bit drop_enable);
    tag_t tag;
    bit   fired_before;
    bit   in_race;
    in_race = (offset == 0 || offset == 1);
    tick(4);
    check_state("before a pulsed sample");
    if (offset < 0) begin
      if (is_abort) abort = 1'b1;
      else soft_reset = 1'b1;
      if (drop_enable) trig_enable = 1'b0;
      tick(1);
      abort = 1'b0;
      soft_reset = 1'b0;
      if (!is_abort) model_reset();
    end
    s_valid = 1'b1;
    s_x0 = x0;
    s_x1 = x1;
    s_err = err;
    if (offset == 0) begin
      if (is_abort) abort = 1'b1;
      else soft_reset = 1'b1;
    end
    if (in_race && !is_abort) begin
      // No baseline update, no trigger; the unit restarts from the reset state.
      model_reset();
      tag.x0 = x0;
      tag.x1 = x1;
      tag.err = err;
      tag.trig = 1'b0;
      tag.first = '0;
      cov_soft_dropped++;
    end else begin
      fired_before = model_fired;
      tag = model_sample(x0, x1, err);
      if (in_race && tag.trig) begin
        // The trigger is dropped and so never fired: the flag stays as it was.
        tag.trig = 1'b0;
        tag.first = '0;
        model_fired = fired_before;
        cov_abort_dropped++;
      end else if (!in_race) cov_pulse_outside++;
    end
    tag.due_cycle = cycle + 3;
    expected_q.push_back(tag);
    cov_sample_count++;
    if (offset == 0 && drop_enable) trig_enable = 1'b0;
    tick(1);
    s_valid = 1'b0;
    s_x0 = 8'($urandom);
    s_x1 = (8 * (NC - 1))'($urandom);
    s_err = NC'($urandom);
    abort = 1'b0;
    soft_reset = 1'b0;
    if (offset >= 1) begin
      if (offset == 2) tick(1);
      if (is_abort) abort = 1'b1;
      else soft_reset = 1'b1;
      if (drop_enable) trig_enable = 1'b0;
      tick(1);
      abort = 1'b0;
      soft_reset = 1'b0;
      if (offset == 2 && !is_abort) model_reset();
    end
    tick(GAP_MIN - 5 - ((offset >= 1) ? offset : 0) + int'($urandom_range(0, GAP_SPREAD)));
  endtask

  // ABORT and soft reset around the entry of a crossing sample, and of a software-triggered
  // one. After a dropped trigger the fired flag is still clear: with the enable kept high the
  // next crossing fires.
  task automatic case_pulse_races();
    for (int kind = 0; kind < 2; kind++) begin
      for (int offset = -1; offset <= 2; offset++) begin
        for (int drop = 0; drop < 2; drop++) begin
          set_thresh(24, 6, 3);
          cfg_ch_en   = '1;
          trig_enable = 1'b1;
          sw_trig_req = 1'b0;
          send_quiet(3, 10, -10);
          pulse_arm();
          send_quiet(2, 10, -10);
          send_sample_pulsed(8'sd90, lanes_of(8'sd90, -8'sd60), NC'(2'b01), kind == 0, offset,
                             drop == 1);
          send_quiet(3, 10, -10);
          trig_enable = 1'b1;
          send_sample(8'sd10, lanes_of(8'sd10, 8'sd100), NC'(2'b00));
          send_quiet(3, 10, -10);
          // A software-triggered sample with no crossing.
          pulse_arm();
          trig_enable = 1'b1;
          sw_trig_req = 1'b1;
          send_sample_pulsed(8'sd12, lanes_of(8'sd12, -8'sd9), NC'(2'b10), kind == 0, offset,
                             drop == 1);
          trig_enable = 1'b1;
          send_quiet(2, 10, -10);
          sw_trig_req = 1'b0;
        end
      end
    end
  endtask

  // With more than two channels: an impulse on every subset of the channels on one sample,
  // then on all channels with CH_EN clearing each channel in turn (first = rise & CH_EN).
  task automatic case_channel_subsets();
    logic [8*(NC-1)-1:0] lanes;
    set_thresh(20, 5, 4);
    trig_enable = 1'b1;
    for (int mask = 1; mask < (1 << NC) + NC; mask++) begin
      logic [NC-1:0] hit;
      hit = (mask < (1 << NC)) ? NC'(mask) : '1;
      cfg_ch_en = (mask < (1 << NC)) ? '1 : ~(NC'(1) << (mask - (1 << NC)));
      send_quiet(6, 0, 0);
      pulse_arm();
      for (int c = 1; c < NC; c++)
      lanes[8*(c-1)+:8] = hit[c] ? ((c % 2 == 0) ? 8'sd100 : -8'sd90) : 8'sd0;
      send_sample(hit[0] ? 8'sd110 : 8'sd0, lanes, '0);
      send_quiet(4, 0, 0);
      if (!model_fired) fail($sformatf("directed: impulse on channels %b did not fire", hit));
    end
    cfg_ch_en = '1;
  endtask

  // ---------------------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    soft_reset = 1'b0;
    abort = 1'b0;
    arm = 1'b0;
    trig_enable = 1'b0;
    sw_trig_req = 1'b0;
    cfg_ch_en = '1;
    set_thresh(32, 8, 4);
    s_valid = 1'b0;
    s_x0 = 8'($urandom);
    s_x1 = 8'($urandom);
    s_err = '0;
    model_reset();
    tick(6);
    rst_n = 1'b1;
    tick(4);
    check_state("after hard reset");

    case_both_channels();
    case_channel_mask();
    case_level_not_crossing();
    case_sw_trigger();
    case_once_per_arm_and_enable();
    case_soft_reset();
    case_pulse_races();
    if (NC > 2) case_channel_subsets();

    for (int segment = 0; segment < RANDOM_SEGMENTS; segment++) begin
      random_thresh();
      cfg_ch_en   = NC'($urandom);
      trig_enable = $urandom_range(0, 3) != 0;
      sw_trig_req = $urandom_range(0, 5) == 0;
      if ($urandom_range(0, 1) == 0) pulse_arm();
      if ($urandom_range(0, 7) == 0) pulse_soft_reset();
      if (segment % 6 == 5) random_stream(60);
      else impulse_stream(180);
    end

    sw_trig_req = 1'b0;
    send_quiet(2, 0, 0);
    tick(8);
    if (expected_q.size() != 0) fail($sformatf("%0d tagged samples never came", expected_q.size()));
    if (cov_fire_ch0 == 0) fail("cover: no trigger by channel 0 alone");
    if (cov_fire_ch1 == 0) fail("cover: no trigger by channel 1 alone");
    if (cov_fire_both == 0) fail("cover: no trigger by both channels on one sample");
    if (cov_fire_sw == 0) fail("cover: no software trigger without a crossing");
    if (cov_blocked_fired == 0) fail("cover: no crossing after the trigger fired");
    if (cov_blocked_disabled == 0) fail("cover: no crossing while disabled");
    if (cov_blocked_masked == 0) fail("cover: no crossing on a disabled channel");
    if (cov_release == 0) fail("cover: no detector release");
    // Two pulse kinds, two race clocks, enable kept or dropped, a crossing and a software
    // trigger: 8 samples of each kind land in the race.
    if (cov_abort_dropped != 8)
      fail($sformatf("cover: %0d triggers dropped by an ABORT pulse, expected 8", cov_abort_dropped
           ));
    if (cov_soft_dropped != 8)
      fail($sformatf("cover: %0d samples dropped by a soft reset, expected 8", cov_soft_dropped));
    if (cov_pulse_outside == 0) fail("cover: no pulse outside a sample's two entry clocks");
    if (NC > 2) begin
      if (cov_fire_other == 0) fail("cover: no trigger by one of channels 2 and up alone");
      for (int mask = 1; mask < (1 << NC); mask++)
      if (!cov_first_mask.exists(mask))
        fail($sformatf("cover: no trigger with first %b", NC'(mask)));
    end
    $display(
        "trig_unit: %0d channels, %0d samples, fired ch0 %0d ch1 %0d several %0d other %0d sw %0d",
        NC, cov_sample_count, cov_fire_ch0, cov_fire_ch1, cov_fire_both, cov_fire_other,
        cov_fire_sw);
    $display("trig_unit: triggers dropped by ABORT %0d, samples dropped by soft reset %0d",
             cov_abort_dropped, cov_soft_dropped);
    if (error_count == 0) $display("PASS trig_unit");
    else $display("FAIL trig_unit: %0d errors", error_count);
    $finish;
  end

endmodule
