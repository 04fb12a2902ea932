// loran_delay4: four-channel variant of the acoustic delay meter. Four serial ADCs, an impulse
// trigger on any channel, a four-channel record, three correlation pairs against channel 0
// with a peak finder each, a shared parabolic interpolator and an APB4 register file.
// Wiring only: every unit sees the same tagged stream (doc/loran_delay4.rst, sections 1-7).
`include "loran_delay4_defs.vh"

module loran_delay4 #(
    parameter integer SAMPLE_DIV = `L4_SAMPLE_DIV,
    parameter integer LEAD_BITS  = `L4_LEAD_BITS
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
    // serial ADCs: one sclk and one start line, converter c on sdata bit c
    output wire        m_adc_sclk,
    output wire        m_adc_start,
    input  wire [ 3:0] m_adc_sdata,
    // events
    output wire        irq,
    output wire        trig_out
);

  localparam integer NUM_CHANNELS = `L4_NUM_CHANNELS;
  localparam integer NUM_PAIRS = `L4_NUM_PAIRS;
  localparam integer ACC_WIDTH = `L4_ACC_WIDTH;
  localparam integer LAG_WIDTH = `L4_LAG_WIDTH;
  localparam integer LANES_WIDTH = 8 * (NUM_CHANNELS - 1);
  localparam integer BASES_WIDTH = 16 * (NUM_CHANNELS - 1);
  localparam integer VALUES_WIDTH = ACC_WIDTH * NUM_PAIRS;
  localparam integer LAGS_WIDTH = LAG_WIDTH * NUM_PAIRS;
  localparam integer DELTAS_WIDTH = `L4_DELTA_WIDTH * NUM_PAIRS;
  localparam integer FRAC_LAGS_WIDTH = `L4_FRAC_LAG_WIDTH * NUM_PAIRS;
  localparam integer NS_VALUES_WIDTH = `L4_NS_WIDTH * NUM_PAIRS;
  // One sample period in nanoseconds at the 20 ns clock: the interpolator's scale factor
  localparam integer NS_PER_SAMPLE = `L4_CLK_PERIOD_NS * SAMPLE_DIV;

  // The upper bound keeps NS_PER_SAMPLE within the 16-bit scale of the nanosecond multiply;
  // adc_if checks the rest of SAMPLE_DIV.
  generate
    if (SAMPLE_DIV > `L4_SAMPLE_DIV_MAX) begin : gen_bad_sample_div
      loran_delay4_illegal_sample_div u_illegal ();
    end
  endgenerate

  // Sample stream from adc_if: channel 0, then channels 1..3 in 8-bit lanes
  wire                       sample_valid;
  wire [                7:0] sample_x0;
  wire [    LANES_WIDTH-1:0] sample_x1;
  wire [   NUM_CHANNELS-1:0] sample_err;

  // Tagged stream from trig, seen by capbuf, corr, meas_ctrl and ld4_regs on the same clock
  wire                       tag_valid;
  wire [                7:0] tag_x0;
  wire [    LANES_WIDTH-1:0] tag_x1;
  wire [   NUM_CHANNELS-1:0] tag_err;
  wire                       tag_trig;
  wire [   NUM_CHANNELS-1:0] tag_first;
  wire [               15:0] base0;
  wire [    BASES_WIDTH-1:0] base1;

  // Measurement control
  wire                       soft_reset;
  wire                       meas_arm;
  wire                       meas_abort;
  wire                       trig_enable;
  wire                       sw_trig_req;
  wire [                1:0] meas_state;
  wire                       armed;
  wire                       result_valid;

  // Commands and configuration from ld4_regs
  wire                       cmd_arm;
  wire                       cmd_abort;
  wire                       cmd_soft_reset;
  wire                       cmd_sw_trig;
  wire                       cfg_auto_rearm;
  wire [   NUM_CHANNELS-1:0] cfg_ch_en;
  wire [                7:0] cfg_level;
  wire [                7:0] cfg_hyst;
  wire [                3:0] cfg_shift;
  wire [               15:0] cfg_holdoff;
  wire [               10:0] cfg_pretrig;
  wire [               10:0] cfg_window;

  // Record
  wire                       rec_done;
  wire                       rec_valid;
  wire                       buf_rd_req;
  wire [               10:0] buf_rd_index;
  wire                       buf_rd_valid;
  wire [                7:0] buf_rd_x0;
  wire [    LANES_WIDTH-1:0] buf_rd_x1;

  // Correlator and its final-sweep stream, one lane per pair
  wire                       primed;
  wire                       sweep_valid;
  wire [                8:0] sweep_index;
  wire [   VALUES_WIDTH-1:0] sweep_value;
  wire                       sweep_first;
  wire                       sweep_last;
  wire                       corr_rd_req;
  wire [                8:0] corr_rd_index;
  wire                       corr_rd_valid;
  wire [   VALUES_WIDTH-1:0] corr_rd_data;

  // The three peak finders, pair p in lane p-1
  wire [      NUM_PAIRS-1:0] pk_done;
  wire [     LAGS_WIDTH-1:0] pk_lag;
  wire [   VALUES_WIDTH-1:0] pk_value;
  wire [   VALUES_WIDTH-1:0] pk_prev;
  wire [   VALUES_WIDTH-1:0] pk_next;
  wire [      NUM_PAIRS-1:0] pk_oor;

  // Interpolator and its published results
  wire                       interp_ready;
  wire                       interp_done;
  wire [     LAGS_WIDTH-1:0] res_lag;
  wire [   VALUES_WIDTH-1:0] res_value;
  wire [   VALUES_WIDTH-1:0] res_prev;
  wire [   VALUES_WIDTH-1:0] res_next;
  wire [      NUM_PAIRS-1:0] res_oor;
  wire [      NUM_PAIRS-1:0] res_flat;
  wire [   DELTAS_WIDTH-1:0] res_delta;
  wire [FRAC_LAGS_WIDTH-1:0] res_frac_lag;
  wire [NS_VALUES_WIDTH-1:0] res_ns;

  // APB front end to register file
  wire                       reg_setup;
  wire [               11:0] reg_addr;
  wire                       reg_write;
  wire [               31:0] reg_wdata;
  wire [               31:0] reg_wmask;
  wire [               31:0] reg_rdata;
  wire                       reg_refuse;
  wire                       reg_fetch;
  wire                       reg_fetch_valid;
  wire [               31:0] reg_fetch_data;
  wire                       reg_wr_en;
  wire                       reg_rd_en;

  // Unit status kept on named wires for the bound checkers and the benches; no register
  // shows them. The second start line is a copy of the first, from the same flop; the
  // correlator's window end goes to the checkers only, as meas_ctrl ends on the
  // interpolator's ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       adc1_start;
  wire [   NUM_CHANNELS-1:0] trig_active;
  wire                       capturing;
  wire                       corr_busy;
  wire                       acc_wr_valid;
  wire                       win_done;
  wire [                8:0] acc_wr_index;
  wire                       interp_busy;
  wire                       meas_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // The interpolator loads on the first peak's done; the others are asserted equal to it.
  wire                       unused_pk_done = &{1'b0, pk_done[NUM_PAIRS-1:1]};

  adc_if #(
      .SAMPLE_DIV  (SAMPLE_DIV),
      .LEAD_BITS   (LEAD_BITS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_adc_if (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .m_adc_sclk  (m_adc_sclk),
      .m_adc0_start(m_adc_start),
      .m_adc1_start(adc1_start),
      .m_adc0_sdata(m_adc_sdata[0]),
      .m_adc1_sdata(m_adc_sdata[NUM_CHANNELS-1:1]),
      .sample_valid(sample_valid),
      .sample_x0   (sample_x0),
      .sample_x1   (sample_x1),
      .sample_err  (sample_err)
  );

  trig #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_trig (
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

  capbuf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_capbuf (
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

  corr #(
      .NUM_PAIRS(NUM_PAIRS)
  ) u_corr (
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

  // One peak finder per pair on its lane of the one final-sweep stream: the three see the
  // same valid, index, first and last, so their done pulses fall on one clock.
  genvar pair;
  generate
    for (pair = 0; pair < NUM_PAIRS; pair = pair + 1) begin : gen_peak
      peak u_peak (
          .clk         (clk),
          .rst_n       (rst_n),
          .soft_reset  (soft_reset),
          .abort       (meas_abort),
          .s_pk_valid  (sweep_valid),
          .s_pk_index  (sweep_index),
          .s_pk_value  (sweep_value[pair*ACC_WIDTH+:ACC_WIDTH]),
          .s_pk_first  (sweep_first),
          .s_pk_last   (sweep_last),
          .done        (pk_done[pair]),
          .result_lag  (pk_lag[pair*LAG_WIDTH+:LAG_WIDTH]),
          .result_value(pk_value[pair*ACC_WIDTH+:ACC_WIDTH]),
          .result_prev (pk_prev[pair*ACC_WIDTH+:ACC_WIDTH]),
          .result_next (pk_next[pair*ACC_WIDTH+:ACC_WIDTH]),
          .result_oor  (pk_oor[pair])
      );
    end
  endgenerate

  ld4_interp #(
      .NS_PER_SAMPLE(NS_PER_SAMPLE)
  ) u_interp (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_reset     (soft_reset),
      .abort          (meas_abort),
      .s_pk_done      (pk_done[0]),
      .s_pk_lag       (pk_lag),
      .s_pk_value     (pk_value),
      .s_pk_prev      (pk_prev),
      .s_pk_next      (pk_next),
      .s_pk_oor       (pk_oor),
      .busy           (interp_busy),
      .ready          (interp_ready),
      .done           (interp_done),
      .result_lag     (res_lag),
      .result_value   (res_value),
      .result_prev    (res_prev),
      .result_next    (res_next),
      .result_oor     (res_oor),
      .result_flat    (res_flat),
      .result_delta   (res_delta),
      .result_frac_lag(res_frac_lag),
      .result_ns      (res_ns)
  );

  // The measurement ends when the interpolation of the three pairs is ready, not at the
  // correlator's window end, so that RESULT_VALID covers the interpolated results.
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
      .win_done      (interp_ready),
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

  ld4_regs #(
      .NS_PER_SAMPLE(NS_PER_SAMPLE)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_setup      (reg_setup),
      .reg_addr       (reg_addr),
      .reg_write      (reg_write),
      .reg_wdata      (reg_wdata),
      .reg_wmask      (reg_wmask),
      .reg_wr_en      (reg_wr_en),
      .reg_rd_en      (reg_rd_en),
      .reg_rdata      (reg_rdata),
      .reg_refuse     (reg_refuse),
      .reg_fetch      (reg_fetch),
      .reg_fetch_valid(reg_fetch_valid),
      .reg_fetch_data (reg_fetch_data),
      .cmd_arm        (cmd_arm),
      .cmd_abort      (cmd_abort),
      .cmd_soft_reset (cmd_soft_reset),
      .cmd_sw_trig    (cmd_sw_trig),
      .cfg_auto_rearm (cfg_auto_rearm),
      .cfg_ch_en      (cfg_ch_en),
      .cfg_level      (cfg_level),
      .cfg_hyst       (cfg_hyst),
      .cfg_shift      (cfg_shift),
      .cfg_holdoff    (cfg_holdoff),
      .cfg_pretrig    (cfg_pretrig),
      .cfg_window     (cfg_window),
      .state          (meas_state),
      .armed          (armed),
      .result_valid   (result_valid),
      .soft_reset     (soft_reset),
      .rec_valid      (rec_valid),
      .rec_done       (rec_done),
      .primed         (primed),
      .s_valid        (tag_valid),
      .s_x0           (tag_x0),
      .s_x1           (tag_x1),
      .s_err          (tag_err),
      .s_trig         (tag_trig),
      .s_first        (tag_first),
      .base0          (base0),
      .base1          (base1),
      .res_done       (interp_done),
      .res_lag        (res_lag),
      .res_value      (res_value),
      .res_prev       (res_prev),
      .res_next       (res_next),
      .res_oor        (res_oor),
      .res_flat       (res_flat),
      .res_delta      (res_delta),
      .res_frac_lag   (res_frac_lag),
      .res_ns         (res_ns),
      .buf_rd_req     (buf_rd_req),
      .buf_rd_index   (buf_rd_index),
      .buf_rd_valid   (buf_rd_valid),
      .buf_rd_x0      (buf_rd_x0),
      .buf_rd_x1      (buf_rd_x1),
      .corr_rd_req    (corr_rd_req),
      .corr_rd_index  (corr_rd_index),
      .corr_rd_valid  (corr_rd_valid),
      .corr_rd_data   (corr_rd_data),
      .irq            (irq)
  );

endmodule
