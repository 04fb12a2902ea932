// Formal harness of us_apb_master: requests, configuration and the slave's answers are free
// (requests word-aligned, as the fetch sequencer builds them); asserted: setup then access,
// controls held while waiting, PSEL dropped without PREADY only after exactly TIMEOUT + 1
// waiting access clocks, strobes by direction, one completion per accepted request.
module us_apb_master_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] cfg_timeout,
    input wire [ 2:0] cfg_pprot,
    input wire        req_valid,
    input wire        req_write,
    input wire [31:0] req_addr,
    input wire [31:0] req_wdata,
    input wire [31:0] m_apb_prdata,
    input wire        m_apb_pready,
    input wire        m_apb_pslverr
);

  wire        req_ready;
  wire        done;
  wire        done_error;
  wire        done_timeout;
  wire [31:0] done_rdata;
  wire        busy;
  wire        psel;
  wire        penable;
  wire        pwrite;
  wire [31:0] paddr;
  wire [31:0] pwdata;
  wire [ 3:0] pstrb;
  wire [ 2:0] pprot;

  us_apb_master dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_timeout  (cfg_timeout),
      .cfg_pprot    (cfg_pprot),
      .req_valid    (req_valid),
      .req_write    (req_write),
      .req_addr     (req_addr),
      .req_wdata    (req_wdata),
      .req_ready    (req_ready),
      .done         (done),
      .done_error   (done_error),
      .done_timeout (done_timeout),
      .done_rdata   (done_rdata),
      .busy         (busy),
      .m_apb_psel   (psel),
      .m_apb_penable(penable),
      .m_apb_pwrite (pwrite),
      .m_apb_paddr  (paddr),
      .m_apb_pwdata (pwdata),
      .m_apb_pstrb  (pstrb),
      .m_apb_pprot  (pprot),
      .m_apb_prdata (m_apb_prdata),
      .m_apb_pready (m_apb_pready),
      .m_apb_pslverr(m_apb_pslverr)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);
  always @* assume (req_addr[1:0] == 2'd0);

  // ---------------------------------------------------------------------------------------
  // Observers: the previous clock's bus, the harness's own wait count and timeout, and the
  // outstanding request.
  wire        setup_phase = psel && !penable;
  wire        access_phase = psel && penable;
  wire        access_wait = access_phase && !m_apb_pready;
  wire        accept = req_valid && req_ready;

  reg         run_prev_reg;
  reg         setup_prev_reg;
  reg         hold_prev_reg;
  reg         end_prev_reg;
  reg  [31:0] paddr_prev_reg;
  reg         pwrite_prev_reg;
  reg  [31:0] pwdata_prev_reg;
  reg  [ 3:0] pstrb_prev_reg;
  reg  [ 2:0] pprot_prev_reg;
  reg  [16:0] waits_reg;
  reg  [15:0] timeout_reg;
  reg         outstanding_reg;

  wire        expiring = access_wait && (waits_reg == {1'b0, timeout_reg});

  always @(posedge clk) begin
    run_prev_reg    <= rst_n;
    setup_prev_reg  <= rst_n && setup_phase;
    hold_prev_reg   <= rst_n && access_wait && !expiring;
    end_prev_reg    <= rst_n && ((access_phase && m_apb_pready) || expiring);
    paddr_prev_reg  <= paddr;
    pwrite_prev_reg <= pwrite;
    pwdata_prev_reg <= pwdata;
    pstrb_prev_reg  <= pstrb;
    pprot_prev_reg  <= pprot;
    if (!rst_n) begin
      waits_reg       <= 17'd0;
      timeout_reg     <= 16'd0;
      outstanding_reg <= 1'b0;
    end else begin
      waits_reg <= (access_wait && !expiring) ? waits_reg + 17'd1 : 17'd0;
      if (accept) begin
        timeout_reg     <= cfg_timeout;
        outstanding_reg <= 1'b1;
      end else if (done) begin
        outstanding_reg <= 1'b0;
      end
    end
  end

  wire held = psel && penable && paddr == paddr_prev_reg && pwrite == pwrite_prev_reg &&
              pwdata == pwdata_prev_reg && pstrb == pstrb_prev_reg && pprot == pprot_prev_reg;

  always @* begin
    if (!init_reg && rst_n && run_prev_reg) begin
      a_setup_then_access : assert (!setup_prev_reg || access_phase);
      a_hold_while_waiting : assert (!hold_prev_reg || held);
      a_end_after_completion : assert (!end_prev_reg || !penable);
    end
    if (!init_reg && rst_n) begin
      a_enable_needs_select : assert (!penable || psel);
      a_wait_bound : assert (!access_phase || waits_reg <= {1'b0, timeout_reg});
      a_read_strobes : assert (!(psel && !pwrite) || (pstrb == 4'h0 && pwdata == 32'd0));
      a_write_strobes : assert (!(psel && pwrite) || pstrb == 4'hF);
      a_aligned : assert (!psel || paddr[1:0] == 2'd0);
      a_select_outstanding : assert (psel == outstanding_reg);
      a_busy : assert (busy == psel);
      a_done_matches : assert (done == ((access_phase && m_apb_pready) || expiring));
      a_error_flag : assert (done_error == (access_phase && m_apb_pready && m_apb_pslverr));
      a_timeout_flag : assert (done_timeout == expiring);
      a_ready : assert (req_ready == (!psel || done));
      // Induction lemmas: the master's own counter and timeout copy match the harness's.
      l_waits : assert (!access_phase || {1'b0, dut.wait_cnt_reg} == waits_reg);
      l_timeout : assert (!psel || dut.timeout_reg == timeout_reg);
      l_idle_waits : assert (access_phase || waits_reg == 17'd0);
    end
  end

endmodule
