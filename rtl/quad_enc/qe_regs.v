// Register file of quad_enc behind the shared APB front end: global and per-axis
// configuration, commands, interrupt causes, the refusal rules and the read mux, all
// decoded in the setup phase; irq is registered (doc/quad_enc.rst, section 5).
`include "quad_enc_defs.vh"

module qe_regs #(
    parameter integer NUM_AXES = `QE_NUM_AXES
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // register file side of apb_reg_if
    input  wire [           11:0] reg_addr,
    input  wire                   reg_write,
    input  wire [           31:0] reg_wdata,
    input  wire [           31:0] reg_wmask,
    input  wire                   reg_wr_en,
    output wire [           31:0] reg_rdata,
    output wire                   reg_refuse,
    // global configuration and commands
    output wire                   latch_en,
    output wire                   cmd_snapshot,
    output wire [           15:0] prescale,
    output wire                   prescale_load,
    output wire [           15:0] prescale_value,
    output wire [           31:0] speed_period,
    output wire                   speed_period_load,
    output wire [           31:0] speed_period_value,
    // global status and events
    input  wire                   latch_level,
    input  wire [           31:0] timestamp,
    input  wire [           31:0] snap_time,
    input  wire [           31:0] snap_count,
    input  wire                   snap,
    input  wire                   speed_tick,
    // per-axis configuration and commands, axis n in bits [W*n +: W]
    output wire [32*NUM_AXES-1:0] ax_ctrl,
    output wire [32*NUM_AXES-1:0] ax_preset,
    output wire [32*NUM_AXES-1:0] ax_cpr,
    output wire [32*NUM_AXES-1:0] ax_cpr_top,
    output wire [32*NUM_AXES-1:0] ax_cpr_neg,
    output wire [32*NUM_AXES-1:0] ax_cmp0,
    output wire [32*NUM_AXES-1:0] ax_cmp1,
    output wire [32*NUM_AXES-1:0] ax_stall_timeout,
    output wire [   NUM_AXES-1:0] ax_cmd_clear,
    output wire [   NUM_AXES-1:0] ax_cmd_load,
    output wire [   NUM_AXES-1:0] ax_cmd_err_clear,
    output wire [   NUM_AXES-1:0] ax_idx_seen,
    // per-axis results and events
    input  wire [32*NUM_AXES-1:0] ax_pos,
    input  wire [32*NUM_AXES-1:0] ax_index_pos,
    input  wire [32*NUM_AXES-1:0] ax_index_delta,
    input  wire [32*NUM_AXES-1:0] ax_speed,
    input  wire [32*NUM_AXES-1:0] ax_edge_period,
    input  wire [16*NUM_AXES-1:0] ax_err_count,
    input  wire [32*NUM_AXES-1:0] ax_snap_pos,
    input  wire [32*NUM_AXES-1:0] ax_snap_speed,
    input  wire [32*NUM_AXES-1:0] ax_snap_period,
    input  wire [ 5*NUM_AXES-1:0] ax_status,
    input  wire [ 8*NUM_AXES-1:0] ax_events,
    output wire                   irq
);

  // Defined AX_CTRL bits: 23:16, 13:12, 9:4, 2:0.
  localparam [31:0] AX_CTRL_MASK = 32'h00FF_33F7;
  localparam [4:0] AXIS_BLOCK_FIRST = 5'd2;
  localparam [3:0] NUM_AXES_FIELD = NUM_AXES[3:0];

  // ---------------------------------------------------------------------------------------
  // Decode: global block at 0x000..0x07F, axis n at 0x100 + 0x80 * n
  // ---------------------------------------------------------------------------------------
  wire [         4:0] block = reg_addr[11:7];
  wire [         6:0] offset = reg_addr[6:0];
  wire                aligned = reg_addr[1:0] == 2'b00;
  wire                in_global = block == 5'd0;
  wire [NUM_AXES-1:0] axis_hit;

  genvar axis;
  generate
    for (axis = 0; axis < NUM_AXES; axis = axis + 1) begin : gen_hit
      localparam [4:0] AXIS_BLOCK = AXIS_BLOCK_FIRST + axis;
      assign axis_hit[axis] = block == AXIS_BLOCK;
    end
  endgenerate

  wire in_axis = |axis_hit;

  // Global offsets
  wire g_id = in_global & (reg_addr == `QE_REG_ID);
  wire g_ctrl = in_global & (reg_addr == `QE_REG_CTRL);
  wire g_status = in_global & (reg_addr == `QE_REG_STATUS);
  wire g_irq_enable = in_global & (reg_addr == `QE_REG_IRQ_ENABLE);
  wire g_irq_status = in_global & (reg_addr == `QE_REG_IRQ_STATUS);
  wire g_prescale = in_global & (reg_addr == `QE_REG_PRESCALE);
  wire g_speed_period = in_global & (reg_addr == `QE_REG_SPEED_PERIOD);
  wire g_timestamp = in_global & (reg_addr == `QE_REG_TIMESTAMP);
  wire g_snap_time = in_global & (reg_addr == `QE_REG_SNAP_TIME);
  wire g_snap_count = in_global & (reg_addr == `QE_REG_SNAP_COUNT);
  wire g_mapped = g_id | g_ctrl | g_status | g_irq_enable | g_irq_status | g_prescale |
      g_speed_period | g_timestamp | g_snap_time | g_snap_count;
  wire g_read_only = g_id | g_status | g_timestamp | g_snap_time | g_snap_count;

  // Axis offsets (within the addressed axis's block)
  wire a_ctrl = in_axis & (offset == `QE_AX_CTRL);
  wire a_cmd = in_axis & (offset == `QE_AX_CMD);
  wire a_status = in_axis & (offset == `QE_AX_STATUS);
  wire a_irq_enable = in_axis & (offset == `QE_AX_IRQ_ENABLE);
  wire a_irq_status = in_axis & (offset == `QE_AX_IRQ_STATUS);
  wire a_pos = in_axis & (offset == `QE_AX_POS);
  wire a_preset = in_axis & (offset == `QE_AX_PRESET);
  wire a_cpr = in_axis & (offset == `QE_AX_CPR);
  wire a_cmp0 = in_axis & (offset == `QE_AX_CMP0);
  wire a_cmp1 = in_axis & (offset == `QE_AX_CMP1);
  wire a_index_pos = in_axis & (offset == `QE_AX_INDEX_POS);
  wire a_index_delta = in_axis & (offset == `QE_AX_INDEX_DELTA);
  wire a_speed = in_axis & (offset == `QE_AX_SPEED);
  wire a_edge_period = in_axis & (offset == `QE_AX_EDGE_PERIOD);
  wire a_stall_timeout = in_axis & (offset == `QE_AX_STALL_TIMEOUT);
  wire a_err_count = in_axis & (offset == `QE_AX_ERR_COUNT);
  wire a_snap_pos = in_axis & (offset == `QE_AX_SNAP_POS);
  wire a_snap_speed = in_axis & (offset == `QE_AX_SNAP_SPEED);
  wire a_snap_period = in_axis & (offset == `QE_AX_SNAP_PERIOD);
  wire a_mapped = a_ctrl | a_cmd | a_status | a_irq_enable | a_irq_status | a_pos | a_preset |
      a_cpr | a_cmp0 | a_cmp1 | a_index_pos | a_index_delta | a_speed | a_edge_period |
      a_stall_timeout | a_err_count | a_snap_pos | a_snap_speed | a_snap_period;
  wire a_read_only = a_pos | a_index_pos | a_index_delta | a_speed | a_edge_period |
      a_err_count | a_snap_pos | a_snap_speed | a_snap_period;

  // Write data: merged for RW registers, strobed bits for SC and W1C bits.
  wire [31:0] wbits = reg_wdata & reg_wmask;

  // The addressed axis's AX_CTRL and CPR, merged with the write: the value rules and the
  // CPR-derived values use them.
  reg [31:0] ctrl_addressed;
  reg [31:0] cpr_addressed;
  integer sel;
  always @* begin
    ctrl_addressed = 32'd0;
    cpr_addressed  = 32'd0;
    for (sel = 0; sel < NUM_AXES; sel = sel + 1) begin
      if (axis_hit[sel]) begin
        ctrl_addressed = ax_ctrl[32*sel+:32];
        cpr_addressed  = ax_cpr[32*sel+:32];
      end
    end
  end

  wire [31:0] ctrl_merged = (ctrl_addressed & ~reg_wmask) | wbits;
  wire [31:0] cpr_merged = (cpr_addressed & ~reg_wmask) | wbits;
  wire [7:0] ctrl_filter_len = ctrl_merged[`QE_AX_CTRL_FILTER_MSB:`QE_AX_CTRL_FILTER_LSB];
  wire [1:0] ctrl_idx_mode = ctrl_merged[`QE_AX_CTRL_IDX_MODE_MSB:`QE_AX_CTRL_IDX_MODE_LSB];
  wire ctrl_bad = (ctrl_filter_len == 8'd0) | (ctrl_idx_mode == 2'd3);
  wire cpr_bad = (cpr_merged == 32'd0) | (cpr_merged > `QE_CPR_MAX);
  wire [31:0] cpr_top_new = cpr_merged - 32'd1;
  wire [31:0] cpr_neg_new = ~cpr_merged + 32'd1;

  wire value_bad = (a_ctrl & ctrl_bad) | (a_cpr & cpr_bad);
  wire mapped = aligned & (g_mapped | a_mapped);

  assign reg_refuse = ~mapped | (reg_write & (g_read_only | a_read_only | value_bad));

  // Writes complete on reg_wr_en with the address, data and strobes of their setup phase.
  wire                wr = reg_wr_en;

  // ---------------------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------------------
  reg                 latch_en_reg;
  reg  [NUM_AXES-1:0] irq_en_axis_reg;
  reg                 irq_en_snap_reg;
  reg                 irq_en_speed_reg;
  reg                 irq_st_snap_reg;
  reg                 irq_st_speed_reg;
  reg  [        15:0] prescale_reg;
  reg  [        31:0] speed_period_reg;
  reg                 irq_reg;

  wire [        31:0] prescale_merged = ({16'd0, prescale_reg} & ~reg_wmask) | wbits;
  wire [        31:0] speed_period_merged = (speed_period_reg & ~reg_wmask) | wbits;
  // The per-axis fields padded to the register's eight axis bits.
  wire [         7:0] irq_en_axis_field;
  wire [         7:0] pending_field;
  wire [NUM_AXES-1:0] axis_pending;
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin : gen_field
      if (bit_index < NUM_AXES) begin : gen_axis_bit
        assign irq_en_axis_field[bit_index] = irq_en_axis_reg[bit_index];
        assign pending_field[bit_index] = axis_pending[bit_index];
      end else begin : gen_empty_bit
        assign irq_en_axis_field[bit_index] = 1'b0;
        assign pending_field[bit_index] = 1'b0;
      end
    end
  endgenerate
  wire [31:0] irq_en_word = {14'd0, irq_en_speed_reg, irq_en_snap_reg, 8'd0, irq_en_axis_field};
  wire [31:0] irq_en_merged = (irq_en_word & ~reg_wmask) | wbits;

  always @(posedge clk) begin
    if (!rst_n) begin
      latch_en_reg     <= 1'b0;
      irq_en_axis_reg  <= {NUM_AXES{1'b0}};
      irq_en_snap_reg  <= 1'b0;
      irq_en_speed_reg <= 1'b0;
      prescale_reg     <= `QE_RST_PRESCALE;
      speed_period_reg <= `QE_RST_SPEED_PERIOD;
    end else if (wr) begin
      if (g_ctrl && reg_wmask[`QE_CTRL_LATCH_EN]) latch_en_reg <= reg_wdata[`QE_CTRL_LATCH_EN];
      if (g_irq_enable) begin
        irq_en_axis_reg  <= irq_en_merged[NUM_AXES-1:0];
        irq_en_snap_reg  <= irq_en_merged[`QE_IRQ_SNAP];
        irq_en_speed_reg <= irq_en_merged[`QE_IRQ_SPEED];
      end
      if (g_prescale) prescale_reg <= prescale_merged[15:0];
      if (g_speed_period) speed_period_reg <= speed_period_merged;
    end
  end

  // Sticky global causes: the event on the same edge wins over the clear.
  wire clear_snap = wr & g_irq_status & wbits[`QE_IRQ_SNAP];
  wire clear_speed = wr & g_irq_status & wbits[`QE_IRQ_SPEED];

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_st_snap_reg  <= 1'b0;
      irq_st_speed_reg <= 1'b0;
    end else begin
      irq_st_snap_reg  <= snap | (irq_st_snap_reg & ~clear_snap);
      irq_st_speed_reg <= speed_tick | (irq_st_speed_reg & ~clear_speed);
    end
  end

  assign latch_en = latch_en_reg;
  assign cmd_snapshot = wr & g_ctrl & wbits[`QE_CTRL_SNAPSHOT];
  assign prescale = prescale_reg;
  assign prescale_load = wr & g_prescale;
  assign prescale_value = prescale_merged[15:0];
  assign speed_period = speed_period_reg;
  assign speed_period_load = wr & g_speed_period;
  assign speed_period_value = speed_period_merged;

  // IRQ_ENABLE stores the axis bits below NUM_AXES and bits 17:16; the rest reads 0.
  wire unused_irq_en_bits = &{1'b0, irq_en_merged};

  // Only the low 16 bits of PRESCALE exist; the merge's upper half is never stored.
  wire unused_prescale_bits = &{1'b0, prescale_merged[31:16]};

  // ---------------------------------------------------------------------------------------
  // Axis registers
  // ---------------------------------------------------------------------------------------
  wire [32*NUM_AXES-1:0] axis_rdata;

  generate
    for (axis = 0; axis < NUM_AXES; axis = axis + 1) begin : gen_axis
      reg  [31:0] ctrl_reg;
      reg  [ 7:0] irq_en_reg;
      reg  [ 7:0] irq_st_reg;
      reg         idx_seen_reg;
      reg  [31:0] preset_reg;
      reg  [31:0] cpr_reg;
      reg  [31:0] cpr_top_reg;
      reg  [31:0] cpr_neg_reg;
      reg  [31:0] cmp0_reg;
      reg  [31:0] cmp1_reg;
      reg  [31:0] stall_timeout_reg;
      reg  [31:0] rdata;

      wire        wr_axis = wr & axis_hit[axis];
      wire [ 7:0] events = ax_events[8*axis+:8];
      wire        index_event = events[`QE_AX_IRQ_INDEX];

      always @(posedge clk) begin
        if (!rst_n) begin
          ctrl_reg          <= `QE_RST_AX_CTRL;
          irq_en_reg        <= 8'd0;
          preset_reg        <= `QE_RST_PRESET;
          cpr_reg           <= `QE_RST_CPR;
          cpr_top_reg       <= `QE_RST_CPR - 32'd1;
          cpr_neg_reg       <= ~`QE_RST_CPR + 32'd1;
          cmp0_reg          <= `QE_RST_CMP;
          cmp1_reg          <= `QE_RST_CMP;
          stall_timeout_reg <= `QE_RST_STALL_TIMEOUT;
        end else if (wr_axis) begin
          if (a_ctrl) ctrl_reg <= ctrl_merged & AX_CTRL_MASK;
          if (a_irq_enable) irq_en_reg <= (irq_en_reg & ~reg_wmask[7:0]) | wbits[7:0];
          if (a_preset) preset_reg <= (preset_reg & ~reg_wmask) | wbits;
          if (a_cpr) begin
            cpr_reg     <= cpr_merged;
            cpr_top_reg <= cpr_top_new;
            cpr_neg_reg <= cpr_neg_new;
          end
          if (a_cmp0) cmp0_reg <= (cmp0_reg & ~reg_wmask) | wbits;
          if (a_cmp1) cmp1_reg <= (cmp1_reg & ~reg_wmask) | wbits;
          if (a_stall_timeout) stall_timeout_reg <= (stall_timeout_reg & ~reg_wmask) | wbits;
        end
      end

      // Sticky causes and IDX_SEEN: set by the event, cleared by writing 1; the event wins.
      wire [7:0] irq_clear = (wr_axis & a_irq_status) ? wbits[7:0] : 8'd0;
      wire seen_clear = wr_axis & a_status & wbits[`QE_AX_STATUS_IDX_SEEN];

      always @(posedge clk) begin
        if (!rst_n) begin
          irq_st_reg   <= 8'd0;
          idx_seen_reg <= 1'b0;
        end else begin
          irq_st_reg   <= events | (irq_st_reg & ~irq_clear);
          idx_seen_reg <= index_event | (idx_seen_reg & ~seen_clear);
        end
      end

      always @* begin
        rdata = 32'd0;
        case (offset)
          `QE_AX_CTRL:          rdata = ctrl_reg;
          `QE_AX_STATUS:        rdata = {23'd0, idx_seen_reg, 3'd0, ax_status[5*axis+:5]};
          `QE_AX_IRQ_ENABLE:    rdata = {24'd0, irq_en_reg};
          `QE_AX_IRQ_STATUS:    rdata = {24'd0, irq_st_reg};
          `QE_AX_POS:           rdata = ax_pos[32*axis+:32];
          `QE_AX_PRESET:        rdata = preset_reg;
          `QE_AX_CPR:           rdata = cpr_reg;
          `QE_AX_CMP0:          rdata = cmp0_reg;
          `QE_AX_CMP1:          rdata = cmp1_reg;
          `QE_AX_INDEX_POS:     rdata = ax_index_pos[32*axis+:32];
          `QE_AX_INDEX_DELTA:   rdata = ax_index_delta[32*axis+:32];
          `QE_AX_SPEED:         rdata = ax_speed[32*axis+:32];
          `QE_AX_EDGE_PERIOD:   rdata = ax_edge_period[32*axis+:32];
          `QE_AX_STALL_TIMEOUT: rdata = stall_timeout_reg;
          `QE_AX_ERR_COUNT:     rdata = {16'd0, ax_err_count[16*axis+:16]};
          `QE_AX_SNAP_POS:      rdata = ax_snap_pos[32*axis+:32];
          `QE_AX_SNAP_SPEED:    rdata = ax_snap_speed[32*axis+:32];
          `QE_AX_SNAP_PERIOD:   rdata = ax_snap_period[32*axis+:32];
          default:              rdata = 32'd0;
        endcase
      end

      assign axis_rdata[32*axis+:32] = axis_hit[axis] ? rdata : 32'd0;
      assign axis_pending[axis] = |(irq_st_reg & irq_en_reg);

      assign ax_ctrl[32*axis+:32] = ctrl_reg;
      assign ax_preset[32*axis+:32] = preset_reg;
      assign ax_cpr[32*axis+:32] = cpr_reg;
      assign ax_cpr_top[32*axis+:32] = cpr_top_reg;
      assign ax_cpr_neg[32*axis+:32] = cpr_neg_reg;
      assign ax_cmp0[32*axis+:32] = cmp0_reg;
      assign ax_cmp1[32*axis+:32] = cmp1_reg;
      assign ax_stall_timeout[32*axis+:32] = stall_timeout_reg;
      assign ax_cmd_clear[axis] = wr_axis & a_cmd & wbits[`QE_AX_CMD_CLEAR];
      assign ax_cmd_load[axis] = wr_axis & a_cmd & wbits[`QE_AX_CMD_LOAD];
      assign ax_cmd_err_clear[axis] = wr_axis & a_cmd & wbits[`QE_AX_CMD_ERR_CLEAR];
      assign ax_idx_seen[axis] = idx_seen_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Read mux and irq
  // ---------------------------------------------------------------------------------------
  reg [31:0] axis_word;
  integer    rd;
  always @* begin
    axis_word = 32'd0;
    for (rd = 0; rd < NUM_AXES; rd = rd + 1) begin
      axis_word = axis_word | axis_rdata[32*rd+:32];
    end
  end

  wire [31:0] irq_status_word = {14'd0, irq_st_speed_reg, irq_st_snap_reg, 8'd0, pending_field};

  reg  [31:0] global_word;
  always @* begin
    global_word = 32'd0;
    case (reg_addr)
      `QE_REG_ID:           global_word = `QE_ID_VALUE;
      `QE_REG_CTRL:         global_word = {23'd0, latch_en_reg, 8'd0};
      `QE_REG_STATUS:       global_word = {20'd0, NUM_AXES_FIELD, 7'd0, latch_level};
      `QE_REG_IRQ_ENABLE:   global_word = irq_en_word;
      `QE_REG_IRQ_STATUS:   global_word = irq_status_word;
      `QE_REG_PRESCALE:     global_word = {16'd0, prescale_reg};
      `QE_REG_SPEED_PERIOD: global_word = speed_period_reg;
      `QE_REG_TIMESTAMP:    global_word = timestamp;
      `QE_REG_SNAP_TIME:    global_word = snap_time;
      `QE_REG_SNAP_COUNT:   global_word = snap_count;
      default:              global_word = 32'd0;
    endcase
  end

  assign reg_rdata = in_global ? global_word : axis_word;

  wire irq_next = |{
    axis_pending & irq_en_axis_reg,
    irq_st_snap_reg & irq_en_snap_reg,
    irq_st_speed_reg & irq_en_speed_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= irq_next;
    end
  end

  assign irq = irq_reg;

endmodule
