// quad_enc: 4X quadrature encoder counter for NUM_AXES axes behind an APB4 slave, with
// noise filters, index capture and check, two compares, speed, stall and a coherent
// snapshot of all axes (doc/quad_enc.rst).
`include "quad_enc_defs.vh"

module quad_enc #(
    parameter integer NUM_AXES = `QE_NUM_AXES
) (
    input  wire                clk,
    input  wire                rst_n,
    // APB4 slave
    input  wire                s_apb_psel,
    input  wire                s_apb_penable,
    input  wire                s_apb_pwrite,
    input  wire [        11:0] s_apb_paddr,
    input  wire [        31:0] s_apb_pwdata,
    input  wire [         3:0] s_apb_pstrb,
    input  wire [         2:0] s_apb_pprot,
    output wire [        31:0] s_apb_prdata,
    output wire                s_apb_pready,
    output wire                s_apb_pslverr,
    // encoders and capture request, asynchronous
    input  wire [NUM_AXES-1:0] enc_a,
    input  wire [NUM_AXES-1:0] enc_b,
    input  wire [NUM_AXES-1:0] enc_z,
    input  wire                latch_in,
    // outputs
    output wire [NUM_AXES-1:0] cmp_out,
    output wire                irq
);

  // The register map has room for eight axis blocks; any other count must fail the build.
  generate
    if (NUM_AXES < `QE_NUM_AXES_MIN || NUM_AXES > `QE_NUM_AXES_MAX) begin : gen_bad_num_axes
      quad_enc_illegal_num_axes u_illegal ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // APB front end and register file
  // ---------------------------------------------------------------------------------------
  wire        reg_setup;
  wire [11:0] reg_addr;
  wire        reg_write;
  wire [31:0] reg_wdata;
  wire [31:0] reg_wmask;
  wire [31:0] reg_rdata;
  wire        reg_refuse;
  wire        reg_wr_en;
  wire        reg_rd_en;

  // Every register answers in the setup phase: no fetch, no read side effect.
  wire        unused_reg_strobes = &{1'b0, reg_setup, reg_rd_en};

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
      .reg_fetch      (1'b0),
      .reg_fetch_valid(1'b0),
      .reg_fetch_data (32'd0),
      .reg_wr_en      (reg_wr_en),
      .reg_rd_en      (reg_rd_en)
  );

  wire                   latch_en;
  wire                   cmd_snapshot;
  wire [           15:0] prescale;
  wire                   prescale_load;
  wire [           15:0] prescale_value;
  wire [           31:0] speed_period;
  wire                   speed_period_load;
  wire [           31:0] speed_period_value;
  wire                   latch_level;
  wire [           31:0] timestamp;
  wire [           31:0] snap_time;
  wire [           31:0] snap_count;
  wire                   snap;
  wire                   sample_tick;
  wire                   speed_tick;

  wire [32*NUM_AXES-1:0] ax_ctrl;
  wire [32*NUM_AXES-1:0] ax_preset;
  wire [32*NUM_AXES-1:0] ax_cpr;
  wire [32*NUM_AXES-1:0] ax_cpr_top;
  wire [32*NUM_AXES-1:0] ax_cpr_neg;
  wire [32*NUM_AXES-1:0] ax_cmp0;
  wire [32*NUM_AXES-1:0] ax_cmp1;
  wire [32*NUM_AXES-1:0] ax_stall_timeout;
  wire [   NUM_AXES-1:0] ax_cmd_clear;
  wire [   NUM_AXES-1:0] ax_cmd_load;
  wire [   NUM_AXES-1:0] ax_cmd_err_clear;
  wire [   NUM_AXES-1:0] ax_idx_seen;
  wire [32*NUM_AXES-1:0] ax_pos;
  wire [32*NUM_AXES-1:0] ax_index_pos;
  wire [32*NUM_AXES-1:0] ax_index_delta;
  wire [32*NUM_AXES-1:0] ax_speed;
  wire [32*NUM_AXES-1:0] ax_edge_period;
  wire [16*NUM_AXES-1:0] ax_err_count;
  wire [32*NUM_AXES-1:0] ax_snap_pos;
  wire [32*NUM_AXES-1:0] ax_snap_speed;
  wire [32*NUM_AXES-1:0] ax_snap_period;
  wire [ 5*NUM_AXES-1:0] ax_status;
  wire [ 8*NUM_AXES-1:0] ax_events;

  qe_regs #(
      .NUM_AXES(NUM_AXES)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_addr          (reg_addr),
      .reg_write         (reg_write),
      .reg_wdata         (reg_wdata),
      .reg_wmask         (reg_wmask),
      .reg_wr_en         (reg_wr_en),
      .reg_rdata         (reg_rdata),
      .reg_refuse        (reg_refuse),
      .latch_en          (latch_en),
      .cmd_snapshot      (cmd_snapshot),
      .prescale          (prescale),
      .prescale_load     (prescale_load),
      .prescale_value    (prescale_value),
      .speed_period      (speed_period),
      .speed_period_load (speed_period_load),
      .speed_period_value(speed_period_value),
      .latch_level       (latch_level),
      .timestamp         (timestamp),
      .snap_time         (snap_time),
      .snap_count        (snap_count),
      .snap              (snap),
      .speed_tick        (speed_tick),
      .ax_ctrl           (ax_ctrl),
      .ax_preset         (ax_preset),
      .ax_cpr            (ax_cpr),
      .ax_cpr_top        (ax_cpr_top),
      .ax_cpr_neg        (ax_cpr_neg),
      .ax_cmp0           (ax_cmp0),
      .ax_cmp1           (ax_cmp1),
      .ax_stall_timeout  (ax_stall_timeout),
      .ax_cmd_clear      (ax_cmd_clear),
      .ax_cmd_load       (ax_cmd_load),
      .ax_cmd_err_clear  (ax_cmd_err_clear),
      .ax_idx_seen       (ax_idx_seen),
      .ax_pos            (ax_pos),
      .ax_index_pos      (ax_index_pos),
      .ax_index_delta    (ax_index_delta),
      .ax_speed          (ax_speed),
      .ax_edge_period    (ax_edge_period),
      .ax_err_count      (ax_err_count),
      .ax_snap_pos       (ax_snap_pos),
      .ax_snap_speed     (ax_snap_speed),
      .ax_snap_period    (ax_snap_period),
      .ax_status         (ax_status),
      .ax_events         (ax_events),
      .irq               (irq)
  );

  // ---------------------------------------------------------------------------------------
  // Time base and axes
  // ---------------------------------------------------------------------------------------
  qe_timebase u_timebase (
      .clk               (clk),
      .rst_n             (rst_n),
      .prescale          (prescale),
      .prescale_load     (prescale_load),
      .prescale_value    (prescale_value),
      .speed_period      (speed_period),
      .speed_period_load (speed_period_load),
      .speed_period_value(speed_period_value),
      .latch_in          (latch_in),
      .latch_en          (latch_en),
      .cmd_snapshot      (cmd_snapshot),
      .sample_tick       (sample_tick),
      .speed_tick        (speed_tick),
      .snap              (snap),
      .latch_level       (latch_level),
      .timestamp         (timestamp),
      .snap_time         (snap_time),
      .snap_count        (snap_count)
  );

  genvar axis;
  generate
    for (axis = 0; axis < NUM_AXES; axis = axis + 1) begin : gen_axis
      qe_axis u_axis (
          .clk          (clk),
          .rst_n        (rst_n),
          .enc_a        (enc_a[axis]),
          .enc_b        (enc_b[axis]),
          .enc_z        (enc_z[axis]),
          .sample_tick  (sample_tick),
          .speed_tick   (speed_tick),
          .snap         (snap),
          .ax_ctrl      (ax_ctrl[32*axis+:32]),
          .preset       (ax_preset[32*axis+:32]),
          .cpr          (ax_cpr[32*axis+:32]),
          .cpr_top      (ax_cpr_top[32*axis+:32]),
          .cpr_neg      (ax_cpr_neg[32*axis+:32]),
          .cmp0         (ax_cmp0[32*axis+:32]),
          .cmp1         (ax_cmp1[32*axis+:32]),
          .stall_timeout(ax_stall_timeout[32*axis+:32]),
          .cmd_clear    (ax_cmd_clear[axis]),
          .cmd_load     (ax_cmd_load[axis]),
          .cmd_err_clear(ax_cmd_err_clear[axis]),
          .idx_seen     (ax_idx_seen[axis]),
          .pos          (ax_pos[32*axis+:32]),
          .index_pos    (ax_index_pos[32*axis+:32]),
          .index_delta  (ax_index_delta[32*axis+:32]),
          .speed        (ax_speed[32*axis+:32]),
          .edge_period  (ax_edge_period[32*axis+:32]),
          .err_count    (ax_err_count[16*axis+:16]),
          .snap_pos     (ax_snap_pos[32*axis+:32]),
          .snap_speed   (ax_snap_speed[32*axis+:32]),
          .snap_period  (ax_snap_period[32*axis+:32]),
          .status       (ax_status[5*axis+:5]),
          .events       (ax_events[8*axis+:8]),
          .cmp_out      (cmp_out[axis])
      );
    end
  endgenerate

endmodule
