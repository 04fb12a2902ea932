// Formal harness of the quad_enc APB slave (two axes, every input free under the APB4
// master rules): no wait state, PSLVERR exactly on the refusal rules of doc/quad_enc.rst
// section 5.4 and only in an access phase, PRDATA 0 on writes and errors.
`include "quad_enc_defs.vh"

module qe_apb_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire [ 2:0] s_apb_pprot,
    input wire [ 1:0] enc_a,
    input wire [ 1:0] enc_b,
    input wire [ 1:0] enc_z,
    input wire        latch_in
);

  localparam integer NUM_AXES = 2;

  wire [31:0] s_apb_prdata;
  wire        s_apb_pready;
  wire        s_apb_pslverr;
  wire [ 1:0] cmp_out;
  wire        irq;

  quad_enc #(
      .NUM_AXES(NUM_AXES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .enc_a        (enc_a),
      .enc_b        (enc_b),
      .enc_z        (enc_z),
      .latch_in     (latch_in),
      .cmp_out      (cmp_out),
      .irq          (irq)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  wire setup_phase = s_apb_psel && !s_apb_penable;
  wire access_phase = s_apb_psel && s_apb_penable;

  // The refusal rules, from the map: which offsets exist, which are read-only, which merged
  // values are refused.
  wire [4:0] block = s_apb_paddr[11:7];
  wire [6:0] offset = s_apb_paddr[6:0];
  wire in_global = block == 5'd0;
  wire in_axis0 = block == 5'd2;
  wire in_axis1 = block == 5'd3;
  wire [31:0] mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [31:0] cur_ctrl = in_axis1 ? dut.ax_ctrl[63:32] : dut.ax_ctrl[31:0];
  wire [31:0] cur_cpr = in_axis1 ? dut.ax_cpr[63:32] : dut.ax_cpr[31:0];
  wire [31:0] ctrl_merged = (cur_ctrl & ~mask) | (s_apb_pwdata & mask);
  wire [31:0] cpr_merged = (cur_cpr & ~mask) | (s_apb_pwdata & mask);

  reg g_mapped;
  reg g_read_only;
  always @* begin
    g_mapped    = 1'b1;
    g_read_only = 1'b0;
    case (s_apb_paddr)
      `QE_REG_ID, `QE_REG_STATUS, `QE_REG_TIMESTAMP, `QE_REG_SNAP_TIME, `QE_REG_SNAP_COUNT:
      g_read_only = 1'b1;
      `QE_REG_CTRL, `QE_REG_IRQ_ENABLE, `QE_REG_IRQ_STATUS, `QE_REG_PRESCALE, `QE_REG_SPEED_PERIOD:
      g_read_only = 1'b0;
      default: g_mapped = 1'b0;
    endcase
  end

  reg a_mapped;
  reg a_read_only;
  reg a_bad;
  always @* begin
    a_mapped    = 1'b1;
    a_read_only = 1'b0;
    a_bad       = 1'b0;
    case (offset)
      `QE_AX_POS, `QE_AX_INDEX_POS, `QE_AX_INDEX_DELTA, `QE_AX_SPEED, `QE_AX_EDGE_PERIOD,
          `QE_AX_ERR_COUNT, `QE_AX_SNAP_POS, `QE_AX_SNAP_SPEED, `QE_AX_SNAP_PERIOD:
      a_read_only = 1'b1;
      `QE_AX_CTRL: a_bad = ctrl_merged[23:16] == 8'd0 || ctrl_merged[5:4] == 2'd3;
      `QE_AX_CPR: a_bad = cpr_merged == 32'd0 || cpr_merged > 32'h8000_0000;
      `QE_AX_CMD, `QE_AX_STATUS, `QE_AX_IRQ_ENABLE, `QE_AX_IRQ_STATUS, `QE_AX_PRESET,
          `QE_AX_CMP0, `QE_AX_CMP1, `QE_AX_STALL_TIMEOUT:
      a_bad = 1'b0;
      default: a_mapped = 1'b0;
    endcase
  end

  wire        aligned = s_apb_paddr[1:0] == 2'b00;
  wire        mapped = aligned && ((in_global && g_mapped) || ((in_axis0 || in_axis1) && a_mapped));
  wire        read_only = in_global ? g_read_only : a_read_only;
  wire        bad_value = !in_global && a_bad;
  wire        expect_refuse = !mapped || (s_apb_pwrite && (read_only || bad_value));

  // APB4 master rules: a setup phase is followed by an access phase of the same transfer.
  reg         past_run_reg = 1'b0;
  reg         past_setup_reg;
  reg         past_access_reg;
  reg         past_expect_reg;
  reg         past_write_reg;
  reg  [11:0] past_addr_reg;
  reg  [31:0] past_wdata_reg;
  reg  [ 3:0] past_strb_reg;

  always @(posedge clk) begin
    past_run_reg    <= rst_n;
    past_setup_reg  <= setup_phase;
    past_access_reg <= access_phase;
    past_expect_reg <= expect_refuse;
    past_write_reg  <= s_apb_pwrite;
    past_addr_reg   <= s_apb_paddr;
    past_wdata_reg  <= s_apb_pwdata;
    past_strb_reg   <= s_apb_pstrb;
  end

  wire check = !init_reg && past_run_reg && rst_n;

  always @* begin
    if (!init_reg) begin
      m_enable_needs_select : assume (!s_apb_penable || s_apb_psel);
      if (past_run_reg && rst_n && past_setup_reg) begin
        m_setup_then_access : assume (access_phase);
        m_stable_transfer :
        assume (s_apb_paddr == past_addr_reg && s_apb_pwrite == past_write_reg &&
                s_apb_pwdata == past_wdata_reg && s_apb_pstrb == past_strb_reg);
      end
      // No transfer is two access phases long (PREADY is always high).
      if (past_run_reg && rst_n && past_access_reg) m_one_access : assume (!access_phase);
    end
  end

  always @* begin
    if (check) begin
      a_no_wait : assert (s_apb_pready);
      a_error_on_rules :
      assert (!(access_phase && past_setup_reg) || s_apb_pslverr == past_expect_reg);
      a_error_in_access : assert (!s_apb_pslverr || (access_phase && past_setup_reg));
      a_rdata_zero :
      assert (!(s_apb_pwrite || s_apb_pslverr || !access_phase) || s_apb_prdata == 32'd0);
    end
  end

endmodule
