// Cases of tb_dotmatrix (doc/dotmatrix.rst section 12). The reference model checks every
// clock; the checks written here add the specification's figures and values directly.

// ---------------------------------------------------------------------------------------
// registers: reset values, access types, PSTRB merge, every PSLVERR rule, the whole map
task automatic case_regs();
  bit [31:0] rdata, value;
  bit [11:0] addr;
  bit is_mapped;
  int npw;
  npw = (COLS + 3) / 4;
  // reset values (IRQ_STATUS.FRAME and FRAME_COUNT move at the priming slot's boundary)
  read_expect(`DM_REG_ID, `DM_ID_VALUE, "ID");
  read_expect(`DM_REG_CTRL, `DM_CTRL_RESET, "CTRL reset");
  read_expect(`DM_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
  read_expect(`DM_REG_SCAN, `DM_SCAN_RESET, "SCAN reset");
  read_expect(`DM_REG_BRIGHT, 32'h20, "BRIGHT reset");
  read_expect(`DM_REG_SCROLL, 32'h28, "SCROLL reset");
  read_expect(`DM_REG_FMT, `DM_FMT_RESET, "FMT reset");
  read_expect(`DM_REG_SOUND, 32'hD66, "SOUND reset");
  read_expect(`DM_REG_RESULT, `DM_RESULT_RESET, "RESULT reset");
  read_expect(`DM_REG_TEXT_LEN, 32'h0, "TEXT_LEN reset");
  read_expect(`DM_REG_SCROLL_POS, 32'h0, "SCROLL_POS reset");
  read_expect(`DM_REG_STATUS, 32'h1, "STATUS reset (RUN)");
  read_expect(`DM_REG_IRQ_STATUS, 32'h1, "IRQ_STATUS: FRAME of the priming slot");
  read_expect(`DM_REG_FRAME_COUNT, 32'h1, "FRAME_COUNT: the priming slot's boundary");
  for (int w = 0; w < 8; w++) read_expect(`DM_TEXT_BASE + 12'(4 * w), 32'h2020_2020, "TEXT reset");
  for (int w = 0; w < npw; w++) read_expect(`DM_PIXEL_BASE + 12'(4 * w), 32'h0, "PIXEL reset");

  // RW registers: values, PSTRB per lane, unlisted bits
  apb_write(`DM_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, 0);
  read_expect(`DM_REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE bits 2:0");
  apb_write(`DM_REG_IRQ_ENABLE, 32'h0, 4'hE, 0);
  read_expect(`DM_REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE lane 0 not strobed");
  apb_write(`DM_REG_IRQ_ENABLE, 32'h0, 4'h1, 0);
  apb_write(`DM_REG_SCAN, 32'hFFFF_FF08, 4'hF, 0);
  read_expect(`DM_REG_SCAN, 32'hFFFF_0708, "SCAN fields");
  apb_write(`DM_REG_SCAN, 32'h0003_0000, 4'h4, 0);
  read_expect(`DM_REG_SCAN, 32'hFF03_0708, "SCAN lane 2 only");
  apb_write(`DM_REG_SCAN, 32'h0000_0000, 4'h2, 0);
  read_expect(`DM_REG_SCAN, 32'hFF03_0008, "SCAN lane 1 only");
  apb_write(`DM_REG_BRIGHT, 32'hFFFF_FF40, 4'hF, 0);
  read_expect(`DM_REG_BRIGHT, 32'h40, "BRIGHT 64");
  apb_write(`DM_REG_BRIGHT, 32'h0000_0000, 4'h1, 0);
  read_expect(`DM_REG_BRIGHT, 32'h0, "BRIGHT 0");
  apb_write(`DM_REG_SCROLL, 32'hFFFF_FFFF, 4'hF, 0);
  read_expect(`DM_REG_SCROLL, 32'hFF, "SCROLL 255");
  apb_write(`DM_REG_FMT, 32'hFFFF_FFE2, 4'hF, 0);
  read_expect(`DM_REG_FMT, 32'h22, "FMT mode 2 dec 2");
  apb_write(`DM_REG_SOUND, 32'hFFFF_FFFF, 4'hF, 0);
  read_expect(`DM_REG_SOUND, 32'hFFFF, "SOUND 65535");
  apb_write(`DM_REG_SOUND, 32'h0000_0001, 4'h3, 0);
  read_expect(`DM_REG_SOUND, 32'h1, "SOUND 1");
  apb_write(`DM_REG_RESULT, 32'hFFFF_FFFF, 4'hF, 0);
  read_expect(`DM_REG_RESULT, 32'h0003_01FF, "RESULT fields");
  apb_write(`DM_REG_RESULT, 32'h0000_0000, 4'h4, 0);
  read_expect(`DM_REG_RESULT, 32'h0000_01FF, "RESULT lane 2");
  set_scan(short_scan());
  wait_text_shown();
  wait_frames(1);
  apb_write(`DM_REG_CTRL, 32'hFFFF_FCFF, 4'hF, 0);
  read_expect(`DM_REG_CTRL, 32'h0000_000F, "CTRL fields, swaps read 0");
  apb_write(`DM_REG_CTRL, 32'h0000_0009, 4'hF, 0);
  read_expect(`DM_REG_CTRL, 32'h0000_0009, "CTRL back");

  // every PSLVERR rule
  apb_write(`DM_REG_ID, 32'h0, 4'hF, 1);
  apb_write(`DM_REG_STATUS, 32'h0, 4'hF, 1);
  apb_write(`DM_REG_SCROLL_POS, 32'h0, 4'hF, 1);
  apb_write(`DM_REG_FRAME_COUNT, 32'h0, 4'hF, 1);
  apb_write(`DM_REG_ID, 32'h0, 4'h0, 1);
  read_expect(`DM_REG_ID, `DM_ID_VALUE, "ID after refused write");
  apb_write(`DM_REG_SCAN, 32'h0060_0100, 4'hF, 1);  // DEAD 0
  apb_write(`DM_REG_SCAN, 32'h0000_0132, 4'hF, 1);  // STEP 0
  apb_write(`DM_REG_SCAN, 32'h0060_0202, 4'hF, 1);  // DEAD 2 < SHIFT_DIV + 1 = 3
  apb_write(`DM_REG_SCAN, 32'h0060_0203, 4'hF, 0);  // DEAD 3 = SHIFT_DIV + 1
  apb_write(`DM_REG_SCAN, 32'h0060_0703, 4'h2, 1);  // merged SHIFT_DIV 7 with DEAD 3
  apb_write(`DM_REG_SCAN, 32'h0000_0000, 4'hC, 1);  // merged STEP 0
  apb_write(`DM_REG_SCAN, 32'h0000_0000, 4'h1, 1);  // merged DEAD 0
  read_expect(`DM_REG_SCAN, 32'h0060_0203, "SCAN unchanged by refusals");
  apb_write(`DM_REG_SCAN, 32'h0001_0001, 4'hF, 0);  // DEAD 1 = H 1, STEP 1
  apb_write(`DM_REG_BRIGHT, 32'h41, 4'hF, 1);
  apb_write(`DM_REG_BRIGHT, 32'h7F, 4'hF, 1);
  apb_write(`DM_REG_BRIGHT, 32'hFFFF_FF40, 4'hF, 0);  // bits above 6 ignored
  apb_write(`DM_REG_BRIGHT, 32'h80, 4'h1, 0);  // LEVEL 0
  read_expect(`DM_REG_BRIGHT, 32'h0, "BRIGHT from bits 6:0");
  apb_write(`DM_REG_FMT, 32'h03, 4'hF, 1);
  apb_write(`DM_REG_FMT, 32'h30, 4'hF, 1);
  apb_write(`DM_REG_FMT, 32'h31, 4'hF, 1);
  apb_write(`DM_REG_FMT, 32'h12, 4'hF, 0);
  read_expect(`DM_REG_FMT, 32'h12, "FMT after refusals");
  apb_write(`DM_REG_SOUND, 32'hFFFF_0000, 4'hF, 1);
  apb_write(`DM_REG_SOUND, 32'h0000_0000, 4'h1, 1);  // SOUND 1: lane 0 zero merges to 0
  read_expect(`DM_REG_SOUND, 32'h1, "SOUND merged 0 is refused");
  apb_write(`DM_REG_SOUND, 32'h0000_0D66, 4'hF, 0);
  apb_write(`DM_REG_SOUND, 32'h0000_0000, 4'h3, 1);
  apb_write(`DM_REG_SOUND, 32'h1234_0000, 4'hC, 0);  // upper lanes only: merged unchanged
  read_expect(`DM_REG_SOUND, 32'hD66, "SOUND after refusals");
  // TEXT and TEXT_LEN: refused while TXT_SRC is 1
  apb_write(`DM_TEXT_BASE, 32'h4141_4141, 4'hF, 1);
  apb_write(`DM_REG_TEXT_LEN, 32'h4, 4'hF, 1);
  set_ctrl(1, 0, 0, 0);
  apb_write(`DM_REG_TEXT_LEN, 32'd33, 4'hF, 1);
  apb_write(`DM_REG_TEXT_LEN, 32'd63, 4'hF, 1);
  apb_write(`DM_REG_TEXT_LEN, 32'hFFFF_FFE0, 4'hF, 0);  // bits 5:0 = 32
  read_expect(`DM_REG_TEXT_LEN, 32'd32, "TEXT_LEN 32");
  apb_write(`DM_REG_TEXT_LEN, 32'h5, 4'h1, 0);
  value = model.read_value(`DM_TEXT_BASE + 12'h4);
  apb_write(`DM_TEXT_BASE + 12'h4, 32'h4443_4241, 4'h5, 0);
  read_expect(`DM_TEXT_BASE + 12'h4, {value[31:24], 8'h43, value[15:8], 8'h41},
              "TEXT lanes 0 and 2");
  apb_write(`DM_TEXT_BASE + 12'h1C, 32'h3938_3736, 4'hF, 0);
  read_expect(`DM_TEXT_BASE + 12'h1C, 32'h3938_3736, "TEXT word 7");
  // TXT_PEND: a swap request locks the back text buffer until the frame boundary
  set_scan(short_scan());
  apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);
  check(model.txt_pend, "TXT_SWAP with TXT_SRC 0 sets TXT_PEND");
  apb_write(`DM_TEXT_BASE, 32'h3030_3030, 4'hF, model.txt_pend ? 1 : 0);
  apb_write(`DM_REG_TEXT_LEN, 32'h1, 4'hF, model.txt_pend ? 1 : 0);
  wait_frames(1);
  next_cycle(2);
  apb_write(`DM_TEXT_BASE, 32'h3030_3030, 4'hF, 0);
  // FMT_BUSY: TEXT writes refused while the formatter runs, also after TXT_SRC returns to 0
  set_ctrl(1, 0, 0, 1);
  send_result(12, 2'b00);
  next_cycle(3);
  set_ctrl(1, 0, 0, 0);
  check(model.fmt_busy, "formatter running");
  apb_write(`DM_TEXT_BASE, 32'h3131_3131, 4'hF, 1);
  apb_write(`DM_REG_TEXT_LEN, 32'h2, 4'hF, 1);
  apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);  // TXT_SWAP ignored while busy
  wait_fmt_idle();
  next_cycle(2);
  apb_write(`DM_TEXT_BASE, 32'h3131_3131, 4'hF, model.txt_pend ? 1 : 0);
  wait_frames(2);
  next_cycle(2);
  // PIXEL: refused while PIX_PEND; lanes past COLS read 0
  apb_write(`DM_PIXEL_BASE, 32'hA5A5_A5A5, 4'hF, 0);
  read_expect(`DM_PIXEL_BASE, COLS >= 4 ? 32'hA5A5_A5A5 : 32'h0, "PIXEL word 0");
  apb_write(`DM_PIXEL_BASE + 12'(4 * (npw - 1)), 32'hFFFF_FFFF, 4'hF, 0);
  value = 32'h0;
  for (int lane = 0; lane < 4; lane++) if (4 * (npw - 1) + lane < COLS) value[lane*8+:8] = 8'hFF;
  read_expect(`DM_PIXEL_BASE + 12'(4 * (npw - 1)), value, "PIXEL last word, lanes past COLS 0");
  apb_write(`DM_REG_CTRL, 32'h0000_0101, 4'hF, 0);
  check(model.pix_pend, "PIX_SWAP sets PIX_PEND");
  apb_write(`DM_PIXEL_BASE, 32'h1111_1111, 4'hF, 1);
  read_expect(`DM_REG_STATUS, model.read_value(`DM_REG_STATUS) | 32'h2, "STATUS.PIX_PEND");
  wait_frames(1);
  next_cycle(2);
  apb_write(`DM_PIXEL_BASE, 32'h1111_1111, 4'hF, 0);
  // IRQ_STATUS: W1C per bit and lane
  read_expect(`DM_REG_IRQ_STATUS, 32'h1, "IRQ_STATUS FRAME set");
  apb_write(`DM_REG_IRQ_STATUS, 32'h1, 4'h0, 0);  // no lane: nothing cleared
  apb_write(`DM_REG_IRQ_STATUS, 32'hFFFF_FFFE, 4'hF, 0);
  apb_write(`DM_REG_IRQ_STATUS, 32'h1, 4'hF, 0);

  set_ctrl(1, 0, 0, 1);
  // the whole map: every word address read; unmapped words also written; unaligned offsets
  for (int a = 0; a < 4096; a += 4) begin
    addr = 12'(a);
    is_mapped = (a <= 'h34) || (a >= 'h100 && a <= 'h11C) || (a >= 'h400 && a < 'h400 + 4 * npw);
    apb_read(addr, rdata, is_mapped ? 0 : 1);
    if (!is_mapped) begin
      check(rdata == 0, $sformatf("unmapped %h read %h", addr, rdata));
      apb_write(addr, $urandom, 4'hF, 1);
    end
  end
  for (int a = 0; a < 'h40; a++) begin
    if (a % 4 == 0) continue;
    apb_read(12'(a), rdata, 1);
    apb_write(12'(a), 32'h0000_0001, 4'hF, 1);
  end
  for (int a = 'h101; a < 'h120; a += 3) apb_write(12'(a), $urandom, 4'hF, a % 4 == 0 ? -1 : 1);
  for (int a = 'h401; a < 'h410; a += 2) apb_read(12'(a), rdata, a % 4 == 0 ? -1 : 1);
  read_expect(`DM_REG_CTRL, 32'h0000_0009, "CTRL after the map sweep");
endtask

// ---------------------------------------------------------------------------------------
// defaults from reset: refresh, slot timing, results from the port shown without software
task automatic case_basic();
  longint frame_period;
  int lags[6] = '{-146, 0, 5, 146, -1, 77};
  watchdog_cycles = 2_500_000;
  wait_frames(3);
  next_cycle(2 * 49952);
  frame_period = display.frame_period_last;
  check(display.periods_seen >= 2, "frame period measured on the pins");
  check(frame_period == 8 * (2 * 50 + 64 * 96), $sformatf(
        "frame period %0d clocks, the formula gives %0d", frame_period, 8 * (2 * 50 + 64 * 96)));
  check(CLK_HZ / frame_period >= 100.0, "refresh at least 100 frames a second");
  check(display.oe_level_seen.exists(32 * 96), "OE low 3072 clocks a row at the defaults");
  $display("MEASURE dm_refresh_default_fps %.2f (frame %0d clocks; target >= 100, formula 1000.96)",
           CLK_HZ / frame_period, frame_period);
  $display("MEASURE dm_oe_low_default_clocks %0d (formula BRIGHT*STEP = 3072)",
           display.oe_level_seen.exists(3072) ? 3072 : -1);
  foreach (lags[i]) begin
    send_result(lags[i], 2'b00);
    wait_text_shown();
    wait_frames(2);
  end
  send_result(-146, 2'b01);
  wait_text_shown();
  wait_frames(2);
  send_result(0, 2'b10);
  wait_text_shown();
  wait_frames(2);
  check(model.count_text_swap >= 8, "every result swapped in");
  check(display.frames_compared >= 10, "steady frames compared");
endtask

// ---------------------------------------------------------------------------------------
// formatter over the lag range: the string read back against the NumPy-side table, then shown
typedef struct {
  int mode_sel;
  int dec_sel;
  int sound_value;
  int lag;
  int flags;
  int length;
  bit [95:0] content;
} fmt_row_t;

task automatic case_fmt();
  string path, line;
  int fd, mode_filter, sound_filter, flags_filter, selected, mismatches, lines_read;
  fmt_row_t rows[$];
  fmt_row_t row;
  byte unsigned text[$];
  byte unsigned want[32];
  bit [31:0] rdata;
  int pad, lines_total;
  watchdog_cycles = 40_000_000;
  if (!$value$plusargs("table=%s", path)) path = "../../tests/cases/dotmatrix/fmt_strings.txt";
  if (!$value$plusargs("fmt_mode=%d", mode_filter)) mode_filter = -1;
  if (!$value$plusargs("fmt_sound=%d", sound_filter)) sound_filter = -1;
  if (!$value$plusargs("fmt_flags=%d", flags_filter)) flags_filter = 0;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  lines_read = 0;
  while ($fgets(
      line, fd
  )) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(
            line,
            "%d %d %d %d %d %d %h",
            row.mode_sel,
            row.dec_sel,
            row.sound_value,
            row.lag,
            row.flags,
            row.length,
            row.content
        ) != 7) begin
      fail($sformatf("unparsed table line: %s", line));
      continue;
    end
    rows.push_back(row);
    lines_read++;
  end
  $fclose(fd);
  check(lines_read == 5373, $sformatf("table has %0d cases, expected 5373", lines_read));
  // the bench's formatter against the independent table, on every line
  mismatches = 0;
  foreach (rows[i]) begin
    dm_ref_model::format_content(9'(rows[i].lag), 2'(rows[i].flags), 2'(rows[i].mode_sel),
                                 2'(rows[i].dec_sel), 16'(rows[i].sound_value), text);
    if (text.size() != rows[i].length) mismatches++;
    else
      foreach (text[j])
      if (text[j] != rows[i].content[95-8*j-:8]) begin
        mismatches++;
        break;
      end
  end
  check(mismatches == 0, $sformatf("bench model and table disagree on %0d cases", mismatches));

  set_scan(short_scan());
  selected = 0;
  foreach (rows[i]) begin
    row = rows[i];
    if (mode_filter >= 0 && row.mode_sel != mode_filter) continue;
    if (sound_filter >= 0 && row.sound_value != sound_filter) continue;
    if (flags_filter == 0 && row.flags != 0) continue;
    if (flags_filter == 1 && row.flags == 0) continue;
    selected++;
    if (model.sound != row.sound_value) apb_write(`DM_REG_SOUND, row.sound_value, 4'hF, 0);
    if (model.fmt_mode != row.mode_sel || model.fmt_dec != row.dec_sel)
      apb_write(`DM_REG_FMT, {26'd0, 2'(row.dec_sel), 2'd0, 2'(row.mode_sel)}, 4'hF, 0);
    set_ctrl(0, 0, 0, 1);
    send_result(row.lag, 2'(row.flags));
    next_cycle(2);
    while (model.fmt_busy) next_cycle(1);
    // expected string: the table's content right-aligned in CH characters
    pad = model.chars_fit > row.length ? model.chars_fit - row.length : 0;
    for (int j = 0; j < 32; j++) want[j] = 8'h20;
    for (int j = 0; j < row.length; j++) want[pad+j] = row.content[95-8*j-:8];
    apb_read(`DM_REG_STATUS, rdata, 0);
    check(rdata[`DM_STATUS_TXT_PEND] && !rdata[`DM_STATUS_FMT_BUSY], $sformatf(
          "lag %0d: TXT_PEND not set after formatting (STATUS %h)", row.lag, rdata));
    apb_read(`DM_REG_TEXT_LEN, rdata, 0);
    check(rdata == pad + row.length, $sformatf(
          "mode %0d dec %0d sound %0d lag %0d flags %0d: TEXT_LEN %0d, expected %0d",
          row.mode_sel,
          row.dec_sel,
          row.sound_value,
          row.lag,
          row.flags,
          rdata,
          pad + row.length
          ));
    for (int w = 0; w < 8; w++) begin
      apb_read(`DM_TEXT_BASE + 12'(4 * w), rdata, 0);
      check(rdata == {want[4*w+3], want[4*w+2], want[4*w+1], want[4*w]}, $sformatf(
            "mode %0d dec %0d sound %0d lag %0d flags %0d: TEXT word %0d %h, expected %h",
            row.mode_sel,
            row.dec_sel,
            row.sound_value,
            row.lag,
            row.flags,
            w,
            rdata,
            {
              want[4*w+3], want[4*w+2], want[4*w+1], want[4*w]
            }
            ));
    end
    set_ctrl(1, 0, 0, 1);
    next_cycle(9 * slot_clocks(model.dead, model.scan_step) + 6);
  end
  check(selected > 0, "no table case selected");
  $display("fmt: %0d cases run (mode %0d, sound %0d, flags %0d)", selected, mode_filter,
           sound_filter, flags_filter);
  check(display.frames_compared >= selected, "one steady frame compared per case");
endtask

// ---------------------------------------------------------------------------------------
// formatter timing, queue and drops
task automatic case_fmt_timing();
  bit [31:0] rdata;
  longint t0, busy_rise, busy_fall, pend_rise, read_edge;
  bit seen_busy;
  watchdog_cycles = 3_000_000;
  set_scan(short_scan());
  wait_frames(1);
  // latency: STATUS read every two clocks, at both phases, from a port capture with EN 0
  busy_rise = -1;
  busy_fall = -1;
  pend_rise = -1;
  for (int phase = 0; phase < 2; phase++) begin
    set_ctrl(1, 0, 0, 1);
    wait_frames(2);
    set_ctrl(0, 0, 0, 1);
    next_cycle(2);
    t0 = cycle + 1;
    send_result(-100, 2'b00);
    next_cycle(phase);
    seen_busy = 0;
    for (int i = 0; i < 60; i++) begin
      read_edge = cycle;  // the read returns the state after this edge
      apb_read(`DM_REG_STATUS, rdata, 0);
      if (rdata[`DM_STATUS_FMT_BUSY] && !seen_busy) begin
        seen_busy = 1;
        if (busy_rise < 0 || read_edge - t0 < busy_rise) busy_rise = read_edge - t0;
      end
      if (!rdata[`DM_STATUS_FMT_BUSY] && seen_busy) begin
        if (busy_fall < 0 || read_edge - t0 < busy_fall) busy_fall = read_edge - t0;
        if (rdata[`DM_STATUS_TXT_PEND] && (pend_rise < 0 || read_edge - t0 < pend_rise))
          pend_rise = read_edge - t0;
        break;
      end
    end
  end
  check(busy_rise == 1, $sformatf(
        "formatter start %0d clocks after the capture, expected 1", busy_rise));
  check(busy_fall - busy_rise == `DM_FMT_CYCLES, $sformatf(
        "FMT_BUSY %0d clocks, expected 80", busy_fall - busy_rise));
  check(pend_rise == 81, $sformatf("TXT_PEND %0d clocks after the capture, expected 81", pend_rise
        ));
  $display("MEASURE dm_fmt_busy_clocks %0d (target 80)", busy_fall - busy_rise);
  $display("MEASURE dm_fmt_capture_to_pending_clocks %0d (specification 81)", pend_rise);

  // a queued result replaced while waiting is dropped; the last one is shown
  set_ctrl(1, 0, 0, 1);
  wait_frames(2);
  apb_write(`DM_REG_IRQ_STATUS, 32'h7, 4'hF, 0);
  apb_write(`DM_REG_IRQ_ENABLE, 32'h4, 4'hF, 0);
  set_ctrl(0, 0, 0, 1);
  send_result(10, 2'b00);
  next_cycle(90);
  send_result(20, 2'b00);
  next_cycle(5);
  check(!model.irq_status[2], "no drop yet");
  send_result(30, 2'b00);
  next_cycle(2);
  check(model.irq_status[2], "queued result replaced: DROP");
  read_expect(`DM_REG_RESULT, 32'd30, "RESULT holds the last capture");
  set_ctrl(1, 0, 0, 1);
  wait_text_shown();
  wait_frames(2);
  check(model.queue_lag == 30, "the last result was formatted");
  // a result at the start edge is queued without a drop
  apb_write(`DM_REG_IRQ_STATUS, 32'h7, 4'hF, 0);
  send_result(40, 2'b00);
  send_result(41, 2'b00);
  next_cycle(2);
  check(!model.irq_status[2], "a capture on the start edge is no drop");
  wait_text_shown();
  wait_frames(2);
  // port and RESULT write on the same edge: the port wins, DROP
  apb_write(`DM_REG_IRQ_STATUS, 32'h7, 4'hF, 0);
  fork
    apb_write(`DM_REG_RESULT, 32'd99, 4'hF, 0);
    begin
      next_cycle(1);
      send_result(-50, 2'b00);
    end
  join
  check(model.count_collision >= 1, "collision produced");
  read_expect(`DM_REG_RESULT, 32'h0000_01CE, "port result kept over the write");
  wait_text_shown();
  wait_frames(2);
  // TXT_SRC 0: captured only, the queue stays; no drop
  apb_write(`DM_REG_IRQ_STATUS, 32'h7, 4'hF, 0);
  set_ctrl(0, 0, 0, 1);
  send_result(1, 2'b00);
  next_cycle(100);
  send_result(2, 2'b00);
  next_cycle(2);
  set_ctrl(0, 0, 0, 0);
  send_result(3, 2'b00);
  apb_write(`DM_REG_RESULT, 32'h0001_0004, 4'hF, 0);
  next_cycle(2);
  check(!model.irq_status[2], "captures with TXT_SRC 0 are no drops");
  read_expect(`DM_REG_RESULT, 32'h0001_0004, "RESULT from a write");
  set_ctrl(1, 0, 0, 1);
  wait_text_shown();
  wait_frames(2);
  check(model.queue_lag == 2, "the queued result (2) is the one formatted");
  // TXT_SWAP on the edge the formatter starts is ignored
  set_ctrl(0, 0, 0, 1);
  fork
    send_result(55, 2'b00);
    apb_write(`DM_REG_CTRL, 32'h0000_0200, 4'hF, 0);
  join
  next_cycle(1);
  check(model.count_fmt > 0 && model.fmt_busy, "formatter started");
  check(!model.txt_pend, "TXT_SWAP ignored on the start edge");
  next_cycle(100);
  set_ctrl(1, 0, 0, 1);
  wait_text_shown();
  // FMT and SOUND written while busy: taken at the start only
  apb_write(`DM_REG_FMT, 32'h22, 4'hF, 0);
  send_result(146, 2'b00);
  next_cycle(3);
  apb_write(`DM_REG_FMT, 32'h10, 4'hF, 0);
  apb_write(`DM_REG_SOUND, 32'd15000, 4'hF, 0);
  wait_text_shown();
  wait_frames(2);
  // a burst of results on every clock, drops counted by the model
  for (int i = 0; i < 300; i++)
    send_result($urandom_range(0, 511) - 256, 2'($urandom_range(0, 5) == 0 ? 1 : 0));
  wait_text_shown();
  wait_frames(2);
  check(model.count_drop > 100, "burst dropped results");
  apb_write(`DM_REG_IRQ_ENABLE, 32'h0, 4'hF, 0);
endtask

// ---------------------------------------------------------------------------------------
// every listed glyph and some unlisted codes through the display
task automatic case_font();
  byte unsigned codes[$];
  int per_text;
  watchdog_cycles = 3_000_000;
  for (int c = 0; c < 256; c++) if (dm_ref_model::glyph_listed(8'(c))) codes.push_back(8'(c));
  check(codes.size() == 53, $sformatf("%0d listed glyphs in the bench table", codes.size()));
  codes.push_back(8'h00);
  codes.push_back(8'h22);
  codes.push_back(8'h61);
  codes.push_back(8'h80);
  codes.push_back(8'hFF);
  codes.push_back(8'hB4);
  codes.push_back(8'h3B);
  set_scan(short_scan());
  set_ctrl(1, 0, 0, 0);
  per_text = model.chars_fit;
  for (int first = 0; first < codes.size(); first += per_text) begin
    for (int w = 0; w < 8; w++) begin
      bit [31:0] word;
      word = 32'h2020_2020;
      for (int lane = 0; lane < 4; lane++)
      if (4 * w + lane < per_text && first + 4 * w + lane < codes.size())
        word[lane*8+:8] = codes[first+4*w+lane];
      apb_write(`DM_TEXT_BASE + 12'(4 * w), word, 4'hF, 0);
    end
    apb_write(`DM_REG_TEXT_LEN, per_text, 4'hF, 0);
    apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);
    wait_frames(2);
    next_cycle(2);
  end
  check(display.frames_compared >= 9, "font frames compared");
endtask

// ---------------------------------------------------------------------------------------
// scrolling: long software text, RATE 1, 3 and 0, shorter new text, pixel mode, results
task automatic case_scroll();
  bit [31:0] pos, pos_again;
  string long_text, short_text;
  watchdog_cycles = 6_000_000;
  set_scan(short_scan());
  set_ctrl(1, 0, 0, 0);
  long_text = "SCROLL 0123456789 ABCDEFGHIJKLMN";  // 32 characters
  write_text(long_text);
  apb_write(`DM_REG_SCROLL, 32'd1, 4'hF, 0);
  apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);
  wait_frames(2);
  read_expect(`DM_REG_STATUS, model.read_value(`DM_REG_STATUS), "STATUS");
  check(model.scrolling() == (6 * 32 > COLS), "SCROLLING for 32 characters");
  // a whole turn and a bit at RATE 1
  wait_frames(6 * 33 + 3);
  read_expect(`DM_REG_SCROLL_POS, model.read_value(`DM_REG_SCROLL_POS), "SCROLL_POS");
  apb_write(`DM_REG_SCROLL, 32'd3, 4'hF, 0);
  wait_frames(20);
  apb_write(`DM_REG_SCROLL, 32'd0, 4'hF, 0);
  wait_frames(1);
  apb_read(`DM_REG_SCROLL_POS, pos, 0);
  wait_frames(6);
  apb_read(`DM_REG_SCROLL_POS, pos_again, 0);
  check(pos == pos_again, "RATE 0 holds the offset");
  // run to a large offset, then a shorter scrolling text: the offset restarts from 0
  apb_write(`DM_REG_SCROLL, 32'd1, 4'hF, 0);
  while (model.scroll_off < 6 * 20) next_cycle(10);
  short_text = "SHORT TEXT 1";
  write_text(short_text);
  apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);
  wait_frames(1);
  next_cycle(2);
  if (6 * short_text.len() > COLS) begin
    apb_read(`DM_REG_SCROLL_POS, pos, 0);
    check(pos <= 1, $sformatf("offset restarted for a shorter text (SCROLL_POS %h)", pos));
  end
  wait_frames(10);
  // a text that fits: offset 0
  write_text("FIT");
  apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);
  wait_frames(2);
  read_expect(`DM_REG_SCROLL_POS, 32'h0, "offset 0 while the text fits");
  // a longer text again, scroll runs in pixel mode, then back to text
  write_text(long_text);
  apb_write(`DM_REG_CTRL, 32'h0000_0201, 4'hF, 0);
  wait_frames(5);
  set_ctrl(1, 0, 1, 0);
  wait_frames(5);
  set_ctrl(1, 0, 0, 0);
  wait_frames(5);
  // results that scroll (microseconds with two decimals): a stream keeps the offset
  apb_write(`DM_REG_FMT, 32'h21, 4'hF, 0);
  set_ctrl(1, 0, 0, 1);
  for (int i = 0; i < 12; i++) begin
    send_result(-146 + 25 * i, 2'b00);
    wait_text_shown();
    wait_frames(3);
  end
  apb_write(`DM_REG_SCROLL, 32'd2, 4'hF, 0);
  send_result(0, 2'b01);
  wait_text_shown();
  wait_frames(30);
  check(model.count_scroll_step > 250, "scroll steps made");
endtask

// ---------------------------------------------------------------------------------------
// pixel mode: double buffer, swaps, refused writes while pending, MODE at the boundary
task automatic case_pixel();
  bit [31:0] rdata;
  int npw;
  npw = (COLS + 3) / 4;
  watchdog_cycles = 3_000_000;
  set_scan(short_scan());
  set_ctrl(1, 0, 1, 1);
  for (int pass = 0; pass < 8; pass++) begin
    for (int w = 0; w < npw; w++) begin
      bit [31:0] word;
      case (pass)
        0: word = 32'hFFFF_FFFF;
        1: word = 32'h0102_0408 << (w % 4);
        2: word = 32'h5555_AAAA;
        default: word = $urandom;
      endcase
      apb_write(`DM_PIXEL_BASE + 12'(4 * w), word, 4'($urandom_range(1, 15)), 0);
    end
    apb_write(`DM_REG_CTRL, 32'h0000_0105, 4'hF, 0);
    check(model.pix_pend, "PIX_SWAP pending");
    apb_write(`DM_PIXEL_BASE, 32'h1234_5678, 4'hF, 1);
    apb_write(`DM_REG_CTRL, 32'h0000_0105, 4'hF, 0);  // a second request changes nothing
    wait_frames(1);
    next_cycle(2);
    read_expect(`DM_REG_STATUS, model.read_value(`DM_REG_STATUS), "STATUS after the swap");
    // the new back buffer holds the frame before
    for (int w = 0; w < npw; w++) apb_read(`DM_PIXEL_BASE + 12'(4 * w), rdata, 0);
    wait_frames(2);
  end
  // MODE switches with a swap pending
  for (int i = 0; i < 6; i++) begin
    apb_write(`DM_PIXEL_BASE + 12'(4 * (i % npw)), $urandom, 4'hF, 0);
    apb_write(`DM_REG_CTRL, {22'd0, 1'b0, 1'b1, 4'd0, 1'b1, 1'(i % 2), 1'b0, 1'b1}, 4'hF, 0);
    wait_frames(2);
    next_cycle(2);
  end
  check(model.count_pix_swap >= 10, "pixel swaps applied");
endtask

// ---------------------------------------------------------------------------------------
// brightness: every level on OE, the five named levels at the default STEP, BLANK, EN
task automatic case_bright();
  int levels[5] = '{0, 1, 32, 63, 64};
  int seen;
  int npw;
  npw = (COLS + 3) / 4;
  watchdog_cycles = 6_000_000;
  set_scan(short_scan());
  set_ctrl(1, 0, 1, 1);
  for (int w = 0; w < npw; w++) apb_write(`DM_PIXEL_BASE + 12'(4 * w), 32'hFFFF_FFFF, 4'hF, 0);
  apb_write(`DM_REG_CTRL, 32'h0000_0105, 4'hF, 0);
  wait_frames(2);
  display.oe_level_seen.delete();
  for (int level = 0; level <= 64; level++) begin
    apb_write(`DM_REG_BRIGHT, level, 4'hF, 0);
    wait_frames(2);
    next_cycle(slot_clocks(model.dead, model.scan_step) + 4);
    check(display.oe_level_seen.exists(level * model.scan_step), $sformatf(
          "BRIGHT %0d: no lit window with OE low %0d clocks", level, level * model.scan_step));
  end
  seen = 0;
  for (int level = 0; level <= 64; level++)
    if (display.oe_level_seen.exists(level * model.scan_step)) seen++;
  check(seen == 65, $sformatf("%0d brightness levels seen on OE, expected 65", seen));
  $display("MEASURE dm_brightness_levels %0d (target >= 64; specification 65)", seen);
  // the named levels at the default scan settings
  set_scan(`DM_SCAN_RESET);
  foreach (levels[i]) begin
    apb_write(`DM_REG_BRIGHT, levels[i], 4'hF, 0);
    wait_frames(2);
    next_cycle(slot_clocks(model.dead, model.scan_step) + 4);
    check(display.oe_level_seen.exists(levels[i] * 96), $sformatf("BRIGHT %0d at STEP 96", levels[i]
          ));
    $display("MEASURE dm_oe_low_clocks_bright_%0d %0d (formula BRIGHT*STEP at STEP 96)", levels[i],
             display.oe_level_seen.exists(levels[i] * 96) ? levels[i] * 96 : -1);
  end
  // pixel duty measured on the board model: lit clocks of a pixel over the frame period
  apb_write(`DM_REG_BRIGHT, 32, 4'hF, 0);
  wait_frames(3);
  check(display.last_steady_lit == 32 * 96, $sformatf(
        "pixel lit %0d clocks a frame, expected 3072", display.last_steady_lit));
  $display("MEASURE dm_pixel_duty_bright_32 %.4f (lit %0d of %0d clocks; formula 0.0615)",
           real'(display.last_steady_lit) / real'(display.frame_period_last),
           display.last_steady_lit, display.frame_period_last);
  // BLANK in the middle of a frame, then EN off and on at several phases
  set_scan(short_scan());
  apb_write(`DM_REG_BRIGHT, 40, 4'hF, 0);
  wait_frames(2);
  for (int i = 0; i < 6; i++) begin
    next_cycle($urandom_range(0, frame_clocks()));
    set_ctrl(1, 1, 1, 1);
    next_cycle($urandom_range(1, 3 * slot_clocks(model.dead, model.scan_step)));
    set_ctrl(1, 0, 1, 1);
  end
  wait_frames(2);
  for (int i = 0; i < 6; i++) begin
    next_cycle($urandom_range(0, frame_clocks()));
    set_ctrl(0, 0, 1, 1);
    next_cycle($urandom_range(1, 20));
    set_ctrl(1, 0, 1, 1);
    wait_frames(2);
  end
  check(display.frames_compared >= 60, "steady frames compared");
endtask

// ---------------------------------------------------------------------------------------
// register traffic around the frame boundary B and the slot-0 start P: writes completing at
// B - 3 .. B + 1 and P - 4 .. P - 1
longint last_boundary_edge = -1;
always @(posedge clk) begin
  #2;
  if (model != null && model.ev_boundary) last_boundary_edge = cycle;
end

task automatic write_completing_at(longint target_edge, bit [11:0] addr, bit [31:0] data);
  wait_edge(target_edge - 2);
  apb_write(addr, data, 4'hF, -1);
endtask

task automatic case_timing();
  longint boundary_edge, next_boundary, slot0_edge;
  int frame, slot;
  bit [31:0] scans[3];
  int npw;
  npw = (COLS + 3) / 4;
  watchdog_cycles = 4_000_000;
  scans[0] = short_scan();
  scans[1] = short_scan(3);
  scans[2] = {16'd3, 5'd0, 3'd1, 8'd2};
  set_scan(scans[0]);
  set_ctrl(1, 0, 0, 0);
  write_text("AB12");
  wait_frames(2);
  for (int offset = -3; offset <= 1; offset++) begin
    for (int what = 0; what < 5; what++) begin
      // steady settings for one frame, then one write placed by the predicted boundary
      wait_frames(1);
      next_cycle(1);
      boundary_edge = last_boundary_edge;
      frame = frame_clocks();
      next_boundary = boundary_edge + frame;
      case (what)
        0: begin  // text swap
          if (!model.txt_pend && !model.txt_src) begin
            write_text(offset % 2 == 0 ? "TXT12345" : "XY");
            write_completing_at(next_boundary + offset, `DM_REG_CTRL, 32'h0000_0201);
          end
        end
        1: begin  // pixel swap with the mode
          apb_write(`DM_PIXEL_BASE, $urandom, 4'hF, -1);
          write_completing_at(next_boundary + offset, `DM_REG_CTRL, {
                              22'd0, 2'b01, 4'd0, 1'b0, 1'(model.mode ^ 1'b1), 2'b01});
        end
        2:
        write_completing_at(next_boundary + offset, `DM_REG_CTRL, {
                            28'd0, 1'b0, 1'(model.mode ^ 1'b1), 2'b01});
        3: write_completing_at(next_boundary + offset, `DM_REG_BRIGHT, $urandom_range(0, 64));
        default: write_completing_at(next_boundary + offset, `DM_REG_SCROLL, $urandom_range(0, 2));
      endcase
      wait_frames(2);
      next_cycle(2);
    end
  end
  // SCAN and BRIGHT written just before and after the slot-0 shadow point P - 3
  for (int offset = -5; offset <= 0; offset++) begin
    wait_frames(1);
    next_cycle(1);
    // slot 0 starts on the pins one slot (of the old frame's row 7) after B + 1
    slot0_edge = last_boundary_edge + 1 + slot_clocks(model.frame_dead, model.frame_step);
    write_completing_at(slot0_edge + offset, `DM_REG_SCAN, scans[(offset+6)%3]);
    wait_frames(2);
    next_cycle(2);
    write_completing_at(last_boundary_edge + 1 + slot_clocks(model.frame_dead, model.frame_step
                        ) + offset, `DM_REG_BRIGHT, $urandom_range(0, 64));
    wait_frames(2);
  end
  // EN off and on at every phase of a short slot window
  set_scan(scans[0]);
  for (int offset = 0; offset < 12; offset++) begin
    wait_frames(1);
    next_cycle(offset * 7 + 1);
    set_ctrl(0, 0, model.mode, 0);
    next_cycle(offset % 4);
    set_ctrl(1, 0, model.mode, 0);
  end
  wait_frames(3);
  check(model.count_text_swap + model.count_pix_swap >= 8, "swaps applied");
endtask

// ---------------------------------------------------------------------------------------
// underrun: shifts longer than the slot, the exact limit 2 H COLS = DEAD + 64 STEP, and back
task automatic case_underrun();
  longint latches_before, underruns_before;
  int need;
  watchdog_cycles = 3_000_000;
  set_ctrl(1, 0, 1, 1);
  for (int w = 0; w < (COLS + 3) / 4; w++)
    apb_write(`DM_PIXEL_BASE + 12'(4 * w), $urandom, 4'hF, 0);
  apb_write(`DM_REG_CTRL, 32'h0000_0105, 4'hF, 0);
  apb_write(`DM_REG_IRQ_ENABLE, 32'h2, 4'hF, 0);
  // H = 1: 2 COLS clocks of shift; STEP 1 leaves DEAD + 64
  need = 2 * COLS;
  for (int dead_value = need - 64 - 2; dead_value <= need - 64 + 1; dead_value++) begin
    if (dead_value < 1 || dead_value > 255) continue;
    apb_write(`DM_REG_IRQ_STATUS, 32'h7, 4'hF, 0);
    set_scan({16'd1, 5'd0, 3'd0, 8'(dead_value)});
    wait_frames(3);
    latches_before   = display.latches_seen;
    underruns_before = model.count_underrun;
    wait_frames(2);
    if (dead_value + 64 < need) begin
      check(display.latches_seen == latches_before, $sformatf(
            "DEAD %0d: latch in an underrun", dead_value));
      check(model.irq_status[1] && irq, "UNDERRUN status and irq");
    end else begin
      check(display.latches_seen > latches_before, $sformatf(
            "DEAD %0d: ready slots latch", dead_value));
      check(model.count_underrun == underruns_before, "no underrun with the shift in time");
    end
  end
  // the spec's example (DEAD 1, STEP 1, H 1)
  set_scan(32'h0001_0001);
  wait_frames(3);
  apb_write(`DM_REG_IRQ_STATUS, 32'h7, 4'hF, 0);
  wait_frames(1);
  check(COLS > 32 ? model.irq_status[1] : 1'b1, "UNDERRUN at DEAD 1, STEP 1, H 1");
  // H = 2 at the limit
  set_scan(
      {16'd2, 5'd0, 3'd1, 8'(4 * COLS > 128 + 255 ? 255 : (4 * COLS > 129 ? 4 * COLS - 128 : 2))});
  wait_frames(3);
  set_scan(
      {16'd2, 5'd0, 3'd1, 8'(4 * COLS > 128 + 255 ? 255 : (4 * COLS > 129 ? 4 * COLS - 129 : 2))});
  wait_frames(3);
  set_scan(short_scan());
  wait_frames(3);
  check(model.count_underrun > 0, "underruns produced");
  apb_write(`DM_REG_IRQ_ENABLE, 32'h0, 4'hF, 0);
  apb_write(`DM_REG_IRQ_STATUS, 32'h7, 4'hF, 0);
endtask

// ---------------------------------------------------------------------------------------
// reset in operation: during shifts, formatting, pending swaps, blanking
task automatic case_reset();
  watchdog_cycles = 4_000_000;
  for (int i = 0; i < 24; i++) begin
    set_scan(i % 3 == 0 ? `DM_SCAN_RESET : short_scan(2 + i % 4));
    apb_write(`DM_REG_IRQ_ENABLE, 32'h7, 4'hF, 0);
    case (i % 4)
      0: begin  // during formatting
        send_result($urandom_range(0, 292) - 146, 2'b00);
        next_cycle($urandom_range(1, 79));
      end
      1: begin  // with a pixel swap pending in pixel mode
        set_ctrl(1, 0, 1, 1);
        apb_write(`DM_PIXEL_BASE, $urandom, 4'hF, 0);
        apb_write(`DM_REG_CTRL, 32'h0000_0105, 4'hF, 0);
        next_cycle($urandom_range(0, 3 * slot_clocks(model.dead, model.scan_step)));
      end
      2: begin  // blanking, text pending
        set_ctrl(1, 1, 0, 0);
        write_text("RESET");
        apb_write(`DM_REG_CTRL, 32'h0000_0203, 4'hF, 0);
        next_cycle($urandom_range(0, 2 * slot_clocks(model.dead, model.scan_step)));
      end
      default: begin  // anywhere in the scan
        send_result($urandom_range(0, 292) - 146, 2'b00);
        wait_frames(1);
        next_cycle($urandom_range(0, 8 * slot_clocks(model.dead, model.scan_step)));
      end
    endcase
    do_reset($urandom_range(1, 4));
    read_expect(`DM_REG_CTRL, `DM_CTRL_RESET, "CTRL after reset");
    read_expect(`DM_REG_SCAN, `DM_SCAN_RESET, "SCAN after reset");
    read_expect(`DM_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    read_expect(`DM_REG_TEXT_LEN, 32'h0, "TEXT_LEN after reset");
    read_expect(`DM_REG_STATUS, 32'h1, "STATUS after reset");
    read_expect(`DM_REG_FRAME_COUNT, 32'h1, "FRAME_COUNT after reset");
    set_scan(short_scan());
    send_result(i, 2'b00);
    wait_text_shown();
    wait_frames(2);
  end
  check(reset_count >= 25, "resets made");
endtask

// ---------------------------------------------------------------------------------------
// random register traffic and results on a fixed seed
bit random_results_on = 1'b0;
int result_stream_id = 0;

task automatic random_result_stream(int stream_id);
  while (random_results_on && stream_id == result_stream_id) begin
    if ($urandom_range(0, 99) < 4) begin
      int flags_draw;
      flags_draw = $urandom_range(0, 9);
      send_result($urandom_range(0, 1) ? $urandom_range(0, 292) - 146 : $urandom_range(0, 511
                  ) - 256, flags_draw == 0 ? 2'b01 : flags_draw == 1 ? 2'($urandom_range(2, 3
                  )) : 2'b00);
      next_cycle($urandom_range(0, 400));
    end else begin
      next_cycle(1);
    end
  end
endtask

function bit [31:0] random_scan();
  int dead_value, div_value, step_value;
  // refused values: DEAD 0, STEP 0, DEAD below H (a random accepted word could make a
  // frame of millions of clocks)
  case ($urandom_range(
      0, 19
  ))
    0: return {16'($urandom_range(1, 65535)), 5'd0, 3'($urandom), 8'd0};
    1: return {16'd0, 5'd0, 3'd0, 8'($urandom_range(1, 255))};
    2: return {16'($urandom_range(1, 3)), 5'd0, 3'd7, 8'($urandom_range(1, 7))};
    default: ;
  endcase
  div_value  = $urandom_range(0, 2);
  dead_value = $urandom_range(div_value + 1, div_value + 4);
  step_value = $urandom_range(1, 2 * COLS * (div_value + 1) / 64 + 2);
  return {16'(step_value), 5'd0, 3'(div_value), 8'(dead_value)};
endfunction

task automatic case_random();
  int ops, draw, npw;
  bit [31:0] rdata, data;
  bit [11:0] addr;
  if (!$value$plusargs("ops=%d", ops)) ops = 4000;
  watchdog_cycles = longint'(ops) * 400 + 2_000_000;
  void'($value$plusargs("watchdog=%d", watchdog_cycles));
  npw = (COLS + 3) / 4;
  set_scan(short_scan());
  random_results_on = 1'b1;
  result_stream_id++;
  fork
    random_result_stream(result_stream_id);
  join_none
  for (int op = 0; op < ops; op++) begin
    draw = $urandom_range(0, 999);
    data = $urandom;
    if (draw < 120) begin
      // CTRL: EN mostly on, the rest random, swaps random
      data = {
        22'd0,
        1'($urandom_range(0, 3) == 0),
        1'($urandom_range(0, 3) == 0),
        4'd0,
        1'($urandom_range(0, 1)),
        1'($urandom_range(0, 1)),
        1'($urandom_range(0, 15) == 0),
        1'($urandom_range(0, 15) != 0)
      };
      apb_write(`DM_REG_CTRL, data, $urandom_range(0, 7) == 0 ? 4'($urandom) : 4'hF);
    end else if (draw < 170) apb_write(`DM_REG_SCAN, random_scan(), 4'hF);
    else if (draw < 220) apb_write(`DM_REG_BRIGHT, $urandom_range(0, 70), 4'hF);
    else if (draw < 250) apb_write(`DM_REG_SCROLL, $urandom_range(0, 3), 4'hF);
    else if (draw < 290) apb_write(`DM_REG_FMT, {26'd0, 2'($urandom), 2'd0, 2'($urandom)}, 4'hF);
    else if (draw < 320) begin
      case ($urandom_range(
          0, 4
      ))
        0: data = 0;
        1: data = 1;
        2: data = 65535;
        default: data = $urandom_range(1, 65535);
      endcase
      apb_write(`DM_REG_SOUND, data, 4'($urandom));
    end else if (draw < 360) apb_write(`DM_REG_RESULT, data, 4'hF);
    else if (draw < 400) apb_write(`DM_REG_TEXT_LEN, $urandom_range(0, 40), 4'hF);
    else if (draw < 500) begin
      for (int lane = 0; lane < 4; lane++)
      data[lane*8+:8] = $urandom_range(0, 9) == 0 ? 8'($urandom) : 8'($urandom_range(8'h20, 8'h5A));
      apb_write(`DM_TEXT_BASE + 12'(4 * $urandom_range(0, 7)), data, 4'($urandom));
    end else if (draw < 580)
      apb_write(`DM_PIXEL_BASE + 12'(4 * $urandom_range(0, npw - 1)), data, 4'($urandom));
    else if (draw < 600) apb_write(`DM_REG_IRQ_ENABLE, data, 4'hF);
    else if (draw < 630) apb_write(`DM_REG_IRQ_STATUS, data, 4'hF);
    else if (draw < 640) begin
      addr = 12'($urandom);
      apb_write(addr, data, 4'($urandom));
    end else if (draw < 850) begin
      addr = $urandom_range(0, 3) == 0 ? 12'($urandom) :
          $urandom_range(0, 1) ? 12'(4 * $urandom_range(0, 13)) : $urandom_range(0, 1) ?
          12'h100 + 12'(4 * $urandom_range(0, 7)) : 12'h400 + 12'(4 * $urandom_range(0, npw - 1));
      apb_read(addr, rdata);
    end else if (draw < 990) next_cycle($urandom_range(1, 600));
    else if (draw < 994) begin
      // a frame boundary comes only while EN is 1
      if (model.en) wait_frames(1);
      else next_cycle(frame_clocks());
    end else begin
      random_results_on = 1'b0;
      next_cycle(2);
      do_reset($urandom_range(1, 3));
      set_scan(short_scan());
      random_results_on = 1'b1;
      result_stream_id++;
      fork
        random_result_stream(result_stream_id);
      join_none
    end
  end
  random_results_on = 1'b0;
  next_cycle(1000);
  check(model.count_boundary > 20, "frames ran");
  check(model.count_fmt > 10, "results formatted");
  check(model.count_refused > 50, "refusals made");
endtask
