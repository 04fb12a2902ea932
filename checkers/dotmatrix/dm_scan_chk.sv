// Display-pin checker of dotmatrix, bound to dm_scan: one row lit at a time, OE only with a
// row, no direct row-to-row change, dead time before a new row, latch only while dark and
// only after a full row, data stable while the shift clock is high, pins = slot state + 2.
module dm_scan_chk #(
    parameter int COLS = 48
) (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_blank,
    input logic       shift_active,
    input logic [7:0] dead_frame,
    input logic       latch_c,
    input logic       sclk_c,
    input logic       oe_on_c,
    input logic       row_on_c,
    input logic [2:0] row,
    input logic       m_col_sdata,
    input logic       m_col_sclk,
    input logic       m_col_latch,
    input logic       m_col_oe_n,
    input logic [7:0] m_row
);

  // Pin-side bookkeeping: the dark run (cycles with every row line low), the last lit row,
  // the shift clock rises since the pin-aligned start of the current shift.
  logic [9:0] dark_run;
  logic [7:0] last_row;
  logic [8:0] rises;
  logic [1:0] start_pipe;
  logic [7:0] dead_pipe                               [2];
  logic       sclk_q;
  logic       latch_q;
  logic       active_q;
  wire        shift_start = shift_active && !active_q;
  // rst_n of the previous edge: one clock of rst_n low is a complete reset, so at the first
  // edge after it $past and $stable compare the reset value with the state before.
  logic       rst_n_prev;
  always_ff @(posedge clk) rst_n_prev <= rst_n;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dark_run   <= '0;
      last_row   <= '0;
      rises      <= '0;
      start_pipe <= '0;
      dead_pipe  <= '{default: '0};
      sclk_q     <= 1'b0;
      latch_q    <= 1'b0;
      active_q   <= 1'b0;
    end else begin
      active_q   <= shift_active;
      dark_run   <= (m_row != 0) ? '0 : (dark_run == 10'h3FF) ? dark_run : dark_run + 1'b1;
      last_row   <= (m_row != 0) ? m_row : last_row;
      start_pipe <= {start_pipe[0], shift_start};
      dead_pipe  <= '{dead_frame, dead_pipe[0]};
      sclk_q     <= m_col_sclk;
      latch_q    <= m_col_latch;
      if (start_pipe[1]) rises <= (m_col_sclk && !sclk_q) ? 9'd1 : 9'd0;
      else if (m_col_sclk && !sclk_q && (rises != 9'h1FF)) rises <= rises + 1'b1;
    end
  end

  // The reset edge loads the idle pin values (specification, section 3).
  a_reset_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_prev |-> (!m_col_sdata &&
      !m_col_sclk && !m_col_latch && m_col_oe_n && (m_row == 8'd0)))
  else $error("dotmatrix: pins not idle in the clock after a reset");

  a_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_row))
  else $error("dotmatrix: more than one row line high");

  a_oe_needs_row :
  assert property (@(posedge clk) disable iff (!rst_n) !m_col_oe_n |-> (m_row != 8'd0))
  else $error("dotmatrix: OE low with every row line low");

  a_latch_dark :
  assert property (@(posedge clk) disable iff (!rst_n) m_col_latch |->
      ((m_row == 8'd0) && m_col_oe_n))
  else $error("dotmatrix: latch pulse while a row is lit or OE is low");

  a_no_direct_change :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && (m_row != 8'd0) && ($past(
      m_row
  ) != 8'd0)) |-> (m_row == $past(
      m_row
  )))
  else $error("dotmatrix: row line changed from one lit row to another");

  a_dead_time :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && (m_row != 8'd0) && ($past(
      m_row
  ) == 8'd0) && (m_row != last_row)) |-> (dark_run >= {2'd0, dead_pipe[1]}))
  else $error("dotmatrix: new row lit after %0d dark clocks, DEAD %0d", dark_run, dead_pipe[1]);

  a_full_row :
  assert property (@(posedge clk) disable iff (!rst_n) (m_col_latch && !latch_q) |->
      ({23'd0, rises} == COLS))
  else $error("dotmatrix: latch after %0d shift clocks, not %0d", rises, COLS);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && m_col_sclk) |-> $stable(
      m_col_sdata
  ))
  else $error("dotmatrix: column data changed while the shift clock was high");

  a_pins_follow :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 ((m_col_latch == $past(
      latch_c, 2
  )) && (m_col_sclk == $past(
      sclk_c, 2
  )) && (m_col_oe_n == !($past(
      oe_on_c, 2
  ) && !$past(
      cfg_blank, 2
  ))) && (m_row == (($past(
      row_on_c, 2
  ) && !$past(
      cfg_blank, 2
  )) ? (8'd1 << $past(
      row, 2
  )) : 8'd0))))
  else $error("dotmatrix: pins differ from the slot state two clocks earlier");

  c_row_change :
  cover property (@(posedge clk) disable iff (!rst_n) (m_row == 8'd0) ##1
      (m_row != 8'd0));
  c_latch :
  cover property (@(posedge clk) disable iff (!rst_n) m_col_latch && !latch_q);

endmodule
