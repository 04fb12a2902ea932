// Cases of tb_dotmatrix: hard resets one clock long (rst_n sampled low at one edge only) in
// operation and out of the random initial state, each followed by the reset values of
// sections 3, 8 and 9 and by normal operation checked against the reference model.

localparam int R1_SCANNING = 0;  // results shown, the reset in any slot phase or shift
localparam int R1_SCROLLING = 1;  // a long software text scrolling at RATE 1
localparam int R1_FORMATTING = 2;  // the formatter rendering a result
localparam int R1_SWAP = 3;  // a text swap and a pixel swap pending in pixel mode
localparam int R1_PHASES = 4;
localparam int R1_ROUNDS = 3;  // resets per phase, each at another drawn clock
string r1_phase_names[R1_PHASES] = '{"scanning", "scrolling", "formatting", "swap pending"};

// Cycle 0 after the reset edge: the pins idle and irq low (sections 3 and 9); then the reset
// values of the register map, the back buffers spaces and zeros.
task automatic r1_check_reset_values(string what);
  int npw;
  npw = (COLS + 3) / 4;
  check(
      m_col_sdata === 1'b0 && m_col_sclk === 1'b0 && m_col_latch === 1'b0 &&
            m_col_oe_n === 1'b1 && m_row === 8'h00 && irq === 1'b0,
      $sformatf(
      "%s: cycle after the reset edge: sdata %b sclk %b latch %b oe_n %b row %b irq %b",
      what,
      m_col_sdata,
      m_col_sclk,
      m_col_latch,
      m_col_oe_n,
      m_row,
      irq
      ));
  read_expect(`DM_REG_ID, `DM_ID_VALUE, {what, ": ID"});
  read_expect(`DM_REG_CTRL, `DM_CTRL_RESET, {what, ": CTRL"});
  read_expect(`DM_REG_STATUS, 32'h1, {what, ": STATUS (RUN only)"});
  read_expect(`DM_REG_IRQ_ENABLE, 32'h0, {what, ": IRQ_ENABLE"});
  read_expect(`DM_REG_SCAN, `DM_SCAN_RESET, {what, ": SCAN"});
  read_expect(`DM_REG_BRIGHT, 32'h20, {what, ": BRIGHT"});
  read_expect(`DM_REG_SCROLL, 32'h28, {what, ": SCROLL"});
  read_expect(`DM_REG_FMT, `DM_FMT_RESET, {what, ": FMT"});
  read_expect(`DM_REG_SOUND, 32'hD66, {what, ": SOUND"});
  read_expect(`DM_REG_RESULT, `DM_RESULT_RESET, {what, ": RESULT"});
  read_expect(`DM_REG_TEXT_LEN, 32'h0, {what, ": TEXT_LEN"});
  read_expect(`DM_REG_SCROLL_POS, 32'h0, {what, ": SCROLL_POS"});
  // the priming slot's boundary (B = R + 1) is the only one so far
  read_expect(`DM_REG_IRQ_STATUS, 32'h1, {what, ": IRQ_STATUS, FRAME of the priming slot"});
  read_expect(`DM_REG_FRAME_COUNT, 32'h1, {what, ": FRAME_COUNT, the priming slot's boundary"});
  for (int w = 0; w < 8; w++)
    read_expect(`DM_TEXT_BASE + 12'(4 * w), 32'h2020_2020, {what, ": TEXT, back buffer spaces"});
  for (int w = 0; w < npw; w++)
    read_expect(`DM_PIXEL_BASE + 12'(4 * w), 32'h0, {what, ": PIXEL, back buffer 0"});
  read_expect(`DM_REG_STATUS, 32'h1, {what, ": STATUS after the reads"});
endtask

// Normal operation after a reset: a result from the port shown, a software text scrolling, a
// pixel image swapped in, each frame compared on the pins with the model.
task automatic r1_normal_operation(string what);
  bit [31:0] rdata;
  set_scan(short_scan());
  send_result($urandom_range(0, 292) - 146, 2'b00);
  wait_text_shown();
  wait_frames(2);
  read_expect(`DM_REG_STATUS, model.read_value(`DM_REG_STATUS), {what, ": STATUS, result shown"});
  // a result string is right-aligned in CH = min(floor(COLS / 6), 32) characters
  apb_read(`DM_REG_STATUS, rdata, 0);
  check(int'(rdata[13:8]) >= (COLS / 6 < 32 ? COLS / 6 : 32), $sformatf(
        "%s: FRONT_LEN %0d after a result", what, rdata[13:8]));
  set_ctrl(1, 0, 0, 0);
  write_text("AFTER RESET 0123456789 ABCDEFGHI");
  apb_write(`DM_REG_SCROLL, 32'd1, 4'hF, 0);
  apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);
  wait_frames(8);
  read_expect(`DM_REG_SCROLL_POS, model.read_value(`DM_REG_SCROLL_POS), {what, ": SCROLL_POS"});
  set_ctrl(1, 0, 1, 0);
  for (int w = 0; w < (COLS + 3) / 4; w++)
    apb_write(`DM_PIXEL_BASE + 12'(4 * w), $urandom, 4'hF, 0);
  apb_write(`DM_REG_CTRL, 32'h0000_0105, 4'hF, 0);
  wait_frames(3);
  read_expect(`DM_REG_STATUS, model.read_value(`DM_REG_STATUS), {what, ": STATUS, pixels shown"});
  apb_read(`DM_REG_FRAME_COUNT, rdata, 0);
  check(rdata > 10, $sformatf("%s: FRAME_COUNT %0d after the frames shown", what, rdata));
  apb_write(`DM_REG_CTRL, `DM_CTRL_RESET, 4'hF, 0);
  wait_frames(2);
endtask

// Settings away from their reset values and a result shown.
task automatic r1_prepare(string what);
  set_scan(short_scan(2 + $urandom_range(0, 3)));
  apb_write(`DM_REG_BRIGHT, 32'($urandom_range(1, 63)), 4'hF, 0);
  apb_write(`DM_REG_IRQ_ENABLE, 32'h7, 4'hF, 0);
  apb_write(`DM_REG_FMT, 32'h22, 4'hF, 0);
  apb_write(`DM_REG_SOUND, 32'd15000, 4'hF, 0);
  apb_write(`DM_REG_SCROLL, 32'd2, 4'hF, 0);
  send_result($urandom_range(0, 292) - 146, 2'b00);
  wait_text_shown();
  wait_frames(2);
endtask

task automatic r1_phase(int phase, int round);
  string what;
  int delay;
  bit [31:0] rdata;
  what = $sformatf("reset1 %s %0d", r1_phase_names[phase], round);
  r1_prepare(what);
  case (phase)
    R1_SCANNING: begin
      delay = $urandom_range(0, 2 * frame_clocks());
      next_cycle(delay);
    end
    R1_SCROLLING: begin
      set_ctrl(1, 0, 0, 0);
      write_text("RESET WHILE SCROLLING 0123456789");
      apb_write(`DM_REG_SCROLL, 32'd1, 4'hF, 0);
      apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);
      wait_frames(3 + $urandom_range(0, 20));
      check(model.scroll_off != 0, $sformatf("%s: scroll offset 0 before the reset", what));
      delay = $urandom_range(0, frame_clocks());
      next_cycle(delay);
    end
    R1_FORMATTING: begin
      // the formatter starts on the edge after the capture and runs 80 clocks
      send_result($urandom_range(0, 292) - 146, 2'b00);
      delay = $urandom_range(0, 80);
      next_cycle(delay);
      check(model.fmt_busy || model.res_new, $sformatf(
            "%s: no result queued or rendering %0d clocks after the result", what, delay));
    end
    default: begin
      set_ctrl(1, 0, 1, 0);
      write_text("SWAP PENDING");
      for (int w = 0; w < (COLS + 3) / 4; w++)
      apb_write(`DM_PIXEL_BASE + 12'(4 * w), $urandom, 4'hF, 0);
      wait_frames(1);
      apb_write(`DM_REG_CTRL, 32'h0000_0305, 4'hF, 0);
      apb_read(`DM_REG_STATUS, rdata, 0);
      check(rdata[1] && rdata[2], $sformatf("%s: STATUS %h, both swaps pending", what, rdata));
      delay = $urandom_range(0, frame_clocks() - 40);
      next_cycle(delay);
    end
  endcase
  $display(
      "reset1: %s, one-clock reset at edge %0d (drawn %0d): slot row %0d k %0d, fmt_busy %b, txt_pend %b, pix_pend %b, scroll %0d",
      what, cycle + 1, delay, model.pins.slot_row, model.pins.k, model.fmt_busy, model.txt_pend,
      model.pix_pend, model.scroll_off);
  if (irq !== 1'b1) fail($sformatf("%s: irq low before the reset (no cause pending)", what));
  do_reset(1);
  r1_check_reset_values(what);
  r1_normal_operation(what);
endtask

task automatic case_reset1();
  watchdog_cycles = 3_000_000;
  for (int round = 0; round < R1_ROUNDS; round++)
    for (int phase = 0; phase < R1_PHASES; phase++) r1_phase(phase, round);
  check(reset_count == 1 + R1_ROUNDS * R1_PHASES, "resets made");
endtask

// The bench's first reset (+first_reset=1: one clock out of the random initial state).
task automatic case_reset1_first();
  r1_check_reset_values($sformatf("first reset (%0d clocks)", first_reset_clocks));
  r1_normal_operation("after the first reset");
endtask
