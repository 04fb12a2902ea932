// Serial ADC interface for NUM_CHANNELS converters: a free-running sample timebase that drives
// the shared sclk and the start lines, one synchronized deserializer per channel and the
// sample strobe. One frame per SAMPLE_DIV clocks; a bad frame repeats the channel's sample.
// Channels 1 and up share the *1 ports, packed from channel 1 in the low lane up.
`include "loran_delay_defs.vh"

module adc_if #(
    parameter integer SAMPLE_DIV   = `LD_SAMPLE_DIV,
    parameter integer LEAD_BITS    = `LD_LEAD_BITS,
    parameter integer NUM_CHANNELS = 2
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          soft_reset,
    output wire                          m_adc_sclk,
    output wire                          m_adc0_start,
    output wire                          m_adc1_start,
    input  wire                          m_adc0_sdata,
    input  wire [      NUM_CHANNELS-2:0] m_adc1_sdata,
    output wire                          sample_valid,
    output wire [                   7:0] sample_x0,
    output wire [8*(NUM_CHANNELS-1)-1:0] sample_x1,
    output wire [      NUM_CHANNELS-1:0] sample_err
);

  // Elaboration checks: the divide-by-4 sclk needs whole sclk periods per sample period, and
  // the frame, trigger and correlator sweep must fit in one period.
  localparam integer MIN_SAMPLE_DIV = 768;
  localparam integer MAX_LEAD_BITS = 16;
  localparam integer SCLK_DIV = 4;
  // Two converters (loran_delay) or four (loran_delay4): the top-level plans exist for those.
  localparam integer CHANNELS_TWO = 2;
  localparam integer CHANNELS_FOUR = 4;

  generate
    if (NUM_CHANNELS != CHANNELS_TWO && NUM_CHANNELS != CHANNELS_FOUR) begin : gen_bad_channels
      adc_if_illegal_num_channels u_illegal_num_channels ();
    end
    if ((SAMPLE_DIV % SCLK_DIV) != 0 || SAMPLE_DIV < MIN_SAMPLE_DIV) begin : gen_bad_sample_div
      adc_if_illegal_sample_div u_illegal_sample_div ();
    end
    if (LEAD_BITS < 0 || LEAD_BITS > MAX_LEAD_BITS) begin : gen_bad_lead_bits
      adc_if_illegal_lead_bits u_illegal_lead_bits ();
    end
  endgenerate

  // Timebase phases. Bit i of a frame is launched on the sclk fall after the edge of phase
  // 4 + 4i; the first synchronizer flop samples the pin 3 clocks later, so the synchronized
  // bit is taken 5 clocks after the launch. The strobe follows the edge after the last take.
  localparam integer PHASE_WIDTH = $clog2(SAMPLE_DIV);
  localparam integer FRAME_BITS = LEAD_BITS + `LD_ADC_BITS;
  localparam integer FIRST_TAKE_PHASE = `LD_FIRST_LAUNCH_PHASE + `LD_CAPTURE_OFFSET;
  localparam integer LAST_TAKE_PHASE = FIRST_TAKE_PHASE + SCLK_DIV * (FRAME_BITS - 1);
  localparam integer FIRST_CODE_PHASE = FIRST_TAKE_PHASE + SCLK_DIV * LEAD_BITS;
  localparam integer LAST_KEPT_PHASE = FIRST_CODE_PHASE + SCLK_DIV * (`LD_SAMPLE_BITS - 1);
  localparam integer SAMPLE_PHASE = `LD_SAMPLE_PHASE_BASE + SCLK_DIV * LEAD_BITS;
  localparam integer TAKE_SUBPHASE = FIRST_TAKE_PHASE % SCLK_DIV;

  localparam integer LAST_PHASE = SAMPLE_DIV - 1;
  localparam integer START_END_PHASE = `LD_START_PHASE + `LD_START_CLOCKS;

  localparam [PHASE_WIDTH-1:0] PHASE_LAST = LAST_PHASE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] PHASE_FRAME_BEGIN = `LD_START_PHASE;
  localparam [PHASE_WIDTH-1:0] PHASE_START_END = START_END_PHASE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] PHASE_FIRST_TAKE = FIRST_TAKE_PHASE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] PHASE_LAST_TAKE = LAST_TAKE_PHASE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] PHASE_FIRST_CODE = FIRST_CODE_PHASE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] PHASE_LAST_KEPT = LAST_KEPT_PHASE[PHASE_WIDTH-1:0];
  localparam [PHASE_WIDTH-1:0] PHASE_SAMPLE = SAMPLE_PHASE[PHASE_WIDTH-1:0];
  localparam [1:0] SUBPHASE_TAKE = TAKE_SUBPHASE[1:0];

  localparam integer SAMPLE_W = `LD_SAMPLE_BITS;
  localparam integer LANES_W = SAMPLE_W * NUM_CHANNELS;

  // Timebase: touched by the hard reset only, so soft reset leaves the start period intact.
  reg  [ PHASE_WIDTH-1:0] phase_reg;
  reg  [ PHASE_WIDTH-1:0] phase_next;

  // Registered ADC pins and sample strobe.
  reg                     sclk_reg;
  reg                     start_reg;
  reg                     sample_valid_reg;

  // Deserializers: the 8 kept code bits (bits 11..4) and a flag for any nonzero leading bit.
  // Channels 0 and 1 here, channels 2 and up in their generate blocks below.
  reg  [             7:0] code0_reg;
  reg  [             7:0] code1_reg;
  reg                     lead_err0_reg;
  reg                     lead_err1_reg;

  // A soft reset while the frame is in flight spoils every channel of that frame.
  reg                     cut_reg;
  reg                     cut_next;

  // Output samples; each also serves as the value repeated for a bad frame.
  reg  [             7:0] sample_x0_reg;
  reg  [             7:0] sample_x1_reg;
  reg  [NUM_CHANNELS-1:0] sample_err_reg;
  reg  [NUM_CHANNELS-1:0] sample_err_next;

  wire                    sdata0_sync;
  wire                    sdata1_sync;

  // Every channel's frame state as vectors over the channel index, lane c for channel c.
  wire [NUM_CHANNELS-1:0] sdata_sync;
  wire [     LANES_W-1:0] code_q;
  wire [     LANES_W-1:0] code_next;
  wire [NUM_CHANNELS-1:0] lead_err_q;
  wire [NUM_CHANNELS-1:0] lead_err_next;
  wire [     LANES_W-1:0] sample_q;
  wire [     LANES_W-1:0] sample_next;
  wire [NUM_CHANNELS-1:0] bad;

  // Phase decode.
  wire                    at_frame_begin;
  wire                    at_sample_phase;
  wire                    in_frame;
  wire                    take_bit;
  wire                    take_lead_bit;
  wire                    take_code_bit;

  sync_2ff u_sync_sdata0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(m_adc0_sdata),
      .sync_out(sdata0_sync)
  );

  sync_2ff u_sync_sdata1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(m_adc1_sdata[0]),
      .sync_out(sdata1_sync)
  );

  assign at_frame_begin = (phase_reg == PHASE_FRAME_BEGIN);
  assign at_sample_phase = (phase_reg == PHASE_SAMPLE);
  assign in_frame = (phase_reg < PHASE_SAMPLE);
  assign take_bit = (phase_reg[1:0] == SUBPHASE_TAKE) &&
                    (phase_reg >= PHASE_FIRST_TAKE) &&
                    (phase_reg <= PHASE_LAST_TAKE);
  assign take_lead_bit = take_bit && (phase_reg < PHASE_FIRST_CODE);
  assign take_code_bit = take_bit && (phase_reg >= PHASE_FIRST_CODE) &&
                         (phase_reg <= PHASE_LAST_KEPT);
  assign bad = lead_err_q | {NUM_CHANNELS{cut_reg}};

  always @* begin
    phase_next = (phase_reg == PHASE_LAST) ? {PHASE_WIDTH{1'b0}} : phase_reg + 1'b1;
  end

  always @* begin
    cut_next = (!at_frame_begin && cut_reg) || (soft_reset && in_frame);
  end

  always @* begin
    sample_err_next = at_sample_phase ? bad : sample_err_reg;
  end

  assign sdata_sync[1:0] = {sdata1_sync, sdata0_sync};
  assign code_q[15:0]    = {code1_reg, code0_reg};
  assign lead_err_q[1:0] = {lead_err1_reg, lead_err0_reg};
  assign sample_q[15:0]  = {sample_x1_reg, sample_x0_reg};

  // One deserializer per channel. Frame state restarts with each start pulse; code bits 3..0
  // are taken and dropped. Offset-binary code to two's complement: invert the MSB of the kept
  // bits.
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : gen_channel
      assign code_next[SAMPLE_W*ch+:SAMPLE_W] = take_code_bit ?
          {code_q[SAMPLE_W*ch+:SAMPLE_W-1], sdata_sync[ch]} : code_q[SAMPLE_W*ch+:SAMPLE_W];
      assign lead_err_next[ch] = take_lead_bit ? (lead_err_q[ch] || sdata_sync[ch]) :
          (!at_frame_begin && lead_err_q[ch]);
      assign sample_next[SAMPLE_W*ch+:SAMPLE_W] = (!at_sample_phase || bad[ch]) ?
          sample_q[SAMPLE_W*ch+:SAMPLE_W] :
          {~code_q[SAMPLE_W*ch+SAMPLE_W-1], code_q[SAMPLE_W*ch+:SAMPLE_W-1]};
    end

    // Channels 2 and up: their synchronizer and registers, with the resets of channel 1.
    for (ch = CHANNELS_TWO; ch < NUM_CHANNELS; ch = ch + 1) begin : gen_extra_channel
      reg [SAMPLE_W-1:0] code_reg;
      reg                lead_err_reg;
      reg [SAMPLE_W-1:0] sample_reg;

      sync_2ff u_sync_sdata (
          .clk     (clk),
          .rst_n   (rst_n),
          .async_in(m_adc1_sdata[ch-1]),
          .sync_out(sdata_sync[ch])
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          lead_err_reg <= 1'b0;
          sample_reg   <= {SAMPLE_W{1'b0}};
        end else begin
          lead_err_reg <= lead_err_next[ch];
          sample_reg   <= sample_next[SAMPLE_W*ch+:SAMPLE_W];
        end
      end

      always @(posedge clk) begin
        code_reg <= code_next[SAMPLE_W*ch+:SAMPLE_W];
      end

      assign code_q[SAMPLE_W*ch+:SAMPLE_W]   = code_reg;
      assign lead_err_q[ch]                  = lead_err_reg;
      assign sample_q[SAMPLE_W*ch+:SAMPLE_W] = sample_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg        <= {PHASE_WIDTH{1'b0}};
      sclk_reg         <= 1'b0;
      start_reg        <= 1'b0;
      sample_valid_reg <= 1'b0;
      lead_err0_reg    <= 1'b0;
      lead_err1_reg    <= 1'b0;
      cut_reg          <= 1'b0;
      sample_x0_reg    <= 8'd0;
      sample_x1_reg    <= 8'd0;
      sample_err_reg   <= {NUM_CHANNELS{1'b0}};
    end else begin
      phase_reg        <= phase_next;
      sclk_reg         <= phase_reg[1];
      start_reg        <= (phase_reg < PHASE_START_END);
      sample_valid_reg <= at_sample_phase;
      lead_err0_reg    <= lead_err_next[0];
      lead_err1_reg    <= lead_err_next[1];
      cut_reg          <= cut_next;
      sample_x0_reg    <= sample_next[7:0];
      sample_x1_reg    <= sample_next[15:8];
      sample_err_reg   <= sample_err_next;
    end
  end

  // The kept code bits are fully reloaded by every frame before the strobe reads them.
  always @(posedge clk) begin
    code0_reg <= code_next[7:0];
    code1_reg <= code_next[15:8];
  end

  // sclk is high after edges of phase 2 and 3 mod 4: it rises mid-start and falls on phase 0
  // mod 4. Both start lines come from one flop: the converters are started together.
  assign m_adc_sclk   = sclk_reg;
  assign m_adc0_start = start_reg;
  assign m_adc1_start = start_reg;
  assign sample_valid = sample_valid_reg;
  assign sample_x0    = sample_x0_reg;
  assign sample_x1    = sample_q[LANES_W-1:SAMPLE_W];
  assign sample_err   = sample_err_reg;

endmodule
