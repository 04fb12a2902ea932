// Formal harness of the pdm_rx output cadence: the timing unit and the frame sequencer with
// free restart and stop requests, a free FIR decimation D, free capture phases and channel
// enables, and DIV and R held at the harness parameters. A model of the run control and of
// the phase, period and window counters gives the expected PDM clock and output strobe; sets
// come exactly R x DIV x D clocks apart, LAT after their frame edge, none while stopped.
`include "pdm_rx_defs.vh"

module pdm_cadence_formal #(
    parameter integer P_DIV = 16,
    parameter integer P_R   = 71,
    parameter integer P_NCH = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             cfg_en,
    input wire [P_NCH-1:0] cfg_ch_en,
    input wire [      7:0] cfg_div,
    input wire [      7:0] cfg_capt_a,
    input wire [      7:0] cfg_capt_b,
    input wire [      7:0] cfg_r,
    input wire             cfg_d2,
    input wire [      3:0] cfg_hpf_k,
    input wire             cfg_hpf_bypass,
    input wire [      3:0] cfg_gain,
    input wire             run_req
);

  localparam integer NCH = P_NCH;
  localparam integer LAT = `PD_LAT_PER_CH * NCH + `PD_LAT_BASE;
  localparam [15:0] VALID_POS = `PD_FRAME_PHASE + LAT;

  wire           m_pdm_clk;
  wire           restart;
  wire           running;
  wire [NCH-1:0] cap_strobe;
  wire           cap_last;
  wire [NCH-1:0] cap_act;
  wire [NCH-1:0] act_cur;
  wire           frame;
  wire           frame_compute;
  wire [NCH-1:0] frame_act;
  wire [    3:0] frame_hpf_k;
  wire           frame_hpf_bypass;
  wire [    3:0] frame_gain;
  wire [    1:0] cic_shift_sel;
  wire           d2_act;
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

  // Environment: the register file holds legal settings (doc/pdm_rx.rst, 8.1); DIV and R
  // are the harness parameters, the rest is free.
  localparam [7:0] DIV = P_DIV;
  localparam [7:0] R = P_R;
  localparam [15:0] WINDOW = P_DIV * P_R;
  localparam [15:0] WINDOW_DIV = P_DIV;
  always @* begin
    assume (cfg_div == DIV && cfg_r == R);
    assume (cfg_capt_a < cfg_div && cfg_capt_b < cfg_div);
  end

  // ---------------------------------------------------------------------------------
  // Model of section 4.1 and 4.2: requests served at period boundaries; settings loaded
  // there; phase, period and window counters; wclk counts clocks since the window boundary.
  reg pend_m;
  reg run_m;
  reg [7:0] div_m;
  reg [7:0] r_m;
  reg d2_m;
  reg [7:0] phase_m;
  reg [6:0] pcnt_m;
  reg [15:0] wclk_m;
  reg have_m;
  reg odd_m;
  // window ends since the restart, saturating at 3
  reg [1:0] wins_m;
  // output gap: clocks since the previous set, valid once a set came since the restart
  reg [16:0] gap_reg;
  reg have_prev_reg;

  wire wrap_m = run_m && (phase_m == div_m - 8'd1);
  wire serve_m = pend_m && (!run_m || wrap_m);
  wire win_end_m = wrap_m && ({1'b0, pcnt_m} == r_m - 8'd1);
  wire [15:0] window_m = WINDOW;
  wire [16:0] period_m = d2_m ? {window_m, 1'b0} : {1'b0, window_m};
  // the set of a window appears at wclk = 6 + LAT of the next window; with D = 2 only in
  // even windows (the frame of odd window m runs in window m + 1)
  wire valid_m = run_m && have_m && (wclk_m == VALID_POS) && (!d2_m || !odd_m);
  wire [16:0] pos_m = (d2_m && odd_m) ? {1'b0, wclk_m} + {1'b0, window_m} : {1'b0, wclk_m};
  wire [16:0] gap_m = (pos_m > {1'b0, VALID_POS}) ? pos_m - {1'b0, VALID_POS} :
                      pos_m + period_m - {1'b0, VALID_POS};

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_m  <= 1'b0;
      run_m   <= 1'b0;
      div_m   <= `PD_DIV_RESET;
      r_m     <= `PD_R_RESET;
      d2_m    <= 1'b0;
      phase_m <= 8'd0;
      pcnt_m  <= 7'd0;
      wclk_m  <= 16'd0;
      have_m  <= 1'b0;
      odd_m   <= 1'b0;
      wins_m  <= 2'd0;
    end else begin
      if (run_req) pend_m <= 1'b1;
      else if (serve_m) pend_m <= 1'b0;
      if (serve_m) begin
        run_m   <= cfg_en;
        div_m   <= cfg_div;
        r_m     <= cfg_r;
        d2_m    <= cfg_d2;
        phase_m <= 8'd0;
        pcnt_m  <= 7'd0;
        wclk_m  <= 16'd0;
        have_m  <= 1'b0;
        odd_m   <= 1'b0;
        wins_m  <= 2'd0;
      end else if (run_m) begin
        phase_m <= wrap_m ? 8'd0 : phase_m + 8'd1;
        wclk_m  <= win_end_m ? 16'd0 : wclk_m + 16'd1;
        if (wrap_m) pcnt_m <= win_end_m ? 7'd0 : pcnt_m + 7'd1;
        if (win_end_m) begin
          have_m <= 1'b1;
          odd_m  <= !odd_m;
          if (wins_m != 2'd3) wins_m <= wins_m + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      gap_reg       <= 17'd0;
      have_prev_reg <= 1'b0;
    end else begin
      gap_reg <= m_valid ? 17'd1 : gap_reg + 17'd1;
      if (m_valid) have_prev_reg <= 1'b1;
    end
  end

  wire [ 7:0] half_m = {1'b0, div_m[7:1]};
  wire [15:0] seq_count = {8'd0, u_seq.count_reg};

  always @* begin
    if (!init_reg && rst_n) begin
      // PDM clock: high for phases 0 .. DIV/2 - 1 of a running period, low when stopped.
      a_pdm_clk : assert (m_pdm_clk == (run_m && phase_m < half_m));
      // One set per output period, at its place in the period, none while stopped.
      a_valid : assert (m_valid == valid_m);
      a_cadence : assert (!(m_valid && have_prev_reg) || gap_reg == period_m);
      // The set is loaded on the clock before m_valid; the MAC starts 7 clocks after the
      // frame edge.
      a_load :
      assert (set_load == (run_m && have_m && (wclk_m == VALID_POS - 16'd1) && (!d2_m || !odd_m)));
      a_mac_go :
      assert (mac_go == (run_m && have_m && (wclk_m == `PD_FRAME_PHASE + 16'd7) && (!d2_m || !odd_m)));
      a_restart : assert (restart == serve_m);
      // Lemmas: the unit's state against the model.
      l_pend : assert (dut.pending_reg == pend_m);
      l_run : assert (dut.running_reg == run_m);
      l_div : assert (dut.div_reg == div_m);
      l_r : assert (dut.r_reg == r_m);
      l_d2 : assert (dut.d2_reg == d2_m);
      l_phase : assert (dut.phase_reg == phase_m);
      l_pcnt : assert (dut.pcnt_reg == pcnt_m);
      l_have : assert (dut.have_win_reg == have_m);
      l_odd : assert (dut.win_odd_reg == odd_m);
      l_settings : assert (!run_m || (div_m == DIV && r_m == R));
      l_phase_range : assert (!run_m || phase_m < div_m);
      l_pcnt_range : assert (!run_m || {1'b0, pcnt_m} < r_m);
      l_wclk : assert (!run_m || wclk_m == {9'd0, pcnt_m} * WINDOW_DIV + {8'd0, phase_m});
      l_stopped : assert (run_m || (phase_m == 8'd0 && pcnt_m == 7'd0 && !have_m && !odd_m));
      l_frame : assert (frame == (run_m && have_m && wclk_m == `PD_FRAME_PHASE));
      l_compute : assert (!frame || frame_compute == (!d2_m || !odd_m));
      l_seq_busy :
      assert (u_seq.busy_reg == (run_m && have_m && (!d2_m || !odd_m) &&
                                              wclk_m > `PD_FRAME_PHASE &&
                                              wclk_m < VALID_POS - 16'd1));
      l_seq_count : assert (!u_seq.busy_reg || seq_count == wclk_m - `PD_FRAME_PHASE);
      l_gap : assert (!have_prev_reg || !run_m || gap_reg == gap_m);
      l_prev : assert (!have_prev_reg || run_m);
      // the first set comes in window 1 (D = 1) or window 2 (D = 2), at VALID_POS
      l_prev_first :
      assert (!have_prev_reg || (d2_m ? (wins_m == 2'd3 || (wins_m == 2'd2 &&
                             wclk_m > VALID_POS)) : (wins_m >= 2'd2 || (wins_m == 2'd1 &&
                             wclk_m > VALID_POS))));
      l_wins : assert ((wins_m != 2'd0) == have_m && (wins_m[0] == odd_m || wins_m == 2'd3));
    end
  end

endmodule
