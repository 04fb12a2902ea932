// uart_stream APB4 master: one transfer at a time, setup then access, back to back when the
// next request waits at a completion; a transfer whose PREADY stays low for TIMEOUT + 1
// access clocks is ended by the master and reported as a timeout. Outputs are flops.
module us_apb_master (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [15:0] cfg_timeout,
    input  wire [ 2:0] cfg_pprot,
    // request: taken on a clock with req_valid and req_ready
    input  wire        req_valid,
    input  wire        req_write,
    input  wire [31:0] req_addr,
    input  wire [31:0] req_wdata,
    output wire        req_ready,
    // end of the outstanding transfer (combinational on its last clock)
    output wire        done,
    output wire        done_error,
    output wire        done_timeout,
    output wire [31:0] done_rdata,
    output wire        busy,
    // APB4 master port
    output wire        m_apb_psel,
    output wire        m_apb_penable,
    output wire        m_apb_pwrite,
    output wire [31:0] m_apb_paddr,
    output wire [31:0] m_apb_pwdata,
    output wire [ 3:0] m_apb_pstrb,
    output wire [ 2:0] m_apb_pprot,
    input  wire [31:0] m_apb_prdata,
    input  wire        m_apb_pready,
    input  wire        m_apb_pslverr
);

  reg         psel_reg;
  reg         penable_reg;
  reg         pwrite_reg;
  reg  [31:0] paddr_reg;
  reg  [31:0] pwdata_reg;
  reg  [ 3:0] pstrb_reg;
  reg  [ 2:0] pprot_reg;
  reg  [15:0] timeout_reg;
  reg  [15:0] wait_cnt_reg;

  wire        access = psel_reg & penable_reg;
  wire        complete = access & m_apb_pready;
  wire        expire = access & ~m_apb_pready & (wait_cnt_reg == timeout_reg);
  wire        finish = complete | expire;
  wire        ready = ~psel_reg | finish;
  wire        accept = req_valid & ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      psel_reg     <= 1'b0;
      penable_reg  <= 1'b0;
      pwrite_reg   <= 1'b0;
      paddr_reg    <= 32'd0;
      pwdata_reg   <= 32'd0;
      pstrb_reg    <= 4'd0;
      pprot_reg    <= 3'd0;
      timeout_reg  <= 16'd0;
      wait_cnt_reg <= 16'd0;
    end else begin
      if (accept) begin
        psel_reg     <= 1'b1;
        penable_reg  <= 1'b0;
        pwrite_reg   <= req_write;
        paddr_reg    <= req_addr;
        // APB4 reads carry no strobes; the data bus is driven to 0 on reads
        pwdata_reg   <= req_write ? req_wdata : 32'd0;
        pstrb_reg    <= req_write ? 4'hF : 4'h0;
        pprot_reg    <= cfg_pprot;
        timeout_reg  <= cfg_timeout;
        wait_cnt_reg <= 16'd0;
      end else if (finish) begin
        psel_reg    <= 1'b0;
        penable_reg <= 1'b0;
      end else if (psel_reg & ~penable_reg) begin
        penable_reg <= 1'b1;
      end else if (access) begin
        wait_cnt_reg <= wait_cnt_reg + 16'd1;
      end
    end
  end

  assign req_ready     = ready;
  assign done          = finish;
  assign done_error    = complete & m_apb_pslverr;
  assign done_timeout  = expire;
  assign done_rdata    = m_apb_prdata;
  assign busy          = psel_reg;

  assign m_apb_psel    = psel_reg;
  assign m_apb_penable = penable_reg;
  assign m_apb_pwrite  = pwrite_reg;
  assign m_apb_paddr   = paddr_reg;
  assign m_apb_pwdata  = pwdata_reg;
  assign m_apb_pstrb   = pstrb_reg;
  assign m_apb_pprot   = pprot_reg;

endmodule
