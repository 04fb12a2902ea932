// uart_stream register file behind the shared APB front end: decode, refusal rules,
// configuration, sticky status, interrupt causes and irq; commands are one-clock pulses on
// the clock a write completes.
`include "uart_stream_defs.vh"

module us_regs #(
    parameter integer TX_DEPTH = `US_TX_DEPTH,
    parameter integer RX_DEPTH = `US_RX_DEPTH
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // APB4 slave
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [                  11:0] s_apb_paddr,
    input  wire [                  31:0] s_apb_pwdata,
    input  wire [                   3:0] s_apb_pstrb,
    input  wire [                   2:0] s_apb_pprot,
    output wire [                  31:0] s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr,
    // state of the block
    input  wire                          busy,
    input  wire                          tx_idle,
    input  wire                          rx_idle,
    input  wire                          cts_asserted,
    input  wire                          rts_n,
    input  wire                          ev_sync,
    input  wire [$clog2(TX_DEPTH+1)-1:0] tx_level,
    input  wire [$clog2(RX_DEPTH+1)-1:0] rx_level,
    input  wire                          tx_full,
    input  wire                          rx_empty,
    input  wire [                  10:0] rx_head,
    input  wire [                  15:0] count_good,
    input  wire [                  15:0] count_bad,
    input  wire [                   7:0] next_seq,
    input  wire [                   7:0] last_type,
    input  wire [                   7:0] last_code,
    // events
    input  wire                          ev_rx_valid,
    input  wire                          ev_rx_fe,
    input  wire                          ev_rx_pe,
    input  wire                          ev_rx_be,
    input  wire                          ev_overrun,
    input  wire                          ev_src_error,
    input  wire                          ev_src_timeout,
    input  wire                          ev_start_ignored,
    input  wire                          ev_pkt_done,
    input  wire                          ev_cmd_bad,
    input  wire                          ev_cmd_good,
    // commands, one-clock pulses
    output wire                          cmd_dump,
    output wire                          cmd_result,
    output wire                          cmd_abort,
    output wire                          cmd_soft_reset,
    output wire                          cmd_rx_flush,
    output wire                          cmd_count_clear,
    output wire                          tx_push,
    output wire [                   7:0] tx_push_data,
    output wire                          rx_pop,
    output wire                          baud_write,
    output wire                          line_write,
    // configuration
    output wire                          cfg_cmd_en,
    output wire                          cfg_ev_en,
    output wire                          cfg_ev_level,
    output wire                          cfg_cts_en,
    output wire                          cfg_rts_en,
    output wire                          cfg_loopback,
    output wire [                   1:0] cfg_parity,
    output wire                          cfg_stop2,
    output wire [ `US_BAUD_DIV_BITS-1:0] cfg_div,
    output wire [                   7:0] cfg_rts_thr,
    output wire [                  31:2] cfg_src_base,
    output wire [                  11:2] cfg_off_index,
    output wire [                  11:2] cfg_off_data,
    output wire [                  11:2] cfg_off_lag,
    output wire [                  11:2] cfg_off_peak,
    output wire [                  11:2] cfg_off_time,
    output wire [                  11:2] cfg_off_stat,
    output wire [                  15:0] cfg_timeout,
    output wire [                   2:0] cfg_pprot,
    output wire [                  15:0] cfg_gap,
    output wire                          irq
);

  localparam integer NIRQ = `US_IRQ_BITS;
  localparam integer TX_LEVEL_W = $clog2(TX_DEPTH + 1);
  localparam integer RX_LEVEL_W = $clog2(RX_DEPTH + 1);
  localparam integer TX_THR_TOP = TX_DEPTH - 1;
  localparam integer RTS_THR_INIT = RX_DEPTH - `US_FIFO_RTS_MARGIN;
  localparam [7:0] TX_THR_MAX = TX_THR_TOP[7:0];
  localparam [7:0] RX_THR_MAX = RX_DEPTH[7:0];
  localparam [7:0] RTS_THR_RESET = RTS_THR_INIT[7:0];
  localparam [7:0] RX_THR_RESET = `US_FIFO_RX_THR_RESET;
  localparam [7:0] TX_THR_RESET = `US_FIFO_TX_THR_RESET;
  localparam [31:0] FIFO_CFG_RESET = {8'd0, RTS_THR_RESET, RX_THR_RESET, TX_THR_RESET};
  localparam [31:0] CTRL_RESET = `US_CTRL_RESET;
  localparam [31:0] LINE_CFG_RESET = `US_LINE_CFG_RESET;
  localparam [31:0] BAUD_DIV_RESET = `US_BAUD_DIV_RESET;
  localparam [31:0] BUF_OFF_RESET = `US_SRC_BUF_OFF_RESET;
  localparam [31:0] RES_OFF0_RESET = `US_SRC_RES_OFF0_RESET;
  localparam [31:0] RES_OFF1_RESET = `US_SRC_RES_OFF1_RESET;
  localparam [31:0] SRC_CFG_RESET = `US_SRC_CFG_RESET;
  localparam [31:0] CMD_CFG_RESET = `US_CMD_CFG_RESET;

  // The FIFO depths bound the 8-bit level fields.
  generate
    if ((TX_DEPTH < 16) || (TX_DEPTH > 128) || (RX_DEPTH < 16) || (RX_DEPTH > 128))
    begin : g_bad_param
      us_regs_illegal_parameter u_illegal ();
    end
  endgenerate

  // The register file decodes in the setup phase from reg_addr alone; reg_setup is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        reg_setup;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] reg_addr;
  wire        reg_write;
  wire [31:0] reg_wdata;
  wire [31:0] reg_wmask;
  reg  [31:0] reg_rdata;
  reg         reg_refuse;
  wire        reg_wr_en;
  wire        reg_rd_en;

  apb_reg_if u_apb_reg_if (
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

  // ---------------------------------------------------------------------------------------
  // Registers
  reg cmd_en_reg;
  reg ev_en_reg;
  reg ev_level_reg;
  reg cts_en_reg;
  reg rts_en_reg;
  reg loopback_reg;
  reg [6:0] sticky_reg;
  reg [NIRQ-1:0] irq_enable_reg;
  reg [NIRQ-1:0] irq_status_reg;
  reg irq_reg;
  reg [1:0] parity_reg;
  reg stop2_reg;
  reg [`US_BAUD_DIV_BITS-1:0] div_reg;
  reg [7:0] tx_thr_reg;
  reg [7:0] rx_thr_reg;
  reg [7:0] rts_thr_reg;
  reg [31:0] src_base_reg;
  reg [11:0] off_index_reg;
  reg [11:0] off_data_reg;
  reg [11:0] off_lag_reg;
  reg [11:0] off_peak_reg;
  reg [11:0] off_time_reg;
  reg [11:0] off_stat_reg;
  reg [15:0] timeout_reg;
  reg [2:0] pprot_reg;
  reg [15:0] gap_reg;

  // ---------------------------------------------------------------------------------------
  // Decode: one select per register, offset / 4.
  wire mapped = (reg_addr[1:0] == 2'd0) & (reg_addr < `US_REG_END);
  wire sel_id = mapped & (reg_addr == `US_REG_ID);
  wire sel_ctrl = mapped & (reg_addr == `US_REG_CTRL);
  wire sel_status = mapped & (reg_addr == `US_REG_STATUS);
  wire sel_irq_enable = mapped & (reg_addr == `US_REG_IRQ_ENABLE);
  wire sel_irq_status = mapped & (reg_addr == `US_REG_IRQ_STATUS);
  wire sel_line = mapped & (reg_addr == `US_REG_LINE_CFG);
  wire sel_baud = mapped & (reg_addr == `US_REG_BAUD_DIV);
  wire sel_fifo_cfg = mapped & (reg_addr == `US_REG_FIFO_CFG);
  wire sel_fifo_level = mapped & (reg_addr == `US_REG_FIFO_LEVEL);
  wire sel_data = mapped & (reg_addr == `US_REG_DATA);
  wire sel_src_base = mapped & (reg_addr == `US_REG_SRC_BASE);
  wire sel_buf_off = mapped & (reg_addr == `US_REG_SRC_BUF_OFF);
  wire sel_res_off0 = mapped & (reg_addr == `US_REG_SRC_RES_OFF0);
  wire sel_res_off1 = mapped & (reg_addr == `US_REG_SRC_RES_OFF1);
  wire sel_src_cfg = mapped & (reg_addr == `US_REG_SRC_CFG);
  wire sel_cmd_cfg = mapped & (reg_addr == `US_REG_CMD_CFG);
  wire sel_cmd_count = mapped & (reg_addr == `US_REG_CMD_COUNT);
  wire sel_pkt_status = mapped & (reg_addr == `US_REG_PKT_STATUS);

  // Read values (also the "current" value a write merges into).
  wire [31:0] val_ctrl = {
    18'd0, loopback_reg, rts_en_reg, cts_en_reg, ev_level_reg, ev_en_reg, cmd_en_reg, 8'd0
  };
  wire [31:0] val_status = {
    9'd0, sticky_reg, 10'd0, ev_sync, ~rts_n, cts_asserted, rx_idle, tx_idle, busy
  };
  wire [31:0] val_irq_enable = {{(32 - NIRQ) {1'b0}}, irq_enable_reg};
  wire [31:0] val_irq_status = {{(32 - NIRQ) {1'b0}}, irq_status_reg};
  wire [31:0] val_line = {29'd0, stop2_reg, parity_reg};
  wire [31:0] val_baud = {{(32 - `US_BAUD_DIV_BITS) {1'b0}}, div_reg};
  wire [31:0] val_fifo_cfg = {8'd0, rts_thr_reg, rx_thr_reg, tx_thr_reg};
  wire [31:0] val_fifo_level = {
    16'd0, {(8 - RX_LEVEL_W) {1'b0}}, rx_level, {(8 - TX_LEVEL_W) {1'b0}}, tx_level
  };
  wire [31:0] val_data = {21'd0, rx_head};
  wire [31:0] val_buf_off = {4'd0, off_data_reg, 4'd0, off_index_reg};
  wire [31:0] val_res_off0 = {4'd0, off_peak_reg, 4'd0, off_lag_reg};
  wire [31:0] val_res_off1 = {4'd0, off_stat_reg, 4'd0, off_time_reg};
  wire [31:0] val_src_cfg = {13'd0, pprot_reg, timeout_reg};
  wire [31:0] val_cmd_cfg = {16'd0, gap_reg};
  wire [31:0] val_cmd_count = {count_good, count_bad};
  wire [31:0] val_pkt_status = {8'd0, last_code, last_type, next_seq};

  always @* begin
    reg_rdata = 32'd0;
    case (1'b1)
      sel_id:         reg_rdata = `US_ID_VALUE;
      sel_ctrl:       reg_rdata = val_ctrl;
      sel_status:     reg_rdata = val_status;
      sel_irq_enable: reg_rdata = val_irq_enable;
      sel_irq_status: reg_rdata = val_irq_status;
      sel_line:       reg_rdata = val_line;
      sel_baud:       reg_rdata = val_baud;
      sel_fifo_cfg:   reg_rdata = val_fifo_cfg;
      sel_fifo_level: reg_rdata = val_fifo_level;
      sel_data:       reg_rdata = val_data;
      sel_src_base:   reg_rdata = src_base_reg;
      sel_buf_off:    reg_rdata = val_buf_off;
      sel_res_off0:   reg_rdata = val_res_off0;
      sel_res_off1:   reg_rdata = val_res_off1;
      sel_src_cfg:    reg_rdata = val_src_cfg;
      sel_cmd_cfg:    reg_rdata = val_cmd_cfg;
      sel_cmd_count:  reg_rdata = val_cmd_count;
      sel_pkt_status: reg_rdata = val_pkt_status;
      default:        reg_rdata = 32'd0;
    endcase
  end

  // The write value after the PSTRB merge, against the register's current value.
  reg [31:0] current;
  always @* begin
    case (1'b1)
      sel_line:     current = val_line;
      sel_baud:     current = val_baud;
      sel_fifo_cfg: current = val_fifo_cfg;
      sel_src_base: current = src_base_reg;
      sel_buf_off:  current = val_buf_off;
      sel_res_off0: current = val_res_off0;
      sel_res_off1: current = val_res_off1;
      sel_src_cfg:  current = val_src_cfg;
      sel_cmd_cfg:  current = val_cmd_cfg;
      default:      current = val_ctrl;
    endcase
  end
  wire [31:0] merged = (reg_wdata & reg_wmask) | (current & ~reg_wmask);

  // ---------------------------------------------------------------------------------------
  // Refusals
  wire line_locked = busy | ~tx_idle;
  wire bad_line = (merged[1:0] == 2'd3);
  wire        bad_baud = (merged[31:`US_BAUD_DIV_BITS] != 0) |
                         (merged[`US_BAUD_DIV_BITS-1:0] < `US_BAUD_DIV_MIN);
  wire        bad_fifo_cfg = (merged[31:24] != 8'd0) | (merged[7:0] > TX_THR_MAX) |
                             (merged[15:8] == 8'd0) | (merged[15:8] > RX_THR_MAX) |
                             (merged[23:16] == 8'd0) | (merged[23:16] > RX_THR_MAX);
  wire bad_base = (merged[1:0] != 2'd0);
  wire        bad_offsets = (merged[1:0] != 2'd0) | (merged[15:12] != 4'd0) |
                            (merged[17:16] != 2'd0) | (merged[31:28] != 4'd0);
  wire bad_src_cfg = (merged[15:0] == 16'd0) | (merged[31:19] != 13'd0);
  wire bad_cmd_cfg = (merged[31:16] != 16'd0);

  // The source registers lock on BUSY alone: a write set up on the clock a request is taken
  // is accepted and lands after the request has copied them (us_fetch), so it acts from the
  // next request.
  reg refuse_write;
  always @* begin
    case (1'b1)
      sel_id, sel_fifo_level, sel_cmd_count, sel_pkt_status: refuse_write = 1'b1;
      sel_line:                                              refuse_write = line_locked | bad_line;
      sel_baud:                                              refuse_write = line_locked | bad_baud;
      sel_fifo_cfg:                                          refuse_write = bad_fifo_cfg;
      sel_data:                                              refuse_write = busy | tx_full;
      sel_src_base:                                          refuse_write = busy | bad_base;
      sel_buf_off, sel_res_off0, sel_res_off1:               refuse_write = busy | bad_offsets;
      sel_src_cfg:                                           refuse_write = busy | bad_src_cfg;
      sel_cmd_cfg:                                           refuse_write = bad_cmd_cfg;
      default:                                               refuse_write = 1'b0;
    endcase
  end

  always @* begin
    if (!mapped) begin
      reg_refuse = 1'b1;
    end else if (reg_write) begin
      reg_refuse = refuse_write;
    end else begin
      reg_refuse = sel_data & rx_empty;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Writes, on the completion of an accepted transfer
  wire wr_ctrl = reg_wr_en & sel_ctrl;
  wire lane0 = reg_wmask[0];
  wire ctrl_soft = wr_ctrl & lane0 & reg_wdata[`US_CTRL_SOFT_RESET];
  wire ctrl_abort = wr_ctrl & lane0 & reg_wdata[`US_CTRL_ABORT] & ~ctrl_soft;
  wire ctrl_dump = wr_ctrl & lane0 & reg_wdata[`US_CTRL_DUMP] & ~ctrl_soft & ~ctrl_abort;
  wire ctrl_result = wr_ctrl & lane0 & reg_wdata[`US_CTRL_RESULT] & ~ctrl_soft & ~ctrl_abort &
                     ~reg_wdata[`US_CTRL_DUMP];
  wire w1c_status = reg_wr_en & sel_status;
  wire w1c_irq = reg_wr_en & sel_irq_status;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_en_reg     <= CTRL_RESET[`US_CTRL_CMD_EN];
      ev_en_reg      <= CTRL_RESET[`US_CTRL_EV_EN];
      ev_level_reg   <= CTRL_RESET[`US_CTRL_EV_LEVEL];
      cts_en_reg     <= CTRL_RESET[`US_CTRL_CTS_EN];
      rts_en_reg     <= CTRL_RESET[`US_CTRL_RTS_EN];
      loopback_reg   <= CTRL_RESET[`US_CTRL_LOOPBACK];
      irq_enable_reg <= {NIRQ{1'b0}};
      parity_reg     <= LINE_CFG_RESET[1:0];
      stop2_reg      <= LINE_CFG_RESET[`US_LINE_STOP2];
      div_reg        <= BAUD_DIV_RESET[`US_BAUD_DIV_BITS-1:0];
      tx_thr_reg     <= FIFO_CFG_RESET[7:0];
      rx_thr_reg     <= FIFO_CFG_RESET[15:8];
      rts_thr_reg    <= FIFO_CFG_RESET[23:16];
      src_base_reg   <= `US_SRC_BASE_RESET;
      off_index_reg  <= BUF_OFF_RESET[11:0];
      off_data_reg   <= BUF_OFF_RESET[27:16];
      off_lag_reg    <= RES_OFF0_RESET[11:0];
      off_peak_reg   <= RES_OFF0_RESET[27:16];
      off_time_reg   <= RES_OFF1_RESET[11:0];
      off_stat_reg   <= RES_OFF1_RESET[27:16];
      timeout_reg    <= SRC_CFG_RESET[15:0];
      pprot_reg      <= SRC_CFG_RESET[18:16];
      gap_reg        <= CMD_CFG_RESET[15:0];
    end else if (reg_wr_en) begin
      if (sel_ctrl) begin
        if (reg_wmask[8]) begin
          cmd_en_reg <= reg_wdata[`US_CTRL_CMD_EN];
        end
        if (reg_wmask[9]) begin
          ev_en_reg <= reg_wdata[`US_CTRL_EV_EN];
        end
        if (reg_wmask[10]) begin
          ev_level_reg <= reg_wdata[`US_CTRL_EV_LEVEL];
        end
        if (reg_wmask[11]) begin
          cts_en_reg <= reg_wdata[`US_CTRL_CTS_EN];
        end
        if (reg_wmask[12]) begin
          rts_en_reg <= reg_wdata[`US_CTRL_RTS_EN];
        end
        if (reg_wmask[13]) begin
          loopback_reg <= reg_wdata[`US_CTRL_LOOPBACK];
        end
      end
      if (sel_irq_enable) begin
        irq_enable_reg <= (reg_wdata[NIRQ-1:0] & reg_wmask[NIRQ-1:0]) |
                          (irq_enable_reg & ~reg_wmask[NIRQ-1:0]);
      end
      if (sel_line) begin
        parity_reg <= merged[1:0];
        stop2_reg  <= merged[`US_LINE_STOP2];
      end
      if (sel_baud) begin
        div_reg <= merged[`US_BAUD_DIV_BITS-1:0];
      end
      if (sel_fifo_cfg) begin
        tx_thr_reg  <= merged[7:0];
        rx_thr_reg  <= merged[15:8];
        rts_thr_reg <= merged[23:16];
      end
      if (sel_src_base) begin
        src_base_reg <= merged;
      end
      if (sel_buf_off) begin
        off_index_reg <= merged[11:0];
        off_data_reg  <= merged[27:16];
      end
      if (sel_res_off0) begin
        off_lag_reg  <= merged[11:0];
        off_peak_reg <= merged[27:16];
      end
      if (sel_res_off1) begin
        off_time_reg <= merged[11:0];
        off_stat_reg <= merged[27:16];
      end
      if (sel_src_cfg) begin
        timeout_reg <= merged[15:0];
        pprot_reg   <= merged[18:16];
      end
      if (sel_cmd_cfg) begin
        gap_reg <= merged[15:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sticky status and interrupt causes: an event on the clock of a clearing write wins.
  wire [6:0] sticky_set = {
    ev_start_ignored,
    ev_src_timeout,
    ev_src_error,
    ev_rx_valid & ev_rx_be,
    ev_overrun,
    ev_rx_valid & ev_rx_pe,
    ev_rx_valid & ev_rx_fe
  };
  wire [6:0] sticky_clear = w1c_status ? (reg_wdata[22:16] & reg_wmask[22:16]) : 7'd0;

  wire tx_low = ({{(8 - TX_LEVEL_W) {1'b0}}, tx_level} <= tx_thr_reg);
  wire rx_high = ({{(8 - RX_LEVEL_W) {1'b0}}, rx_level} >= rx_thr_reg);
  wire [NIRQ-1:0] irq_set = {
    ev_cmd_good,
    ev_cmd_bad,
    ev_src_timeout,
    ev_src_error,
    ev_pkt_done,
    ev_rx_valid & ev_rx_be,
    ev_overrun,
    ev_rx_valid & ev_rx_pe,
    ev_rx_valid & ev_rx_fe,
    rx_high,
    tx_low
  };
  wire [NIRQ-1:0] irq_clear = w1c_irq ? (reg_wdata[NIRQ-1:0] & reg_wmask[NIRQ-1:0]) : {NIRQ{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_reg     <= 7'd0;
      irq_status_reg <= {NIRQ{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      sticky_reg     <= (sticky_reg & ~sticky_clear) | sticky_set;
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // ---------------------------------------------------------------------------------------
  assign cmd_dump        = ctrl_dump;
  assign cmd_result      = ctrl_result;
  assign cmd_abort       = ctrl_abort;
  assign cmd_soft_reset  = ctrl_soft;
  assign cmd_rx_flush    = wr_ctrl & lane0 & reg_wdata[`US_CTRL_RX_FLUSH];
  assign cmd_count_clear = wr_ctrl & lane0 & reg_wdata[`US_CTRL_COUNT_CLEAR];
  assign tx_push         = reg_wr_en & sel_data & lane0;
  assign tx_push_data    = reg_wdata[7:0];
  assign rx_pop          = reg_rd_en & sel_data;
  assign baud_write      = reg_wr_en & sel_baud;
  assign line_write      = reg_wr_en & sel_line;

  assign cfg_cmd_en      = cmd_en_reg;
  assign cfg_ev_en       = ev_en_reg;
  assign cfg_ev_level    = ev_level_reg;
  assign cfg_cts_en      = cts_en_reg;
  assign cfg_rts_en      = rts_en_reg;
  assign cfg_loopback    = loopback_reg;
  assign cfg_parity      = parity_reg;
  assign cfg_stop2       = stop2_reg;
  assign cfg_div         = div_reg;
  assign cfg_rts_thr     = rts_thr_reg;
  // Bits 1:0 of the base and offsets are always 0: writes that set them are refused.
  assign cfg_src_base    = src_base_reg[31:2];
  assign cfg_off_index   = off_index_reg[11:2];
  assign cfg_off_data    = off_data_reg[11:2];
  assign cfg_off_lag     = off_lag_reg[11:2];
  assign cfg_off_peak    = off_peak_reg[11:2];
  assign cfg_off_time    = off_time_reg[11:2];
  assign cfg_off_stat    = off_stat_reg[11:2];
  assign cfg_timeout     = timeout_reg;
  assign cfg_pprot       = pprot_reg;
  assign cfg_gap         = gap_reg;
  assign irq             = irq_reg;

endmodule
