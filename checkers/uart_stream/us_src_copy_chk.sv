// One request, one source: every master transfer between a request's take clock and BUSY
// falling uses the source registers as they were on that take clock (base and offsets in its
// address, PPROT, TIMEOUT), however the registers change meanwhile. The registers are
// shadowed here from the completed, accepted writes of the slave port.
`include "uart_stream_defs.vh"

module us_src_copy_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        busy,
    input logic        m_apb_psel,
    input logic        m_apb_penable,
    input logic        m_apb_pwrite,
    input logic [31:0] m_apb_paddr,
    input logic [ 2:0] m_apb_pprot,
    input logic        m_apb_pready
);

  localparam int NREGS = 5;  // SRC_BASE, SRC_BUF_OFF, SRC_RES_OFF0, SRC_RES_OFF1, SRC_CFG

  logic [31:0] shadow_reg[NREGS];  // the registers as they read back
  logic [31:0] shadow_q_reg[NREGS];  // the same one clock later: their value on the take clock
  logic [31:0] copy_reg[NREGS];  // the running request's copy
  logic busy_q_reg;
  logic [16:0] waits_reg;
  logic rst_n_prev;

  always_ff @(posedge clk) rst_n_prev <= rst_n;

  // A write has no wait state, so its setup phase is the clock before its completion; the
  // slave drops a write set up on a reset edge, and so does the shadow.
  wire write_done = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
      !s_apb_pslverr && rst_n_prev;
  wire [31:0] lane_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // The first clock of BUSY follows the take clock: its copy is last clock's registers.
  wire first_busy = busy && !busy_q_reg;
  logic [31:0] copy[NREGS];
  always_comb begin
    for (int i = 0; i < NREGS; i++) copy[i] = first_busy ? shadow_q_reg[i] : copy_reg[i];
  end

  wire [31:0] base = copy[0];
  wire [31:0] addr_index = base + {20'd0, copy[1][11:0]};
  wire [31:0] addr_data = base + {20'd0, copy[1][27:16]};
  wire [31:0] addr_lag = base + {20'd0, copy[2][11:0]};
  wire [31:0] addr_peak = base + {20'd0, copy[2][27:16]};
  wire [31:0] addr_time = base + {20'd0, copy[3][11:0]};
  wire [31:0] addr_stat = base + {20'd0, copy[3][27:16]};
  wire [15:0] timeout = copy[4][15:0];
  wire [ 2:0] pprot = copy[4][18:16];

  wire        access_wait = m_apb_psel && m_apb_penable && !m_apb_pready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg[0] <= `US_SRC_BASE_RESET;
      shadow_reg[1] <= `US_SRC_BUF_OFF_RESET;
      shadow_reg[2] <= `US_SRC_RES_OFF0_RESET;
      shadow_reg[3] <= `US_SRC_RES_OFF1_RESET;
      shadow_reg[4] <= `US_SRC_CFG_RESET;
      for (int i = 0; i < NREGS; i++) begin
        shadow_q_reg[i] <= '0;
        copy_reg[i]     <= '0;
      end
      busy_q_reg <= 1'b0;
      waits_reg  <= '0;
    end else begin
      for (int i = 0; i < NREGS; i++) begin
        if (write_done && s_apb_paddr == `US_REG_SRC_BASE + 12'(4 * i))
          shadow_reg[i] <= (shadow_reg[i] & ~lane_mask) | (s_apb_pwdata & lane_mask);
        shadow_q_reg[i] <= shadow_reg[i];
        copy_reg[i]     <= copy[i];
      end
      busy_q_reg <= busy;
      waits_reg  <= access_wait ? waits_reg + 17'd1 : '0;
    end
  end

  a_copy_address :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_psel |->
      (m_apb_pwrite ? (m_apb_paddr == addr_index) :
       (m_apb_paddr == addr_data || m_apb_paddr == addr_lag || m_apb_paddr == addr_peak ||
        m_apb_paddr == addr_time || m_apb_paddr == addr_stat)))
  else
    $error(
        "master address %08h is not from the request's copy of the source registers", m_apb_paddr
    );

  a_copy_pprot :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_psel |-> (m_apb_pprot == pprot))
  else $error("master PPROT %0d, the request's copy holds %0d", m_apb_pprot, pprot);

  a_copy_timeout_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access_wait && waits_reg != {1'b0, timeout}) |=> (m_apb_psel && m_apb_penable))
  else $error("master gave up before the request's TIMEOUT %0d", timeout);

  a_copy_timeout_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access_wait && waits_reg == {1'b0, timeout}) |=> !m_apb_psel)
  else $error("master waited past the request's TIMEOUT %0d", timeout);

  // The lock: an accepted source-register write completes with BUSY 0 in its setup phase.
  a_src_lock :
  assert property (@(posedge clk) disable iff (!rst_n) (write_done &&
      s_apb_paddr inside {[`US_REG_SRC_BASE : `US_REG_SRC_CFG]}) |-> !$past(
      busy
  ))
  else $error("source register %03h written with BUSY 1 in its setup phase", s_apb_paddr);

  c_write_on_take :
  cover property (@(posedge clk) disable iff (!rst_n) first_busy && write_done &&
      s_apb_paddr inside {[`US_REG_SRC_BASE : `US_REG_SRC_CFG]});

endmodule
