// Formal harness of the pdm_rx timing for every legal setting: the timing unit and the frame
// sequencer with all register inputs free within their legal ranges. A model of sections 4.1,
// 4.2 and 6 (requests at period boundaries, phase counter modulo DIV, period counter modulo
// R, frame edge at phase 6 of a window's first period, set LAT clocks after a computing
// frame) gives the expected PDM clock, frame edges and output strobe.
`include "pdm_rx_defs.vh"

module pdm_cadence_gen_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       cfg_en,
    input wire [1:0] cfg_ch_en,
    input wire [7:0] cfg_div,
    input wire [7:0] cfg_capt_a,
    input wire [7:0] cfg_capt_b,
    input wire [7:0] cfg_r,
    input wire       cfg_d2,
    input wire [3:0] cfg_hpf_k,
    input wire       cfg_hpf_bypass,
    input wire [3:0] cfg_gain,
    input wire       run_req
);

  localparam integer NCH = 2;
  localparam integer LAT = `PD_LAT_PER_CH * NCH + `PD_LAT_BASE;

  wire [NCH-1:0] cap_strobe;
  wire           cap_last;
  wire [NCH-1:0] cap_act;
  wire [NCH-1:0] act_cur;
  wire [NCH-1:0] frame_act;
  wire [    3:0] frame_hpf_k;
  wire           frame_hpf_bypass;
  wire [    3:0] frame_gain;
  wire [    1:0] cic_shift_sel;
  wire           d2_act;
  wire           m_pdm_clk;
  wire           restart;
  wire           running;
  wire           frame;
  wire           frame_compute;
  wire           mac_go;
  wire           set_load;
  wire           m_valid;

  pdm_rx_timing #(
      .NCH(NCH)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_en          (cfg_en),
      .cfg_ch_en       (cfg_ch_en),
      .cfg_div         (cfg_div),
      .cfg_capt_a      (cfg_capt_a),
      .cfg_capt_b      (cfg_capt_b),
      .cfg_r           (cfg_r),
      .cfg_d2          (cfg_d2),
      .cfg_hpf_k       (cfg_hpf_k),
      .cfg_hpf_bypass  (cfg_hpf_bypass),
      .cfg_gain        (cfg_gain),
      .run_req         (run_req),
      .m_pdm_clk       (m_pdm_clk),
      .restart         (restart),
      .running         (running),
      .cap_strobe      (cap_strobe),
      .cap_last        (cap_last),
      .cap_act         (cap_act),
      .act_cur         (act_cur),
      .frame           (frame),
      .frame_compute   (frame_compute),
      .frame_act       (frame_act),
      .frame_hpf_k     (frame_hpf_k),
      .frame_hpf_bypass(frame_hpf_bypass),
      .frame_gain      (frame_gain),
      .cic_shift_sel   (cic_shift_sel),
      .d2_act          (d2_act)
  );

  pdm_rx_seq #(
      .NCH(NCH)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (restart),
      .frame        (frame),
      .frame_compute(frame_compute),
      .mac_go       (mac_go),
      .set_load     (set_load),
      .m_valid      (m_valid)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // Environment: the register file only ever holds legal settings (doc/pdm_rx.rst, 8.1).
  wire [15:0] cfg_window = cfg_div * cfg_r;
  always @* begin
    assume (!cfg_div[0] && cfg_div >= `PD_DIV_MIN);
    assume (cfg_capt_a < cfg_div && cfg_capt_b < cfg_div);
    assume (cfg_r >= `PD_R_MIN && cfg_r <= `PD_R_MAX);
    assume (cfg_window >= `PD_MIN_WINDOW_CLKS);
  end

  // Model: run control, phase modulo DIV, period index modulo R, window parity, the frame
  // edge and the clocks since the last frame.
  reg pend_m;
  reg run_m;
  reg [7:0] div_m;
  reg [7:0] r_m;
  reg d2_m;
  reg [7:0] phase_m;
  reg [6:0] pcnt_m;
  reg have_m;
  reg odd_m;
  reg frame_m;
  reg [7:0] since_m;
  reg comp_m;
  // clocks since the window boundary, and the window length loaded at the restart
  reg [15:0] wclk_m;
  reg [15:0] window_m;

  wire wrap_m = run_m && (phase_m == div_m - 8'd1);
  wire serve_m = pend_m && (!run_m || wrap_m);
  wire win_end_m = wrap_m && ({1'b0, pcnt_m} == r_m - 8'd1);
  wire       frame_next_m = run_m && !serve_m && (phase_m == `PD_FRAME_PHASE - 1) &&
                            (pcnt_m == 7'd0) && have_m;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_m   <= 1'b0;
      run_m    <= 1'b0;
      div_m    <= `PD_DIV_RESET;
      r_m      <= `PD_R_RESET;
      d2_m     <= 1'b0;
      phase_m  <= 8'd0;
      pcnt_m   <= 7'd0;
      have_m   <= 1'b0;
      odd_m    <= 1'b0;
      frame_m  <= 1'b0;
      since_m  <= 8'hFF;
      comp_m   <= 1'b0;
      wclk_m   <= 16'd0;
      window_m <= 16'd1136;
    end else begin
      if (run_req) pend_m <= 1'b1;
      else if (serve_m) pend_m <= 1'b0;
      frame_m <= frame_next_m;
      if (serve_m) begin
        run_m    <= cfg_en;
        div_m    <= cfg_div;
        r_m      <= cfg_r;
        d2_m     <= cfg_d2;
        phase_m  <= 8'd0;
        pcnt_m   <= 7'd0;
        have_m   <= 1'b0;
        odd_m    <= 1'b0;
        wclk_m   <= 16'd0;
        window_m <= cfg_window;
      end else if (run_m) begin
        wclk_m  <= win_end_m ? 16'd0 : wclk_m + 16'd1;
        phase_m <= wrap_m ? 8'd0 : phase_m + 8'd1;
        if (wrap_m) pcnt_m <= win_end_m ? 7'd0 : pcnt_m + 7'd1;
        if (win_end_m) begin
          have_m <= 1'b1;
          odd_m  <= !odd_m;
        end
      end
      // clocks since the frame edge, saturating; a restart abandons the set in progress
      if (serve_m) since_m <= 8'hFF;
      else if (frame_m) since_m <= 8'd1;
      else if (since_m != 8'hFF) since_m <= since_m + 8'd1;
      if (frame_m) comp_m <= !d2_m || !odd_m;
    end
  end

  wire [7:0] half_m = {1'b0, div_m[7:1]};

  always @* begin
    if (!init_reg && rst_n) begin
      a_pdm_clk : assert (m_pdm_clk == (run_m && phase_m < half_m));
      a_restart : assert (restart == serve_m);
      a_frame : assert (frame == frame_m);
      a_frame_compute : assert (!frame || frame_compute == (!d2_m || !odd_m));
      // the set LAT clocks after a computing frame edge, none otherwise
      a_valid : assert (m_valid == (comp_m && since_m == LAT));
      a_load : assert (set_load == (comp_m && since_m == LAT - 1));
      a_mac_go : assert (mac_go == (comp_m && since_m == 8'd7));
      l_pend : assert (dut.pending_reg == pend_m);
      l_run : assert (dut.running_reg == run_m);
      l_div : assert (dut.div_reg == div_m);
      l_r : assert (dut.r_reg == r_m);
      l_d2 : assert (dut.d2_reg == d2_m);
      l_phase : assert (dut.phase_reg == phase_m);
      l_pcnt : assert (dut.pcnt_reg == pcnt_m);
      l_have : assert (dut.have_win_reg == have_m);
      l_odd : assert (dut.win_odd_reg == odd_m);
      l_div_legal : assert (!div_m[0] && div_m >= `PD_DIV_MIN);
      l_r_legal : assert (r_m >= `PD_R_MIN && r_m <= `PD_R_MAX);
      l_phase_range : assert (!run_m || phase_m < div_m);
      l_pcnt_range : assert (!run_m || {1'b0, pcnt_m} < r_m);
      l_stopped : assert (run_m || (phase_m == 8'd0 && pcnt_m == 7'd0 && !have_m && !odd_m));
      l_seq_busy : assert (u_seq.busy_reg == (comp_m && since_m >= 8'd1 && since_m <= LAT - 2));
      l_seq_count : assert (!u_seq.busy_reg || u_seq.count_reg == since_m);
      l_window : assert (!run_m || (window_m == div_m * r_m && window_m >= 16'd256));
      l_wclk : assert (!run_m || wclk_m == {9'd0, pcnt_m} * {8'd0, div_m} + {8'd0, phase_m});
      l_since :
      assert (!run_m || since_m > LAT || since_m == 8'd0 ||
                        wclk_m == `PD_FRAME_PHASE + {8'd0, since_m});
      l_since_stop : assert (run_m || since_m == 8'hFF || since_m > LAT || !comp_m);
    end
  end

endmodule
