// pdm_rx: PDM microphone decimation front end. One or two PDM lines of stereo microphones,
// CIC order 5 and FIR decimation to 16-bit PCM, high-pass, gain, mute, a sample-set stream
// and an APB-readable FIFO. Specification: doc/pdm_rx.rst.
`include "pdm_rx_defs.vh"

module pdm_rx #(
    parameter integer NUM_LINES  = `PD_NUM_LINES,
    parameter integer FIFO_DEPTH = `PD_FIFO_DEPTH
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // APB4 slave
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [            11:0] s_apb_paddr,
    input  wire [            31:0] s_apb_pwdata,
    input  wire [             3:0] s_apb_pstrb,
    input  wire [             2:0] s_apb_pprot,
    output wire [            31:0] s_apb_prdata,
    output wire                    s_apb_pready,
    output wire                    s_apb_pslverr,
    // PDM microphones
    output wire                    m_pdm_clk,
    input  wire [   NUM_LINES-1:0] s_pdm_data,
    // sample-set stream
    output wire                    m_valid,
    output wire [32*NUM_LINES-1:0] m_ch,
    output wire                    irq
);

  localparam integer NCH = 2 * NUM_LINES;
  localparam integer CW = `PD_CIC_WIDTH;
  localparam integer LEVEL_W = $clog2(FIFO_DEPTH + 1);

  // A parameter either works or fails at elaboration.
  generate
    if ((NUM_LINES < 1) || (NUM_LINES > 2) || ((FIFO_DEPTH != 16) && (FIFO_DEPTH != 32) &&
        (FIFO_DEPTH != 64) && (FIFO_DEPTH != 128))) begin : g_bad_param
      pdm_rx_illegal_parameter u_illegal ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------
  // APB front end and register file
  wire [11:0] reg_addr;
  wire        reg_write;
  wire [31:0] reg_wdata;
  wire [31:0] reg_wmask;
  wire [31:0] reg_rdata;
  wire        reg_refuse;
  wire        reg_fetch;
  wire        reg_fetch_valid;
  wire [31:0] reg_fetch_data;
  wire        reg_wr_en;
  wire        reg_rd_en;
  // the register file decodes combinationally; the setup strobe itself is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire        reg_setup;
  /* verilator lint_on UNUSEDSIGNAL */

  apb_reg_if u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .reg_setup      (reg_setup),
      .reg_addr       (reg_addr),
      .reg_write      (reg_write),
      .reg_wdata      (reg_wdata),
      .reg_wmask      (reg_wmask),
      .reg_rdata      (reg_rdata),
      .reg_refuse     (reg_refuse),
      .reg_fetch      (reg_fetch),
      .reg_fetch_valid(reg_fetch_valid),
      .reg_fetch_data (reg_fetch_data),
      .reg_wr_en      (reg_wr_en),
      .reg_rd_en      (reg_rd_en)
  );

  wire               cfg_en;
  wire [    NCH-1:0] cfg_ch_en;
  wire [        7:0] cfg_div;
  wire [        7:0] cfg_capt_a;
  wire [        7:0] cfg_capt_b;
  wire [        7:0] cfg_r;
  wire               cfg_d2;
  wire [        3:0] cfg_hpf_k;
  wire               cfg_hpf_bypass;
  wire [        3:0] cfg_gain;
  wire [       11:0] cfg_settle;
  wire               run_req;
  wire               running;
  wire [    NCH-1:0] muted;
  wire [    NCH-1:0] set_clip;
  wire [ NCH*16-1:0] fifo_data;
  wire               fifo_empty;
  wire               fifo_full;
  wire [LEVEL_W-1:0] fifo_level;
  wire               fifo_pop;
  wire               fifo_clear;

  pdm_rx_regs #(
      .NCH       (NCH),
      .FIFO_DEPTH(FIFO_DEPTH),
      .LEVEL_W   (LEVEL_W)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_addr       (reg_addr),
      .reg_write      (reg_write),
      .reg_wdata      (reg_wdata),
      .reg_wmask      (reg_wmask),
      .reg_rdata      (reg_rdata),
      .reg_refuse     (reg_refuse),
      .reg_fetch      (reg_fetch),
      .reg_fetch_valid(reg_fetch_valid),
      .reg_fetch_data (reg_fetch_data),
      .reg_wr_en      (reg_wr_en),
      .reg_rd_en      (reg_rd_en),
      .cfg_en         (cfg_en),
      .cfg_ch_en      (cfg_ch_en),
      .cfg_div        (cfg_div),
      .cfg_capt_a     (cfg_capt_a),
      .cfg_capt_b     (cfg_capt_b),
      .cfg_r          (cfg_r),
      .cfg_d2         (cfg_d2),
      .cfg_hpf_k      (cfg_hpf_k),
      .cfg_hpf_bypass (cfg_hpf_bypass),
      .cfg_gain       (cfg_gain),
      .cfg_settle     (cfg_settle),
      .run_req        (run_req),
      .running        (running),
      .muted          (muted),
      .set_valid      (m_valid),
      .set_clip       (set_clip),
      .fifo_data      (fifo_data),
      .fifo_empty     (fifo_empty),
      .fifo_full      (fifo_full),
      .fifo_level     (fifo_level),
      .fifo_pop       (fifo_pop),
      .fifo_clear     (fifo_clear),
      .irq            (irq)
  );

  // ---------------------------------------------------------------------------------
  // Timing, synchronizers and integrators
  wire           restart;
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

  pdm_rx_timing #(
      .NCH(NCH)
  ) u_timing (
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

  wire [NUM_LINES-1:0] line_sync;
  wire [NCH*CW-1:0] snaps;

  genvar line;
  generate
    for (line = 0; line < NUM_LINES; line = line + 1) begin : g_line
      sync_2ff u_sync (
          .clk     (clk),
          .rst_n   (rst_n),
          .async_in(s_pdm_data[line]),
          .sync_out(line_sync[line])
      );

      // channel 2l: microphone A; channel 2l + 1: microphone B, same line
      pdm_rx_cic_int u_int_a (
          .clk       (clk),
          .rst_n     (rst_n),
          .restart   (restart),
          .cap_strobe(cap_strobe[2*line]),
          .cap_bit   (line_sync[line]),
          .cap_last  (cap_last),
          .cap_act   (cap_act[2*line]),
          .snap      (snaps[(2*line)*CW+:CW])
      );

      pdm_rx_cic_int u_int_b (
          .clk       (clk),
          .rst_n     (rst_n),
          .restart   (restart),
          .cap_strobe(cap_strobe[2*line+1]),
          .cap_bit   (line_sync[line]),
          .cap_last  (cap_last),
          .cap_act   (cap_act[2*line+1]),
          .snap      (snaps[(2*line+1)*CW+:CW])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------
  // Combs, sequencer, FIR, output stage
  wire                         x_valid;
  wire [                  1:0] x_ch;
  wire                         x_act;
  wire [ `PD_FIR_IN_WIDTH-1:0] x_data;
  wire                         mac_go;
  wire                         set_load;
  wire                         acc_valid;
  wire [                  1:0] acc_ch;
  wire [    `PD_ACC_WIDTH-1:0] acc_out;
  // observation ports for the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         cic_valid;
  wire [    `PD_CIC_WIDTH-1:0] cic_out;
  wire                         mac_busy;
  wire                         fir_valid;
  wire [`PD_FIR_OUT_WIDTH-1:0] fir_out;
  /* verilator lint_on UNUSEDSIGNAL */

  pdm_rx_comb #(
      .NCH(NCH)
  ) u_comb (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .frame    (frame),
      .frame_act(frame_act),
      .shift_sel(cic_shift_sel),
      .snaps    (snaps),
      .x_valid  (x_valid),
      .x_ch     (x_ch),
      .x_act    (x_act),
      .x_data   (x_data),
      .cic_valid(cic_valid),
      .cic_out  (cic_out)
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

  pdm_rx_fir #(
      .NCH(NCH)
  ) u_fir (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .d2       (d2_act),
      .x_valid  (x_valid),
      .x_ch     (x_ch),
      .x_act    (x_act),
      .x_data   (x_data),
      .mac_go   (mac_go),
      .acc_valid(acc_valid),
      .acc_ch   (acc_ch),
      .acc_out  (acc_out),
      .mac_busy (mac_busy)
  );

  pdm_rx_post #(
      .NCH(NCH)
  ) u_post (
      .clk             (clk),
      .rst_n           (rst_n),
      .restart         (restart),
      .frame           (frame),
      .frame_act       (frame_act),
      .frame_hpf_k     (frame_hpf_k),
      .frame_hpf_bypass(frame_hpf_bypass),
      .frame_gain      (frame_gain),
      .act_cur         (act_cur),
      .cfg_settle      (cfg_settle),
      .acc_valid       (acc_valid),
      .acc_ch          (acc_ch),
      .acc_in          (acc_out),
      .set_load        (set_load),
      .m_ch            (m_ch),
      .set_clip        (set_clip),
      .muted           (muted),
      .fir_valid       (fir_valid),
      .fir_out         (fir_out)
  );

  // ---------------------------------------------------------------------------------
  // Sample-set FIFO: every set of the stream, popped over APB
  sync_fifo #(
      .WIDTH(NCH * 16),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (fifo_clear),
      .push     (m_valid),
      .push_data(m_ch),
      .pop      (fifo_pop),
      .pop_data (fifo_data),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .level    (fifo_level)
  );

endmodule
