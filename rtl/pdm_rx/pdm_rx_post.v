// pdm_rx output stage, channel by channel as the FIR finishes: rounding of the FIR sum, the
// DC-blocking high-pass, gain by shift, round half up and saturation to 16 bits, mute
// counters, and the output set register.
`include "pdm_rx_defs.vh"

module pdm_rx_post #(
    parameter integer NCH = 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         restart,
    input  wire                         frame,
    input  wire [              NCH-1:0] frame_act,
    input  wire [                  3:0] frame_hpf_k,
    input  wire                         frame_hpf_bypass,
    input  wire [                  3:0] frame_gain,
    input  wire [              NCH-1:0] act_cur,
    input  wire [                 11:0] cfg_settle,
    input  wire                         acc_valid,
    input  wire [                  1:0] acc_ch,
    input  wire [    `PD_ACC_WIDTH-1:0] acc_in,
    input  wire                         set_load,
    output wire [           NCH*16-1:0] m_ch,
    output wire [              NCH-1:0] set_clip,
    output wire [              NCH-1:0] muted,
    // FIR output with its strobe, for the checkers
    output wire                         fir_valid,
    output wire [`PD_FIR_OUT_WIDTH-1:0] fir_out
);

  localparam integer AW = `PD_ACC_WIDTH;
  localparam integer FW = `PD_FIR_OUT_WIDTH;
  localparam integer HW = `PD_HPF_OUT_WIDTH;
  localparam integer DW = `PD_HPF_STATE_WIDTH;
  localparam integer GW = HW + 15;
  localparam integer RW = GW - `PD_OUT_SHIFT;
  localparam signed [RW-1:0] OUT_MAX = 32767;
  localparam signed [RW-1:0] OUT_MIN = -32768;

  // Stage A: y_f = (acc + 2^15) >>> 16
  reg                    a_valid_reg;
  reg         [     1:0] a_ch_reg;
  reg         [  FW-1:0] a_yf_reg;
  wire signed [  AW-1:0] acc_round = $signed(acc_in) + $signed({{(AW - 16) {1'b0}}, 16'h8000});
  // |y_f| < 2^25 by the coefficient sums: bits 43:26 are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  AW-1:0] acc_shift = acc_round >>> `PD_COEF_FRAC;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage B: y_h = y_f - (dc >>> 16), or y_f in bypass
  reg                    b_valid_reg;
  reg         [     1:0] b_ch_reg;
  reg         [  HW-1:0] b_yh_reg;

  // HPF state, mute counts and lanes per channel, gathered into vectors padded to four
  // channels, so that a 2-bit channel index is always in range
  wire        [4*DW-1:0] dc_pad;
  wire        [4*12-1:0] mute_pad;
  wire        [ NCH-1:0] reload_pad;
  wire        [4*16-1:0] lane_pad;
  wire        [     3:0] lane_clip_pad;
  wire signed [  DW-1:0] dc_a = dc_pad[a_ch_reg*DW+:DW];
  // |dc >>> 16| <= max |y_f| + 1 < 2^25: bits 42:28 are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  DW-1:0] dc_int = dc_a >>> `PD_HPF_FRAC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  HW-1:0] yf_wide = {{(HW - FW) {a_yf_reg[FW-1]}}, a_yf_reg};
  wire signed [  HW-1:0] dc_narrow = dc_int[HW-1:0];
  wire signed [  HW-1:0] yh_next = frame_hpf_bypass ? yf_wide : (yf_wide - dc_narrow);

  // Stage C: HPF state update, gain, rounding, saturation, mute
  wire signed [  DW-1:0] dc_b = dc_pad[b_ch_reg*DW+:DW];
  wire        [     4:0] dc_shift = 5'd`PD_HPF_FRAC - {1'b0, frame_hpf_k};
  wire signed [  DW-1:0] yh_dc = {{(DW - HW) {b_yh_reg[HW-1]}}, b_yh_reg};
  wire signed [  DW-1:0] dc_step = yh_dc <<< dc_shift;
  wire signed [  DW-1:0] dc_next = frame_hpf_bypass ? {DW{1'b0}} : (dc_b + dc_step);
  wire signed [  GW-1:0] yh_gain = {{(GW - HW) {b_yh_reg[HW-1]}}, b_yh_reg};
  wire signed [  GW-1:0] gained = yh_gain <<< frame_gain;
  // the 7 bits below the output LSB are rounded away
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  GW-1:0] gained_round = gained + $signed({{(GW - 7) {1'b0}}, 7'd64});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  RW-1:0] rounded = gained_round[GW-1:`PD_OUT_SHIFT];
  wire                   clip_hi = (rounded > OUT_MAX);
  wire                   clip_lo = (rounded < OUT_MIN);
  wire        [    15:0] saturated = clip_hi ? 16'h7FFF : clip_lo ? 16'h8000 : rounded[15:0];

  wire        [     3:0] act_pad;
  generate
    if (NCH == 4) begin : g_pad4
      assign act_pad = frame_act;
    end else begin : g_pad2
      assign act_pad = {2'b00, frame_act};
    end
  endgenerate

  reg  [NCH*16-1:0] m_ch_reg;
  reg  [   NCH-1:0] set_clip_reg;

  wire              b_act = act_pad[b_ch_reg];
  wire              b_muted = (mute_pad[b_ch_reg*12+:12] != 12'd0);

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      a_valid_reg <= 1'b0;
      a_ch_reg    <= 2'd0;
      a_yf_reg    <= {FW{1'b0}};
      b_valid_reg <= 1'b0;
      b_ch_reg    <= 2'd0;
      b_yh_reg    <= {HW{1'b0}};
    end else begin
      a_valid_reg <= acc_valid;
      b_valid_reg <= a_valid_reg;
      if (acc_valid) begin
        a_ch_reg <= acc_ch;
        a_yf_reg <= acc_shift[FW-1:0];
      end
      if (a_valid_reg) begin
        b_ch_reg <= a_ch_reg;
        b_yh_reg <= yh_next;
      end
    end
  end

  genvar ch;
  generate
    for (ch = 0; ch < 4; ch = ch + 1) begin : g_chan
      if (ch < NCH) begin : g_used
        reg  [DW-1:0] dc_reg;
        reg  [  15:0] lane_reg;
        reg           lane_clip_reg;
        reg  [  11:0] mute_reg;
        reg  [  11:0] settle_reg;
        reg           reload_reg;
        wire          this_b = b_valid_reg & (b_ch_reg == ch);

        always @(posedge clk) begin
          if (!rst_n || restart) begin
            dc_reg        <= {DW{1'b0}};
            lane_reg      <= 16'd0;
            lane_clip_reg <= 1'b0;
            mute_reg      <= rst_n ? cfg_settle : `PD_SETTLE_RESET;
            settle_reg    <= rst_n ? cfg_settle : `PD_SETTLE_RESET;
            reload_reg    <= 1'b0;
          end else begin
            // a channel inactive in a window starts afresh: high-pass state to zero
            if (frame & ~act_pad[ch]) begin
              dc_reg <= {DW{1'b0}};
            end else if (this_b) begin
              dc_reg <= b_act ? dc_next : {DW{1'b0}};
            end
            // SETTLE as it stands in the clock before the boundary where the channel starts;
            // the count reloads at the frame edge of an inactive window, once the sets of the
            // windows before it have passed, so a channel leaving keeps its last set.
            if (~act_cur[ch]) begin
              settle_reg <= cfg_settle;
              reload_reg <= 1'b1;
            end else if (frame & ~act_pad[ch]) begin
              reload_reg <= 1'b0;
            end
            if (frame & ~act_pad[ch]) begin
              mute_reg <= settle_reg;
            end else if (this_b & b_act & b_muted) begin
              mute_reg <= mute_reg - 12'd1;
            end
            if (this_b) begin
              lane_reg      <= (b_act & ~b_muted) ? saturated : 16'd0;
              lane_clip_reg <= b_act & ~b_muted & (clip_hi | clip_lo);
            end
          end
        end

        assign dc_pad[ch*DW+:DW]   = dc_reg;
        assign mute_pad[ch*12+:12] = mute_reg;
        assign reload_pad[ch]      = reload_reg;
        assign lane_pad[ch*16+:16] = lane_reg;
        assign lane_clip_pad[ch]   = lane_clip_reg;
      end else begin : g_absent
        assign dc_pad[ch*DW+:DW]   = {DW{1'b0}};
        assign mute_pad[ch*12+:12] = 12'd0;
        assign lane_pad[ch*16+:16] = 16'd0;
        assign lane_clip_pad[ch]   = 1'b0;
      end
    end
  endgenerate

  integer lane;
  // The set register holds across a restart: m_ch changes only with m_valid. A set due on
  // the restart or stop edge itself is abandoned with the rest, so its load is dropped too.
  always @(posedge clk) begin
    if (!rst_n) begin
      m_ch_reg     <= {(NCH * 16) {1'b0}};
      set_clip_reg <= {NCH{1'b0}};
    end else if (set_load && !restart) begin
      for (lane = 0; lane < NCH; lane = lane + 1) begin
        m_ch_reg[lane*16+:16] <= lane_pad[lane*16+:16];
        set_clip_reg[lane]    <= lane_clip_pad[lane];
      end
    end
  end

  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_muted
      // muted until the count has reloaded for a channel that has just started
      assign muted[ch] = ~act_cur[ch] | reload_pad[ch] | (mute_pad[ch*12+:12] != 12'd0);
    end
  endgenerate

  assign m_ch      = m_ch_reg;
  assign set_clip  = set_clip_reg;
  assign fir_valid = a_valid_reg;
  assign fir_out   = a_yf_reg;

endmodule
