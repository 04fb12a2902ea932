// Model of the LED board behind the pins (doc/dotmatrix.rst sections 3 and 5): the column
// shift-register chain with its output latch, the row switches and OE. It rebuilds each
// latched row, integrates the clocks each pixel is lit per frame, checks the blanking rules
// on the pins, and compares each latched row and each steady frame with the reference.

class dm_display_model;
  int cols;
  bit chain[256];  // chain stage s
  bit latched[256];  // latch output, by column
  bit prev_sclk, prev_latch, prev_sdata, prev_oe_n;
  bit [7:0] prev_row;
  int dark_run;
  int last_lit_row;
  int rises_in_slot, rises_prev_slot;
  int lit_time[8][256];
  int oe_low_run;
  bit frame_open, frame_steady;
  int frame_bright, frame_step;
  int row_image[8];
  longint row0_rise_prev;
  longint frame_period_last;
  int periods_seen;
  bit oe_level_seen[int];
  int errors;
  longint rows_compared, frames_compared, latches_seen, pixels_lit;
  int last_steady_lit;  // largest per-pixel lit time of the last steady frame
  bit window_lit;
  int window_oe_low;

  function new(int cols_value);
    cols = cols_value;
    clear();
  endfunction

  function void clear();
    prev_sclk = 0;
    prev_latch = 0;
    prev_sdata = 0;
    prev_oe_n = 1;
    prev_row = '0;
    dark_run = 1 << 20;
    last_lit_row = -1;
    rises_in_slot = 0;
    rises_prev_slot = -1;
    frame_open = 0;
    oe_low_run = 0;
    row0_rise_prev = -1;
    window_lit = 0;
    window_oe_low = 0;
  endfunction

  function void error(longint cycle, string text);
    errors++;
    if (errors <= 20) $display("ERROR display cycle %0d: %s", cycle, text);
  endfunction

  // one clock: the pins after an edge, with the reference's slot state of the same clock
  function void step(longint cycle, bit sdata, bit sclk, bit latch, bit oe_n, bit [7:0] row,
                     dm_pins_t slot, dm_ref_model model);
    int lit_row;
    // frame framing by the reference's pin slots: a frame is the slots of rows 0..7
    if (slot.active && slot.k == 0) begin
      rises_prev_slot = rises_in_slot;
      rises_in_slot   = 0;
      if (slot.slot_row == 0) begin
        frame_open   = 1;
        frame_steady = 1;
        frame_bright = slot.bright;
        frame_step   = slot.step;
        for (int r = 0; r < 8; r++) for (int x = 0; x < cols; x++) lit_time[r][x] = 0;
      end
      if (slot.slot_row >= 0) row_image[slot.slot_row] = slot.lit_image;
    end
    if (!slot.active) frame_open = 0;
    if (frame_open && (!slot.ready || slot.blank)) frame_steady = 0;

    // the chain shifts on a rising shift clock; column 0 goes in first
    if (sclk && !prev_sclk) begin
      for (int s = cols - 1; s > 0; s--) chain[s] = chain[s-1];
      chain[0] = sdata;
      rises_in_slot++;
    end
    if (sclk && prev_sclk && sdata != prev_sdata)
      error(cycle, "column data changed with the shift clock high");

    // the latch copies the chain: chain stage cols-1-b drives column b
    if (latch && !prev_latch) begin
      latches_seen++;
      for (int x = 0; x < cols; x++) latched[x] = chain[cols-1-x];
      if (rises_prev_slot != cols)
        error(cycle, $sformatf("latch after %0d shift clock rises, not %0d", rises_prev_slot, cols
              ));
      if (slot.slot_row >= 0) begin
        int bad;
        bad = 0;
        for (int x = 0; x < cols; x++)
        if (latched[x] != model.image_bit(slot.lit_image, slot.slot_row, x)) bad++;
        rows_compared++;
        if (bad != 0) begin
          string seen_bits, want_bits;
          seen_bits = "";
          want_bits = "";
          for (int x = 0; x < cols; x++) begin
            seen_bits = {seen_bits, latched[x] ? "#" : "."};
            want_bits = {want_bits, model.image_bit(slot.lit_image, slot.slot_row, x) ? "#" : "."};
          end
          error(cycle, $sformatf(
                "row %0d latched with %0d pixels unlike the image:\n  seen %s\n  want %s",
                slot.slot_row,
                bad,
                seen_bits,
                want_bits
                ));
        end
      end
    end
    if (latch && (row != 0 || !oe_n)) error(cycle, "latch while a row is lit or OE is low");

    // blanking rules
    if (!$onehot0(row)) error(cycle, $sformatf("row lines %b: more than one high", row));
    if (!oe_n && row == 0) error(cycle, "OE low with every row line dark");
    if (row != 0 && prev_row != 0 && row != prev_row)
      error(cycle, "row lines changed from one lit row to another with no dark cycle");
    lit_row = -1;
    for (int r = 0; r < 8; r++) if (row[r]) lit_row = r;
    if (row != 0 && prev_row == 0) begin
      if (lit_row != last_lit_row && last_lit_row >= 0 && dark_run < slot.dead)
        error(cycle, $sformatf(
              "row %0d lit after %0d dark clocks, DEAD is %0d", lit_row, dark_run, slot.dead));
      if (lit_row == 0) begin
        if (row0_rise_prev >= 0) begin
          frame_period_last = cycle - row0_rise_prev;
          periods_seen++;
        end
        row0_rise_prev = cycle;
      end
      window_lit = 1;
      window_oe_low = 0;
    end
    if (row == 0 && prev_row != 0 && window_lit) begin
      oe_level_seen[window_oe_low] = 1;
      window_lit = 0;
    end
    if (row == 0) dark_run++;
    else begin
      dark_run = 0;
      last_lit_row = lit_row;
    end

    // lit time of each pixel: row line high, OE low, latched bit 1
    if (lit_row >= 0 && !oe_n) begin
      window_oe_low++;
      for (int x = 0; x < cols; x++)
      if (latched[x]) begin
        lit_time[lit_row][x]++;
        pixels_lit++;
      end
    end

    // a frame closes at the last clock of its row-7 slot
    if (frame_open && slot.active && slot.slot_row == 7 &&
        slot.k == 2 * slot.dead + 64 * slot.step - 1) begin
      close_frame(cycle, model);
      frame_open = 0;
    end

    prev_sclk  = sclk;
    prev_latch = latch;
    prev_sdata = sdata;
    prev_oe_n  = oe_n;
    prev_row   = row;
  endfunction

  // a frame in which every slot was ready and never blanked: each pixel lit BRIGHT x STEP
  // clocks if its image bit is 1, else 0
  function void close_frame(longint cycle, dm_ref_model model);
    int bad, want;
    if (!frame_steady) return;
    bad = 0;
    for (int r = 0; r < 8; r++)
    for (int x = 0; x < cols; x++) begin
      want = model.image_bit(row_image[r], r, x) ? frame_bright * frame_step : 0;
      if (lit_time[r][x] != want) bad++;
    end
    frames_compared++;
    last_steady_lit = 0;
    for (int r = 0; r < 8; r++)
    for (int x = 0; x < cols; x++)
    if (lit_time[r][x] > last_steady_lit) last_steady_lit = lit_time[r][x];
    if (bad != 0) error(cycle, $sformatf("frame lit time wrong on %0d pixels", bad));
  endfunction
endclass
