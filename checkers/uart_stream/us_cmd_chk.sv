// Host command parser against a frame model kept from its inputs: SOF, OPCODE, ARG, CHECK
// with a zero byte sum, the drops of malformed frames and the gap limit; every command pulse
// on its clock with its opcode and ARG, and the saturating, clearable counters.
`include "uart_stream_defs.vh"

module us_cmd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        count_clear,
    input logic        cfg_cmd_en,
    input logic [15:0] cfg_gap,
    input logic        tick,
    input logic        rx_idle,
    input logic        rx_valid,
    input logic [ 7:0] rx_data,
    input logic        rx_error,
    input logic        cmd_valid,
    input logic [ 7:0] cmd_opcode,
    input logic [ 7:0] cmd_arg,
    input logic        cmd_good,
    input logic        cmd_bad,
    input logic [15:0] count_good,
    input logic [15:0] count_bad
);

  // ---------------------------------------------------------------------------------------
  // Frame model. An entry taken on clock t (the clock after its completing tick) shows as a
  // pulse in clock t + 1 with the count; a gap drop on tick clock T shows in clock T + 2, as
  // CMD_COUNT does for both. Soft reset and CMD_EN = 0 hold the model waiting for SOF and
  // count nothing, also a gap drop whose tick came on the clock before.
  localparam [1:0] M_SOF = 2'd0;
  localparam [1:0] M_OPCODE = 2'd1;
  localparam [1:0] M_ARG = 2'd2;
  localparam [1:0] M_CHECK = 2'd3;
  localparam [20:0] GAP_COUNT_MAX = '1;

  logic [1:0] m_state_reg;
  logic [7:0] m_sum_reg;
  logic [7:0] m_opcode_reg;
  logic [7:0] m_arg_reg;
  // Wide and saturating, so that a limit lowered below it drops on the next tick however long
  // the pause has been.
  logic [20:0] m_gap_count_reg;
  logic m_gap_drop_q_reg;
  logic m_good_reg;
  logic m_bad_reg;
  logic [7:0] m_cmd_opcode_reg;
  logic [7:0] m_cmd_arg_reg;
  logic [15:0] m_count_good_reg;
  logic [15:0] m_count_bad_reg;

  wire held = clear || !cfg_cmd_en;
  wire take = rx_valid && !held;
  wire in_frame = (m_state_reg != M_SOF);
  wire  [20:0] gap_count_next = (m_gap_count_reg == GAP_COUNT_MAX) ?
      GAP_COUNT_MAX : m_gap_count_reg + 21'd1;
  wire [20:0] gap_limit = {1'b0, cfg_gap, 4'd0};
  wire gap_tick = !held && in_frame && !take && rx_idle && tick;
  // Reaching the limit, or a count already past a limit lowered since.
  wire gap_drop = gap_tick && (cfg_gap != 16'd0) && (gap_count_next >= gap_limit);
  wire [7:0] sum_next = m_sum_reg + rx_data;
  wire take_good = take && !rx_error && (m_state_reg == M_CHECK) && (sum_next == 8'd0);
  wire         take_bad = take && (rx_error || (m_state_reg == M_SOF && rx_data != `US_CMD_SOF) ||
      (m_state_reg == M_CHECK && sum_next != 8'd0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_state_reg      <= M_SOF;
      m_sum_reg        <= 8'd0;
      m_opcode_reg     <= 8'd0;
      m_arg_reg        <= 8'd0;
      m_gap_count_reg  <= 21'd0;
      m_gap_drop_q_reg <= 1'b0;
      m_good_reg       <= 1'b0;
      m_bad_reg        <= 1'b0;
      m_cmd_opcode_reg <= 8'd0;
      m_cmd_arg_reg    <= 8'd0;
    end else begin
      m_gap_drop_q_reg <= gap_drop;
      m_good_reg       <= take_good;
      m_bad_reg        <= take_bad || (m_gap_drop_q_reg && !held);
      if (take_good) begin
        m_cmd_opcode_reg <= m_opcode_reg;
        m_cmd_arg_reg    <= m_arg_reg;
      end
      if (held || gap_drop) begin
        m_state_reg     <= M_SOF;
        m_gap_count_reg <= 21'd0;
      end else if (take) begin
        m_gap_count_reg <= 21'd0;
        if (rx_error) m_state_reg <= M_SOF;
        else begin
          m_sum_reg <= sum_next;
          case (m_state_reg)
            M_SOF: begin
              m_sum_reg <= rx_data;
              if (rx_data == `US_CMD_SOF) m_state_reg <= M_OPCODE;
            end
            M_OPCODE: begin
              m_opcode_reg <= rx_data;
              m_state_reg  <= M_ARG;
            end
            M_ARG: begin
              m_arg_reg   <= rx_data;
              m_state_reg <= M_CHECK;
            end
            default: m_state_reg <= M_SOF;
          endcase
        end
      end else if (!in_frame || !rx_idle) begin
        m_gap_count_reg <= 21'd0;
      end else if (tick) begin
        m_gap_count_reg <= gap_count_next;
      end
    end
  end

  // Counts the model expects, each from its own pulses, so that a missed or extra pulse
  // shows in the count too. A clear on the clock before the pulse (the clock of the
  // increment) wins.
  wire [15:0] m_good_inc = (m_count_good_reg == 16'hFFFF) ? 16'd0 : 16'd1;
  wire [15:0] m_bad_inc = (m_count_bad_reg == 16'hFFFF) ? 16'd0 : 16'd1;
  always_ff @(posedge clk) begin
    if (!rst_n || count_clear) begin
      m_count_good_reg <= 16'd0;
      m_count_bad_reg  <= 16'd0;
    end else begin
      if (take_good) m_count_good_reg <= m_count_good_reg + m_good_inc;
      if (take_bad || (m_gap_drop_q_reg && !held)) m_count_bad_reg <= m_count_bad_reg + m_bad_inc;
    end
  end

  // Previous-clock samples of the unit's own outputs for the counter steps; rst_n_prev
  // marks the clock after a reset edge, where the counts read 0 whatever came before.
  logic        rst_n_prev;
  logic        count_clear_prev_reg;
  logic [15:0] count_good_prev_reg;
  logic [15:0] count_bad_prev_reg;
  logic [15:0] cfg_gap_prev_reg;
  always_ff @(posedge clk) begin
    rst_n_prev           <= rst_n;
    count_clear_prev_reg <= count_clear;
    count_good_prev_reg  <= count_good;
    count_bad_prev_reg   <= count_bad;
    cfg_gap_prev_reg     <= cfg_gap;
  end

  wire [15:0] good_step = (cmd_good && count_good_prev_reg != 16'hFFFF) ? 16'd1 : 16'd0;
  wire [15:0] bad_step = (cmd_bad && count_bad_prev_reg != 16'hFFFF) ? 16'd1 : 16'd0;
  wire [15:0] count_good_want = (!rst_n_prev || count_clear_prev_reg) ?
      16'd0 : count_good_prev_reg + good_step;
  wire [15:0] count_bad_want = (!rst_n_prev || count_clear_prev_reg) ?
      16'd0 : count_bad_prev_reg + bad_step;

  // ---------------------------------------------------------------------------------------
  // Command pulses: each one the model gives, on its clock, and no other.
  a_good_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_good == m_good_reg)
  else $error("CMD: good pulse %b, the frame model gives %b", cmd_good, m_good_reg);

  a_bad_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_bad == m_bad_reg)
  else $error("CMD: bad pulse %b, the frame model gives %b", cmd_bad, m_bad_reg);

  a_valid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid == m_good_reg)
  else $error("CMD: command valid %b, the frame model gives %b", cmd_valid, m_good_reg);

  a_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |->
      (cmd_opcode == m_cmd_opcode_reg && cmd_arg == m_cmd_arg_reg))
  else
    $error(
        "CMD: command %02h arg %02h, the frame model gives %02h arg %02h",
        cmd_opcode,
        cmd_arg,
        m_cmd_opcode_reg,
        m_cmd_arg_reg
    );

  // The count and limit of the last gap drop, for the messages two clocks later.
  logic [20:0] drop_ticks_reg;
  logic [20:0] drop_limit_reg;
  always_ff @(posedge clk) begin
    if (gap_drop) begin
      drop_ticks_reg <= gap_count_next;
      drop_limit_reg <= gap_limit;
    end
  end

  // A frame open past its limit is dropped, also when GAP was lowered below the count: the
  // bad pulse follows the tick by two clocks, unless the parser is held on the clock between
  // (a hold counts nothing).
  a_gap_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (m_gap_drop_q_reg && !held) |=> cmd_bad)
  else $error("CMD: frame not dropped at the gap limit of %0d ticks", drop_limit_reg);

  a_gap_drop_past_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_gap_drop_q_reg && !held && drop_ticks_reg > drop_limit_reg) |=> cmd_bad)
  else
    $error(
        "CMD: frame open %0d ticks, past the lowered gap limit of %0d, not dropped",
        drop_ticks_reg,
        drop_limit_reg
    );

  // The receiver gives no entry on the clock after an idle tick, so a gap drop and a byte
  // never meet in one pulse; the model relies on it.
  a_model_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_gap_drop_q_reg && take))
  else $error("CMD: entry taken on the clock after a gap drop tick");

  // Counters: one step with each pulse, holding at 0xFFFF, 0 after a clear or a reset edge.
  a_count_good_step :
  assert property (@(posedge clk) disable iff (!rst_n) count_good == count_good_want)
  else
    $error(
        "CMD: GOOD count %04h, from %04h with pulse %b and clear %b it is %04h",
        count_good,
        count_good_prev_reg,
        cmd_good,
        count_clear_prev_reg,
        count_good_want
    );

  a_count_bad_step :
  assert property (@(posedge clk) disable iff (!rst_n) count_bad == count_bad_want)
  else
    $error(
        "CMD: BAD count %04h, from %04h with pulse %b and clear %b it is %04h",
        count_bad,
        count_bad_prev_reg,
        cmd_bad,
        count_clear_prev_reg,
        count_bad_want
    );

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_good == m_count_good_reg && count_bad == m_count_bad_reg))
  else
    $error(
        "CMD: counts GOOD %04h BAD %04h, the frame model counts %04h %04h",
        count_good,
        count_bad,
        m_count_good_reg,
        m_count_bad_reg
    );

  c_good :
  cover property (@(posedge clk) disable iff (!rst_n) m_good_reg);
  c_gap_drop :
  cover property (@(posedge clk) disable iff (!rst_n) gap_drop);
  c_gap_drop_lowered :
  cover property (@(posedge clk) disable iff (!rst_n) gap_drop && gap_count_next > gap_limit);
  c_gap_drop_gap_written :
  cover property (@(posedge clk) disable iff (!rst_n) gap_drop && rst_n_prev &&
      cfg_gap != cfg_gap_prev_reg);
  c_clear_on_increment :
  cover property (@(posedge clk) disable iff (!rst_n) count_clear && (take_good || take_bad));
  // GOOD saturation needs 65 535 good commands; BAD saturates in the saturation test.
  c_bad_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) m_bad_reg && m_count_bad_reg == 16'hFFFF &&
      rst_n_prev && !count_clear_prev_reg && count_bad_prev_reg == 16'hFFFF);

endmodule
