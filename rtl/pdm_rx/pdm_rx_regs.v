// pdm_rx register file behind apb_reg_if: decode, refusal rules, configuration registers,
// sticky status, interrupt causes and the FIFO read port (doc/pdm_rx.rst, section 8).
`include "pdm_rx_defs.vh"

module pdm_rx_regs #(
    parameter integer NCH        = 2,
    parameter integer FIFO_DEPTH = 16,
    parameter integer LEVEL_W    = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    // apb_reg_if register side
    input  wire [       11:0] reg_addr,
    input  wire               reg_write,
    input  wire [       31:0] reg_wdata,
    input  wire [       31:0] reg_wmask,
    output wire [       31:0] reg_rdata,
    output wire               reg_refuse,
    output wire               reg_fetch,
    output wire               reg_fetch_valid,
    output wire [       31:0] reg_fetch_data,
    input  wire               reg_wr_en,
    input  wire               reg_rd_en,
    // configuration
    output wire               cfg_en,
    output wire [    NCH-1:0] cfg_ch_en,
    output wire [        7:0] cfg_div,
    output wire [        7:0] cfg_capt_a,
    output wire [        7:0] cfg_capt_b,
    output wire [        7:0] cfg_r,
    output wire               cfg_d2,
    output wire [        3:0] cfg_hpf_k,
    output wire               cfg_hpf_bypass,
    output wire [        3:0] cfg_gain,
    output wire [       11:0] cfg_settle,
    output wire               run_req,
    // datapath status
    input  wire               running,
    input  wire [    NCH-1:0] muted,
    input  wire               set_valid,
    input  wire [    NCH-1:0] set_clip,
    // FIFO
    input  wire [ NCH*16-1:0] fifo_data,
    input  wire               fifo_empty,
    input  wire               fifo_full,
    input  wire [LEVEL_W-1:0] fifo_level,
    output wire               fifo_pop,
    output wire               fifo_clear,
    output wire               irq
);

  localparam [7:0] DEPTH_VALUE = FIFO_DEPTH[7:0];
  localparam [3:0] NCH_VALUE = NCH[3:0];
  localparam [NCH-1:0] CH_ALL = {NCH{1'b1}};

  reg                     en_reg;
  reg  [         NCH-1:0] ch_en_reg;
  reg  [             7:0] div_reg;
  reg  [             7:0] capt_a_reg;
  reg  [             7:0] capt_b_reg;
  reg  [             7:0] r_reg;
  reg                     d2_reg;
  reg  [             3:0] hpf_k_reg;
  reg                     hpf_bypass_reg;
  reg  [             3:0] gain_reg;
  reg  [            11:0] settle_reg;
  reg  [         NCH-1:0] clip_reg;
  reg                     overrun_reg;
  reg  [`PD_IRQ_BITS-1:0] irq_enable_reg;
  reg  [`PD_IRQ_BITS-1:0] irq_status_reg;
  reg  [             7:0] thresh_reg;
  reg                     irq_reg;

  // Register values as read, and as a write merges PWDATA into them lane by lane.
  wire [             3:0] muted_pad;
  wire [             3:0] clip_pad;
  wire [             3:0] ch_en_pad;
  generate
    if (NCH == 4) begin : g_pad4
      assign muted_pad = muted;
      assign clip_pad  = clip_reg;
      assign ch_en_pad = ch_en_reg;
    end else begin : g_pad2
      assign muted_pad = {2'b11, muted};
      assign clip_pad  = {2'b00, clip_reg};
      assign ch_en_pad = {2'b00, ch_en_reg};
    end
  endgenerate

  wire [31:0] ctrl_value = {24'd0, ch_en_pad, 3'd0, en_reg};
  wire [31:0] pdm_clk_value = {8'd0, capt_b_reg, capt_a_reg, div_reg};
  wire [31:0] decim_value = {23'd0, d2_reg, r_reg};
  wire [31:0] filter_value = {20'd0, gain_reg, 3'd0, hpf_bypass_reg, hpf_k_reg};
  wire [31:0] settle_value = {20'd0, settle_reg};
  wire [31:0] status_value = {7'd0, running, 4'd0, muted_pad, 7'd0, overrun_reg, 4'd0, clip_pad};
  wire [31:0] irq_enable_value = {29'd0, irq_enable_reg};
  wire [31:0] irq_status_value = {29'd0, irq_status_reg};
  wire [31:0] fifo_ctrl_value = {24'd0, thresh_reg};
  wire [31:0] fifo_status_value = {
    22'd0, fifo_full, fifo_empty, {(8 - LEVEL_W) {1'b0}}, fifo_level
  };
  wire [31:0] config_value = {16'd0, DEPTH_VALUE, 4'd0, NCH_VALUE};
  wire [31:0] fifo_word0 = fifo_data[31:0];
  wire [31:0] fifo_word1;
  generate
    if (NCH == 4) begin : g_word1
      assign fifo_word1 = fifo_data[NCH*16-1:32];
    end else begin : g_no_word1
      assign fifo_word1 = 32'd0;
    end
  endgenerate

  function automatic [31:0] merge(input [31:0] current, input [31:0] wdata, input [31:0] wmask);
    merge = (current & ~wmask) | (wdata & wmask);
  endfunction

  // Merged values: only their fields are used; the other bits are ignored on write.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_merged = merge(ctrl_value, reg_wdata, reg_wmask);
  wire [31:0] pdm_clk_merged = merge(pdm_clk_value, reg_wdata, reg_wmask);
  wire [31:0] decim_merged = merge(decim_value, reg_wdata, reg_wmask);
  wire [31:0] filter_merged = merge(filter_value, reg_wdata, reg_wmask);
  wire [31:0] settle_merged = merge(settle_value, reg_wdata, reg_wmask);
  wire [31:0] irq_enable_merged = merge(irq_enable_value, reg_wdata, reg_wmask);
  wire [31:0] fifo_ctrl_merged = merge(fifo_ctrl_value, reg_wdata, reg_wmask);
  // write-one-to-clear: only the bits written 1 in a strobed lane
  wire [31:0] w1c_mask = reg_wdata & reg_wmask;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------
  // Decode
  wire aligned = (reg_addr[1:0] == 2'b00);
  wire hit_id = aligned & (reg_addr == `PD_REG_ID);
  wire hit_ctrl = aligned & (reg_addr == `PD_REG_CTRL);
  wire hit_pdm_clk = aligned & (reg_addr == `PD_REG_PDM_CLK);
  wire hit_decim = aligned & (reg_addr == `PD_REG_DECIM);
  wire hit_filter = aligned & (reg_addr == `PD_REG_FILTER);
  wire hit_settle = aligned & (reg_addr == `PD_REG_SETTLE);
  wire hit_status = aligned & (reg_addr == `PD_REG_STATUS);
  wire hit_irq_enable = aligned & (reg_addr == `PD_REG_IRQ_ENABLE);
  wire hit_irq_status = aligned & (reg_addr == `PD_REG_IRQ_STATUS);
  wire hit_fifo_ctrl = aligned & (reg_addr == `PD_REG_FIFO_CTRL);
  wire hit_fifo_status = aligned & (reg_addr == `PD_REG_FIFO_STATUS);
  wire hit_fifo_data0 = aligned & (reg_addr == `PD_REG_FIFO_DATA0);
  wire hit_fifo_data1 = aligned & (reg_addr == `PD_REG_FIFO_DATA1) & (NCH == 4);
  wire hit_config = aligned & (reg_addr == `PD_REG_CONFIG);
  wire hit_read_only = hit_id | hit_fifo_status | hit_fifo_data0 | hit_fifo_data1 | hit_config;
  wire        mapped = hit_read_only | hit_ctrl | hit_pdm_clk | hit_decim | hit_filter |
                       hit_settle | hit_status | hit_irq_enable | hit_irq_status | hit_fifo_ctrl;

  // Value rules, on the merged value and the other register's current value.
  wire [7:0] new_div = pdm_clk_merged[`PD_PDM_CLK_DIV_MSB:`PD_PDM_CLK_DIV_LSB];
  wire [7:0] new_capt_a = pdm_clk_merged[`PD_PDM_CLK_CAPT_A_MSB:`PD_PDM_CLK_CAPT_A_LSB];
  wire [7:0] new_capt_b = pdm_clk_merged[`PD_PDM_CLK_CAPT_B_MSB:`PD_PDM_CLK_CAPT_B_LSB];
  wire [7:0] new_r = decim_merged[`PD_DECIM_R_MSB:`PD_DECIM_R_LSB];
  wire [15:0] window_pdm_clk = new_div * r_reg;
  wire [15:0] window_decim = div_reg * new_r;
  wire        bad_pdm_clk = new_div[0] | (new_div < `PD_DIV_MIN) | (new_capt_a >= new_div) |
                            (new_capt_b >= new_div) | (window_pdm_clk < `PD_MIN_WINDOW_CLKS);
  wire bad_decim = (new_r < `PD_R_MIN) | (new_r > `PD_R_MAX) | (window_decim < `PD_MIN_WINDOW_CLKS);
  wire bad_filter = (filter_merged[`PD_FILTER_HPF_K_MSB:`PD_FILTER_HPF_K_LSB] < `PD_HPF_K_MIN);
  wire bad_settle = (settle_merged[`PD_SETTLE_MSB:`PD_SETTLE_LSB] < `PD_SETTLE_MIN);
  wire [7:0] new_thresh = fifo_ctrl_merged[`PD_FIFO_CTRL_THRESH_MSB:`PD_FIFO_CTRL_THRESH_LSB];
  wire bad_thresh = (new_thresh == 8'd0) | (new_thresh > DEPTH_VALUE);

  wire        refuse_write = ~mapped | hit_read_only | (hit_pdm_clk & bad_pdm_clk) |
                             (hit_decim & bad_decim) | (hit_filter & bad_filter) |
                             (hit_settle & bad_settle) | (hit_fifo_ctrl & bad_thresh);
  wire refuse_read = ~mapped | ((hit_fifo_data0 | hit_fifo_data1) & fifo_empty);

  reg [31:0] read_value;
  always @* begin
    case (reg_addr)
      `PD_REG_ID:          read_value = `PD_ID_VALUE;
      `PD_REG_CTRL:        read_value = ctrl_value;
      `PD_REG_PDM_CLK:     read_value = pdm_clk_value;
      `PD_REG_DECIM:       read_value = decim_value;
      `PD_REG_FILTER:      read_value = filter_value;
      `PD_REG_SETTLE:      read_value = settle_value;
      `PD_REG_STATUS:      read_value = status_value;
      `PD_REG_IRQ_ENABLE:  read_value = irq_enable_value;
      `PD_REG_IRQ_STATUS:  read_value = irq_status_value;
      `PD_REG_FIFO_CTRL:   read_value = fifo_ctrl_value;
      `PD_REG_FIFO_STATUS: read_value = fifo_status_value;
      `PD_REG_FIFO_DATA0:  read_value = fifo_word0;
      `PD_REG_FIFO_DATA1:  read_value = fifo_word1;
      `PD_REG_CONFIG:      read_value = config_value;
      default:             read_value = 32'd0;
    endcase
  end

  // ---------------------------------------------------------------------------------
  // Writes and events
  wire wr_ctrl = reg_wr_en & hit_ctrl;
  wire wr_pdm_clk = reg_wr_en & hit_pdm_clk;
  wire wr_decim = reg_wr_en & hit_decim;
  wire wr_filter = reg_wr_en & hit_filter;
  wire wr_settle = reg_wr_en & hit_settle;
  wire wr_status = reg_wr_en & hit_status;
  wire wr_irq_enable = reg_wr_en & hit_irq_enable;
  wire wr_irq_status = reg_wr_en & hit_irq_status;
  wire wr_fifo_ctrl = reg_wr_en & hit_fifo_ctrl;

  wire new_en = ctrl_merged[`PD_CTRL_EN];
  assign run_req = (wr_ctrl & (new_en != en_reg)) | ((wr_pdm_clk | wr_decim) & en_reg);

  // the read of a set's last word pops it
  assign fifo_pop = reg_rd_en & ((NCH == 4) ? hit_fifo_data1 : hit_fifo_data0);
  assign fifo_clear = wr_fifo_ctrl & fifo_ctrl_merged[`PD_FIFO_CTRL_FLUSH];
  wire overrun_event = set_valid & fifo_full & ~fifo_pop & ~fifo_clear;
  wire [NCH-1:0] clip_event = set_valid ? set_clip : {NCH{1'b0}};
  wire level_event = ({{(8 - LEVEL_W) {1'b0}}, fifo_level} >= thresh_reg);
  wire [`PD_IRQ_BITS-1:0] irq_events = {|clip_event, overrun_event, level_event};
  wire [`PD_IRQ_BITS-1:0] irq_clear = wr_irq_status ? w1c_mask[`PD_IRQ_BITS-1:0] :
                                      {`PD_IRQ_BITS{1'b0}};
  wire [NCH-1:0] clip_clear = wr_status ? w1c_mask[NCH-1:0] : {NCH{1'b0}};
  wire overrun_clear = wr_status & w1c_mask[`PD_STATUS_OVERRUN];

  always @(posedge clk) begin
    if (!rst_n) begin
      en_reg         <= 1'b0;
      ch_en_reg      <= CH_ALL;
      div_reg        <= `PD_DIV_RESET;
      capt_a_reg     <= `PD_CAPT_A_RESET;
      capt_b_reg     <= `PD_CAPT_B_RESET;
      r_reg          <= `PD_R_RESET;
      d2_reg         <= 1'b0;
      hpf_k_reg      <= `PD_HPF_K_RESET;
      hpf_bypass_reg <= 1'b0;
      gain_reg       <= `PD_GAIN_RESET;
      settle_reg     <= `PD_SETTLE_RESET;
      clip_reg       <= {NCH{1'b0}};
      overrun_reg    <= 1'b0;
      irq_enable_reg <= {`PD_IRQ_BITS{1'b0}};
      irq_status_reg <= {`PD_IRQ_BITS{1'b0}};
      thresh_reg     <= `PD_THRESH_RESET;
      irq_reg        <= 1'b0;
    end else begin
      if (wr_ctrl) begin
        en_reg    <= new_en;
        ch_en_reg <= ctrl_merged[`PD_CTRL_CH_EN_LSB+:NCH];
      end
      if (wr_pdm_clk) begin
        div_reg    <= new_div;
        capt_a_reg <= new_capt_a;
        capt_b_reg <= new_capt_b;
      end
      if (wr_decim) begin
        r_reg  <= new_r;
        d2_reg <= decim_merged[`PD_DECIM_D2];
      end
      if (wr_filter) begin
        hpf_k_reg      <= filter_merged[`PD_FILTER_HPF_K_MSB:`PD_FILTER_HPF_K_LSB];
        hpf_bypass_reg <= filter_merged[`PD_FILTER_HPF_BYPASS];
        gain_reg       <= filter_merged[`PD_FILTER_GAIN_MSB:`PD_FILTER_GAIN_LSB];
      end
      if (wr_settle) begin
        settle_reg <= settle_merged[`PD_SETTLE_MSB:`PD_SETTLE_LSB];
      end
      if (wr_irq_enable) begin
        irq_enable_reg <= irq_enable_merged[`PD_IRQ_BITS-1:0];
      end
      if (wr_fifo_ctrl) begin
        thresh_reg <= new_thresh;
      end
      // sticky bits: an event on the clock of the clearing write wins
      clip_reg       <= (clip_reg & ~clip_clear) | clip_event;
      overrun_reg    <= (overrun_reg & ~overrun_clear) | overrun_event;
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_events;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign reg_rdata       = read_value;
  assign reg_refuse      = reg_write ? refuse_write : refuse_read;
  assign reg_fetch       = 1'b0;
  assign reg_fetch_valid = 1'b0;
  assign reg_fetch_data  = 32'd0;

  assign cfg_en          = en_reg;
  assign cfg_ch_en       = ch_en_reg;
  assign cfg_div         = div_reg;
  assign cfg_capt_a      = capt_a_reg;
  assign cfg_capt_b      = capt_b_reg;
  assign cfg_r           = r_reg;
  assign cfg_d2          = d2_reg;
  assign cfg_hpf_k       = hpf_k_reg;
  assign cfg_hpf_bypass  = hpf_bypass_reg;
  assign cfg_gain        = gain_reg;
  assign cfg_settle      = settle_reg;
  assign irq             = irq_reg;

endmodule
