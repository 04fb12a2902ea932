// Formal harness of trig: at most one trigger (m_trig with m_valid) per arm, none for a sample
// that entered without trig_enable, and a trigger always has a cause (an enabled channel's
// crossing or the software request). Samples, configuration and controls are all free.
`include "loran_delay_defs.vh"

module trig_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       soft_reset,
    input wire       abort,
    input wire       arm,
    input wire [7:0] cfg_level,
    input wire [7:0] cfg_hyst,
    input wire [3:0] cfg_shift,
    input wire [1:0] cfg_ch_en,
    input wire       trig_enable,
    input wire       sw_trig_req,
    input wire       s_valid,
    input wire [7:0] s_x0,
    input wire [7:0] s_x1,
    input wire [1:0] s_err
);

  wire        m_valid;
  wire [ 7:0] m_x0;
  wire [ 7:0] m_x1;
  wire [ 1:0] m_err;
  wire        m_trig;
  wire [ 1:0] m_first;
  wire        trig_out;
  wire [15:0] base0;
  wire [15:0] base1;
  wire [ 1:0] active;

  trig dut (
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

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // Environment (specification): tagged-stream samples are at least MIN_SPACING clocks
  // apart; at shorter spacing a sample would be judged before its predecessor's firing.
  localparam integer MIN_SPACING = 400;
  reg [8:0] gap_reg;
  always @(posedge clk) begin
    if (!rst_n) gap_reg <= MIN_SPACING;
    else if (s_valid) gap_reg <= 9'd1;
    else if (gap_reg != MIN_SPACING) gap_reg <= gap_reg + 1'b1;
  end
  always @* if (s_valid) assume (gap_reg == MIN_SPACING);

  // A trigger tagged on clock e belongs to the sample that entered on clock e - 2. Two
  // triggers with entry clocks c1 < c2 need an ARM (or a soft reset, which also clears the
  // fired flag) on a clock strictly between them. The delay line holds, per clock, whether
  // the sample entering then was enabled, and whether an arm or soft reset came.
  reg  [1:0] entry_valid_reg;
  reg  [1:0] entry_enabled_reg;
  reg  [1:0] entry_sw_reg;
  reg  [1:0] entry_ch_en0_reg;
  reg  [1:0] entry_ch_en1_reg;
  reg  [1:0] clear_reg;
  reg        fired_since_clear_reg;

  wire       trig_tagged = m_valid && m_trig;
  wire       clear = arm || soft_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg       <= 2'b00;
      entry_enabled_reg     <= 2'b00;
      entry_sw_reg          <= 2'b00;
      entry_ch_en0_reg      <= 2'b00;
      entry_ch_en1_reg      <= 2'b00;
      clear_reg             <= 2'b00;
      fired_since_clear_reg <= 1'b0;
    end else begin
      entry_valid_reg   <= {entry_valid_reg[0], s_valid};
      entry_enabled_reg <= {entry_enabled_reg[0], trig_enable};
      entry_sw_reg      <= {entry_sw_reg[0], sw_trig_req};
      entry_ch_en0_reg  <= {entry_ch_en0_reg[0], cfg_ch_en[0]};
      entry_ch_en1_reg  <= {entry_ch_en1_reg[0], cfg_ch_en[1]};
      clear_reg         <= {clear_reg[0], clear};
      // clear_reg[1] is the clear of clock t - 2: an arm after the entry clock of a tagged
      // sample re-allows a trigger; one on or before that clock does not.
      if (trig_tagged) fired_since_clear_reg <= 1'b1;
      else if (clear_reg[1]) fired_since_clear_reg <= 1'b0;
    end
  end

  always @* begin
    if (!init_reg) begin
      // At most one trigger per arm.
      a_once_per_arm : assert (!(trig_tagged && fired_since_clear_reg));
      // None for a sample that entered without trig_enable; and only on a sample.
      a_enabled : assert (!trig_tagged || (entry_valid_reg[1] && entry_enabled_reg[1]));
      a_trig_on_sample : assert (!m_trig || m_valid);
      a_trig_out : assert (trig_out == trig_tagged);
      // A trigger has a cause: a crossing on an enabled channel (named in the mask) or the
      // software request, both as on the entry clock.
      a_cause : assert (!trig_tagged || m_first != 2'b00 || entry_sw_reg[1]);
      a_first_enabled0 : assert (!trig_tagged || !(m_first[0] && !entry_ch_en0_reg[1]));
      a_first_enabled1 : assert (!trig_tagged || !(m_first[1] && !entry_ch_en1_reg[1]));
      a_first_with_trig : assert (m_first == 2'b00 || trig_tagged);
      // Lemmas for induction: the fired flag and the stage-1 allowance against the history.
      l_fired : assert (!fired_since_clear_reg || dut.fired_reg || clear_reg[0] || clear_reg[1]);
      l_stage1 : assert (!dut.st1_allow_reg || entry_enabled_reg[0]);
      l_stage2 : assert (!m_trig || entry_enabled_reg[1]);
    end
  end

endmodule
