// Formal harness of dotmatrix: the back text and pixel buffers are never written while
// their swap is pending (so a pending buffer, about to be shown, never tears), the formatter
// and APB never write the text buffer on one clock, and no text swap is pending while the
// formatter writes. APB traffic and the result port are free within the APB4 master rules.
`include "dotmatrix_defs.vh"

module dm_buffers_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire [ 2:0] s_apb_pprot,
    input wire        s_res_valid,
    input wire [ 8:0] s_res_lag,
    input wire [ 1:0] s_res_flags
);

  wire [31:0] s_apb_prdata;
  wire        s_apb_pready;
  wire        s_apb_pslverr;
  wire        m_col_sdata;
  wire        m_col_sclk;
  wire        m_col_latch;
  wire        m_col_oe_n;
  wire [ 7:0] m_row;
  wire        irq;

  dotmatrix #(
      .COLS(8)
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
      .s_res_valid  (s_res_valid),
      .s_res_lag    (s_res_lag),
      .s_res_flags  (s_res_flags),
      .m_col_sdata  (m_col_sdata),
      .m_col_sclk   (m_col_sclk),
      .m_col_latch  (m_col_latch),
      .m_col_oe_n   (m_col_oe_n),
      .m_row        (m_row),
      .irq          (irq)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // APB4 master: every access phase follows a setup phase of the same transfer, which
  // holds its address, direction, data and strobes; this slave never waits.
  reg        setup_past_reg;
  reg [11:0] addr_past_reg;
  reg        write_past_reg;
  reg [31:0] wdata_past_reg;
  reg [ 3:0] strb_past_reg;
  always @(posedge clk) begin
    setup_past_reg <= rst_n && s_apb_psel && !s_apb_penable;
    addr_past_reg  <= s_apb_paddr;
    write_past_reg <= s_apb_pwrite;
    wdata_past_reg <= s_apb_pwdata;
    strb_past_reg  <= s_apb_pstrb;
  end
  always @* begin
    if (s_apb_penable) assume (s_apb_psel);
    if (rst_n && !init_reg) begin
      assume (s_apb_penable == setup_past_reg);
      if (setup_past_reg) begin
        assume (s_apb_psel);
        assume (s_apb_paddr == addr_past_reg);
        assume (s_apb_pwrite == write_past_reg);
        assume (s_apb_pwdata == wdata_past_reg);
        assume (s_apb_pstrb == strb_past_reg);
      end
    end
  end

  wire txt_pend = dut.u_textbuf.pend_reg;
  wire pix_pend = dut.u_pixbuf.pend_reg;
  wire fmt_busy = dut.u_fmt.fmt_busy;
  wire txt_src = dut.u_regs.txt_src_reg;
  wire access_write = s_apb_psel && s_apb_penable && dut.u_apb.accept_reg && dut.u_apb.write_reg;
  wire hit_text = dut.u_regs.hit_text || dut.u_regs.hit_text_len;

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      a_text_locked :
      assert (!(dut.u_textbuf.apb_wr_en || dut.u_textbuf.apb_len_wr_en ||
                dut.u_textbuf.fmt_wr_en) || !txt_pend);
      a_pix_locked : assert (!dut.u_pixbuf.apb_wr_en || !pix_pend);
      a_one_writer : assert (!(dut.u_textbuf.apb_wr_en && dut.u_textbuf.fmt_wr_en));
      a_no_pend_busy : assert (!fmt_busy || !txt_pend);
      // lemmas: an accepted write in its access phase was decided on the state it still sees
      l_text_access : assert (!(access_write && hit_text) || (!txt_src && !txt_pend && !fmt_busy));
      l_pix_access : assert (!(access_write && dut.u_regs.hit_pixel) || !pix_pend);
      l_pready : assert (s_apb_pready);
    end
  end

endmodule
