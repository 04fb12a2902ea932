// Unit bench for corr: windows of random and corner stimulus against the definition of R
// (specification, section 7.1) on every lane (pair p: channel p against channel 0), with the
// sweep, the final-sweep stream, readback, busy, priming and window control checked on every
// clock. The samples and the observed values go to files for the NumPy re-check.
`include "loran_delay_defs.vh"

module tb_corr #(
    parameter int NUM_PAIRS = 1
);

  localparam int MaxLag = `LD_MAX_LAG;
  localparam int NumLags = `LD_NUM_LAGS;
  localparam int PrimeSamples = `LD_PRIME_SAMPLES;
  localparam int WindowMax = `LD_WINDOW_MAX;
  localparam int AccWidth = `LD_ACC_WIDTH;
  localparam int ReadWaitMax = `LD_READ_WAIT_MAX;
  // Stream spacing every unit downstream of adc_if accepts, and the real sample period.
  localparam int SpacingMin = 400;
  localparam int SpacingMax = `LD_SAMPLE_DIV;
  localparam int LatencyTarget = 16;
  // Bench tolerances where the specification gives no exact clock: a missing sweep is declared
  // after SweepStartMax clocks, a missing win_done after WinDoneMax clocks, and busy and primed
  // may follow their cause by up to FlagSettle clocks.
  localparam int SweepStartMax = 64;
  localparam int WinDoneMax = 8;
  localparam int FlagSettle = 2;
  localparam int MaxFailLines = 40;
  localparam int ClockHalfNs = 10;
  localparam int NumPairs = NUM_PAIRS;

  typedef enum int {
    WIN_RUNNING,
    WIN_DONE,
    WIN_STOPPED,
    WIN_BROKEN
  } win_status_e;

  typedef enum int {
    MODE_RANDOM,
    MODE_EXTREME,
    MODE_CONST
  } value_mode_e;

  // One window as the bench saw it start, with its observed final-sweep stream.
  class Window;
    int id;
    int trig_index;
    int length;
    win_status_e status;
    longint pk_value[NumPairs][NumLags];
    longint expected[NumPairs][NumLags];

    function new(int id_in, int trig_in, int length_in);
      id = id_in;
      trig_index = trig_in;
      length = length_in;
      status = WIN_RUNNING;
    endfunction
  endclass

  typedef struct {
    longint strobe_cycle;
    bit     final_sweep;
    bit     optional;
  } sweep_expect_t;

  // ---------------------------------------------------------------------------------------
  // DUT
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         soft_reset = 1'b0;
  logic                         abort = 1'b0;
  logic [                 10:0] cfg_window = 11'd1;
  logic                         s_valid = 1'b0;
  logic [                  7:0] s_x0 = 8'd0;
  logic [       8*NumPairs-1:0] s_x1 = '0;
  logic                         s_trig = 1'b0;
  logic                         primed;
  logic                         busy;
  logic                         win_done;
  logic                         m_pk_valid;
  logic [                  8:0] m_pk_index;
  logic [AccWidth*NumPairs-1:0] m_pk_value;
  logic                         m_pk_first;
  logic                         m_pk_last;
  logic                         acc_wr_valid;
  logic [                  8:0] acc_wr_index;
  logic                         rd_req = 1'b0;
  logic [                  8:0] rd_index = 9'd0;
  logic                         rd_valid;
  logic [AccWidth*NumPairs-1:0] rd_data;

  corr #(
      .NUM_PAIRS(NUM_PAIRS)
  ) u_dut (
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

  always #(ClockHalfNs) clk = ~clk;

  // ---------------------------------------------------------------------------------------
  // Bench state shared by the stream driver, the monitor and the test sequences
  int x0_hist[$];
  int xp_hist[NumPairs][$];  // channel p + 1 on lane p
  bit trig_at[int];
  value_mode_e value_mode = MODE_RANDOM;
  int const_x0 = 0;
  int const_x1 = 0;
  bit lane_consts = 1'b0;  // MODE_CONST: lane p takes const_lane[p], not const_x1
  int const_lane[NumPairs];
  Window windows[$];
  int error_count = 0;
  int fail_lines = 0;
  int stim_fd;
  int obs_fd;
  string case_name;
  int watchdog_cycles;

  // Monitor state
  longint cycle = 0;
  int strobe_count = 0;
  int reset_sample_index = 0;
  int prime_count = 0;
  Window cur_win = null;
  int sweeps_issued = 0;
  sweep_expect_t sweep_q[$];
  bit sweep_active = 1'b0;
  bit sweep_final = 1'b0;
  bit sweep_draining = 1'b0;
  int sweep_pos = 0;
  int sweeps_complete = 0;
  int latency_min = 1 << 30;
  int latency_max = -1;
  int sweep_faults = 0;
  bit pk_allowed = 1'b0;
  bit pk_active = 1'b0;
  bit pk_draining = 1'b0;
  bit pk_complete = 1'b0;
  int pk_pos = 0;
  longint final_done_cycle = -1;
  int win_done_delay_max = -1;
  int busy_settle = 0;
  int primed_settle = 0;
  bit rd_outstanding = 1'b0;
  longint rd_req_cycle = 0;
  int rd_count = 0;
  longint rd_last_data[NumPairs];
  int rd_delay_min = 1 << 30;
  int rd_delay_max = -1;
  int ignored_triggers = 0;
  bit reset_seen_prev = 1'b0;
  int windows_checked = 0;
  int readbacks_checked = 0;

  function automatic void fail(string msg);
    error_count++;
    if (fail_lines < MaxFailLines) $display("FAIL cycle %0d: %s", cycle, msg);
    else if (fail_lines == MaxFailLines) $display("FAIL further failures not printed");
    fail_lines++;
  endfunction

  // R[k] straight from the definition, from the bench's own copy of the samples fed to corr.
  function automatic longint corr_expected(int trig_index, int length, int lag_index, int lane);
    longint acc = 0;
    for (int m = trig_index - MaxLag; m < trig_index - MaxLag + length; m++) begin
      acc += longint'(x0_hist[m]) * longint'(xp_hist[lane][m+lag_index-MaxLag]);
    end
    return acc;
  endfunction

  function automatic void compute_expected(Window win);
    for (int lane = 0; lane < NumPairs; lane++)
    for (int kk = 0; kk < NumLags; kk++)
    win.expected[lane][kk] = corr_expected(win.trig_index, win.length, kk, lane);
  endfunction

  function automatic longint lane_value(logic [AccWidth*NumPairs-1:0] word, int lane);
    return longint'($signed(word[AccWidth*lane+:AccWidth]));
  endfunction

  function automatic string lane_text(longint values[NumPairs]);
    string text = "";
    foreach (values[lane]) text = {text, $sformatf(" %0d", values[lane])};
    return text;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stream driver: one sample every SpacingMin..SpacingMax clocks, never during reset. The
  // payload and the trigger tag carry noise while s_valid is low.
  function automatic int draw_sample(int const_value);
    int pick;
    case (value_mode)
      MODE_CONST: return const_value;
      MODE_EXTREME: begin
        pick = $urandom_range(0, 5);
        case (pick)
          0: return -128;
          1: return 127;
          2: return -127;
          3: return 0;
          default: return $urandom_range(0, 255) - 128;
        endcase
      end
      default: return $urandom_range(0, 255) - 128;
    endcase
  endfunction

  // Each lane draws its own values (MODE_CONST: const_x1 on every lane).
  initial begin : stream_driver
    int spacing;
    int index;
    int value0;
    int value_p;
    string line;
    logic [8*NumPairs-1:0] lanes;
    forever begin
      spacing = $urandom_range(SpacingMin, SpacingMax);
      repeat (spacing - 1) @(posedge clk);
      while (!rst_n) @(posedge clk);
      index  = x0_hist.size();
      value0 = draw_sample(const_x0);
      x0_hist.push_back(value0);
      line = $sformatf("S %0d %0d", index, value0);
      for (int lane = 0; lane < NumPairs; lane++) begin
        value_p = draw_sample(lane_consts ? const_lane[lane] : const_x1);
        xp_hist[lane].push_back(value_p);
        lanes[8*lane+:8] = 8'(value_p);
        line = {line, $sformatf(" %0d", value_p)};
      end
      $fdisplay(stim_fd, "%s", line);
      s_valid <= 1'b1;
      s_x0 <= 8'(value0);
      s_x1 <= lanes;
      s_trig <= trig_at.exists(index);
      @(posedge clk);
      s_valid <= 1'b0;
      s_x0 <= 8'($urandom);
      s_x1 <= (8 * NumPairs)'($urandom);
      s_trig <= 1'($urandom);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Monitor. At each edge it first takes a stop, then judges the outputs (responses to earlier
  // edges), then takes the stream inputs corr samples on this edge.
  function automatic void stop_window(string why);
    if (cur_win != null) begin
      cur_win.status = WIN_STOPPED;
      $fdisplay(obs_fd, "W %0d %0d %0d stopped", cur_win.id, cur_win.trig_index, cur_win.length);
      $display("INFO window %0d (T=%0d W=%0d) stopped by %s after %0d sweeps", cur_win.id,
               cur_win.trig_index, cur_win.length, why, sweeps_issued);
      cur_win = null;
    end
    // Sweeps already under way may drain; none may start later than their strobe allows.
    foreach (sweep_q[i]) sweep_q[i].optional = 1'b1;
    if (sweep_active) sweep_draining = 1'b1;
    if (pk_active) pk_draining = 1'b1;
    pk_allowed = 1'b0;
    pk_complete = 1'b0;
    final_done_cycle = -1;
    busy_settle = FlagSettle;
  endfunction

  function automatic void break_window(string why);
    fail($sformatf(
         "window %0d (T=%0d W=%0d): %s", cur_win.id, cur_win.trig_index, cur_win.length, why));
    cur_win.status = WIN_BROKEN;
    $fdisplay(obs_fd, "W %0d %0d %0d broken", cur_win.id, cur_win.trig_index, cur_win.length);
    cur_win = null;
    pk_allowed = 1'b0;
    pk_active = 1'b0;
    pk_complete = 1'b0;
    final_done_cycle = -1;
    busy_settle = FlagSettle;
  endfunction

  function automatic void finish_window();
    int mismatches = 0;
    compute_expected(cur_win);
    for (int kk = 0; kk < NumLags; kk++) begin
      longint got[NumPairs];
      foreach (got[lane]) got[lane] = cur_win.pk_value[lane][kk];
      $fdisplay(obs_fd, "P %0d %0d%s", cur_win.id, kk, lane_text(got));
      for (int lane = 0; lane < NumPairs; lane++)
      if (cur_win.pk_value[lane][kk] != cur_win.expected[lane][kk]) begin
        mismatches++;
        fail($sformatf(
             "window %0d (T=%0d W=%0d) lane %0d peak stream kk=%0d (k=%0d): expected %0d, got %0d",
             cur_win.id,
             cur_win.trig_index,
             cur_win.length,
             lane,
             kk,
             kk - MaxLag,
             cur_win.expected[lane][kk],
             cur_win.pk_value[lane][kk]
             ));
      end
    end
    $fdisplay(obs_fd, "W %0d %0d %0d done", cur_win.id, cur_win.trig_index, cur_win.length);
    $display("INFO window %0d (T=%0d W=%0d) done, %0d of %0d stream values match", cur_win.id,
             cur_win.trig_index, cur_win.length, NumLags * NumPairs - mismatches,
             NumLags * NumPairs);
    windows_checked++;
    cur_win.status = WIN_DONE;
    cur_win = null;
    pk_allowed = 1'b0;
    pk_complete = 1'b0;
    final_done_cycle = -1;
    busy_settle = FlagSettle;
  endfunction

  function automatic void check_in_reset();
    // One reset edge has passed: every control output must be at its reset value.
    if (busy !== 1'b0) fail("busy not 0 in reset");
    if (primed !== 1'b0) fail("primed not 0 in reset");
    if (win_done !== 1'b0) fail("win_done not 0 in reset");
    if (m_pk_valid !== 1'b0) fail("m_pk_valid not 0 in reset");
    if (acc_wr_valid !== 1'b0) fail("acc_wr_valid not 0 in reset");
    if (rd_valid !== 1'b0) fail("rd_valid not 0 in reset");
  endfunction

  function automatic void on_reset_event(string why);
    stop_window(why);
    prime_count = 0;
    primed_settle = FlagSettle;
    reset_sample_index = strobe_count;
    $fdisplay(stim_fd, "R %0d", strobe_count);
  endfunction

  function automatic void monitor_write_backs();
    sweep_expect_t entry;
    int latency;
    // Expected sweeps that never started
    while (sweep_q.size() > 0 && !sweep_active &&
           (cycle - sweep_q[0].strobe_cycle) > longint'(SweepStartMax)) begin
      entry = sweep_q.pop_front();
      if (!entry.optional) begin
        sweep_faults++;
        fail($sformatf(
             "no sweep within %0d clocks of the sample strobe at cycle %0d",
             SweepStartMax,
             entry.strobe_cycle
             ));
        if (entry.final_sweep && cur_win != null) break_window("final sweep missing");
      end
    end
    if (acc_wr_valid) begin
      if (sweep_active) begin
        if (int'(acc_wr_index) != sweep_pos) begin
          sweep_faults++;
          fail($sformatf("write-back index %0d where %0d was due", acc_wr_index, sweep_pos));
          sweep_active = 1'b0;
        end else begin
          sweep_pos++;
          if (sweep_pos == NumLags) begin
            sweep_active = 1'b0;
            sweeps_complete++;
            if (sweep_final && !sweep_draining && cur_win != null) final_done_cycle = cycle;
          end
        end
      end else if (acc_wr_index == 9'd0 && sweep_q.size() > 0) begin
        entry   = sweep_q.pop_front();
        latency = int'(cycle - entry.strobe_cycle);
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        sweep_active = 1'b1;
        sweep_final = entry.final_sweep;
        sweep_draining = entry.optional;
        sweep_pos = 1;
      end else begin
        sweep_faults++;
        fail($sformatf(
             "write-back of kk=%0d with no sweep due (sweep already done or not started)",
             acc_wr_index
             ));
      end
    end else if (sweep_active) begin
      if (!sweep_draining) begin
        sweep_faults++;
        fail($sformatf("write-backs not on consecutive clocks: kk=%0d missing", sweep_pos));
      end
      sweep_active = 1'b0;
    end
  endfunction

  function automatic void monitor_peak_stream();
    if (m_pk_valid) begin
      if (m_pk_first !== (m_pk_index == 9'd0))
        fail($sformatf("m_pk_first=%0b with kk=%0d", m_pk_first, m_pk_index));
      if (m_pk_last !== (m_pk_index == 9'(NumLags - 1)))
        fail($sformatf("m_pk_last=%0b with kk=%0d", m_pk_last, m_pk_index));
      if (pk_active) begin
        if (int'(m_pk_index) != pk_pos) begin
          fail($sformatf("m_pk_index %0d where %0d was due", m_pk_index, pk_pos));
          pk_active = 1'b0;
        end else begin
          if (!pk_draining && cur_win != null)
            for (int lane = 0; lane < NumPairs; lane++)
            cur_win.pk_value[lane][pk_pos] = lane_value(m_pk_value, lane);
          pk_pos++;
          if (pk_pos == NumLags) begin
            pk_active = 1'b0;
            if (!pk_draining) pk_complete = 1'b1;
            else $display("INFO final-sweep stream of a stopped window ran to kk=%0d", NumLags - 1);
          end
        end
      end else if (pk_allowed && !pk_complete && m_pk_index == 9'd0 && cur_win != null) begin
        pk_active   = 1'b1;
        pk_draining = 1'b0;
        for (int lane = 0; lane < NumPairs; lane++)
        cur_win.pk_value[lane][0] = lane_value(m_pk_value, lane);
        pk_pos = 1;
      end else begin
        fail($sformatf("m_pk_valid with kk=%0d outside a final sweep", m_pk_index));
      end
    end else if (pk_active) begin
      if (!pk_draining)
        fail($sformatf("final-sweep stream not one lag a clock: kk=%0d missing", pk_pos));
      else $display("INFO final-sweep stream of a stopped window cut after kk=%0d", pk_pos - 1);
      pk_active = 1'b0;
    end
  endfunction

  function automatic void monitor_win_done();
    if (win_done) begin
      if (cur_win == null || final_done_cycle < 0) begin
        fail("win_done with no finished window");
      end else begin
        if (!pk_complete) fail("win_done before the final-sweep stream completed");
        if (int'(cycle - final_done_cycle) > win_done_delay_max)
          win_done_delay_max = int'(cycle - final_done_cycle);
        finish_window();
      end
    end else if (final_done_cycle >= 0 && cur_win != null &&
                 (cycle - final_done_cycle) > longint'(WinDoneMax)) begin
      break_window($sformatf("no win_done within %0d clocks of the last write-back", WinDoneMax));
    end
  endfunction

  function automatic void monitor_flags();
    if (busy_settle > 0) busy_settle--;
    else if (busy !== (cur_win != null))
      fail($sformatf("busy=%0b while the bench's window state is %0b", busy, cur_win != null));
    if (primed_settle > 0) primed_settle--;
    else if (prime_count < PrimeSamples && primed !== 1'b0)
      fail($sformatf("primed high after only %0d samples since reset", prime_count));
    else if (prime_count > PrimeSamples && primed !== 1'b1)
      fail($sformatf("primed low after %0d samples since reset", prime_count));
    // Between the 292nd strobe and the 293rd it may rise; at the 293rd it must be high.
    else if (prime_count == PrimeSamples && s_valid && primed !== 1'b1)
      fail("primed low at the strobe of the 293rd sample since reset");
  endfunction

  function automatic void monitor_readback();
    int delay;
    if (rd_valid) begin
      if (!rd_outstanding) begin
        fail("rd_valid with no request outstanding");
      end else begin
        delay = int'(cycle - rd_req_cycle);
        if (delay < 1 || delay > ReadWaitMax)
          fail($sformatf("rd_valid %0d clocks after rd_req (1 to %0d allowed)", delay, ReadWaitMax
               ));
        if (delay < rd_delay_min) rd_delay_min = delay;
        if (delay > rd_delay_max) rd_delay_max = delay;
        foreach (rd_last_data[lane]) rd_last_data[lane] = lane_value(rd_data, lane);
        rd_outstanding = 1'b0;
        rd_count++;
      end
    end else if (rd_outstanding && (cycle - rd_req_cycle) > longint'(ReadWaitMax)) begin
      fail($sformatf("no rd_valid within %0d clocks of rd_req", ReadWaitMax));
      rd_outstanding = 1'b0;
    end
    if (rd_req) begin
      if (rd_outstanding) fail("bench issued rd_req with one outstanding");
      if (cur_win != null) fail("bench issued rd_req while a window runs");
      rd_outstanding = 1'b1;
      rd_req_cycle   = cycle;
    end
  endfunction

  function automatic void monitor_stream_input();
    int index;
    if (!s_valid) return;
    index = strobe_count;
    if (index >= x0_hist.size() || int'($signed(s_x0)) != x0_hist[index])
      fail($sformatf("bench stream out of step at sample %0d", index));
    for (int lane = 0; lane < NumPairs; lane++)
    if (index < x0_hist.size() && int'($signed(s_x1[8*lane+:8])) != xp_hist[lane][index])
      fail($sformatf("bench stream out of step at sample %0d, lane %0d", index, lane));
    if (cur_win != null && sweeps_issued >= cur_win.length)
      break_window("still running at the next sample");
    if (s_trig) begin
      if (cur_win == null) begin
        if (prime_count < PrimeSamples) fail("bench triggered before the history is primed");
        cur_win = new(windows.size(), index, int'(cfg_window));
        windows.push_back(cur_win);
        sweeps_issued = 0;
        pk_allowed = 1'b0;
        pk_complete = 1'b0;
        busy_settle = FlagSettle;
      end else begin
        ignored_triggers++;
      end
    end
    if (cur_win != null && sweeps_issued < cur_win.length) begin
      sweep_q.push_back('{strobe_cycle: cycle, final_sweep: (sweeps_issued == cur_win.length - 1),
                        optional: 1'b0});
      sweeps_issued++;
      if (sweeps_issued == cur_win.length) pk_allowed = 1'b1;
    end
    if (prime_count <= PrimeSamples) prime_count++;
    strobe_count++;
  endfunction

  always @(posedge clk) begin : monitor
    cycle++;
    if (!rst_n) begin
      if (reset_seen_prev) check_in_reset();
      else on_reset_event("hard reset");
      reset_seen_prev = 1'b1;
      sweep_q.delete();
      sweep_active = 1'b0;
      pk_active = 1'b0;
      rd_outstanding = 1'b0;
    end else begin
      reset_seen_prev = 1'b0;
      // A stop may already mask the outputs on its own clock, so it is taken first.
      if (abort) stop_window("abort");
      if (soft_reset) on_reset_event("soft reset");
      monitor_write_backs();
      monitor_peak_stream();
      monitor_win_done();
      monitor_flags();
      monitor_readback();
      monitor_stream_input();
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sequence helpers
  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Returns once the monitor has taken the strobe of sample index.
  task automatic wait_sample(int index);
    while (strobe_count <= index) @(posedge clk);
  endtask

  function automatic int next_index();
    return x0_hist.size();
  endfunction

  // Tag sample trig_index as a trigger with window length length; returns the window it
  // started, or null (a failure) when corr's input saw no start.
  task automatic start_window(int length, int trig_index, output Window win);
    int windows_before = windows.size();
    if (trig_index < next_index()) begin
      fail($sformatf("bench: trigger index %0d already sent", trig_index));
      win = null;
      return;
    end
    cfg_window <= 11'(length);
    trig_at[trig_index] = 1'b1;
    wait_sample(trig_index);
    if (windows.size() == windows_before) begin
      fail($sformatf("bench: no window started at sample %0d", trig_index));
      win = null;
    end else begin
      win = windows[$];
    end
  endtask

  task automatic wait_window_end(Window win);
    while (win.status == WIN_RUNNING) @(posedge clk);
  endtask

  // Read all 293 lags over the readback port, in index order or shuffled, and compare.
  task automatic readback(Window win, bit shuffled);
    int order[$];
    int mismatches = 0;
    int count_before;
    int wait_edges;
    int lag_index;
    int idle;
    if (win == null || win.status != WIN_DONE) return;
    // Between windows WINDOW may hold anything legal; corr must keep the values of its window.
    cfg_window <= 11'($urandom_range(1, WindowMax));
    for (int i = 0; i < NumLags; i++) order.push_back(i);
    if (shuffled) order.shuffle();
    for (int i = 0; i < NumLags; i++) begin
      lag_index = order[i];
      count_before = rd_count;
      rd_req   <= 1'b1;
      rd_index <= 9'(lag_index);
      @(posedge clk);
      rd_req   <= 1'b0;
      rd_index <= 9'($urandom);
      wait_edges = 0;
      while (rd_count == count_before && wait_edges <= ReadWaitMax + 1) begin
        @(posedge clk);
        wait_edges++;
      end
      if (rd_count == count_before) begin
        fail($sformatf("window %0d readback of kk=%0d: no rd_valid", win.id, lag_index));
        mismatches++;
      end else begin
        $fdisplay(obs_fd, "B %0d %0d%s", win.id, lag_index, lane_text(rd_last_data));
        for (int lane = 0; lane < NumPairs; lane++)
        if (rd_last_data[lane] != win.expected[lane][lag_index]) begin
          mismatches++;
          fail($sformatf(
               "window %0d (T=%0d W=%0d) lane %0d readback kk=%0d (k=%0d): expected %0d, got %0d",
               win.id,
               win.trig_index,
               win.length,
               lane,
               lag_index,
               lag_index - MaxLag,
               win.expected[lane][lag_index],
               rd_last_data[lane]
               ));
        end
      end
      idle = $urandom_range(0, 2);
      if (idle > 0) wait_clocks(idle);
    end
    $fdisplay(obs_fd, "RB %0d", win.id);
    readbacks_checked++;
    $display("INFO window %0d readback (%s): %0d of %0d values match", win.id,
             shuffled ? "shuffled" : "in order", NumLags * NumPairs - mismatches,
             NumLags * NumPairs);
  endtask

  // One-clock pulse on abort or soft_reset, offset clocks after the strobe of sample index.
  task automatic pulse_after_sample(string which, int index, int offset);
    wait_sample(index);
    wait_clocks(offset);
    if (which == "abort") abort <= 1'b1;
    else soft_reset <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    soft_reset <= 1'b0;
  endtask

  task automatic hard_reset_after_sample(int index, int offset, int length);
    wait_sample(index);
    wait_clocks(offset);
    rst_n <= 1'b0;
    wait_clocks(length);
    rst_n <= 1'b1;
  endtask

  task automatic expect_status(Window win, win_status_e status, string what);
    if (win == null) return;
    if (win.status != status)
      fail($sformatf(
           "%s: window %0d ended in state %0d, %0d expected", what, win.id, win.status, status));
  endtask

  // The model against the figure the specification states for this stimulus, on every lane.
  task automatic expect_all_values(Window win, longint value, string what);
    for (int lane = 0; lane < NumPairs; lane++) expect_lane_values(win, lane, value, what);
  endtask

  task automatic expect_lane_values(Window win, int lane, longint value, string what);
    if (win == null || win.status != WIN_DONE) return;
    foreach (win.expected[, kk]) begin
      if (win.expected[lane][kk] != value) begin
        fail($sformatf(
             "%s: model gives %0d at lane %0d kk=%0d, the specification %0d",
             what,
             win.expected[lane][kk],
             lane,
             kk,
             value
             ));
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Cases
  task automatic case_random();
    int lengths[$];
    int gap;
    bit back_to_back;
    Window win;
    int trig_index;
    lengths = '{
        1,
        2,
        3,
        $urandom_range(4, 40),
        $urandom_range(41, 300),
        $urandom_range(1000, 1023),
        $urandom_range(1, 16),
        $urandom_range(100, 600),
        WindowMax,
        $urandom_range(5, 60)
    };
    // Random trigger time after priming
    foreach (lengths[i]) $display("INFO planned window %0d: W=%0d", i, lengths[i]);
    trig_index = PrimeSamples + $urandom_range(0, 40);
    foreach (lengths[i]) begin
      value_mode   = ($urandom_range(0, 3) == 0) ? MODE_EXTREME : MODE_RANDOM;
      // Windows 2 and 6 are followed by a window triggered on the very next sample, so their
      // values are checked on the stream only.
      back_to_back = (i == 2 || i == 6);
      start_window(lengths[i], trig_index, win);
      if (win == null) return;
      wait_window_end(win);
      expect_status(win, WIN_DONE, "random window");
      if (back_to_back) begin
        trig_index = next_index();
      end else begin
        gap = $urandom_range(0, 3);
        wait_sample(next_index() + gap - 1);
        readback(win, (i % 2) == 0);
        gap = $urandom_range(0, 4);
        trig_index = next_index() + 1 + gap;
      end
    end
  endtask

  task automatic case_corners();
    Window win;
    Window win_b;
    int index;
    // A window on the first primed sample after the initial reset, W = 1.
    value_mode = MODE_RANDOM;
    start_window(1, reset_sample_index + PrimeSamples, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "first primed sample, W=1");
    readback(win, 1'b1);

    // W = 1 again, elsewhere, extreme values, read in order.
    value_mode = MODE_EXTREME;
    start_window(1, next_index() + 3, win);
    wait_window_end(win);
    readback(win, 1'b0);

    // Triggers while busy are ignored (one mid-window, one on the last sample); one on the
    // sample after win_done starts the next window.
    value_mode = MODE_RANDOM;
    index = next_index() + 2;
    trig_at[index+3] = 1'b1;
    trig_at[index+7] = 1'b1;
    start_window(8, index, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "window with triggers while busy");
    if (ignored_triggers != 2)
      fail($sformatf("%0d ignored triggers seen, 2 sent while busy", ignored_triggers));
    start_window(8, next_index(), win_b);
    if (win_b != null && win_b.trig_index != index + 8)
      fail("back-to-back window did not start on the sample after the window");
    wait_window_end(win_b);
    readback(win_b, 1'b1);

    // Abort in mid-sweep, then a window that must be right.
    start_window(40, next_index() + 1, win);
    pulse_after_sample("abort", win.trig_index + 10, 150);
    wait_window_end(win);
    expect_status(win, WIN_STOPPED, "abort in mid-sweep");
    start_window(17, next_index() + 2, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "window after abort");
    readback(win, 1'b1);

    // Abort between sweeps, a new window on the next sample.
    start_window(40, next_index() + 1, win);
    pulse_after_sample("abort", win.trig_index + 20, 360);
    wait_window_end(win);
    expect_status(win, WIN_STOPPED, "abort between sweeps");
    start_window(5, next_index(), win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "window after abort between sweeps");
    readback(win, 1'b0);

    // Abort two clocks after a strobe, with that sample's sweep still in the pipeline.
    start_window(40, next_index() + 1, win);
    pulse_after_sample("abort", win.trig_index + 7, 2);
    wait_window_end(win);
    expect_status(win, WIN_STOPPED, "abort with a sweep in the pipeline");
    start_window(9, next_index() + 1, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "window after abort with a sweep in the pipeline");
    readback(win, 1'b1);

    // Abort in the middle of the final sweep: no win_done.
    start_window(6, next_index() + 1, win);
    pulse_after_sample("abort", win.trig_index + 5, 100);
    wait_window_end(win);
    expect_status(win, WIN_STOPPED, "abort in the final sweep");
    start_window(4, next_index() + 1, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "window after abort in the final sweep");
    readback(win, 1'b0);

    // Abort with no window running changes nothing.
    pulse_after_sample("abort", next_index(), 200);
    start_window(3, next_index() + 1, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "window after idle abort");
    readback(win, 1'b1);

    // W = 1024, both channels -128 throughout: R = +2^24 at every lag.
    value_mode = MODE_CONST;
    const_x0   = -128;
    const_x1   = -128;
    start_window(WindowMax, next_index() + PrimeSamples, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "W=1024, all -128");
    expect_all_values(win, longint'(1) << 24, "W=1024, all -128");
    readback(win, 1'b1);

    // W = 1024, +127 against -128: the most negative R, -127 * 128 * 1024.
    const_x0 = 127;
    const_x1 = -128;
    start_window(WindowMax, next_index() + PrimeSamples, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "W=1024, +127 against -128");
    expect_all_values(win, -longint'(127) * 128 * WindowMax, "W=1024, +127 against -128");
    readback(win, 1'b0);

    // And the other way round on a shorter window.
    const_x0 = -128;
    const_x1 = 127;
    start_window(64, next_index() + PrimeSamples, win);
    wait_window_end(win);
    expect_all_values(win, -longint'(127) * 128 * 64, "W=64, -128 against +127");
    readback(win, 1'b1);

    // Soft reset in mid-window: the window stops, primed drops and returns after 292 samples;
    // a window on the first primed sample after it must be right.
    value_mode = MODE_RANDOM;
    start_window(30, next_index() + 1, win);
    pulse_after_sample("soft_reset", win.trig_index + 5, 150);
    wait_window_end(win);
    expect_status(win, WIN_STOPPED, "soft reset in mid-window");
    start_window(10, reset_sample_index + PrimeSamples, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "first primed sample after soft reset");
    readback(win, 1'b1);

    // Hard reset in mid-window, then the first primed sample after it.
    start_window(30, next_index() + 1, win);
    hard_reset_after_sample(win.trig_index + 5, 120, 3);
    wait_window_end(win);
    expect_status(win, WIN_STOPPED, "hard reset in mid-window");
    value_mode = MODE_EXTREME;
    start_window(2, reset_sample_index + PrimeSamples, win);
    wait_window_end(win);
    expect_status(win, WIN_DONE, "first primed sample after hard reset");
    readback(win, 1'b0);

    // More than one lane: W = 1024, x0 = -128 against -128, +127 and 0 on the lanes in turn,
    // so the lanes hold +2^24, -127 * 128 * 1024 and 0 at once.
    if (NumPairs > 1) begin
      longint lane_r[3];
      lane_r = '{longint'(1) << 24, -longint'(127) * 128 * WindowMax, 0};
      value_mode = MODE_CONST;
      lane_consts = 1'b1;
      const_x0 = -128;
      foreach (const_lane[lane])
      const_lane[lane] = (lane % 3 == 0) ? -128 : (lane % 3 == 1) ? 127 : 0;
      start_window(WindowMax, next_index() + PrimeSamples, win);
      wait_window_end(win);
      expect_status(win, WIN_DONE, "W=1024, lanes -128, +127, 0");
      foreach (const_lane[lane])
      expect_lane_values(win, lane, lane_r[lane%3], "W=1024, lanes -128, +127, 0");
      readback(win, 1'b1);
      lane_consts = 1'b0;
      value_mode  = MODE_RANDOM;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  initial begin : watchdog
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 8_000_000;
    repeat (watchdog_cycles) @(posedge clk);
    $display("FAIL watchdog: %0d clocks without the end of case %s", watchdog_cycles, case_name);
    $fclose(stim_fd);
    $fclose(obs_fd);
    $finish;
  end

  initial begin : main
    int windows_expected;
    string latency_text;
    string sweep_text;
    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    stim_fd = $fopen("corr_stim.txt", "w");
    obs_fd  = $fopen("corr_obs.txt", "w");
    if (stim_fd == 0 || obs_fd == 0) begin
      $display("FAIL cannot open the stimulus or observation file");
      $finish;
    end
    rst_n = 1'b0;
    wait_clocks(10);
    rst_n <= 1'b1;
    case (case_name)
      "random":  case_random();
      "corners": case_corners();
      default:   fail($sformatf("unknown case %s", case_name));
    endcase
    wait_clocks(SpacingMax);
    $fdisplay(obs_fd, "END %0d", windows.size());
    $fclose(stim_fd);
    $fclose(obs_fd);

    // Every planned window must have been seen and checked: 10 random; 14 corner windows run
    // to the end (15 with more than one lane) and 6 are stopped.
    windows_expected = (case_name == "random") ? 10 : (NumPairs > 1) ? 15 : 14;
    if (windows_checked != windows_expected)
      fail($sformatf("%0d windows checked, %0d planned", windows_checked, windows_expected));
    if (sweeps_complete == 0 || latency_max < 0) fail("no sweep observed");
    $display("INFO %0d samples, %0d windows checked, %0d read back, %0d triggers ignored",
             strobe_count, windows_checked, readbacks_checked, ignored_triggers);
    $display(
        "INFO readback latency %0d..%0d clocks; win_done at most %0d clocks after last write-back",
        rd_delay_min, rd_delay_max, win_done_delay_max);
    if (latency_max >= LatencyTarget)
      fail($sformatf("sweep latency %0d clocks, target under %0d", latency_max, LatencyTarget));
    latency_text = (latency_min == latency_max) ? $sformatf("%0d", latency_max) :
        $sformatf("%0d..%0d", latency_min, latency_max);
    sweep_text = (sweep_faults == 0) ? $sformatf("on every one of %0d sweeps", sweeps_complete) :
        $sformatf("on %0d sweeps, %0d sweeps broken", sweeps_complete, sweep_faults);
    $display(
        "MEASURE corr sweep latency: %s clocks (target < %0d), %0d consecutive updates %s (%s)",
        latency_text, LatencyTarget, NumLags, sweep_text, case_name);
    if (error_count == 0)
      $display(
          "PASS corr %s: %0d windows, %0d sweeps, all values match the model",
          case_name,
          windows_checked,
          sweeps_complete
      );
    else $display("FAIL corr %s: %0d failures", case_name, error_count);
    $finish;
  end

endmodule
