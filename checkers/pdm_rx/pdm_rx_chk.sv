// pdm_rx top checker: one sample set per output period (R x DIV x D clocks, exactly LAT after
// a frame that computes, none otherwise), the set changing only with m_valid and 0 after a
// reset, the FIR sweep finished before the set is loaded, and the FIFO's level and order
// against a model of the pushed sets. Bound to every pdm_rx instance.
`include "pdm_rx_defs.vh"

module pdm_rx_chk #(
    parameter int NCH        = 2,
    parameter int FIFO_DEPTH = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              restart,
    input logic              frame,
    input logic              frame_compute,
    input logic              d2_act,
    input logic              mac_busy,
    input logic              set_load,
    input logic              m_valid,
    input logic [NCH*16-1:0] m_ch,
    input logic              fifo_clear,
    input logic              fifo_pop,
    input logic              fifo_empty,
    input logic [NCH*16-1:0] fifo_data,
    input logic [       7:0] fifo_level
);

  localparam int LAT = `PD_LAT_PER_CH * NCH + `PD_LAT_BASE;

  logic [15:0] since_frame;
  logic        frame_computed;
  logic [15:0] frame_gap;
  logic [15:0] window_seen;
  logic        window_known;
  logic [16:0] set_gap;
  logic        set_seen;
  // rst_n of the previous edge: one clock of rst_n low is a complete reset, so at the first
  // edge after it a sampled-value function compares the reset value with the state before.
  logic        rst_n_prev;

  always_ff @(posedge clk) rst_n_prev <= rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      since_frame    <= '1;
      frame_computed <= 1'b0;
      frame_gap      <= '0;
      window_seen    <= '0;
      window_known   <= 1'b0;
      set_gap        <= '0;
      set_seen       <= 1'b0;
    end else begin
      if (frame) begin
        since_frame    <= 16'd1;
        frame_computed <= frame_compute;
        frame_gap      <= 16'd1;
        if (since_frame != '1) begin
          window_seen  <= frame_gap;
          window_known <= 1'b1;
        end
      end else begin
        if (since_frame != '1) since_frame <= since_frame + 16'd1;
        frame_gap <= frame_gap + 16'd1;
      end
      set_gap <= m_valid ? 17'd1 : set_gap + 17'd1;
      if (m_valid) set_seen <= 1'b1;
    end
  end

  // m_valid exactly LAT clocks after a frame edge that computes, and only then.
  a_set_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> (frame_computed && since_frame == 16'(LAT)))
  else $error("pdm_rx: set %0d clocks after its frame (LAT %0d)", since_frame, LAT);

  a_set_follows :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      (frame && frame_compute) |-> ##(LAT) m_valid)
  else $error("pdm_rx: no set LAT clocks after a computing frame");

  // One set per output period: D windows apart.
  a_set_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid && set_seen && window_known) |->
      (set_gap == (d2_act ? {window_seen, 1'b0} : {1'b0, window_seen})))
  else $error("pdm_rx: sets %0d clocks apart, window %0d, D2 %0d", set_gap, window_seen, d2_act);

  a_set_load :
  assert property (@(posedge clk) disable iff (!rst_n) (set_load && !restart) |=> m_valid)
  else $error("pdm_rx: set loaded without m_valid");

  // a set due on the restart or stop edge is abandoned: no m_valid
  a_set_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n) (set_load && restart) |=> !m_valid)
  else $error("pdm_rx: set delivered on its restart edge");

  a_mac_done :
  assert property (@(posedge clk) disable iff (!rst_n) set_load |-> !mac_busy)
  else $error("pdm_rx: set loaded while the FIR sweep runs");

  a_m_ch_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n_prev && !$stable(m_ch)) |-> m_valid)
  else $error("pdm_rx: m_ch changed without m_valid");

  // The reset edge clears the set: the stream is 0 in the clock after it (specification,
  // section 9).
  a_reset_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n_prev |-> (!m_valid && m_ch == '0))
  else $error("pdm_rx: m_valid %0d, m_ch %h in the clock after a reset", m_valid, m_ch);

  // FIFO model: the sets pushed and not yet popped, oldest first.
  logic [NCH*16-1:0] fifo_model[$];
  always_ff @(posedge clk) begin
    if (!rst_n || fifo_clear) begin
      fifo_model.delete();
    end else begin
      if (fifo_pop && fifo_model.size() != 0) void'(fifo_model.pop_front());
      if (m_valid && (fifo_model.size() < FIFO_DEPTH || (fifo_pop && !fifo_empty)))
        fifo_model.push_back(m_ch);
    end
  end

  logic [       7:0] model_level;
  logic [NCH*16-1:0] model_head;
  always_comb begin
    model_level = 8'(fifo_model.size());
    model_head  = (fifo_model.size() != 0) ? fifo_model[0] : '0;
  end

  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level == model_level)
  else $error("pdm_rx: FIFO level %0d, model %0d", fifo_level, model_level);

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_pop && !fifo_empty) |->
      (fifo_data == model_head))
  else $error("pdm_rx: FIFO popped %h, model head %h", fifo_data, model_head);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && model_level == 8'(FIFO_DEPTH));

  c_set :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && set_seen);
  c_set_d2 :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && set_seen && d2_act);

endmodule
