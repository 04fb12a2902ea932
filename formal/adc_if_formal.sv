// Formal harness of adc_if: a phase model written from the specification (edge t of the run
// has phase t mod SAMPLE_DIV) predicts sclk, the start lines, the strobe, the bit-take phases
// and the sample of every frame; counters measure the start period and width, the sclk half
// period, the strobes per period and the bits per frame.
`include "loran_delay_defs.vh"

module adc_if_formal #(
    parameter integer SAMPLE_DIV = `LD_SAMPLE_DIV,
    parameter integer LEAD_BITS  = `LD_LEAD_BITS
) (
    input wire clk,
    input wire rst_n,
    input wire soft_reset,
    input wire sdata0,
    input wire sdata1
);

  localparam integer FRAME_BITS = LEAD_BITS + 12;
  localparam integer SAMPLE_PHASE = 54 + 4 * LEAD_BITS;
  localparam integer START_CLOCKS = 4;
  localparam integer SCLK_HALF = 2;
  // The pin is sampled at phase 7 + 4i and the synchronized bit taken at 9 + 4i.
  localparam integer FIRST_PIN_PHASE = 7;
  localparam integer FIRST_TAKE_PHASE = 9;
  localparam integer PHASE_W = $clog2(SAMPLE_DIV);
  localparam integer COUNT_W = $clog2(SAMPLE_DIV + 2);
  localparam integer BITS_W = 6;

  wire       sclk;
  wire       start0;
  wire       start1;
  wire       sample_valid;
  wire [7:0] sample_x0;
  wire [7:0] sample_x1;
  wire [1:0] sample_err;

  adc_if #(
      .SAMPLE_DIV(SAMPLE_DIV),
      .LEAD_BITS (LEAD_BITS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .m_adc_sclk  (sclk),
      .m_adc0_start(start0),
      .m_adc1_start(start1),
      .m_adc0_sdata(sdata0),
      .m_adc1_sdata(sdata1),
      .sample_valid(sample_valid),
      .sample_x0   (sample_x0),
      .sample_x1   (sample_x1),
      .sample_err  (sample_err)
  );

  // The run starts in reset; afterwards rst_n, soft_reset and both pins are free.
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // ---------------------------------------------------------------------------------------
  // Phase model: edge_phase is the phase of the coming edge, last_phase that of the edge
  // before, last_run whether that edge saw rst_n high (registered outputs follow it).
  reg [PHASE_W-1:0] edge_phase_reg;
  reg [PHASE_W-1:0] last_phase_reg;
  reg               last_run_reg;

  always @(posedge clk) begin
    last_phase_reg <= edge_phase_reg;
    last_run_reg   <= rst_n;
    if (!rst_n) edge_phase_reg <= {PHASE_W{1'b0}};
    else if (edge_phase_reg == SAMPLE_DIV - 1) edge_phase_reg <= {PHASE_W{1'b0}};
    else edge_phase_reg <= edge_phase_reg + 1'b1;
  end

  wire sclk_model = last_run_reg && last_phase_reg[1];
  wire start_model = last_run_reg && (last_phase_reg < START_CLOCKS);
  wire valid_model = last_run_reg && (last_phase_reg == SAMPLE_PHASE);

  // The coming edge takes a frame bit / samples a pin for a frame bit (i = 0..FRAME_BITS-1).
  wire take_phase = (edge_phase_reg >= FIRST_TAKE_PHASE) &&
      (edge_phase_reg <= FIRST_TAKE_PHASE + 4 * (FRAME_BITS - 1)) &&
      (edge_phase_reg[1:0] == FIRST_TAKE_PHASE % 4);
  wire pin_phase = (edge_phase_reg >= FIRST_PIN_PHASE) &&
      (edge_phase_reg <= FIRST_PIN_PHASE + 4 * (FRAME_BITS - 1)) &&
      (edge_phase_reg[1:0] == FIRST_PIN_PHASE % 4);
  wire lead_pin_phase = pin_phase && (edge_phase_reg < FIRST_PIN_PHASE + 4 * LEAD_BITS);
  wire code_pin_phase = pin_phase && !lead_pin_phase;
  // A leading bit on its way through the synchronizer: in the first flop before the edge
  // 8 + 4i, in the second before 9 + 4i.
  wire lead_pend_meta = (edge_phase_reg >= FIRST_PIN_PHASE + 1) &&
      (edge_phase_reg < FIRST_PIN_PHASE + 1 + 4 * LEAD_BITS) &&
      (edge_phase_reg[1:0] == (FIRST_PIN_PHASE + 1) % 4);
  wire lead_pend_sync = (edge_phase_reg >= FIRST_TAKE_PHASE) &&
      (edge_phase_reg < FIRST_TAKE_PHASE + 4 * LEAD_BITS) &&
      (edge_phase_reg[1:0] == FIRST_TAKE_PHASE % 4);

  // Frame model: the pin values at the sampling phases, leading-bit errors, a soft reset in
  // the frame window (phases 0 .. SAMPLE_PHASE - 1), and the sample each strobe must give.
  reg [11:0] code0_reg;
  reg [11:0] code1_reg;
  reg lead0_reg;
  reg lead1_reg;
  reg cut_reg;
  reg [7:0] x0_model_reg;
  reg [7:0] x1_model_reg;
  reg [1:0] err_model_reg;
  reg [BITS_W-1:0] bits_reg;

  wire frame_begin = (edge_phase_reg == 0);
  wire lead0_now = !frame_begin && lead0_reg;
  wire lead1_now = !frame_begin && lead1_reg;
  wire cut_now = (!frame_begin && cut_reg) || (soft_reset && edge_phase_reg < SAMPLE_PHASE);
  wire bad0 = lead0_reg || cut_reg;
  wire bad1 = lead1_reg || cut_reg;

  always @(posedge clk) begin
    if (code_pin_phase && rst_n) begin
      code0_reg <= {code0_reg[10:0], sdata0};
      code1_reg <= {code1_reg[10:0], sdata1};
    end
    if (!rst_n) begin
      lead0_reg     <= 1'b0;
      lead1_reg     <= 1'b0;
      cut_reg       <= 1'b0;
      x0_model_reg  <= 8'd0;
      x1_model_reg  <= 8'd0;
      err_model_reg <= 2'b00;
      bits_reg      <= {BITS_W{1'b0}};
    end else begin
      lead0_reg <= lead0_now || (lead_pin_phase && sdata0);
      lead1_reg <= lead1_now || (lead_pin_phase && sdata1);
      cut_reg   <= cut_now;
      if (frame_begin) bits_reg <= {BITS_W{1'b0}};
      else if (dut.take_bit) bits_reg <= bits_reg + 1'b1;
      if (edge_phase_reg == SAMPLE_PHASE) begin
        if (!bad0) x0_model_reg <= {~code0_reg[11], code0_reg[10:4]};
        if (!bad1) x1_model_reg <= {~code1_reg[11], code1_reg[10:4]};
        err_model_reg <= {bad1, bad0};
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Event counters on the outputs alone. rise_dist: clocks since the last start rise (0 on the
  // rise); a hard reset forgets the last rise. Runs of start high and of constant sclk.
  reg                start_prev_reg;
  reg                sclk_prev_reg;
  reg                rise_seen_reg;
  reg  [COUNT_W-1:0] since_rise_reg;
  reg  [        2:0] start_high_reg;
  reg  [        2:0] sclk_run_reg;
  reg  [        1:0] strobes_reg;

  wire               start_rise = start0 && !start_prev_reg;
  wire               start_fall = !start0 && start_prev_reg;
  wire               sclk_edge = (sclk != sclk_prev_reg);
  wire [COUNT_W-1:0] rise_dist = start_rise ? {COUNT_W{1'b0}} : since_rise_reg;

  always @(posedge clk) begin
    start_prev_reg <= start0;
    sclk_prev_reg  <= sclk;
    if (!rst_n || !last_run_reg) begin
      rise_seen_reg  <= 1'b0;
      since_rise_reg <= {COUNT_W{1'b0}};
      start_high_reg <= 3'd0;
      sclk_run_reg   <= 3'd0;
      strobes_reg    <= 2'd0;
    end else begin
      if (start_rise) rise_seen_reg <= 1'b1;
      if (since_rise_reg != SAMPLE_DIV + 1 || start_rise) since_rise_reg <= rise_dist + 1'b1;
      start_high_reg <= start0 ? start_high_reg + 1'b1 : 3'd0;
      sclk_run_reg   <= sclk_edge ? 3'd1 : sclk_run_reg + 1'b1;
      if (start_rise) strobes_reg <= {1'b0, sample_valid};
      else if (sample_valid) strobes_reg <= strobes_reg + 1'b1;
    end
  end

  always @* begin
    if (!init_reg) begin
      // Outputs against the phase model (this also fixes the first start on edge 0).
      a_sclk_model : assert (sclk == sclk_model);
      a_start_model : assert (start0 == start_model);
      a_starts_together : assert (start1 == start0);
      a_valid_model : assert (sample_valid == valid_model);
      // Start period: a rise exactly SAMPLE_DIV clocks after the previous one, none between.
      a_period_min : assert (!(start_rise && rise_seen_reg) || since_rise_reg == SAMPLE_DIV);
      a_period_max : assert (!rise_seen_reg || since_rise_reg < SAMPLE_DIV || start_rise);
      // Start width: high exactly START_CLOCKS clocks.
      a_start_width_max : assert (start_high_reg < START_CLOCKS || !start0);
      a_start_width_min : assert (!(start_fall && last_run_reg) || start_high_reg == START_CLOCKS);
      // sclk toggles every SCLK_HALF clocks.
      a_sclk_half_max : assert (sclk_run_reg <= SCLK_HALF);
      a_sclk_half_min :
      assert (!(sclk_edge && last_run_reg && rise_seen_reg) || sclk_run_reg == SCLK_HALF);
      // One strobe per period, SAMPLE_PHASE clocks after the start rise.
      a_strobe_phase : assert (sample_valid == (rise_seen_reg && rise_dist == SAMPLE_PHASE));
      a_strobe_once : assert (!(start_rise && rise_seen_reg) || strobes_reg == 2'd1);
      // Frame: bits taken at phases 9 + 4i only, FRAME_BITS of them before the strobe.
      a_take_phase : assert (!rst_n || dut.take_bit == take_phase);
      a_frame_bits : assert (!(rst_n && edge_phase_reg == SAMPLE_PHASE) || bits_reg == FRAME_BITS);
      // Frame contents: the code from the sampled pins, or the repeated value on a bad frame.
      a_sample_x0 : assert (sample_x0 == x0_model_reg);
      a_sample_x1 : assert (sample_x1 == x1_model_reg);
      a_sample_err : assert (sample_err == err_model_reg);
      // Lemmas for induction: the RTL timebase is the model's phase; the counters follow it.
      l_phase : assert (dut.phase_reg == edge_phase_reg);
      l_dist : assert (!(last_run_reg && rise_seen_reg) || rise_dist == last_phase_reg);
      l_rise_seen : assert (!last_run_reg || rise_seen_reg || last_phase_reg == 0);
      l_start_high : assert (!start0 || start_high_reg == last_phase_reg);
      l_sclk_run :
      assert (!(last_run_reg && rise_seen_reg) ||
              sclk_run_reg == (last_phase_reg[0] ? 3'd1 : 3'd2));
      l_strobes :
      assert (!(last_run_reg && rise_seen_reg) || strobes_reg ==
              ((last_phase_reg == 0 || last_phase_reg > SAMPLE_PHASE) ? 2'd1 : 2'd0));
      l_bits :
      assert (!rst_n || edge_phase_reg == 0 || bits_reg ==
              ((edge_phase_reg > SAMPLE_PHASE) ? FRAME_BITS :
              (edge_phase_reg <= FIRST_TAKE_PHASE) ? 0 :
              (edge_phase_reg - FIRST_TAKE_PHASE + 3) / 4));
      l_lead0 :
      assert (lead0_reg == (dut.lead_err0_reg || lead_pend_meta &&
              dut.u_sync_sdata0.meta_reg || lead_pend_sync &&
              dut.u_sync_sdata0.sync_reg));
      l_lead1 :
      assert (lead1_reg == (dut.lead_err1_reg || lead_pend_meta &&
              dut.u_sync_sdata1.meta_reg || lead_pend_sync &&
              dut.u_sync_sdata1.sync_reg));
      l_cut : assert (cut_reg == dut.cut_reg);
    end
  end

endmodule
