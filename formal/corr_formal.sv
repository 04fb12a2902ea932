// Formal harness of corr: a window and sweep model written from the specification; every
// sample of a running window gets each lag written back exactly once, in order kk = 0..292,
// on consecutive clocks, the first under 16 clocks after the strobe, all before the next
// sample; each accumulator bank sees a read or a write on one clock, never both. The SRAM
// macros are stubs with free read data, so the proof is about control only. NUM_PAIRS sets
// the unit's lane count (the sweep control is the same for every count).
`include "loran_delay_defs.vh"

module corr_formal #(
    parameter integer NUM_PAIRS = 1
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   soft_reset,
    input wire                   abort,
    input wire [           10:0] cfg_window,
    input wire                   s_valid,
    input wire [            7:0] s_x0,
    input wire [8*NUM_PAIRS-1:0] s_x1,
    input wire                   s_trig,
    input wire                   rd_req,
    input wire [            8:0] rd_index
);

  localparam integer NUM_LAGS = `LD_NUM_LAGS;
  localparam integer LAST_LAG = NUM_LAGS - 1;
  localparam integer WINDOW_MAX = `LD_WINDOW_MAX;
  localparam integer PRIME = `LD_PRIME_SAMPLES;
  localparam integer LATENCY_MAX = 15;
  localparam integer MIN_SPACING = 400;
  // RTL schedule, clocks after the strobe: x1 read of lag kk at 3 + kk, write-back at 7 + kk.
  localparam integer READ_AT = 3;
  localparam integer WRITE_AT = 7;

  wire                               primed;
  wire                               busy;
  wire                               win_done;
  wire                               m_pk_valid;
  wire [                        8:0] m_pk_index;
  wire [`LD_ACC_WIDTH*NUM_PAIRS-1:0] m_pk_value;
  wire                               m_pk_first;
  wire                               m_pk_last;
  wire                               acc_wr_valid;
  wire [                        8:0] acc_wr_index;
  wire                               rd_valid;
  wire [`LD_ACC_WIDTH*NUM_PAIRS-1:0] rd_data;

  corr #(
      .NUM_PAIRS(NUM_PAIRS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_reset  (soft_reset),
      .abort       (abort),
      .cfg_window  (cfg_window),
      .s_valid     (s_valid),
      .s_x0        (s_x0),
      .s_x1        (s_x1),
      .s_trig      (s_trig),
      .primed      (primed),
      .busy        (busy),
      .win_done    (win_done),
      .m_pk_valid  (m_pk_valid),
      .m_pk_index  (m_pk_index),
      .m_pk_value  (m_pk_value),
      .m_pk_first  (m_pk_first),
      .m_pk_last   (m_pk_last),
      .acc_wr_valid(acc_wr_valid),
      .acc_wr_index(acc_wr_index),
      .rd_req      (rd_req),
      .rd_index    (rd_index),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // Environment (specification): strobes at least MIN_SPACING clocks apart, WINDOW within
  // 1..1024 (the register refuses other values), readback only while no window runs.
  // gap: clocks since the last strobe, saturating at MIN_SPACING.
  reg [8:0] gap_reg;
  always @(posedge clk) begin
    if (!rst_n) gap_reg <= MIN_SPACING;
    else if (s_valid) gap_reg <= 9'd1;
    else if (gap_reg != MIN_SPACING) gap_reg <= gap_reg + 1'b1;
  end
  always @* begin
    if (s_valid) assume (gap_reg == MIN_SPACING);
    assume (cfg_window >= 11'd1 && cfg_window <= WINDOW_MAX);
    if (rd_req) assume (!busy && rd_index <= LAST_LAG);
  end

  // ---------------------------------------------------------------------------------------
  // Window model. Priming: 292 samples since the hard or soft reset (a sample on the clock of
  // a soft reset is not counted). A trigger-tagged sample with a primed history and no
  // window running starts a window of W sweeps; each later sample runs the next sweep.
  wire        kill = abort || soft_reset;
  reg  [ 8:0] prime_reg;
  reg         busy_reg;
  reg  [10:0] sweeps_left_reg;
  reg         sweep_open_reg;
  reg  [ 8:0] wr_count_reg;
  reg         done_pend_reg;

  wire        primed_model = (prime_reg == PRIME);
  wire        win_start = s_valid && s_trig && !busy_reg && primed_model && !kill;
  wire        sweep_more = s_valid && busy_reg && (sweeps_left_reg != 11'd0) && !kill;
  wire        launch = win_start || sweep_more;
  wire        last_sweep = sweep_open_reg && (sweeps_left_reg == 11'd0);
  wire        last_wr = acc_wr_valid && (wr_count_reg == LAST_LAG);

  always @(posedge clk) begin
    if (!rst_n) begin
      prime_reg       <= 9'd0;
      busy_reg        <= 1'b0;
      sweeps_left_reg <= 11'd0;
      sweep_open_reg  <= 1'b0;
      wr_count_reg    <= 9'd0;
      done_pend_reg   <= 1'b0;
    end else begin
      if (soft_reset) prime_reg <= 9'd0;
      else if (s_valid && !primed_model) prime_reg <= prime_reg + 1'b1;
      done_pend_reg <= last_wr && last_sweep && !kill;
      if (kill) begin
        busy_reg       <= 1'b0;
        sweep_open_reg <= 1'b0;
      end else if (launch) begin
        busy_reg        <= 1'b1;
        sweep_open_reg  <= 1'b1;
        wr_count_reg    <= 9'd0;
        sweeps_left_reg <= win_start ? cfg_window - 1'b1 : sweeps_left_reg - 1'b1;
      end else if (acc_wr_valid) begin
        wr_count_reg <= wr_count_reg + 1'b1;
        if (last_wr) begin
          sweep_open_reg <= 1'b0;
          if (last_sweep) busy_reg <= 1'b0;
        end
      end
    end
  end

  // Expected write-backs so far in an open sweep, from the clocks since its strobe.
  wire [8:0] wr_expect = (gap_reg <= WRITE_AT) ? 9'd0 :
      (gap_reg >= WRITE_AT + NUM_LAGS) ? NUM_LAGS[8:0] : gap_reg - WRITE_AT;

  // Bank accesses, seen at the wrappers and at the unit's per-bank request terms.
  wire even_write = dut.u_acc_even.req && dut.u_acc_even.we;
  wire odd_write = dut.u_acc_odd.req && dut.u_acc_odd.we;

  always @* begin
    if (!init_reg) begin
      // Every write-back lies in an open sweep, at the next lag in order.
      a_wr_in_sweep :
      assert (!acc_wr_valid || (sweep_open_reg && wr_count_reg < NUM_LAGS &&
              acc_wr_index == wr_count_reg));
      // The first write-back under 16 clocks after the strobe, then one every clock.
      a_first_latency :
      assert (!(sweep_open_reg && gap_reg == LATENCY_MAX + 1) || wr_count_reg != 9'd0);
      a_consecutive : assert (!(sweep_open_reg && wr_count_reg != 9'd0) || acc_wr_valid);
      // All 293 lags written before the next sample: exactly once per sample.
      a_sweep_done : assert (!(s_valid && sweep_open_reg));
      // Window bookkeeping at the ports.
      a_primed : assert (primed == primed_model);
      a_busy : assert (busy == busy_reg);
      a_win_done : assert (win_done == (done_pend_reg && !kill));
      a_pk_valid : assert (m_pk_valid == (acc_wr_valid && last_sweep && !kill));
      a_pk_index : assert (!m_pk_valid || m_pk_index == acc_wr_index);
      a_pk_first : assert (m_pk_first == (m_pk_valid && m_pk_index == 9'd0));
      a_pk_last : assert (m_pk_last == (m_pk_valid && m_pk_index == LAST_LAG));
      // Banks: lag kk is written in the bank of its parity at kk / 2, the other bank not.
      a_wr_bank : assert ((even_write || odd_write) == acc_wr_valid);
      a_wr_even :
      assert (!even_write || (!acc_wr_index[0] && dut.u_acc_even.addr == acc_wr_index[8:1]));
      a_wr_odd :
      assert (!odd_write || (acc_wr_index[0] && dut.u_acc_odd.addr == acc_wr_index[8:1]));
      // Never a read and a write (or a readback) of one bank on one clock.
      a_even_one : assert ((dut.even_rd + dut.even_wr + dut.even_rb) <= 2'd1);
      a_odd_one : assert ((dut.odd_rd + dut.odd_wr + dut.odd_rb) <= 2'd1);
      // Lemmas for induction: the RTL's window and sweep state against the model.
      l_prime : assert (dut.prime_count_reg == prime_reg && prime_reg <= PRIME);
      l_primed : assert (dut.primed_reg == primed_model);
      l_sweeps :
      assert (!busy_reg || (dut.sweep_last_reg == (sweeps_left_reg == 11'd0) &&
              sweeps_left_reg < WINDOW_MAX &&
              sweeps_left_reg[9:0] ==
              dut.sweep_final_reg - dut.sweep_count_reg));
      l_open_busy : assert (!sweep_open_reg || busy_reg);
      l_open_count :
      assert (!sweep_open_reg || (wr_count_reg == wr_expect && wr_count_reg < NUM_LAGS));
      l_seq :
      assert (sweep_open_reg ?
              ((gap_reg == 1) ? (dut.seq_state_reg == 2'd1 && dut.sweep_go_reg) :
              (gap_reg == 2) ? (dut.seq_state_reg == 2'd2) :
              (gap_reg <= READ_AT + LAST_LAG) ?
              (dut.seq_state_reg == 2'd3 && dut.seq_lag_reg == gap_reg - READ_AT) :
              (dut.seq_state_reg == 2'd0)) :
              (dut.seq_state_reg == 2'd0 ||
              (dut.seq_state_reg == 2'd1 && !dut.sweep_go_reg)));
      l_b :
      assert (dut.b_valid_reg == (sweep_open_reg && gap_reg >= READ_AT + 1 &&
              gap_reg <= READ_AT + 1 + LAST_LAG) &&
              (!dut.b_valid_reg || dut.b_lag_reg == gap_reg - (READ_AT + 1)));
      l_c :
      assert (dut.c_valid_reg == (sweep_open_reg && gap_reg >= READ_AT + 2 &&
              gap_reg <= READ_AT + 2 + LAST_LAG) &&
              (!dut.c_valid_reg || dut.c_lag_reg == gap_reg - (READ_AT + 2)));
      l_d :
      assert (dut.d_valid_reg == (sweep_open_reg && gap_reg >= READ_AT + 3 &&
              gap_reg <= READ_AT + 3 + LAST_LAG) &&
              (!dut.d_valid_reg || dut.d_lag_reg == gap_reg - (READ_AT + 3)));
      l_e :
      assert (dut.e_valid_reg == (sweep_open_reg && gap_reg >= WRITE_AT &&
              gap_reg <= WRITE_AT + LAST_LAG) &&
              (!dut.e_valid_reg || dut.e_lag_reg == gap_reg - WRITE_AT));
      l_pk :
      assert (dut.pk_valid_reg == (dut.e_valid_reg && dut.sweep_last_reg) &&
              dut.pk_first_reg == (dut.pk_valid_reg && dut.e_lag_reg == 9'd0) &&
              dut.pk_last_reg == (dut.pk_valid_reg && dut.e_lag_reg == LAST_LAG));
      l_done : assert (dut.win_done_reg == done_pend_reg);
    end
  end

endmodule
