// Host command gap limit: CMD_CFG.GAP written while a frame waits between bytes, below, at and
// above the count the frame has reached, clock by clock; random frames, pauses and writes
// against a parser model of the command section. Included inside tb_uart_stream.

localparam int GAP_LOWER = 0;  // 3 bit periods, far below the count reached
localparam int GAP_EQUAL = 1;  // the count's bit period, reached on the write's first tick
localparam int GAP_EQUAL_MID = 2;  // the count's bit period, the count 8 ticks past it
localparam int GAP_ABOVE = 3;  // one bit period above the count: drops when it gets there
localparam int GAP_WRAP = 4;  // no limit for 2^20 + 16 ticks, then 3 bit periods
localparam int GAP_MAX = 5;  // 0xFFFF from before SOF: drops at 0xFFFF0 ticks

// At DIV 256 every clock ticks. A start bit put on the pin in clock k is sampled at edge
// k + 1 and seen by the receiver in clock k + 2 (its index 0); the first stop bit completes
// at index 153, on clock k + 155, and the parser takes the byte on k + 156, where the count
// restarts at 0: the tick of clock k + 156 + n makes the count n.
localparam int GAP_TAKE_CLOCKS = 156;
localparam int GAP_CHAR_CLOCKS = 160;
localparam logic [31:0] GAP_CMD_IRQS = (32'h1 << `US_IRQ_CMD_BAD) | (32'h1 << `US_IRQ_CMD_OK);

task automatic gap_wait_to(input longint target);
  if (target > edge_n) #((target - edge_n) * CLOCK_NS);
endtask

task automatic gap_setup();
  hard_reset();
  next_seq = 8'h00;
  set_divisor(256);
  reg_write(`US_REG_LINE_CFG, 32'h0);
  set_ctrl_modes(32'h0000_0100);
  reg_write(`US_REG_IRQ_ENABLE, GAP_CMD_IRQS);
  reg_write(`US_REG_CMD_CFG, 32'h0);
  clocks(8);
endtask

// Back-to-back reads around the tick T that drops the frame: CMD_COUNT.BAD shows the drop
// from T + 2, IRQ_STATUS.CMD_BAD from T + 3. A read returns the value of its setup clock.
// The four plans read the two registers on both sides of their change.
task automatic gap_sample(input longint drop_clock, input int plan, input string what);
  int start_offset;
  bit [2:0] irq_read;  // read i is of IRQ_STATUS when bit i is set, else of CMD_COUNT
  case (plan % 4)
    0: begin
      start_offset = 0;
      irq_read = 3'b100;
    end
    1: begin
      start_offset = 1;
      irq_read = 3'b010;
    end
    2: begin
      start_offset = 0;
      irq_read = 3'b011;
    end
    default: begin
      start_offset = 1;
      irq_read = 3'b101;
    end
  endcase
  if (edge_n > drop_clock + start_offset) begin
    fail($sformatf(
         "%s: bench late for its reads (clock %0d, drop tick %0d)", what, edge_n, drop_clock));
    return;
  end
  gap_wait_to(drop_clock + start_offset);
  for (int i = 0; i < 3; i++) begin
    longint setup_clock;
    logic [31:0] data;
    logic [31:0] expected;
    bit error;
    setup_clock = edge_n;
    check(setup_clock == drop_clock + start_offset + 2 * i, $sformatf(
          "%s: bench read %0d set up on clock %0d, not back to back", what, i, setup_clock));
    if (irq_read[i]) begin
      reg_read(`US_REG_IRQ_STATUS, data, error);
      expected = (setup_clock >= drop_clock + 3) ? (32'h1 << `US_IRQ_CMD_BAD) : 32'h0;
      check(!error && (data & GAP_CMD_IRQS) == expected, $sformatf(
            "%s: IRQ_STATUS %08h on clock T + %0d, expected CMD_BAD %0d CMD_OK 0",
            what,
            data,
            setup_clock - drop_clock,
            expected != 0
            ));
    end else begin
      reg_read(`US_REG_CMD_COUNT, data, error);
      expected = (setup_clock >= drop_clock + 2) ? 32'h0000_0001 : 32'h0;
      check(!error && data == expected, $sformatf(
            "%s: CMD_COUNT %08h on clock T + %0d, expected %08h",
            what,
            data,
            setup_clock - drop_clock,
            expected
            ));
    end
  end
endtask

// One frame cut after frame_bytes bytes (SOF, OPCODE, ARG), a limit written while it waits,
// the drop checked clock by clock, then a whole PING answered.
task automatic gap_lower_run(input int mode, input int frame_bytes, input int plan,
                             input logic [7:0] token);
  logic [7:0] frame[3];
  logic [7:0] expected[$];
  logic [7:0] raw[$];
  packet_t packet;
  longint last_start;
  longint take_clock;
  longint write_setup;
  longint drop_clock;
  int gap;
  int gap_after;
  string mode_names[6] = '{"lower", "equal", "equal+8", "above", "wrap", "0xFFFF"};
  string what;
  what  = $sformatf("GAP %s after %0d byte(s), plan %0d", mode_names[mode], frame_bytes, plan);
  frame = '{8'h3C, `US_OP_PING, token};
  gap_setup();
  if (mode == GAP_MAX) reg_write(`US_REG_CMD_CFG, 32'h0000_FFFF);
  clocks(2);
  last_start = edge_n;
  for (int i = 0; i < frame_bytes; i++) begin
    last_start = edge_n;
    u_host.send_char(frame[i]);
  end
  check(edge_n == last_start + GAP_CHAR_CLOCKS, $sformatf(
        "%s: bench character took %0d clocks", what, edge_n - last_start));
  take_clock = last_start + GAP_TAKE_CLOCKS;
  check(irq === 1'b0, $sformatf("%s: irq high before the limit is written", what));
  irq_rise_edge = -1;
  write_setup   = -1;
  case (mode)
    GAP_LOWER: begin
      // 20 bit periods after the stop bit: the count is at 326 ticks, the limit 48
      gap = 3;
      write_setup = edge_n + 320;
    end
    GAP_EQUAL: begin
      gap = 20;
      write_setup = take_clock + 16 * gap - 2;
    end
    GAP_EQUAL_MID: begin
      gap = 20;
      write_setup = take_clock + 16 * gap + 8 - 2;
    end
    GAP_ABOVE: begin
      write_setup = edge_n + 320;
      gap = int'(write_setup + 2 - take_clock) / 16 + 1;
    end
    GAP_WRAP: begin
      gap = 3;
      write_setup = take_clock + (64'd1 << 20) + 16 - 2;
    end
    default: gap = 16'hFFFF;
  endcase
  if (mode == GAP_MAX) begin
    drop_clock = take_clock + 16 * longint'(gap);
    gap_wait_to(drop_clock - 1000);
    reg_check(`US_REG_CMD_COUNT, 32'h0, 32'hFFFF_FFFF, {what, ": before the limit"});
  end else begin
    // the write completes on clock write_setup + 1; its first tick is the next clock
    gap_wait_to(write_setup);
    reg_write(`US_REG_CMD_CFG, 32'(gap));
    check(edge_n == write_setup + 2 && cpu_done_edge == write_setup + 2, $sformatf(
          "%s: bench write off its clocks (%0d, %0d)", what, edge_n, cpu_done_edge));
    drop_clock = take_clock + 16 * longint'(gap);
    if (drop_clock < write_setup + 2) drop_clock = write_setup + 2;
    if (drop_clock > edge_n + 2)
      reg_check(`US_REG_CMD_COUNT, 32'h0, 32'hFFFF_FFFF, {what, ": before the limit"});
  end
  gap_sample(drop_clock, plan, what);
  gap_wait_to(drop_clock + 32);
  reg_check(`US_REG_CMD_COUNT, 32'h0000_0001, 32'hFFFF_FFFF, {what, ": dropped once"});
  reg_check(`US_REG_IRQ_STATUS, (32'h1 << `US_IRQ_CMD_BAD) | (32'h1 << `US_IRQ_TX_LOW),
            32'h0000_07FF, what);
  check(irq === 1'b1, $sformatf("%s: irq low after CMD_BAD", what));
  if (irq_rise_edge < 0) fail($sformatf("%s: irq did not rise", what));
  else
    check(irq_rise_edge == drop_clock + 5, $sformatf(
          "%s: irq rose %0d clocks after T, expected T + 4", what, irq_rise_edge - 1 - drop_clock));
  // The parser waits for SOF: neither a long idle line nor a lower limit drops more.
  gap_after = (gap == 3) ? 4 : 3;
  reg_write(`US_REG_CMD_CFG, 32'(gap_after));
  clocks(16 * ((gap < 100) ? gap : 100) + 64);
  reg_check(`US_REG_CMD_COUNT, 32'h0000_0001, 32'hFFFF_FFFF, {what, ": no second drop"});
  // a whole PING without pauses
  u_host.send_command(`US_OP_PING, token);
  clocks(64);
  reg_check(`US_REG_CMD_COUNT, 32'h0001_0001, 32'hFFFF_FFFF, {what, ": PING after the drop"});
  expected_pong(expected, next_seq, token);
  host_packet(packet, raw, 100.0 * char_ns);
  check(packet.ok, $sformatf("%s: no PONG", what));
  compare_packet(raw, expected, {what, ": PONG"});
  next_seq++;
  wait_idle(20000, what);
  reg_check(`US_REG_IRQ_STATUS, GAP_CMD_IRQS | (32'h1 << `US_IRQ_PKT_DONE),
            GAP_CMD_IRQS | (32'h1 << `US_IRQ_PKT_DONE), {what, ": after the PING"});
endtask

task automatic case_gap_lower();
  int run;
  run = 0;
  for (int mode = GAP_LOWER; mode <= GAP_ABOVE; mode++) begin
    for (int frame_bytes = 1; frame_bytes <= 3; frame_bytes++) begin
      gap_lower_run(mode, frame_bytes, run, 8'(8'h51 + run));
      run++;
    end
  end
  for (int mode = GAP_WRAP; mode <= GAP_MAX; mode++) begin
    gap_lower_run(mode, 1 + run % 3, run, 8'(8'h51 + run));
    run++;
  end
endtask

// ---- random frames, pauses and limit writes -------------------------------------------
// Parser model at bit-period resolution: a byte is taken 9.625 bit periods after its start
// bit begins (index 153 and one tick), the count restarts there and runs until the next
// start bit. Every count the model compares with a limit stays GAP_MARGIN bit periods
// clear of it, so the outcome does not depend on where inside a bit period it falls.
localparam real GAP_MARGIN = 2.0;
localparam real GAP_PLAN_MARGIN = 2.5;  // the plan's: APB writes take a few clocks
localparam real GAP_TAKE_BITS = 9.625;

bit gm_open = 1'b0;  // a frame is open: SOF taken, CHECK not yet
int gm_taken = 0;
logic [7:0] gm_frame[4];
realtime gm_take_time = 0.0;
int gm_gap = 0;
logic [15:0] gm_good = 16'h0;
logic [15:0] gm_bad = 16'h0;
int gm_command = -1;  // opcode of the frame completed well formed, or -1
logic [7:0] gm_token = 8'h00;
real gm_bit_ns = 320.0;
int gm_drops = 0;
int gm_write_drops = 0;

function automatic real gap_count(input realtime at);
  return (at - gm_take_time) / gm_bit_ns;
endfunction

// The limit in effect reached by `at`: the open frame is dropped.
function automatic bit gap_limit_reached(input realtime at, input string what);
  real count;
  if (!gm_open || gm_gap == 0) return 1'b0;
  count = gap_count(at);
  if (count > gm_gap - GAP_MARGIN && count < gm_gap + GAP_MARGIN)
    fail($sformatf(
         "%s: bench plan puts count %0.2f within %0.1f bit periods of GAP %0d",
         what,
         count,
         GAP_MARGIN,
         gm_gap
         ));
  if (count < gm_gap) return 1'b0;
  gm_open = 1'b0;
  gm_bad++;
  gm_drops++;
  return 1'b1;
endfunction

function automatic void gap_model_byte(input realtime at, input logic [7:0] data,
                                       input string what);
  void'(gap_limit_reached(at, what));
  if (!gm_open) begin
    if (data == 8'h3C) begin
      gm_open = 1'b1;
      gm_taken = 1;
      gm_frame[0] = data;
    end else gm_bad++;
  end else begin
    gm_frame[gm_taken] = data;
    gm_taken++;
    if (gm_taken == 4) begin
      gm_open = 1'b0;
      if (8'(gm_frame[0] + gm_frame[1] + gm_frame[2] + gm_frame[3]) == 8'h00) begin
        gm_good++;
        gm_command = int'(gm_frame[1]);
        gm_token   = gm_frame[2];
      end else gm_bad++;
    end
  end
  gm_take_time = at + GAP_TAKE_BITS * gm_bit_ns;
endfunction

// A CMD_CFG write that acts at `at`; 1 when it drops the open frame on its first tick.
function automatic bit gap_model_write(input realtime at, input int value, input string what);
  void'(gap_limit_reached(at, what));
  gm_gap = value;
  if (!gap_limit_reached(at, what)) return 1'b0;
  gm_write_drops++;
  return 1'b1;
endfunction

// A plan for a pause that starts at count start_count: writes at counts start_count +
// offsets[j]; every comparison while the frame is open keeps the plan's margin.
function automatic bit gap_plan_ok(input real start_count, input real pause, input int writes,
                                   input real offsets[2], input int gaps[2]);
  int  limit;
  real count;
  if (!gm_open) return 1'b1;
  limit = gm_gap;
  for (int j = 0; j < writes; j++) begin
    count = start_count + offsets[j];
    if (limit > 0) begin
      if (count > limit - GAP_PLAN_MARGIN && count < limit + GAP_PLAN_MARGIN) return 1'b0;
      if (count >= limit) return 1'b1;
    end
    limit = gaps[j];
    if (limit > 0) begin
      if (count > limit - GAP_PLAN_MARGIN && count < limit + GAP_PLAN_MARGIN) return 1'b0;
      if (count >= limit) return 1'b1;
    end
  end
  count = start_count + pause;
  if (limit > 0 && count > limit - GAP_PLAN_MARGIN && count < limit + GAP_PLAN_MARGIN) return 1'b0;
  return 1'b1;
endfunction

function automatic real gap_draw_pause();
  int pick;
  pick = $urandom_range(99);
  if (pick < 40) return 0.0;
  if (pick < 70) return real'($urandom_range(80)) / 10.0;
  if (pick < 88) return 8.0 + real'($urandom_range(420)) / 10.0;
  if (pick < 97) return 50.0 + real'($urandom_range(450));
  return 500.0 + real'($urandom_range(1000));
endfunction

function automatic int gap_draw_limit();
  int pick;
  pick = $urandom_range(99);
  if (pick < 25) return 0;
  if (pick < 45) return $urandom_range(8, 3);
  if (pick < 80) return $urandom_range(40, 9);
  return $urandom_range(400, 41);
endfunction

task automatic gap_wait_until(input realtime at);
  if (at > $realtime) clocks(int'($ceil((at - $realtime) / CLOCK_NS)));
endtask

// The line idle between two bytes of a frame, with CMD_CFG writes inside. A forced pause
// (forced_pause >= 0) has one write of forced_gap at count forced_count, if forced_gap >= 0.
task automatic gap_pause(input real forced_pause, input int forced_gap, input real forced_count,
                         input string what, inout real longest);
  realtime start;
  real start_count;
  real pause;
  real offsets[2];
  int gaps[2];
  int writes;
  bit ok;
  start = $realtime;
  start_count = gap_count(start);
  ok = 1'b0;
  pause = 0.0;
  writes = 0;
  if (forced_pause >= 0.0) begin
    pause = forced_pause;
    writes = (forced_gap >= 0) ? 1 : 0;
    offsets[0] = forced_count - start_count;
    gaps[0] = forced_gap;
    ok = gap_plan_ok(start_count, pause, writes, offsets, gaps);
    if (!ok) fail($sformatf("%s: bench forced pause breaks the margin", what));
  end
  for (int attempt = 0; attempt < 40 && !ok; attempt++) begin
    pause  = gap_draw_pause();
    writes = (pause >= 4.0) ? $urandom_range(2) : 0;
    for (int j = 0; j < writes; j++) begin
      offsets[j] = 0.5 + (pause - 2.0) * real'($urandom_range(1000)) / 1000.0;
      gaps[j] = gap_draw_limit();
    end
    if (writes == 2 && offsets[1] < offsets[0]) begin
      real swap;
      swap = offsets[0];
      offsets[0] = offsets[1];
      offsets[1] = swap;
    end
    if (writes == 2 && offsets[1] - offsets[0] < 1.0) writes = 1;
    // a long pause followed by a limit far below it
    if (pause > 50.0 && writes > 0 && $urandom_range(1) == 0) begin
      gaps[writes-1] = $urandom_range(8, 3);
    end
    ok = gap_plan_ok(start_count, pause, writes, offsets, gaps);
  end
  if (!ok) begin
    pause  = 0.0;
    writes = 0;
  end
  if (pause > longest) longest = pause;
  for (int j = 0; j < writes; j++) begin
    gap_wait_until(start + offsets[j] * gm_bit_ns);
    reg_write(`US_REG_CMD_CFG, 32'(gaps[j]));
    if (gap_model_write($realtime, gaps[j], what)) begin
      // dropped on the write's first tick (within two clocks at DIV <= 512): BAD from T + 2
      clocks(3);
      reg_check(`US_REG_CMD_COUNT, {gm_good, gm_bad}, 32'hFFFF_FFFF, $sformatf(
                "%s: drop on the first tick of GAP %0d", what, gaps[j]));
    end
  end
  gap_wait_until(start + pause * gm_bit_ns);
endtask

function automatic logic [7:0] gap_not_sof();
  logic [7:0] value;
  do value = 8'($urandom()); while (value == 8'h3C);
  return value;
endfunction

task automatic case_gap_random();
  int frames;
  int divisors[3] = '{256, 400, 512};
  int good_frames;
  real longest;
  if (!$value$plusargs("frames=%d", frames)) frames = 160;
  fill_source(31);
  set_divisor(256);
  reg_write(`US_REG_LINE_CFG, 32'h0);
  set_ctrl_modes(32'h0000_0100);
  reg_write(`US_REG_IRQ_ENABLE, GAP_CMD_IRQS);
  reg_write(`US_REG_CMD_CFG, 32'h0);
  reg_check(`US_REG_CMD_COUNT, 32'h0, 32'hFFFF_FFFF, "gap_random start");
  gm_open = 1'b0;
  gm_gap = 0;
  gm_good = 16'h0;
  gm_bad = 16'h0;
  gm_bit_ns = divisor * CLOCK_NS / 16.0;
  good_frames = 0;
  longest = 0.0;
  for (int frame_index = 0; frame_index < frames; frame_index++) begin
    logic [7:0] frame[4];
    logic [7:0] expected[$];
    logic [7:0] raw[$];
    packet_t packet;
    logic [15:0] good_before;
    logic [15:0] bad_before;
    logic [31:0] irq_expected;
    int pick;
    int between_writes;
    bit special_max;
    bit special_wrap;
    string what;
    what = $sformatf("gap_random frame %0d", frame_index);
    special_max = (frame_index == frames / 3);
    special_wrap = (frame_index == 2 * frames / 3);
    if (frame_index % 16 == 0) begin
      set_divisor(divisors[$urandom_range(2)]);
      gm_bit_ns = divisor * CLOCK_NS / 16.0;
    end
    // CMD_CFG writes between frames
    if (special_max || special_wrap) begin
      reg_write(`US_REG_CMD_CFG, special_max ? 32'h0000_FFFF : 32'h0);
      void'(gap_model_write($realtime, special_max ? 16'hFFFF : 0, what));
    end else begin
      between_writes = $urandom_range(2);
      repeat (between_writes) begin
        int value;
        clocks($urandom_range(200));
        value = gap_draw_limit();
        reg_write(`US_REG_CMD_CFG, 32'(value));
        void'(gap_model_write($realtime, value, what));
      end
    end
    reg_write(`US_REG_IRQ_STATUS, GAP_CMD_IRQS);
    // the frame: SOF, OPCODE, ARG, CHECK; no byte but SOF is 0x3C
    pick = $urandom_range(99);
    frame[0] = 8'h3C;
    if (special_max || special_wrap || pick < 45) frame[1] = `US_OP_PING;
    else if (pick < 60) begin
      do frame[1] = gap_not_sof(); while (frame[1] inside {8'h01, 8'h02, 8'h03, 8'h04});
    end else if (pick < 70) frame[1] = `US_OP_RESULT;
    else if (pick < 80) frame[1] = `US_OP_ABORT;
    else if (pick < 84) frame[1] = `US_OP_DUMP;
    else frame[1] = `US_OP_PING;
    do begin
      frame[2] = gap_not_sof();
      frame[3] = u_host.cmd_check(frame[1], frame[2]);
    end while (frame[3] == 8'h3C);
    if (pick >= 84 && !special_max && !special_wrap) begin
      do frame[3] = frame[3] ^ 8'($urandom_range(255, 1)); while (frame[3] == 8'h3C);
    end
    good_before = gm_good;
    bad_before  = gm_bad;
    gm_command  = -1;
    for (int index = 0; index < 4; index++) begin
      if (index > 0) begin
        if (special_max && index == 1) gap_pause(5000.0, -1, 0.0, what, longest);
        // a 16-bit count would be back at 1 bit period when GAP 5 is written
        else if (special_wrap && index == 2) gap_pause(4110.0, 5, 4097.0, what, longest);
        else gap_pause(-1.0, -1, 0.0, what, longest);
      end
      gap_model_byte($realtime, frame[index], what);
      if ($urandom_range(4) == 0) begin
        // a write while the character is on the line, where the count stays 0
        int value;
        realtime write_time;
        value = gap_draw_limit();
        fork
          u_host.send_char(frame[index]);
          begin
            clocks(int'($urandom_range(8, 1) * gm_bit_ns / CLOCK_NS));
            reg_write(`US_REG_CMD_CFG, 32'(value));
            write_time = $realtime;
          end
        join
        void'(gap_model_write(write_time, value, what));
      end else u_host.send_char(frame[index]);
    end
    // the answer of a well-formed frame
    case (gm_command)
      -1, int'(`US_OP_ABORT): ;
      int'(`US_OP_PING): expected_pong(expected, next_seq, gm_token);
      int'(`US_OP_RESULT): expected_result(expected, next_seq);
      int'(`US_OP_DUMP): expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
      default: expected_error(expected, next_seq, `US_CODE_BAD_OPCODE, 8'(gm_command));
    endcase
    if (expected.size() > 0) begin
      host_packet(packet, raw, 400.0 * char_ns + 4.0e6);
      check(packet.ok, $sformatf("%s: no packet for opcode %02h", what, gm_command));
      compare_packet(raw, expected, what);
      next_seq++;
      wait_idle(40000, what);
    end else expect_silence(what, 3);
    if (gm_good != good_before) good_frames++;
    reg_check(`US_REG_CMD_COUNT, {gm_good, gm_bad}, 32'hFFFF_FFFF, what);
    irq_expected = ((gm_bad != bad_before) ? (32'h1 << `US_IRQ_CMD_BAD) : 32'h0) |
          ((gm_good != good_before) ? (32'h1 << `US_IRQ_CMD_OK) : 32'h0);
    reg_check(`US_REG_IRQ_STATUS, irq_expected, GAP_CMD_IRQS, what);
    check(irq === (irq_expected != 0), $sformatf("%s: irq %b", what, irq));
  end
  $display("gap_random: %0d frames, %0d well formed, CMD_COUNT GOOD %0d BAD %0d, %0d gap drops",
           frames, good_frames, gm_good, gm_bad, gm_drops);
  $display("gap_random: %0d drops on a limit written below the count, longest pause %0.1f bits",
           gm_write_drops, longest);
endtask

// ---- a gap-limit drop meeting a held parser ----------------------------------------------
// A frame waits after SOF, GAP set before it, so the count reaches GAP x 16 on the tick of
// clock T = take clock + 16 x GAP. The parser is held from a clock H near T, either by a CTRL
// write clearing CMD_EN (the register reads 0 from the clock after the write completes, so
// the write is set up on H - 2) or by CTRL.SOFT_RESET (it acts on the clock its write
// completes, set up on H - 1).
localparam int GAP_HOLD_CMD_EN = 0;
localparam int GAP_HOLD_SOFT = 1;
localparam int GAP_HOLD_FIRST = -2;  // held from T - 2 ..
localparam int GAP_HOLD_LAST = 3;  // .. to T + 3, one run each
localparam int GAP_HOLD_READS = 8;  // register reads span T - 8 .. T + 8
localparam int GAP_OPEN = -1;

// The page's outcome for a hold from T + offset: 1 the frame is dropped and counted (BAD from
// T + 2, CMD_BAD from T + 3), 0 nothing is counted, GAP_OPEN where the page does not say.
// - From T - 2 or T - 1: on the tick of T the parser already waits for SOF, where no gap
//   count runs.
// - CMD_EN 0 on T: the parser is held waiting for SOF on the tick itself.
// - A soft reset acting on T: the parser waits for SOF from T + 1 and an entry reaching it on
//   the write's clock is dropped uncounted, but the page does not say whether a gap-limit
//   drop on that clock is counted: open.
// - From T + 1: the tick found the parser running, but BAD shows only from T + 2, and a byte
//   whose last tick is T is routed by CMD_EN, and cut by a soft reset, on T + 1; the page
//   does not say which of the two clocks decides for the gap limit: open.
// - From T + 2 or later: BAD already shows; CMD_EN 0 only holds the parser, and a soft reset
//   keeps CMD_COUNT and IRQ_STATUS, so CMD_BAD, which follows BAD, is set on T + 3.
// Whatever the page leaves open, BAD, CMD_BAD and irq must agree.
function automatic int gap_held_outcome(input int hold, input int offset);
  if (offset < 0) return 0;
  if (offset == 0) return (hold == GAP_HOLD_CMD_EN) ? 0 : GAP_OPEN;
  if (offset == 1) return GAP_OPEN;
  return 1;
endfunction

task automatic gap_held_read(input longint setup_clock, input bit irq_read, input string what,
                             ref longint read_clocks[$], ref bit read_irqs[$],
                             ref logic [31:0] read_data[$]);
  logic [31:0] data;
  bit error;
  if (edge_n > setup_clock) begin
    fail($sformatf("%s: bench late for its read on clock %0d (now %0d)", what, setup_clock, edge_n
         ));
    return;
  end
  gap_wait_to(setup_clock);
  reg_read(irq_read ? `US_REG_IRQ_STATUS : `US_REG_CMD_COUNT, data, error);
  check(!error, $sformatf("%s: read on clock %0d refused", what, setup_clock));
  read_clocks.push_back(setup_clock);
  read_irqs.push_back(irq_read);
  read_data.push_back(data);
endtask

// One frame held from T + offset, the outcome checked against the page (or, where the page
// leaves it open, for agreement), then the parser enabled again and a whole PING answered.
task automatic gap_held_run(input int hold, input int offset, input int run,
                            input logic [7:0] token);
  logic [7:0] expected[$];
  logic [7:0] raw[$];
  packet_t packet;
  longint read_clocks[$];
  bit read_irqs[$];
  logic [31:0] read_data[$];
  longint sof_start;
  longint take_clock;
  longint drop_clock;
  longint write_setup;
  longint first_read;
  logic [31:0] count;
  logic [31:0] status;
  bit error;
  bit counted;
  bit irq_first;
  int outcome;
  int gap;
  string what;
  gap = 3 + run % 3;
  what = $sformatf(
      "%s held from T %s %0d, GAP %0d",
      (hold == GAP_HOLD_CMD_EN) ? "CMD_EN = 0" : "SOFT_RESET",
      (offset < 0) ? "-" : "+",
      (offset < 0) ? -offset : offset,
      gap
  );
  outcome = gap_held_outcome(hold, offset);
  gap_setup();
  reg_write(`US_REG_CMD_CFG, 32'(gap));
  clocks(2);
  sof_start = edge_n;
  u_host.send_char(8'h3C);
  check(edge_n == sof_start + GAP_CHAR_CLOCKS, $sformatf(
        "%s: bench character took %0d clocks", what, edge_n - sof_start));
  take_clock  = sof_start + GAP_TAKE_CLOCKS;
  drop_clock  = take_clock + 16 * gap;
  write_setup = drop_clock + offset - ((hold == GAP_HOLD_CMD_EN) ? 2 : 1);
  check(irq === 1'b0, $sformatf("%s: irq high before the limit", what));
  irq_rise_edge = -1;
  $display("gap_held: %s: T is clock %0d, CTRL write set up on clock %0d", what, drop_clock,
           write_setup);
  // back-to-back reads from T - 8 up to the write, the one just before it of IRQ_STATUS
  first_read = write_setup - 2;
  while (first_read - 2 >= drop_clock - GAP_HOLD_READS) first_read -= 2;
  for (longint setup_clock = first_read; setup_clock < write_setup; setup_clock += 2)
    gap_held_read(setup_clock, ((write_setup - 2 - setup_clock) / 2) % 2 == 0, what, read_clocks,
                  read_irqs, read_data);
  gap_wait_to(write_setup);
  if (hold == GAP_HOLD_CMD_EN) set_ctrl_modes(32'h0);
  else ctrl_command(`US_CTRL_SOFT_RESET);
  check(edge_n == write_setup + 2 && cpu_done_edge == write_setup + 2, $sformatf(
        "%s: bench CTRL write off its clocks (%0d, %0d)", what, edge_n, cpu_done_edge));
  // then up to T + 8, alternating, CMD_COUNT first if BAD may not yet show
  irq_first = (write_setup + 2 > drop_clock + 2);
  for (
      longint setup_clock = write_setup + 2;
      setup_clock <= drop_clock + GAP_HOLD_READS;
      setup_clock += 2
  )
    gap_held_read(setup_clock, irq_first ^ (((setup_clock - write_setup - 2) / 2) % 2 == 1), what,
                  read_clocks, read_irqs, read_data);
  gap_wait_to(drop_clock + 32);
  reg_read(`US_REG_CMD_COUNT, count, error);
  check(!error && count[31:16] == 16'h0 && count[15:0] <= 16'h1, $sformatf(
        "%s: CMD_COUNT %08h, expected GOOD 0 and BAD at most 1", what, count));
  reg_read(`US_REG_IRQ_STATUS, status, error);
  check(!error && !status[`US_IRQ_CMD_OK], $sformatf("%s: IRQ_STATUS %08h with CMD_OK", what, status
        ));
  if (outcome == GAP_OPEN) begin
    check(count[15:0] == 16'(status[`US_IRQ_CMD_BAD]) && irq === status[`US_IRQ_CMD_BAD], $sformatf(
          "%s: CMD_COUNT.BAD %0d, IRQ_STATUS.CMD_BAD %0d and irq %b disagree",
          what,
          count[15:0],
          status[`US_IRQ_CMD_BAD],
          irq
          ));
    counted = (count[15:0] != 16'h0);
    if (counted) $display("gap_held: %s: clock the page leaves open, the frame is counted", what);
    else $display("gap_held: %s: clock the page leaves open, the frame is not counted", what);
  end else begin
    counted = (outcome == 1);
    check(count[15:0] == 16'(counted) && status[`US_IRQ_CMD_BAD] == counted, $sformatf(
          "%s: CMD_COUNT %08h, IRQ_STATUS %08h, expected BAD %0d and CMD_BAD %0d",
          what,
          count,
          status,
          counted,
          counted
          ));
    check(irq === counted, $sformatf("%s: irq %b, expected %b", what, irq, counted));
  end
  // every read against the page's clocks: BAD from T + 2, CMD_BAD from T + 3
  foreach (read_clocks[i]) begin
    logic [31:0] value;
    if (read_irqs[i]) begin
      value = (counted && read_clocks[i] >= drop_clock + 3) ? (32'h1 << `US_IRQ_CMD_BAD) : 32'h0;
      check((read_data[i] & GAP_CMD_IRQS) == value, $sformatf(
            "%s: IRQ_STATUS %08h on clock T %s %0d, expected CMD_BAD %0d CMD_OK 0",
            what,
            read_data[i],
            (read_clocks[i] < drop_clock) ? "-" : "+",
            (read_clocks[i] < drop_clock) ? drop_clock - read_clocks[i] :
                read_clocks[i] - drop_clock,
            value != 0
            ));
    end else begin
      value = (counted && read_clocks[i] >= drop_clock + 2) ? 32'h0000_0001 : 32'h0;
      check(read_data[i] == value, $sformatf(
            "%s: CMD_COUNT %08h on clock T %s %0d, expected %08h",
            what,
            read_data[i],
            (read_clocks[i] < drop_clock) ? "-" : "+",
            (read_clocks[i] < drop_clock) ? drop_clock - read_clocks[i] :
                read_clocks[i] - drop_clock,
            value
            ));
    end
  end
  if (counted) begin
    if (irq_rise_edge < 0) fail($sformatf("%s: irq did not rise", what));
    else
      check(irq_rise_edge == drop_clock + 5, $sformatf(
            "%s: irq rose %0d clocks after T, expected T + 4", what, irq_rise_edge - 1 - drop_clock
            ));
  end else check(irq_rise_edge < 0, $sformatf("%s: irq rose with nothing counted", what));
  // CMD_EN reads back as written; SOFT_RESET reads 0
  reg_check(`US_REG_CTRL, (hold == GAP_HOLD_CMD_EN) ? 32'h0 : `US_CTRL_RESET, 32'hFFFF_FFFF, {
            what, ": CTRL"});
  if (hold == GAP_HOLD_CMD_EN) set_ctrl_modes(32'h0000_0100);
  // the parser waits for SOF: no late drop of the held frame
  clocks(16 * gap + 64);
  reg_check(`US_REG_CMD_COUNT, 32'(counted), 32'hFFFF_FFFF, {what, ": no later drop"});
  u_host.send_command(`US_OP_PING, token);
  clocks(64);
  reg_check(`US_REG_CMD_COUNT, 32'h0001_0000 | 32'(counted), 32'hFFFF_FFFF, {
            what, ": PING after the hold"});
  expected_pong(expected, next_seq, token);
  host_packet(packet, raw, 100.0 * char_ns);
  check(packet.ok, $sformatf("%s: no PONG", what));
  compare_packet(raw, expected, {what, ": PONG"});
  next_seq++;
  wait_idle(20000, what);
  reg_check(`US_REG_IRQ_STATUS, (32'h1 << `US_IRQ_CMD_OK) | (32'(counted) << `US_IRQ_CMD_BAD),
            GAP_CMD_IRQS, {what, ": after the PING"});
endtask

task automatic case_gap_held();
  int run;
  run = 0;
  for (int hold = GAP_HOLD_CMD_EN; hold <= GAP_HOLD_SOFT; hold++) begin
    for (int offset = GAP_HOLD_FIRST; offset <= GAP_HOLD_LAST; offset++) begin
      gap_held_run(hold, offset, run, 8'(8'hA1 + run));
      run++;
    end
  end
endtask
