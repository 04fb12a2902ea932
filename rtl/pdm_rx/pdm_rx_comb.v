// pdm_rx CIC combs: the five comb stages of every channel on one 37-bit subtractor, five
// clocks a channel from the frame edge, then the scaling of the CIC output to the 24-bit
// FIR input with round half up.
`include "pdm_rx_defs.vh"

module pdm_rx_comb #(
    parameter integer NCH = 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         restart,
    input  wire                         frame,
    input  wire [              NCH-1:0] frame_act,
    input  wire [                  1:0] shift_sel,
    input  wire [NCH*`PD_CIC_WIDTH-1:0] snaps,
    // one sample a channel, channel by channel
    output wire                         x_valid,
    output wire [                  1:0] x_ch,
    output wire                         x_act,
    output wire [ `PD_FIR_IN_WIDTH-1:0] x_data,
    // comb output with its strobe, for the checkers
    output wire                         cic_valid,
    output wire [    `PD_CIC_WIDTH-1:0] cic_out
);

  localparam integer W = `PD_CIC_WIDTH;
  localparam integer XW = `PD_FIR_IN_WIDTH;
  localparam integer CH_BITS = 2;
  localparam integer STAGES = `PD_CIC_ORDER;
  localparam integer CH_LAST_I = NCH - 1;
  localparam [CH_BITS-1:0] CH_LAST = CH_LAST_I[CH_BITS-1:0];

  reg                busy_reg;
  reg  [CH_BITS-1:0] ch_reg;
  reg  [        2:0] stage_reg;
  reg  [      W-1:0] acc_reg;
  reg                done_reg;
  reg  [CH_BITS-1:0] done_ch_reg;
  reg                x_valid_reg;
  reg  [CH_BITS-1:0] x_ch_reg;
  reg                x_act_reg;
  reg  [     XW-1:0] x_data_reg;
  // a channel's comb delays count as zero on its first active frame (C[m0 - 1] = 0)
  reg  [        3:0] primed_reg;

  // Channel-indexed inputs padded to four channels, so that a 2-bit index is always in range.
  wire [    4*W-1:0] snaps_pad;
  wire [        3:0] act_pad;
  generate
    if (NCH == 4) begin : g_pad4
      assign snaps_pad = snaps;
      assign act_pad   = frame_act;
    end else begin : g_pad2
      assign snaps_pad = {{(2 * W) {1'b0}}, snaps};
      assign act_pad   = {2'b00, frame_act};
    end
  endgenerate

  // The frame clock itself computes channel 0's first stage.
  wire               step = frame | busy_reg;
  wire [CH_BITS-1:0] cur_ch = frame ? {CH_BITS{1'b0}} : ch_reg;
  wire [        2:0] cur_stage = frame ? 3'd0 : stage_reg;
  wire               ch_act = act_pad[cur_ch];
  wire [      W-1:0] stage_in = (cur_stage == 3'd0) ? snaps_pad[cur_ch*W+:W] : acc_reg;
  wire [    4*W-1:0] delay_pad;
  wire [      W-1:0] delay_out = primed_reg[cur_ch] ? delay_pad[cur_ch*W+:W] : {W{1'b0}};
  wire [      W-1:0] stage_out = ch_act ? (stage_in - delay_out) : {W{1'b0}};
  wire               last_stage = (cur_stage == STAGES[2:0] - 3'd1);

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      busy_reg    <= 1'b0;
      ch_reg      <= {CH_BITS{1'b0}};
      stage_reg   <= 3'd0;
      acc_reg     <= {W{1'b0}};
      done_reg    <= 1'b0;
      done_ch_reg <= {CH_BITS{1'b0}};
      primed_reg  <= 4'd0;
    end else begin
      done_reg <= step & last_stage;
      if (step) begin
        acc_reg <= stage_out;
        if (last_stage) begin
          done_ch_reg <= cur_ch;
          primed_reg[cur_ch] <= ch_act;
          stage_reg <= 3'd0;
          ch_reg <= (cur_ch == CH_LAST) ? {CH_BITS{1'b0}} : cur_ch + 1'b1;
          busy_reg <= (cur_ch != CH_LAST);
        end else begin
          ch_reg <= cur_ch;
          stage_reg <= cur_stage + 3'd1;
          busy_reg <= 1'b1;
        end
      end
    end
  end

  // Comb delay elements, per channel: the previous frame's input to each stage. They are
  // filter data: written on every comb step, read only once the channel is primed.
  genvar ch;
  generate
    for (ch = 0; ch < 4; ch = ch + 1) begin : g_delay
      if (ch < NCH) begin : g_used
        reg  [W-1:0] delay_mem                     [0:STAGES-1];
        wire         write = step & (cur_ch == ch);

        always @(posedge clk) begin
          if (write) begin
            delay_mem[cur_stage] <= ch_act ? stage_in : {W{1'b0}};
          end
        end

        assign delay_pad[ch*W+:W] = delay_mem[cur_stage];
      end else begin : g_absent
        assign delay_pad[ch*W+:W] = {W{1'b0}};
      end
    end
  endgenerate

  // Scaling: x_f = (c + 2^(S-1)) >>> S with S = 0, 3, 8, 13; |c| <= 2^(5B) keeps x_f in
  // 24 bits.
  // bits 36:24 of the scaled value are sign copies, by the bound above
  /* verilator lint_off UNUSEDSIGNAL */
  reg [W-1:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  always @* begin
    case (shift_sel)
      2'd1:    scaled = $signed(acc_reg + {{(W - 3) {1'b0}}, 3'b100}) >>> 3;
      2'd2:    scaled = $signed(acc_reg + {{(W - 8) {1'b0}}, 8'h80}) >>> 8;
      2'd3:    scaled = $signed(acc_reg + {{(W - 13) {1'b0}}, 13'h1000}) >>> 13;
      default: scaled = acc_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      x_valid_reg <= 1'b0;
      x_ch_reg    <= {CH_BITS{1'b0}};
      x_act_reg   <= 1'b0;
      x_data_reg  <= {XW{1'b0}};
    end else begin
      x_valid_reg <= done_reg;
      if (done_reg) begin
        x_ch_reg   <= done_ch_reg;
        x_act_reg  <= act_pad[done_ch_reg];
        x_data_reg <= scaled[XW-1:0];
      end
    end
  end

  assign x_valid   = x_valid_reg;
  assign x_ch      = x_ch_reg;
  assign x_act     = x_act_reg;
  assign x_data    = x_data_reg;
  assign cic_valid = done_reg;
  assign cic_out   = acc_reg;

endmodule
