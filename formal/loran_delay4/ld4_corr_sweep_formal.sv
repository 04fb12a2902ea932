// Formal harness of corr at three pairs: loran_delay's sweep harness at NUM_PAIRS = 3 (every lag
// word written back exactly once per sample of a window, in order, on consecutive clocks, one
// access per bank a clock), plus the three-pair bank: both macros of a bank see the same
// request, address and write enable, so a lag's three lanes are written and read together.
`include "loran_delay4_defs.vh"

module ld4_corr_sweep_formal (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       soft_reset,
    input wire                       abort,
    input wire [               10:0] cfg_window,
    input wire                       s_valid,
    input wire [                7:0] s_x0,
    input wire [8*`L4_NUM_PAIRS-1:0] s_x1,
    input wire                       s_trig,
    input wire                       rd_req,
    input wire [                8:0] rd_index
);

  localparam integer NUM_PAIRS = `L4_NUM_PAIRS;
  localparam integer WORD_WIDTH = `L4_LAG_WORD_WIDTH;
  localparam integer LANES_WIDTH = `L4_ACC_WIDTH * `L4_NUM_PAIRS;

  corr_formal #(
      .NUM_PAIRS(NUM_PAIRS)
  ) u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(soft_reset),
      .abort     (abort),
      .cfg_window(cfg_window),
      .s_valid   (s_valid),
      .s_x0      (s_x0),
      .s_x1      (s_x1),
      .s_trig    (s_trig),
      .rd_req    (rd_req),
      .rd_index  (rd_index)
  );

  // The two macros of each bank and the history, at their wrappers' ports.
  wire even_lo_req = u_sweep.dut.u_acc_even.req;
  wire even_lo_we = u_sweep.dut.u_acc_even.we;
  wire [7:0] even_lo_addr = u_sweep.dut.u_acc_even.addr;
  wire even_hi_req = u_sweep.dut.gen_bank_80.u_acc_even_hi.req;
  wire even_hi_we = u_sweep.dut.gen_bank_80.u_acc_even_hi.we;
  wire [7:0] even_hi_addr = u_sweep.dut.gen_bank_80.u_acc_even_hi.addr;
  wire odd_lo_req = u_sweep.dut.u_acc_odd.req;
  wire odd_lo_we = u_sweep.dut.u_acc_odd.we;
  wire [7:0] odd_lo_addr = u_sweep.dut.u_acc_odd.addr;
  wire odd_hi_req = u_sweep.dut.gen_bank_80.u_acc_odd_hi.req;
  wire odd_hi_we = u_sweep.dut.gen_bank_80.u_acc_odd_hi.we;
  wire [7:0] odd_hi_addr = u_sweep.dut.gen_bank_80.u_acc_odd_hi.addr;
  wire [WORD_WIDTH-1:0] even_wdata = {
    u_sweep.dut.gen_bank_80.u_acc_even_hi.wdata, u_sweep.dut.u_acc_even.wdata
  };
  wire [WORD_WIDTH-1:0] odd_wdata = {
    u_sweep.dut.gen_bank_80.u_acc_odd_hi.wdata, u_sweep.dut.u_acc_odd.wdata
  };
  wire [WORD_WIDTH-1:0] lag_word = u_sweep.dut.acc_wdata;

  always @* begin
    if (!u_sweep.init_reg) begin
      // One request, address and write enable per bank, on both of its macros.
      a_even_same_req : assert (even_hi_req == even_lo_req);
      a_even_same_we : assert (!even_lo_req || even_hi_we == even_lo_we);
      a_even_same_addr : assert (!even_lo_req || even_hi_addr == even_lo_addr);
      a_odd_same_req : assert (odd_hi_req == odd_lo_req);
      a_odd_same_we : assert (!odd_lo_req || odd_hi_we == odd_lo_we);
      a_odd_same_addr : assert (!odd_lo_req || odd_hi_addr == odd_lo_addr);
      // A write-back stores the whole lag word, its three lanes and zero padding, split over
      // the bank's two macros.
      a_even_word : assert (!(even_lo_req && even_lo_we) || even_wdata == lag_word);
      a_odd_word : assert (!(odd_lo_req && odd_lo_we) || odd_wdata == lag_word);
      a_word_padding : assert (lag_word[WORD_WIDTH-1:LANES_WIDTH] == '0);
      a_word_lanes : assert (lag_word[LANES_WIDTH-1:0] == u_sweep.dut.m_pk_value);
      // Never both banks written on one clock.
      a_one_write : assert (!(even_lo_req && even_lo_we && odd_lo_req && odd_lo_we));
    end
  end

endmodule
