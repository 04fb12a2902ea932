// Impulse trigger: a per-channel baseline follower and threshold detector with hysteresis on
// every sample, the once-per-arm firing rule, and the tagged sample stream two clocks later.
// Stage 1 holds the Q8.8 difference to the baseline and its magnitude; stage 2 compares,
// updates the baseline and detector, and decides the trigger.
`include "loran_delay_defs.vh"

module trig (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        soft_reset,
    // The port name is the specification's; Verilator only renames it in its C++ model.
    /* verilator lint_off SYMRSVDWORD */
    input  wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire        arm,
    input  wire [ 7:0] cfg_level,
    input  wire [ 7:0] cfg_hyst,
    input  wire [ 3:0] cfg_shift,
    input  wire [ 1:0] cfg_ch_en,
    input  wire        trig_enable,
    input  wire        sw_trig_req,
    input  wire        s_valid,
    input  wire [ 7:0] s_x0,
    input  wire [ 7:0] s_x1,
    input  wire [ 1:0] s_err,
    output wire        m_valid,
    output wire [ 7:0] m_x0,
    output wire [ 7:0] m_x1,
    output wire [ 1:0] m_err,
    output wire        m_trig,
    output wire [ 1:0] m_first,
    output wire        trig_out,
    output wire [15:0] base0,
    output wire [15:0] base1,
    output wire [ 1:0] active
);

  // Stage 1 (the clock s_valid is high): X - base in 18 bits and |X - base|. The sample, the
  // thresholds and every firing condition are captured here, so the sample is judged by the
  // state and configuration of its own entry clock.
  // Stage 2: dev >= K * 256 is dev[15:8] >= K (dev <= 65535), so both compares are 8 bits
  // wide; the baseline step (diff >>> SHIFT) is added in parallel and kept only when the
  // detector stays inactive.
  //
  // A soft reset on the entry clock or the clock after drops the sample's baseline update
  // and its trigger: the sample is still forwarded, with no tag, and the state restarts at 0.
  // An abort on either clock drops the trigger only: the enable was sampled before the
  // measurement ended, and a tag emerging after the abort would start a window in IDLE.

  // Persistent state
  reg  [15:0] base0_reg;
  reg  [15:0] base0_next;
  reg  [15:0] base1_reg;
  reg  [15:0] base1_next;
  reg  [ 1:0] active_reg;
  reg  [ 1:0] active_next;
  reg         fired_reg;
  reg         fired_next;

  // Stage 1 control
  reg         st1_valid_reg;
  reg         st1_update_reg;
  reg         st1_update_next;
  reg         st1_allow_reg;
  reg         st1_allow_next;
  reg         st1_sw_reg;
  reg         st1_sw_next;

  // Stage 1 datapath
  reg  [ 7:0] st1_x0_reg;
  reg  [ 7:0] st1_x1_reg;
  reg  [ 1:0] st1_err_reg;
  reg  [17:0] st1_diff0_reg;
  reg  [17:0] st1_diff1_reg;
  reg  [ 7:0] st1_dev0_hi_reg;
  reg  [ 7:0] st1_dev1_hi_reg;
  reg  [ 7:0] st1_rise_thr_reg;
  reg  [ 7:0] st1_release_thr_reg;
  reg  [ 3:0] st1_shift_reg;
  reg  [ 1:0] st1_ch_en_reg;

  // Stage 2 (outputs)
  reg         m_valid_reg;
  reg  [ 7:0] m_x0_reg;
  reg  [ 7:0] m_x1_reg;
  reg  [ 1:0] m_err_reg;
  reg         m_trig_reg;
  reg         m_trig_next;
  reg  [ 1:0] m_first_reg;
  reg  [ 1:0] m_first_next;

  // ---------------------------------------------------------------------------------------
  // Stage 1: difference and magnitude
  // ---------------------------------------------------------------------------------------
  wire [17:0] sample0_q88 = {{2{s_x0[7]}}, s_x0, 8'd0};
  wire [17:0] sample1_q88 = {{2{s_x1[7]}}, s_x1, 8'd0};
  wire [17:0] diff0 = sample0_q88 - {{2{base0_reg[15]}}, base0_reg};
  wire [17:0] diff1 = sample1_q88 - {{2{base1_reg[15]}}, base1_reg};
  wire [17:0] dev0 = diff0[17] ? (~diff0 + 18'd1) : diff0;
  wire [17:0] dev1 = diff1[17] ? (~diff1 + 18'd1) : diff1;

  // LEVEL - HYST below zero (refused by the register rules) clamps to 0, which is what the
  // integer formula gives: every magnitude is >= a negative threshold.
  wire [ 8:0] release_diff = {1'b0, cfg_level} - {1'b0, cfg_hyst};
  wire [ 7:0] release_thr = release_diff[8] ? 8'd0 : release_diff[7:0];

  always @* begin
    st1_update_next = s_valid & ~soft_reset;
    st1_allow_next  = trig_enable & ~fired_reg & ~soft_reset & ~abort;
    st1_sw_next     = sw_trig_req;
  end

  // Bits 17:16 of the magnitude are always 0 (|diff| <= 65535); only 15:8 are compared.
  wire unused_dev_bits = &{1'b0, dev0[17:16], dev0[7:0], dev1[17:16], dev1[7:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      st1_valid_reg  <= 1'b0;
      st1_update_reg <= 1'b0;
      st1_allow_reg  <= 1'b0;
      st1_sw_reg     <= 1'b0;
    end else begin
      st1_valid_reg  <= s_valid;
      st1_update_reg <= st1_update_next;
      st1_allow_reg  <= st1_allow_next;
      st1_sw_reg     <= st1_sw_next;
    end
  end

  // Datapath registers load only with a sample and need no reset: stage 2 uses them only
  // behind st1_valid_reg / st1_update_reg.
  always @(posedge clk) begin
    if (s_valid) begin
      st1_x0_reg          <= s_x0;
      st1_x1_reg          <= s_x1;
      st1_err_reg         <= s_err;
      st1_diff0_reg       <= diff0;
      st1_diff1_reg       <= diff1;
      st1_dev0_hi_reg     <= dev0[15:8];
      st1_dev1_hi_reg     <= dev1[15:8];
      st1_rise_thr_reg    <= cfg_level;
      st1_release_thr_reg <= release_thr;
      st1_shift_reg       <= cfg_shift;
      st1_ch_en_reg       <= cfg_ch_en;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: detector, baseline, firing
  // ---------------------------------------------------------------------------------------
  wire [ 7:0] thr0 = active_reg[0] ? st1_release_thr_reg : st1_rise_thr_reg;
  wire [ 7:0] thr1 = active_reg[1] ? st1_release_thr_reg : st1_rise_thr_reg;
  wire [ 1:0] active_new = {st1_dev1_hi_reg >= thr1, st1_dev0_hi_reg >= thr0};
  wire [ 1:0] rise = ~active_reg & active_new;

  wire [17:0] step0 = $signed(st1_diff0_reg) >>> st1_shift_reg;
  wire [17:0] step1 = $signed(st1_diff1_reg) >>> st1_shift_reg;
  // The baseline moves part of the way towards X, so the sum stays in the 16-bit range.
  wire [17:0] moved0 = {{2{base0_reg[15]}}, base0_reg} + step0;
  wire [17:0] moved1 = {{2{base1_reg[15]}}, base1_reg} + step1;

  wire        update = st1_update_reg & ~soft_reset;
  wire [ 1:0] first_mask = rise & st1_ch_en_reg;
  wire        fire = update & st1_allow_reg & ~abort & ((|first_mask) | st1_sw_reg);

  // The top two bits of the moved baseline equal bit 15 (no overflow, see above).
  wire        unused_moved_bits = &{1'b0, moved0[17:16], moved1[17:16]};

  always @* begin
    base0_next   = base0_reg;
    base1_next   = base1_reg;
    active_next  = active_reg;
    fired_next   = fired_reg;
    m_trig_next  = 1'b0;
    m_first_next = 2'b00;
    if (soft_reset) begin
      base0_next  = 16'd0;
      base1_next  = 16'd0;
      active_next = 2'b00;
      fired_next  = 1'b0;
    end else begin
      if (update) begin
        active_next = active_new;
        if (!active_new[0]) base0_next = moved0[15:0];
        if (!active_new[1]) base1_next = moved1[15:0];
      end
      // The arm clears the flag; a fire decided on the same clock belongs to the sample
      // judged before that arm.
      if (arm) fired_next = 1'b0;
      else if (fire) fired_next = 1'b1;
      if (fire) begin
        m_trig_next  = 1'b1;
        m_first_next = first_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      base0_reg   <= 16'd0;
      base1_reg   <= 16'd0;
      active_reg  <= 2'b00;
      fired_reg   <= 1'b0;
      m_valid_reg <= 1'b0;
      m_trig_reg  <= 1'b0;
      m_first_reg <= 2'b00;
    end else begin
      base0_reg   <= base0_next;
      base1_reg   <= base1_next;
      active_reg  <= active_next;
      fired_reg   <= fired_next;
      m_valid_reg <= st1_valid_reg;
      m_trig_reg  <= m_trig_next;
      m_first_reg <= m_first_next;
    end
  end

  always @(posedge clk) begin
    if (st1_valid_reg) begin
      m_x0_reg  <= st1_x0_reg;
      m_x1_reg  <= st1_x1_reg;
      m_err_reg <= st1_err_reg;
    end
  end

  assign m_valid  = m_valid_reg;
  assign m_x0     = m_x0_reg;
  assign m_x1     = m_x1_reg;
  assign m_err    = m_err_reg;
  assign m_trig   = m_trig_reg;
  assign m_first  = m_first_reg;
  // trig_out is the same flop as m_trig: a registered pulse on the trigger sample's clock.
  assign trig_out = m_trig_reg;
  assign base0    = base0_reg;
  assign base1    = base1_reg;
  assign active   = active_reg;

endmodule
