// Impulse trigger over NUM_CHANNELS channels: a per-channel baseline follower and threshold
// detector with hysteresis on every sample, the once-per-arm firing rule, and the tagged sample
// stream two clocks later. Stage 1 holds the Q8.8 difference to the baseline and its magnitude;
// stage 2 compares, updates the baselines and detectors, and decides the trigger. Channels 1
// and up share the *1 ports, packed from channel 1 in the low lane up.
`include "loran_delay_defs.vh"

module trig #(
    parameter integer NUM_CHANNELS = 2
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           soft_reset,
    // The port name is the specification's; Verilator only renames it in its C++ model.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                           abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire                           arm,
    input  wire [                    7:0] cfg_level,
    input  wire [                    7:0] cfg_hyst,
    input  wire [                    3:0] cfg_shift,
    input  wire [       NUM_CHANNELS-1:0] cfg_ch_en,
    input  wire                           trig_enable,
    input  wire                           sw_trig_req,
    input  wire                           s_valid,
    input  wire [                    7:0] s_x0,
    input  wire [ 8*(NUM_CHANNELS-1)-1:0] s_x1,
    input  wire [       NUM_CHANNELS-1:0] s_err,
    output wire                           m_valid,
    output wire [                    7:0] m_x0,
    output wire [ 8*(NUM_CHANNELS-1)-1:0] m_x1,
    output wire [       NUM_CHANNELS-1:0] m_err,
    output wire                           m_trig,
    output wire [       NUM_CHANNELS-1:0] m_first,
    output wire                           trig_out,
    output wire [                   15:0] base0,
    output wire [16*(NUM_CHANNELS-1)-1:0] base1,
    output wire [       NUM_CHANNELS-1:0] active
);

  // Two channels (loran_delay) or four (loran_delay4): the top-level plans exist for those.
  localparam integer CHANNELS_TWO = 2;
  localparam integer CHANNELS_FOUR = 4;

  generate
    if (NUM_CHANNELS != CHANNELS_TWO && NUM_CHANNELS != CHANNELS_FOUR) begin : gen_bad_channels
      trig_illegal_num_channels u_illegal_num_channels ();
    end
  endgenerate

  localparam integer SAMPLE_W = `LD_SAMPLE_BITS;
  localparam integer BASE_W = 16;
  localparam integer DIFF_W = 18;
  localparam integer DEV_HI_W = 8;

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

  // Persistent state. Per-channel registers: channels 0 and 1 here, channels 2 and up in their
  // generate blocks; the masks hold a bit per channel.
  reg  [                         15:0] base0_reg;
  reg  [                         15:0] base1_reg;
  reg  [             NUM_CHANNELS-1:0] active_reg;
  reg  [             NUM_CHANNELS-1:0] active_next;
  reg                                  fired_reg;
  reg                                  fired_next;

  // Stage 1 control
  reg                                  st1_valid_reg;
  reg                                  st1_update_reg;
  reg                                  st1_update_next;
  reg                                  st1_allow_reg;
  reg                                  st1_allow_next;
  reg                                  st1_sw_reg;
  reg                                  st1_sw_next;

  // Stage 1 datapath
  reg  [                          7:0] st1_x0_reg;
  reg  [                          7:0] st1_x1_reg;
  reg  [             NUM_CHANNELS-1:0] st1_err_reg;
  reg  [                         17:0] st1_diff0_reg;
  reg  [                         17:0] st1_diff1_reg;
  reg  [                          7:0] st1_dev0_hi_reg;
  reg  [                          7:0] st1_dev1_hi_reg;
  reg  [                          7:0] st1_rise_thr_reg;
  reg  [                          7:0] st1_release_thr_reg;
  reg  [                          3:0] st1_shift_reg;
  reg  [             NUM_CHANNELS-1:0] st1_ch_en_reg;

  // Stage 2 (outputs)
  reg                                  m_valid_reg;
  reg  [                          7:0] m_x0_reg;
  reg  [                          7:0] m_x1_reg;
  reg  [             NUM_CHANNELS-1:0] m_err_reg;
  reg                                  m_trig_reg;
  reg                                  m_trig_next;
  reg  [             NUM_CHANNELS-1:0] m_first_reg;
  reg  [             NUM_CHANNELS-1:0] m_first_next;

  // Every channel's datapath as vectors over the channel index, lane c for channel c.
  wire [    SAMPLE_W*NUM_CHANNELS-1:0] s_x_all = {s_x1, s_x0};
  wire [      BASE_W*NUM_CHANNELS-1:0] base_q;
  wire [      BASE_W*NUM_CHANNELS-1:0] base_next;
  wire [      DIFF_W*NUM_CHANNELS-1:0] diff_all;
  wire [    DEV_HI_W*NUM_CHANNELS-1:0] dev_hi_all;
  wire [      DIFF_W*NUM_CHANNELS-1:0] st1_diff_q;
  wire [    DEV_HI_W*NUM_CHANNELS-1:0] st1_dev_hi_q;
  wire [SAMPLE_W*(NUM_CHANNELS-1)-1:0] m_x1_q;
  wire [             NUM_CHANNELS-1:0] active_new;

  assign base_q[31:0] = {base1_reg, base0_reg};
  assign st1_diff_q[35:0] = {st1_diff1_reg, st1_diff0_reg};
  assign st1_dev_hi_q[15:0] = {st1_dev1_hi_reg, st1_dev0_hi_reg};
  assign m_x1_q[7:0] = m_x1_reg;

  // LEVEL - HYST below zero (refused by the register rules) clamps to 0, which is what the
  // integer formula gives: every magnitude is >= a negative threshold.
  wire [8:0] release_diff = {1'b0, cfg_level} - {1'b0, cfg_hyst};
  wire [7:0] release_thr = release_diff[8] ? 8'd0 : release_diff[7:0];

  always @* begin
    st1_update_next = s_valid & ~soft_reset;
    st1_allow_next  = trig_enable & ~fired_reg & ~soft_reset & ~abort;
    st1_sw_next     = sw_trig_req;
  end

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
      st1_x1_reg          <= s_x1[7:0];
      st1_err_reg         <= s_err;
      st1_diff0_reg       <= diff_all[DIFF_W-1:0];
      st1_diff1_reg       <= diff_all[2*DIFF_W-1:DIFF_W];
      st1_dev0_hi_reg     <= dev_hi_all[7:0];
      st1_dev1_hi_reg     <= dev_hi_all[15:8];
      st1_rise_thr_reg    <= cfg_level;
      st1_release_thr_reg <= release_thr;
      st1_shift_reg       <= cfg_shift;
      st1_ch_en_reg       <= cfg_ch_en;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: detector, baseline, firing
  // ---------------------------------------------------------------------------------------
  wire [NUM_CHANNELS-1:0] rise = ~active_reg & active_new;

  wire                    update = st1_update_reg & ~soft_reset;
  wire [NUM_CHANNELS-1:0] first_mask = rise & st1_ch_en_reg;
  wire                    fire = update & st1_allow_reg & ~abort & ((|first_mask) | st1_sw_reg);

  // ---------------------------------------------------------------------------------------
  // Per channel: stage 1 difference and magnitude, stage 2 detector and baseline
  // ---------------------------------------------------------------------------------------
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : gen_channel
      wire [SAMPLE_W-1:0] sample = s_x_all[SAMPLE_W*ch+:SAMPLE_W];
      wire [BASE_W-1:0] base = base_q[BASE_W*ch+:BASE_W];
      wire [DIFF_W-1:0] sample_q88 = {{2{sample[SAMPLE_W-1]}}, sample, 8'd0};
      wire [DIFF_W-1:0] diff = sample_q88 - {{2{base[BASE_W-1]}}, base};
      wire [DIFF_W-1:0] dev = diff[DIFF_W-1] ? (~diff + 18'd1) : diff;

      wire [DEV_HI_W-1:0] thr = active_reg[ch] ? st1_release_thr_reg : st1_rise_thr_reg;
      wire [DIFF_W-1:0] step = $signed(st1_diff_q[DIFF_W*ch+:DIFF_W]) >>> st1_shift_reg;
      // The baseline moves part of the way towards X, so the sum stays in the 16-bit range.
      wire [DIFF_W-1:0] moved = {{2{base[BASE_W-1]}}, base} + step;

      // Bits 17:16 of the magnitude are always 0 (|diff| <= 65535); only 15:8 are compared.
      // The top two bits of the moved baseline equal bit 15 (no overflow, see above).
      wire unused_bits = &{1'b0, dev[17:16], dev[7:0], moved[17:16]};

      assign diff_all[DIFF_W*ch+:DIFF_W] = diff;
      assign dev_hi_all[DEV_HI_W*ch+:DEV_HI_W] = dev[15:8];
      assign active_new[ch] = st1_dev_hi_q[DEV_HI_W*ch+:DEV_HI_W] >= thr;
      assign base_next[BASE_W*ch+:BASE_W] = soft_reset ? {BASE_W{1'b0}} :
          (update && !active_new[ch]) ? moved[BASE_W-1:0] : base;
    end

    // Channels 2 and up: their registers, loaded like channel 1's.
    for (ch = CHANNELS_TWO; ch < NUM_CHANNELS; ch = ch + 1) begin : gen_extra_channel
      reg [  BASE_W-1:0] base_reg;
      reg [SAMPLE_W-1:0] st1_x_reg;
      reg [  DIFF_W-1:0] st1_diff_reg;
      reg [DEV_HI_W-1:0] st1_dev_hi_reg;
      reg [SAMPLE_W-1:0] m_x_reg;

      always @(posedge clk) begin
        if (!rst_n) base_reg <= {BASE_W{1'b0}};
        else base_reg <= base_next[BASE_W*ch+:BASE_W];
      end

      always @(posedge clk) begin
        if (s_valid) begin
          st1_x_reg      <= s_x_all[SAMPLE_W*ch+:SAMPLE_W];
          st1_diff_reg   <= diff_all[DIFF_W*ch+:DIFF_W];
          st1_dev_hi_reg <= dev_hi_all[DEV_HI_W*ch+:DEV_HI_W];
        end
      end

      always @(posedge clk) begin
        if (st1_valid_reg) m_x_reg <= st1_x_reg;
      end

      assign base_q[BASE_W*ch+:BASE_W]           = base_reg;
      assign st1_diff_q[DIFF_W*ch+:DIFF_W]       = st1_diff_reg;
      assign st1_dev_hi_q[DEV_HI_W*ch+:DEV_HI_W] = st1_dev_hi_reg;
      assign m_x1_q[SAMPLE_W*(ch-1)+:SAMPLE_W]   = m_x_reg;
    end
  endgenerate

  always @* begin
    active_next  = active_reg;
    fired_next   = fired_reg;
    m_trig_next  = 1'b0;
    m_first_next = {NUM_CHANNELS{1'b0}};
    if (soft_reset) begin
      active_next = {NUM_CHANNELS{1'b0}};
      fired_next  = 1'b0;
    end else begin
      if (update) begin
        active_next = active_new;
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
      active_reg  <= {NUM_CHANNELS{1'b0}};
      fired_reg   <= 1'b0;
      m_valid_reg <= 1'b0;
      m_trig_reg  <= 1'b0;
      m_first_reg <= {NUM_CHANNELS{1'b0}};
    end else begin
      base0_reg   <= base_next[15:0];
      base1_reg   <= base_next[2*BASE_W-1:BASE_W];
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
  assign m_x1     = m_x1_q;
  assign m_err    = m_err_reg;
  assign m_trig   = m_trig_reg;
  assign m_first  = m_first_reg;
  // trig_out is the same flop as m_trig: a registered pulse on the trigger sample's clock.
  assign trig_out = m_trig_reg;
  assign base0    = base0_reg;
  assign base1    = base_q[BASE_W*NUM_CHANNELS-1:BASE_W];
  assign active   = active_reg;

endmodule
