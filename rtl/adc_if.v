// Two-channel serial ADC interface: a free-running sample timebase that drives the shared
// sclk and the start lines, two synchronized deserializers and the sample strobe.
// One frame per SAMPLE_DIV clocks; a bad frame repeats the channel's previous sample.
`include "loran_delay_defs.vh"

module adc_if #(
    parameter integer SAMPLE_DIV = `LD_SAMPLE_DIV,
    parameter integer LEAD_BITS  = `LD_LEAD_BITS
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       soft_reset,
    output wire       m_adc_sclk,
    output wire       m_adc0_start,
    output wire       m_adc1_start,
    input  wire       m_adc0_sdata,
    input  wire       m_adc1_sdata,
    output wire       sample_valid,
    output wire [7:0] sample_x0,
    output wire [7:0] sample_x1,
    output wire [1:0] sample_err
);

  // Elaboration checks: the divide-by-4 sclk needs whole sclk periods per sample period, and
  // the frame, trigger and correlator sweep must fit in one period.
  localparam integer MIN_SAMPLE_DIV = 768;
  localparam integer MAX_LEAD_BITS = 16;
  localparam integer SCLK_DIV = 4;

  generate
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

  // Timebase: touched by the hard reset only, so soft reset leaves the start period intact.
  reg  [PHASE_WIDTH-1:0] phase_reg;
  reg  [PHASE_WIDTH-1:0] phase_next;

  // Registered ADC pins and sample strobe.
  reg                    sclk_reg;
  reg                    start_reg;
  reg                    sample_valid_reg;

  // Deserializers: the 8 kept code bits (bits 11..4) and a flag for any nonzero leading bit.
  reg  [            7:0] code0_reg;
  reg  [            7:0] code0_next;
  reg  [            7:0] code1_reg;
  reg  [            7:0] code1_next;
  reg                    lead_err0_reg;
  reg                    lead_err0_next;
  reg                    lead_err1_reg;
  reg                    lead_err1_next;

  // A soft reset while the frame is in flight spoils both channels of that frame.
  reg                    cut_reg;
  reg                    cut_next;

  // Output samples; each also serves as the value repeated for a bad frame.
  reg  [            7:0] sample_x0_reg;
  reg  [            7:0] sample_x0_next;
  reg  [            7:0] sample_x1_reg;
  reg  [            7:0] sample_x1_next;
  reg  [            1:0] sample_err_reg;
  reg  [            1:0] sample_err_next;

  wire                   sdata0_sync;
  wire                   sdata1_sync;

  // Phase decode.
  wire                   at_frame_begin;
  wire                   at_sample_phase;
  wire                   in_frame;
  wire                   take_bit;
  wire                   take_lead_bit;
  wire                   take_code_bit;
  wire                   bad0;
  wire                   bad1;

  sync_2ff u_sync_sdata0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(m_adc0_sdata),
      .sync_out(sdata0_sync)
  );

  sync_2ff u_sync_sdata1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(m_adc1_sdata),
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
  assign bad0 = lead_err0_reg || cut_reg;
  assign bad1 = lead_err1_reg || cut_reg;

  always @* begin
    phase_next = (phase_reg == PHASE_LAST) ? {PHASE_WIDTH{1'b0}} : phase_reg + 1'b1;
  end

  // Frame state restarts with each start pulse. Code bits 3..0 are taken and dropped.
  always @* begin
    code0_next     = take_code_bit ? {code0_reg[6:0], sdata0_sync} : code0_reg;
    code1_next     = take_code_bit ? {code1_reg[6:0], sdata1_sync} : code1_reg;
    lead_err0_next = !at_frame_begin && lead_err0_reg;
    lead_err1_next = !at_frame_begin && lead_err1_reg;
    if (take_lead_bit) begin
      lead_err0_next = lead_err0_reg || sdata0_sync;
      lead_err1_next = lead_err1_reg || sdata1_sync;
    end
    cut_next = (!at_frame_begin && cut_reg) || (soft_reset && in_frame);
  end

  // Offset-binary code to two's complement: invert the MSB of the kept bits.
  always @* begin
    sample_x0_next  = sample_x0_reg;
    sample_x1_next  = sample_x1_reg;
    sample_err_next = sample_err_reg;
    if (at_sample_phase) begin
      sample_x0_next  = bad0 ? sample_x0_reg : {~code0_reg[7], code0_reg[6:0]};
      sample_x1_next  = bad1 ? sample_x1_reg : {~code1_reg[7], code1_reg[6:0]};
      sample_err_next = {bad1, bad0};
    end
  end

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
      sample_err_reg   <= 2'b00;
    end else begin
      phase_reg        <= phase_next;
      sclk_reg         <= phase_reg[1];
      start_reg        <= (phase_reg < PHASE_START_END);
      sample_valid_reg <= at_sample_phase;
      lead_err0_reg    <= lead_err0_next;
      lead_err1_reg    <= lead_err1_next;
      cut_reg          <= cut_next;
      sample_x0_reg    <= sample_x0_next;
      sample_x1_reg    <= sample_x1_next;
      sample_err_reg   <= sample_err_next;
    end
  end

  // The kept code bits are fully reloaded by every frame before the strobe reads them.
  always @(posedge clk) begin
    code0_reg <= code0_next;
    code1_reg <= code1_next;
  end

  // sclk is high after edges of phase 2 and 3 mod 4: it rises mid-start and falls on phase 0
  // mod 4. Both start lines come from one flop: the converters are started together.
  assign m_adc_sclk   = sclk_reg;
  assign m_adc0_start = start_reg;
  assign m_adc1_start = start_reg;
  assign sample_valid = sample_valid_reg;
  assign sample_x0    = sample_x0_reg;
  assign sample_x1    = sample_x1_reg;
  assign sample_err   = sample_err_reg;

endmodule
