// One encoder axis: synchronizers and noise filters of A, B and Z, the 4X decoder, the
// position counter with index, the two compares, the rate measurements and the axis's
// snapshot registers (doc/quad_enc.rst, section 4).
`include "quad_enc_defs.vh"

module qe_axis (
    input  wire        clk,
    input  wire        rst_n,
    // encoder pins, asynchronous
    input  wire        enc_a,
    input  wire        enc_b,
    input  wire        enc_z,
    // shared time base
    input  wire        sample_tick,
    input  wire        speed_tick,
    input  wire        snap,
    // configuration from the register file
    input  wire [31:0] ax_ctrl,
    input  wire [31:0] preset,
    input  wire [31:0] cpr,
    input  wire [31:0] cpr_top,
    input  wire [31:0] cpr_neg,
    input  wire [31:0] cmp0,
    input  wire [31:0] cmp1,
    input  wire [31:0] stall_timeout,
    input  wire        cmd_clear,
    input  wire        cmd_load,
    input  wire        cmd_err_clear,
    input  wire        idx_seen,
    // results
    output wire [31:0] pos,
    output wire [31:0] index_pos,
    output wire [31:0] index_delta,
    output wire [31:0] speed,
    output wire [31:0] edge_period,
    output wire [15:0] err_count,
    output wire [31:0] snap_pos,
    output wire [31:0] snap_speed,
    output wire [31:0] snap_period,
    output wire [ 4:0] status,
    output wire [ 7:0] events,
    output wire        cmp_out
);

  wire       enable = ax_ctrl[`QE_AX_CTRL_ENABLE];
  wire       swap = ax_ctrl[`QE_AX_CTRL_SWAP];
  wire       modulo = ax_ctrl[`QE_AX_CTRL_MODULO];
  wire [1:0] idx_mode = ax_ctrl[`QE_AX_CTRL_IDX_MODE_MSB:`QE_AX_CTRL_IDX_MODE_LSB];
  wire       idx_check = ax_ctrl[`QE_AX_CTRL_IDX_CHECK];
  wire       qual_en = ax_ctrl[`QE_AX_CTRL_QUAL_EN];
  wire [1:0] quad = {ax_ctrl[`QE_AX_CTRL_QUAD_A], ax_ctrl[`QE_AX_CTRL_QUAD_B]};
  wire       cmp0_en = ax_ctrl[`QE_AX_CTRL_CMP0_EN];
  wire       cmp1_en = ax_ctrl[`QE_AX_CTRL_CMP1_EN];
  wire [7:0] filter_len = ax_ctrl[`QE_AX_CTRL_FILTER_MSB:`QE_AX_CTRL_FILTER_LSB];
  // Reserved AX_CTRL bits read 0 and carry no function.
  wire       unused_ctrl_bits = &{1'b0, ax_ctrl[31:24], ax_ctrl[15:14], ax_ctrl[11:10], ax_ctrl[3]};

  wire       sync_a;
  wire       sync_b;
  wire       sync_z;
  wire       filt_a;
  wire       filt_b;
  wire       filt_z;

  sync_2ff u_sync_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(enc_a),
      .sync_out(sync_a)
  );

  sync_2ff u_sync_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(enc_b),
      .sync_out(sync_b)
  );

  sync_2ff u_sync_z (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(enc_z),
      .sync_out(sync_z)
  );

  qe_filter u_filter_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .sample_tick(sample_tick),
      .filter_len (filter_len),
      .sync_in    (sync_a),
      .filt_out   (filt_a)
  );

  qe_filter u_filter_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .sample_tick(sample_tick),
      .filter_len (filter_len),
      .sync_in    (sync_b),
      .filt_out   (filt_b)
  );

  qe_filter u_filter_z (
      .clk        (clk),
      .rst_n      (rst_n),
      .sample_tick(sample_tick),
      .filter_len (filter_len),
      .sync_in    (sync_z),
      .filt_out   (filt_z)
  );

  wire step;
  wire step_up;
  wire illegal;

  qe_decode u_decode (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .swap     (swap),
      .err_clear(cmd_err_clear),
      .filt_a   (filt_a),
      .filt_b   (filt_b),
      .step     (step),
      .step_up  (step_up),
      .illegal  (illegal),
      .err_count(err_count)
  );

  wire stepped;
  wire ev_ovf;
  wire ev_unf;
  wire ev_index;
  wire ev_idx_err;

  qe_position u_position (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (enable),
      .modulo     (modulo),
      .idx_mode   (idx_mode),
      .idx_check  (idx_check),
      .qual_en    (qual_en),
      .quad       (quad),
      .cpr        (cpr),
      .cpr_top    (cpr_top),
      .cpr_neg    (cpr_neg),
      .preset     (preset),
      .cmd_clear  (cmd_clear),
      .cmd_load   (cmd_load),
      .idx_seen   (idx_seen),
      .filt_a     (filt_a),
      .filt_b     (filt_b),
      .filt_z     (filt_z),
      .step       (step),
      .step_up    (step_up),
      .pos        (pos),
      .stepped    (stepped),
      .ev_ovf     (ev_ovf),
      .ev_unf     (ev_unf),
      .ev_index   (ev_index),
      .ev_idx_err (ev_idx_err),
      .index_pos  (index_pos),
      .index_delta(index_delta)
  );

  wire match0;
  wire match1;

  qe_compare u_compare (
      .clk    (clk),
      .rst_n  (rst_n),
      .stepped(stepped),
      .pos    (pos),
      .cmp0   (cmp0),
      .cmp1   (cmp1),
      .cmp0_en(cmp0_en),
      .cmp1_en(cmp1_en),
      .match0 (match0),
      .match1 (match1),
      .cmp_out(cmp_out)
  );

  wire stall;
  wire ev_stall;
  wire dir;

  qe_rate u_rate (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .step         (step),
      .step_up      (step_up),
      .speed_tick   (speed_tick),
      .stall_timeout(stall_timeout),
      .speed        (speed),
      .edge_period  (edge_period),
      .stall        (stall),
      .ev_stall     (ev_stall),
      .dir          (dir)
  );

  // Snapshot: every axis loads on the same strobe, so software reads a coherent set.
  reg [31:0] snap_pos_reg;
  reg [31:0] snap_speed_reg;
  reg [31:0] snap_period_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_pos_reg    <= 32'd0;
      snap_speed_reg  <= 32'd0;
      snap_period_reg <= `QE_RST_EDGE_PERIOD;
    end else if (snap) begin
      snap_pos_reg    <= pos;
      snap_speed_reg  <= speed;
      snap_period_reg <= edge_period;
    end
  end

  assign snap_pos = snap_pos_reg;
  assign snap_speed = snap_speed_reg;
  assign snap_period = snap_period_reg;

  assign status = {stall, dir, filt_z, filt_b, filt_a};

  // Event pulses in the bit order of AX_IRQ_STATUS.
  assign events = {ev_stall, match1, match0, ev_idx_err, ev_index, illegal, ev_unf, ev_ovf};

endmodule
