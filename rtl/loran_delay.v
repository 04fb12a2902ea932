// loran_delay: digital core of a two-microphone acoustic delay meter. Two serial ADCs, an
// impulse trigger, a two-channel capture record, a real-time cross-correlator with peak
// finder and an APB4 register slave. Wiring only: every unit sees the same tagged stream.
`include "loran_delay_defs.vh"

module loran_delay #(
    parameter integer SAMPLE_DIV = `LD_SAMPLE_DIV,
    parameter integer LEAD_BITS  = `LD_LEAD_BITS
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    // serial ADCs
    output wire        m_adc_sclk,
    output wire        m_adc0_start,
    output wire        m_adc1_start,
    input  wire        m_adc0_sdata,
    input  wire        m_adc1_sdata,
    // events
    output wire        irq,
    output wire        trig_out
);

  // Sample stream from adc_if
  wire        sample_valid;
  wire [ 7:0] sample_x0;
  wire [ 7:0] sample_x1;
  wire [ 1:0] sample_err;

  // Tagged stream from trig, seen by capbuf, corr, meas_ctrl and apb_regs on the same clock
  wire        tag_valid;
  wire [ 7:0] tag_x0;
  wire [ 7:0] tag_x1;
  wire [ 1:0] tag_err;
  wire        tag_trig;
  wire [ 1:0] tag_first;
  wire [15:0] base0;
  wire [15:0] base1;

  // Measurement control
  wire        soft_reset;
  wire        meas_arm;
  wire        meas_abort;
  wire        trig_enable;
  wire        sw_trig_req;
  wire [ 1:0] meas_state;
  wire        armed;
  wire        result_valid;

  // Commands and configuration from apb_regs
  wire        cmd_arm;
  wire        cmd_abort;
  wire        cmd_soft_reset;
  wire        cmd_sw_trig;
  wire        cfg_auto_rearm;
  wire [ 1:0] cfg_ch_en;
  wire [ 7:0] cfg_level;
  wire [ 7:0] cfg_hyst;
  wire [ 3:0] cfg_shift;
  wire [15:0] cfg_holdoff;
  wire [10:0] cfg_pretrig;
  wire [10:0] cfg_window;

  // Record
  wire        rec_done;
  wire        rec_valid;
  wire        buf_rd_req;
  wire [10:0] buf_rd_index;
  wire        buf_rd_valid;
  wire [ 7:0] buf_rd_x0;
  wire [ 7:0] buf_rd_x1;

  // Correlator, final sweep and peak
  wire        primed;
  wire        win_done;
  wire        sweep_valid;
  wire [ 8:0] sweep_index;
  wire [25:0] sweep_value;
  wire        sweep_first;
  wire        sweep_last;
  wire        corr_rd_req;
  wire [ 8:0] corr_rd_index;
  wire        corr_rd_valid;
  wire [25:0] corr_rd_data;
  wire        pk_done;
  wire [ 8:0] pk_lag;
  wire [25:0] pk_value;
  wire [25:0] pk_prev;
  wire [25:0] pk_next;
  wire        pk_oor;

  // Unit status kept on named wires for the bound checkers and the benches; no register
  // shows them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 1:0] trig_active;
  wire        capturing;
  wire        corr_busy;
  wire        acc_wr_valid;
  wire [ 8:0] acc_wr_index;
  wire        meas_done;
  /* verilator lint_on UNUSEDSIGNAL */

  adc_if #(
      .SAMPLE_DIV(SAMPLE_DIV),
      .LEAD_BITS (LEAD_BITS)
  ) u_adc_if (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .m_adc_sclk  (m_adc_sclk),
      .m_adc0_start(m_adc0_start),
      .m_adc1_start(m_adc1_start),
      .m_adc0_sdata(m_adc0_sdata),
      .m_adc1_sdata(m_adc1_sdata),
      .sample_valid(sample_valid),
      .sample_x0   (sample_x0),
      .sample_x1   (sample_x1),
      .sample_err  (sample_err)
  );

  trig u_trig (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_reset (soft_reset),
      .abort      (meas_abort),
      .arm        (meas_arm),
      .cfg_level  (cfg_level),
      .cfg_hyst   (cfg_hyst),
      .cfg_shift  (cfg_shift),
      .cfg_ch_en  (cfg_ch_en),
      .trig_enable(trig_enable),
      .sw_trig_req(sw_trig_req),
      .s_valid    (sample_valid),
      .s_x0       (sample_x0),
      .s_x1       (sample_x1),
      .s_err      (sample_err),
      .m_valid    (tag_valid),
      .m_x0       (tag_x0),
      .m_x1       (tag_x1),
      .m_err      (tag_err),
      .m_trig     (tag_trig),
      .m_first    (tag_first),
      .trig_out   (trig_out),
      .base0      (base0),
      .base1      (base1),
      .active     (trig_active)
  );

  capbuf u_capbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_reset (soft_reset),
      .arm        (meas_arm),
      .abort      (meas_abort),
      .cfg_pretrig(cfg_pretrig),
      .s_valid    (tag_valid),
      .s_x0       (tag_x0),
      .s_x1       (tag_x1),
      .s_trig     (tag_trig),
      .capturing  (capturing),
      .rec_done   (rec_done),
      .rec_valid  (rec_valid),
      .rd_req     (buf_rd_req),
      .rd_index   (buf_rd_index),
      .rd_valid   (buf_rd_valid),
      .rd_x0      (buf_rd_x0),
      .rd_x1      (buf_rd_x1)
  );

  corr u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .abort       (meas_abort),
      .cfg_window  (cfg_window),
      .s_valid     (tag_valid),
      .s_x0        (tag_x0),
      .s_x1        (tag_x1),
      .s_trig      (tag_trig),
      .primed      (primed),
      .busy        (corr_busy),
      .win_done    (win_done),
      .m_pk_valid  (sweep_valid),
      .m_pk_index  (sweep_index),
      .m_pk_value  (sweep_value),
      .m_pk_first  (sweep_first),
      .m_pk_last   (sweep_last),
      .acc_wr_valid(acc_wr_valid),
      .acc_wr_index(acc_wr_index),
      .rd_req      (corr_rd_req),
      .rd_index    (corr_rd_index),
      .rd_valid    (corr_rd_valid),
      .rd_data     (corr_rd_data)
  );

  peak u_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .abort       (meas_abort),
      .s_pk_valid  (sweep_valid),
      .s_pk_index  (sweep_index),
      .s_pk_value  (sweep_value),
      .s_pk_first  (sweep_first),
      .s_pk_last   (sweep_last),
      .done        (pk_done),
      .result_lag  (pk_lag),
      .result_value(pk_value),
      .result_prev (pk_prev),
      .result_next (pk_next),
      .result_oor  (pk_oor)
  );

  meas_ctrl u_meas_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_arm       (cmd_arm),
      .cmd_abort     (cmd_abort),
      .cmd_soft_reset(cmd_soft_reset),
      .cmd_sw_trig   (cmd_sw_trig),
      .cfg_auto_rearm(cfg_auto_rearm),
      .cfg_holdoff   (cfg_holdoff),
      .cfg_pretrig   (cfg_pretrig),
      .s_valid       (tag_valid),
      .s_trig        (tag_trig),
      .primed        (primed),
      .win_done      (win_done),
      .rec_done      (rec_done),
      .soft_reset    (soft_reset),
      .arm           (meas_arm),
      .abort         (meas_abort),
      .trig_enable   (trig_enable),
      .sw_trig_req   (sw_trig_req),
      .state         (meas_state),
      .armed         (armed),
      .result_valid  (result_valid),
      .meas_done     (meas_done)
  );

  apb_regs u_apb_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .cmd_arm       (cmd_arm),
      .cmd_abort     (cmd_abort),
      .cmd_soft_reset(cmd_soft_reset),
      .cmd_sw_trig   (cmd_sw_trig),
      .cfg_auto_rearm(cfg_auto_rearm),
      .cfg_ch_en     (cfg_ch_en),
      .cfg_level     (cfg_level),
      .cfg_hyst      (cfg_hyst),
      .cfg_shift     (cfg_shift),
      .cfg_holdoff   (cfg_holdoff),
      .cfg_pretrig   (cfg_pretrig),
      .cfg_window    (cfg_window),
      .state         (meas_state),
      .armed         (armed),
      .result_valid  (result_valid),
      .soft_reset    (soft_reset),
      .rec_valid     (rec_valid),
      .rec_done      (rec_done),
      .primed        (primed),
      .s_valid       (tag_valid),
      .s_x0          (tag_x0),
      .s_x1          (tag_x1),
      .s_err         (tag_err),
      .s_trig        (tag_trig),
      .s_first       (tag_first),
      .base0         (base0),
      .base1         (base1),
      .pk_done       (pk_done),
      .pk_lag        (pk_lag),
      .pk_value      (pk_value),
      .pk_prev       (pk_prev),
      .pk_next       (pk_next),
      .pk_oor        (pk_oor),
      .buf_rd_req    (buf_rd_req),
      .buf_rd_index  (buf_rd_index),
      .buf_rd_valid  (buf_rd_valid),
      .buf_rd_x0     (buf_rd_x0),
      .buf_rd_x1     (buf_rd_x1),
      .corr_rd_req   (corr_rd_req),
      .corr_rd_index (corr_rd_index),
      .corr_rd_valid (corr_rd_valid),
      .corr_rd_data  (corr_rd_data),
      .irq           (irq)
  );

endmodule
