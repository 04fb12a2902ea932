// pdm_rx timing checker: PDM clock edges at phases 0 and DIV/2 only, stopped after a reset,
// requests served at period boundaries, legal active settings, capture strobes at their
// phases, and frame edges exactly R x DIV clocks apart. Bound to every pdm_rx_timing instance.
`include "pdm_rx_defs.vh"

module pdm_rx_timing_chk #(
    parameter int NCH = 2
) (
    input logic           clk,
    input logic           rst_n,
    input logic           m_pdm_clk,
    input logic           running,
    input logic           serve,
    input logic           frame,
    input logic [    7:0] phase,
    input logic [    6:0] pcnt,
    input logic [    7:0] div,
    input logic [    7:0] capt_a,
    input logic [    7:0] capt_b,
    input logic [    7:0] r,
    input logic [    7:0] bnd_phase,
    input logic [NCH-1:0] cap_strobe
);

  wire  [ 7:0] half = {1'b0, div[7:1]};
  wire  [15:0] window = div * r;

  // rst_n of the previous edge: one clock of rst_n low is a complete reset, so at the first
  // edge after it $rose and $fell compare the reset value with the state before.
  logic        rst_n_prev;
  always_ff @(posedge clk) rst_n_prev <= rst_n;

  // The reset edge stops the block with the PDM clock low (specification, section 9).
  a_reset_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_prev |-> (!running && !m_pdm_clk))
  else $error("pdm_rx: running %0d, m_pdm_clk %0d in the clock after a reset", running, m_pdm_clk);

  a_pdm_clk_rise :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && $rose(
      m_pdm_clk
  )) |-> (phase == 8'd0))
  else $error("pdm_rx: m_pdm_clk rose at phase %0d", phase);

  a_pdm_clk_fall :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && $fell(
      m_pdm_clk
  )) |-> ((running && phase == half) || !running))
  else $error("pdm_rx: m_pdm_clk fell at phase %0d of %0d", phase, div);

  a_pdm_clk_level :
  assert property (@(posedge clk) disable iff (!rst_n) m_pdm_clk == (running && phase < half))
  else $error("pdm_rx: m_pdm_clk %0d at phase %0d", m_pdm_clk, phase);

  a_serve_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) serve |-> (!running || phase == div - 8'd1))
  else $error("pdm_rx: request served inside a PDM period (phase %0d)", phase);

  a_settings_legal :
  assert property (@(posedge clk) disable iff (!rst_n) running |->
      (!div[0] && div >= `PD_DIV_MIN && r >= `PD_R_MIN && r <= `PD_R_MAX &&
       window >= `PD_MIN_WINDOW_CLKS && capt_a < div && capt_b < div &&
       phase < div && {1'b0, pcnt} < r))
  else $error("pdm_rx: illegal active setting DIV %0d R %0d", div, r);

  for (genvar ch = 0; ch < NCH; ch++) begin : g_cap
    a_cap_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        cap_strobe[ch] |-> (bnd_phase == ((ch % 2 == 0) ? capt_a : capt_b)))
    else $error("pdm_rx: channel %0d captured at phase %0d", ch, bnd_phase);
  end

  a_frame_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame |-> (running && phase == `PD_FRAME_PHASE && pcnt == 7'd0))
  else $error("pdm_rx: frame edge at phase %0d, period %0d", phase, pcnt);

  // Frame edges exactly one window apart between restarts.
  logic [15:0] frame_gap;
  logic        frame_seen;
  always_ff @(posedge clk) begin
    if (!rst_n || serve) begin
      frame_gap  <= '0;
      frame_seen <= 1'b0;
    end else begin
      frame_gap <= frame ? 16'd1 : frame_gap + 16'd1;
      if (frame) frame_seen <= 1'b1;
    end
  end

  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame && frame_seen) |-> (frame_gap == window))
  else $error("pdm_rx: frames %0d clocks apart, window %0d", frame_gap, window);

  c_restart_running :
  cover property (@(posedge clk) disable iff (!rst_n) serve && running);
  c_stop :
  cover property (@(posedge clk) disable iff (!rst_n) running ##1 !running);

endmodule
