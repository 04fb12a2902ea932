// pdm_rx timing: run control with requests served at PDM period boundaries, the active
// settings, the PDM clock, period and window counters, channel activity per window, the
// capture strobes (aligned with the synchronizer's two clocks) and the frame edge.
`include "pdm_rx_defs.vh"

module pdm_rx_timing #(
    parameter integer NCH = 2
) (
    input  wire           clk,
    input  wire           rst_n,
    // register file
    input  wire           cfg_en,
    input  wire [NCH-1:0] cfg_ch_en,
    input  wire [    7:0] cfg_div,
    input  wire [    7:0] cfg_capt_a,
    input  wire [    7:0] cfg_capt_b,
    input  wire [    7:0] cfg_r,
    input  wire           cfg_d2,
    input  wire [    3:0] cfg_hpf_k,
    input  wire           cfg_hpf_bypass,
    input  wire [    3:0] cfg_gain,
    input  wire           run_req,
    // PDM clock pin
    output wire           m_pdm_clk,
    // datapath control
    output wire           restart,
    output wire           running,
    output wire [NCH-1:0] cap_strobe,
    output wire           cap_last,
    output wire [NCH-1:0] cap_act,
    output wire [NCH-1:0] act_cur,
    output wire           frame,
    output wire           frame_compute,
    output wire [NCH-1:0] frame_act,
    output wire [    3:0] frame_hpf_k,
    output wire           frame_hpf_bypass,
    output wire [    3:0] frame_gain,
    output wire [    1:0] cic_shift_sel,
    output wire           d2_act
);

  localparam [7:0] FRAME_PHASE_PREV = `PD_FRAME_PHASE - 1;

  reg running_reg;
  reg pending_reg;
  reg [7:0] div_reg;
  reg [7:0] capt_a_reg;
  reg [7:0] capt_b_reg;
  reg [7:0] r_reg;
  reg d2_reg;
  reg [7:0] phase_reg;
  reg pdm_clk_reg;
  reg [6:0] pcnt_reg;
  reg have_win_reg;
  reg win_odd_reg;
  reg [NCH-1:0] act_cur_reg;
  reg [NCH-1:0] act_prev_reg;
  reg frame_reg;
  reg frame_compute_reg;
  reg [NCH-1:0] frame_act_reg;
  reg [3:0] frame_hpf_k_reg;
  reg frame_hpf_bypass_reg;
  reg [3:0] frame_gain_reg;
  // capture bundle: the state after the edge at which the pin was sampled, one clock late,
  // so that it meets the synchronizer's output on the same clock
  reg bnd_run_reg;
  reg [7:0] bnd_phase_reg;
  reg bnd_last_reg;
  reg [NCH-1:0] bnd_act_reg;

  wire [7:0] div_last = div_reg - 8'd1;
  wire [7:0] half = {1'b0, div_reg[7:1]};
  wire at_wrap = running_reg & (phase_reg == div_last);
  // A request is served where the running PDM period ends, or at once when stopped, so no
  // m_pdm_clk phase is ever cut short.
  wire serve = pending_reg & (~running_reg | at_wrap);
  wire serve_start = serve & cfg_en;
  wire [7:0] phase_inc = at_wrap ? 8'd0 : phase_reg + 8'd1;
  wire win_end = at_wrap & ({1'b0, pcnt_reg} == r_reg - 8'd1);
  wire [6:0] pcnt_inc = win_end ? 7'd0 : pcnt_reg + 7'd1;
  wire           frame_next = running_reg & ~serve & (phase_reg == FRAME_PHASE_PREV) &
                              (pcnt_reg == 7'd0) & have_win_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      pending_reg <= 1'b0;
      div_reg     <= `PD_DIV_RESET;
      capt_a_reg  <= `PD_CAPT_A_RESET;
      capt_b_reg  <= `PD_CAPT_B_RESET;
      r_reg       <= `PD_R_RESET;
      d2_reg      <= 1'b0;
      phase_reg   <= 8'd0;
      pdm_clk_reg <= 1'b0;
    end else begin
      if (run_req) begin
        pending_reg <= 1'b1;
      end else if (serve) begin
        pending_reg <= 1'b0;
      end
      if (serve) begin
        running_reg <= cfg_en;
        div_reg     <= cfg_div;
        capt_a_reg  <= cfg_capt_a;
        capt_b_reg  <= cfg_capt_b;
        r_reg       <= cfg_r;
        d2_reg      <= cfg_d2;
        phase_reg   <= 8'd0;
        pdm_clk_reg <= cfg_en;
      end else if (running_reg) begin
        phase_reg   <= phase_inc;
        pdm_clk_reg <= (phase_inc < half);
      end
    end
  end

  // Period and window counters, channel activity sampled at each window boundary.
  always @(posedge clk) begin
    if (!rst_n) begin
      pcnt_reg     <= 7'd0;
      have_win_reg <= 1'b0;
      win_odd_reg  <= 1'b0;
      act_cur_reg  <= {NCH{1'b0}};
      act_prev_reg <= {NCH{1'b0}};
    end else if (serve) begin
      pcnt_reg     <= 7'd0;
      have_win_reg <= 1'b0;
      win_odd_reg  <= 1'b0;
      act_cur_reg  <= serve_start ? cfg_ch_en : {NCH{1'b0}};
      act_prev_reg <= {NCH{1'b0}};
    end else if (at_wrap) begin
      pcnt_reg <= pcnt_inc;
      if (win_end) begin
        have_win_reg <= 1'b1;
        win_odd_reg  <= ~win_odd_reg;
        act_cur_reg  <= cfg_ch_en;
        act_prev_reg <= act_cur_reg;
      end
    end
  end

  // Frame edge F(m): the window just ended is m; its parity is the opposite of the current
  // window's. FILTER is sampled on the same edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_reg            <= 1'b0;
      frame_compute_reg    <= 1'b0;
      frame_act_reg        <= {NCH{1'b0}};
      frame_hpf_k_reg      <= `PD_HPF_K_RESET;
      frame_hpf_bypass_reg <= 1'b0;
      frame_gain_reg       <= `PD_GAIN_RESET;
    end else begin
      frame_reg <= frame_next;
      if (frame_next) begin
        frame_compute_reg    <= ~d2_reg | ~win_odd_reg;
        frame_act_reg        <= act_prev_reg;
        frame_hpf_k_reg      <= cfg_hpf_k;
        frame_hpf_bypass_reg <= cfg_hpf_bypass;
        frame_gain_reg       <= cfg_gain;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bnd_run_reg   <= 1'b0;
      bnd_phase_reg <= 8'd0;
      bnd_last_reg  <= 1'b0;
      bnd_act_reg   <= {NCH{1'b0}};
    end else begin
      bnd_run_reg   <= running_reg & ~serve;
      bnd_phase_reg <= phase_reg;
      bnd_last_reg  <= ({1'b0, pcnt_reg} == r_reg - 8'd1);
      bnd_act_reg   <= act_cur_reg;
    end
  end

  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_cap
      // even channels: microphone A (drives after the rise); odd: microphone B
      wire [7:0] capt_phase = (ch % 2 == 0) ? capt_a_reg : capt_b_reg;
      assign cap_strobe[ch] = bnd_run_reg & (bnd_phase_reg == capt_phase);
    end
  endgenerate

  // CIC output scaling S = max(0, 5 ceil(log2 R) - 22): 0, 3, 8 or 13
  reg [1:0] shift_sel;
  always @* begin
    if (r_reg > 8'd64) begin
      shift_sel = 2'd3;
    end else if (r_reg > 8'd32) begin
      shift_sel = 2'd2;
    end else if (r_reg > 8'd16) begin
      shift_sel = 2'd1;
    end else begin
      shift_sel = 2'd0;
    end
  end

  assign m_pdm_clk        = pdm_clk_reg;
  assign restart          = serve;
  assign running          = running_reg;
  assign cap_last         = bnd_last_reg;
  assign cap_act          = bnd_act_reg;
  assign act_cur          = act_cur_reg;
  assign frame            = frame_reg;
  assign frame_compute    = frame_compute_reg;
  assign frame_act        = frame_act_reg;
  assign frame_hpf_k      = frame_hpf_k_reg;
  assign frame_hpf_bypass = frame_hpf_bypass_reg;
  assign frame_gain       = frame_gain_reg;
  assign cic_shift_sel    = shift_sel;
  assign d2_act           = d2_reg;

endmodule
