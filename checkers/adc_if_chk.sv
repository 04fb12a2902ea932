// Timing checker for adc_if: exact start period and width, sclk waveform and phase, one
// sample strobe per period at its fixed phase, frame length and the bad-frame rules of every
// channel (channels 1 and up packed in 8-bit lanes on sample_x1).
module adc_if_chk #(
    parameter int SAMPLE_DIV   = 1136,
    parameter int LEAD_BITS    = 4,
    parameter int NUM_CHANNELS = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          soft_reset,
    input logic                          sclk,
    input logic                          start0,
    input logic                          start1,
    input logic                          sample_valid,
    input logic [                   7:0] sample_x0,
    input logic [8*(NUM_CHANNELS-1)-1:0] sample_x1,
    input logic [      NUM_CHANNELS-1:0] sample_err,
    // internal: timebase phase and the deserializer's bit-take strobe
    input logic [$clog2(SAMPLE_DIV)-1:0] phase,
    input logic                          take_bit
);

  localparam int SCLK_DIV = 4;
  localparam int START_CLOCKS = 4;
  localparam int FRAME_BITS = LEAD_BITS + 12;
  localparam int SAMPLE_PHASE = 54 + SCLK_DIV * LEAD_BITS;
  // The first bit is taken 9 clocks after the edge that raises start (phase 0).
  localparam int FIRST_TAKE_DELAY = 8;
  localparam int COUNT_WIDTH = $clog2(FRAME_BITS + 2);
  localparam int SINCE_WIDTH = $clog2(SAMPLE_DIV + 2);
  localparam logic [COUNT_WIDTH-1:0] FRAME_COUNT = COUNT_WIDTH'(FRAME_BITS);
  localparam logic [SINCE_WIDTH-1:0] SINCE_MAX = SINCE_WIDTH'(SAMPLE_DIV + 1);
  localparam logic [SINCE_WIDTH-1:0] SINCE_STROBE = SINCE_WIDTH'(SAMPLE_PHASE);

  logic rst_n_prev;
  logic start_prev;
  logic start_rise;
  logic [COUNT_WIDTH-1:0] bits_taken;
  logic [SINCE_WIDTH-1:0] since_start;
  logic cut_seen;
  logic in_frame;
  localparam int PHASE_WIDTH = $clog2(SAMPLE_DIV);
  logic [PHASE_WIDTH-1:0] model_phase;
  logic start_model;
  logic sclk_model;
  logic valid_model;

  assign start_rise = start0 && !start_prev;
  assign in_frame   = (int'(phase) < SAMPLE_PHASE);

  // Clocks and bits taken since the last start rise (saturating; "never" after reset), and
  // whether a soft reset hit the frame in flight.
  always_ff @(posedge clk) rst_n_prev <= rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_prev  <= 1'b0;
      since_start <= SINCE_MAX;
      bits_taken  <= '0;
      cut_seen    <= 1'b0;
    end else begin
      start_prev <= start0;
      if (start_rise) since_start <= SINCE_WIDTH'(1);
      else if (since_start != SINCE_MAX) since_start <= since_start + 1'b1;
      if (start_rise) bits_taken <= take_bit ? COUNT_WIDTH'(1) : '0;
      else if (take_bit) bits_taken <= bits_taken + 1'b1;
      if (phase == '0) cut_seen <= soft_reset;
      else if (soft_reset && in_frame) cut_seen <= 1'b1;
    end
  end

  // Output schedule of the specification's timebase, kept here from the reset alone: in the
  // cycle after an edge of phase p, both start lines are high for p in 0..3, sclk for p mod 4
  // in 2..3, and the strobe for p = SAMPLE_PHASE.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_phase <= '0;
      start_model <= 1'b0;
      sclk_model  <= 1'b0;
      valid_model <= 1'b0;
    end else begin
      model_phase <= (model_phase == PHASE_WIDTH'(SAMPLE_DIV - 1)) ? '0 : model_phase + 1'b1;
      start_model <= (int'(model_phase) < START_CLOCKS);
      sclk_model  <= model_phase[1];
      valid_model <= (int'(model_phase) == SAMPLE_PHASE);
    end
  end

  property p_start_lines;
    @(posedge clk) disable iff (!rst_n) (start0 == start_model) && (start1 == start_model);
  endproperty
  a_start_lines :
  assert property (p_start_lines)
  else $error("adc_if: start lines %b%b, the timebase gives %b", start1, start0, start_model);

  property p_sclk_schedule;
    @(posedge clk) disable iff (!rst_n) sclk == sclk_model;
  endproperty
  a_sclk_schedule :
  assert property (p_sclk_schedule)
  else $error("adc_if: sclk %b, the timebase gives %b", sclk, sclk_model);

  property p_strobe_schedule;
    @(posedge clk) disable iff (!rst_n) sample_valid == valid_model;
  endproperty
  a_strobe_schedule :
  assert property (p_strobe_schedule)
  else $error("adc_if: sample strobe %b, the timebase gives %b", sample_valid, valid_model);

  // Start lines: the first on the edge after reset release, then exactly every SAMPLE_DIV
  // clocks, each pulse exactly START_CLOCKS clocks long.
  property p_first_start;
    @(posedge clk) disable iff (!rst_n) $rose(
        rst_n
    ) |=> start_rise;
  endproperty
  a_first_start :
  assert property (p_first_start)
  else $error("adc_if: no start on the first edge after reset release");

  property p_start_at_phase0;
    @(posedge clk) disable iff (!rst_n) (phase == '0) |=> start_rise;
  endproperty
  a_start_at_phase0 :
  assert property (p_start_at_phase0)
  else $error("adc_if: start does not rise after the edge of phase 0");

  property p_start_period;
    @(posedge clk) disable iff (!rst_n) start_rise |=> !start_rise [* (SAMPLE_DIV - 1)] ##1
      start_rise;
  endproperty
  a_start_period :
  assert property (p_start_period)
  else $error("adc_if: start period is not %0d clocks", SAMPLE_DIV);

  property p_start_width;
    @(posedge clk) disable iff (!rst_n) start_rise |-> start0 [* START_CLOCKS] ##1 !start0;
  endproperty
  a_start_width :
  assert property (p_start_width)
  else $error("adc_if: start not high exactly %0d clocks", START_CLOCKS);

  // sclk: divide-by-4 with 2 clocks high and 2 low, rising in the middle of the start pulse.
  // $rose on the clock after a reset edge compares with the clock before that edge: a rise
  // there fails, as the reset edge leaves sclk low.
  property p_sclk_wave;
    @(posedge clk) disable iff (!rst_n) $rose(
        sclk
    ) |-> rst_n_prev ##1 sclk ##1 !sclk ##1 !sclk ##1 sclk;
  endproperty
  a_sclk_wave :
  assert property (p_sclk_wave)
  else $error("adc_if: sclk is not 2 clocks high, 2 low");

  property p_sclk_phase;
    @(posedge clk) disable iff (!rst_n) start_rise |-> !sclk ##1 !sclk ##1 sclk ##1 sclk;
  endproperty
  a_sclk_phase :
  assert property (p_sclk_phase)
  else $error("adc_if: sclk not rising 2 clocks after start");

  // Exactly one strobe per period, SAMPLE_PHASE clocks after the start rise.
  property p_strobe_in_period;
    @(posedge clk) disable iff (!rst_n) start_rise |-> !sample_valid [* SAMPLE_PHASE] ##1
      sample_valid ##1 !sample_valid [* (SAMPLE_DIV - SAMPLE_PHASE - 1)];
  endproperty
  a_strobe_in_period :
  assert property (p_strobe_in_period)
  else $error("adc_if: strobe not once per period at phase %0d", SAMPLE_PHASE);

  property p_strobe_after_start;
    @(posedge clk) disable iff (!rst_n) sample_valid |-> (since_start == SINCE_STROBE);
  endproperty
  a_strobe_after_start :
  assert property (p_strobe_after_start)
  else $error("adc_if: strobe without a start %0d clocks before", SAMPLE_PHASE);

  // Frame: the first bit is taken FIRST_TAKE_DELAY clocks after the start rise, one bit per
  // sclk period, and exactly LEAD_BITS + 12 bits before the strobe.
  property p_first_take;
    @(posedge clk) disable iff (!rst_n) start_rise |-> ##FIRST_TAKE_DELAY take_bit;
  endproperty
  a_first_take :
  assert property (p_first_take)
  else $error("adc_if: first frame bit not taken %0d clocks after start", FIRST_TAKE_DELAY);

  property p_take_spacing;
    @(posedge clk) disable iff (!rst_n) take_bit |=> !take_bit [* (SCLK_DIV - 1)];
  endproperty
  a_take_spacing :
  assert property (p_take_spacing)
  else $error("adc_if: frame bits taken closer than one sclk period");

  property p_frame_length;
    @(posedge clk) disable iff (!rst_n) sample_valid |-> (bits_taken == FRAME_COUNT);
  endproperty
  a_frame_length :
  assert property (p_frame_length)
  else $error("adc_if: %0d bits taken in a frame, expected %0d", bits_taken, FRAME_BITS);

  property p_no_take_after_frame;
    @(posedge clk) disable iff (!rst_n) take_bit |-> (bits_taken < FRAME_COUNT);
  endproperty
  a_no_take_after_frame :
  assert property (p_no_take_after_frame)
  else $error("adc_if: bit taken past the end of the frame");

  // Samples change only with the strobe (or by the hard reset, which may be one clock long);
  // a bad frame repeats the previous value, and a soft reset in flight spoils both channels.
  property p_samples_hold;
    @(posedge clk) disable iff (!rst_n) (!sample_valid && rst_n_prev) |-> ($stable(
        sample_x0
    ) && $stable(
        sample_x1
    ) && $stable(
        sample_err
    ));
  endproperty
  a_samples_hold :
  assert property (p_samples_hold)
  else $error("adc_if: sample outputs changed without a strobe");

  // The clock after a hard reset edge, which p_samples_hold leaves out: the samples show the
  // repeat value 0 that a bad first frame must give.
  property p_hard_reset_samples;
    @(posedge clk) disable iff (!rst_n) !rst_n_prev |-> (sample_x0 == '0 && sample_x1 == '0);
  endproperty
  a_hard_reset_samples :
  assert property (p_hard_reset_samples)
  else $error("adc_if: samples %0d, %0d not 0 after a hard reset", sample_x0, sample_x1);

  // Every channel's sample, lane c for channel c.
  wire [8*NUM_CHANNELS-1:0] samples = {sample_x1, sample_x0};

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : gen_channel
    property p_repeat;
      @(posedge clk) disable iff (!rst_n) (sample_valid && sample_err[ch]) |-> $stable(
          samples[8*ch+:8]
      ) && rst_n_prev;
    endproperty
    a_repeat :
    assert property (p_repeat)
    else $error("adc_if: bad frame on channel %0d did not repeat the previous sample", ch);

    // Cover point: this channel's bad frame alone.
    c_err :
    cover property (@(posedge clk) disable iff (!rst_n)
        sample_valid && sample_err == NUM_CHANNELS'(1 << ch));
  end

  property p_cut_frame_bad;
    @(posedge clk) disable iff (!rst_n) (sample_valid && cut_seen) |-> (sample_err == '1);
  endproperty
  a_cut_frame_bad :
  assert property (p_cut_frame_bad)
  else $error("adc_if: frame cut by soft reset not flagged on every channel");

  // Cover points: a soft reset inside and outside the frame, a hard reset in mid-frame.
  c_soft_reset_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n) soft_reset && in_frame);
  c_soft_reset_outside_frame :
  cover property (@(posedge clk) disable iff (!rst_n) soft_reset && !in_frame);
  c_hard_reset_mid_frame :
  cover property (@(posedge clk) $fell(rst_n) && $past(in_frame && !start0));

endmodule
