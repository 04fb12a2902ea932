// Cycle-accurate reference model of dotmatrix, written from doc/dotmatrix.rst: registers and
// refusals, result capture and queue, formatter timing and strings, text and pixel buffers,
// frame boundary, scrolling, scanner slots and the pins two clocks after the slot state.
// step() takes the inputs sampled at one clock edge and gives the outputs after it.

// Pins of one clock, with the slot state they come from (for the display model's checks).
typedef struct {
  bit       active;
  int       slot_row;   // -1 the priming slot, else the row lit in the slot
  int       k;          // slot cycle
  bit       ready;
  int       dead;
  int       step;
  int       hold;       // H = SHIFT_DIV + 1
  int       bright;
  bit       blank;
  int       lit_image;  // image number of the rows latched in this slot
  bit       sdata;
  bit       sclk;
  bit       latch;
  bit       oe_n;
  bit [7:0] row;
} dm_pins_t;

class dm_ref_model;
  int cols;
  int chars_fit;  // CH
  int pixel_words;  // NPW

  // registers
  bit en, blank, mode, txt_src;
  bit [2:0] irq_enable, irq_status;
  bit [7:0] dead;
  bit [2:0] shift_div;
  bit [15:0] scan_step;
  bit [6:0] bright;
  bit [7:0] rate;
  bit [1:0] fmt_mode, fmt_dec;
  bit [15:0] sound;
  bit [8:0] res_lag;
  bit [1:0] res_flags;
  bit [31:0] frame_count;
  bit irq;

  // buffers, swaps, mode in use, scroll
  byte unsigned text_buf[2][32];
  int text_len[2];
  bit text_front;
  bit txt_pend;
  byte unsigned pix_buf[2][256];
  bit pix_front;
  bit pix_pend;
  bit mode_use;
  int scroll_off;
  int scroll_cnt;

  // result queue and formatter
  bit res_new;
  bit [8:0] queue_lag;
  bit [1:0] queue_flags;
  bit fmt_busy;
  int fmt_count;
  byte unsigned fmt_string[32];
  int fmt_length;

  // scanner (internal slot state, one edge before the pin pipeline)
  bit run;
  int slot_row;
  int slot_k;
  bit slot_ready;
  int frame_dead, frame_step, frame_hold, frame_bright;
  bit boundary_due;
  bit underrun_due;
  int shift_image;  // image number read by the current slot's shift
  int lit_image;  // image number of the rows latched in the current slot

  // images: the one in force and a short history by image number
  int image_count;
  byte unsigned image_hist[8][256];

  // pin pipeline and APB response flops
  dm_pins_t pin_stage0, pin_stage1, pins;
  bit [31:0] prdata;
  bit pslverr;
  bit prdata_known;  // 0 while PRDATA is a TEXT or TEXT_LEN read during formatting
  bit access_refused;
  bit access_unknown;

  // events of the last step (for the bench's coverage counts and measurements)
  bit ev_boundary, ev_underrun, ev_drop, ev_fmt_start, ev_fmt_done, ev_capture, ev_refused;
  bit ev_text_swap, ev_pix_swap;
  longint count_boundary, count_underrun, count_drop, count_fmt, count_refused;
  longint count_text_swap, count_pix_swap, count_scroll_step, count_collision;

  function new(int cols_value);
    cols = cols_value;
    chars_fit = cols / 6;
    if (chars_fit > 32) chars_fit = 32;
    pixel_words = (cols + 3) / 4;
    reset_all();
  endfunction

  // ---------------------------------------------------------------------------------------
  // font table, typed from section 11: {col4, col3, col2, col1, col0}
  static function bit [39:0] glyph(byte unsigned code);
    case (code)
      8'h20:   glyph = 40'h00_00_00_00_00;
      8'h21:   glyph = 40'h00_00_5F_00_00;
      8'h25:   glyph = 40'h62_64_08_13_23;
      8'h2B:   glyph = 40'h08_08_3E_08_08;
      8'h2D:   glyph = 40'h08_08_08_08_08;
      8'h2E:   glyph = 40'h00_00_60_60_00;
      8'h2F:   glyph = 40'h02_04_08_10_20;
      8'h30:   glyph = 40'h3E_45_49_51_3E;
      8'h31:   glyph = 40'h00_40_7F_42_00;
      8'h32:   glyph = 40'h46_49_51_61_42;
      8'h33:   glyph = 40'h31_4B_45_41_21;
      8'h34:   glyph = 40'h10_7F_12_14_18;
      8'h35:   glyph = 40'h39_45_45_45_27;
      8'h36:   glyph = 40'h30_49_49_4A_3C;
      8'h37:   glyph = 40'h03_05_09_71_01;
      8'h38:   glyph = 40'h36_49_49_49_36;
      8'h39:   glyph = 40'h1E_29_49_49_06;
      8'h3A:   glyph = 40'h00_00_36_36_00;
      8'h3C:   glyph = 40'h00_41_22_14_08;
      8'h3D:   glyph = 40'h14_14_14_14_14;
      8'h3E:   glyph = 40'h08_14_22_41_00;
      8'h3F:   glyph = 40'h06_09_51_01_02;
      8'h41:   glyph = 40'h7E_11_11_11_7E;
      8'h42:   glyph = 40'h36_49_49_49_7F;
      8'h43:   glyph = 40'h22_41_41_41_3E;
      8'h44:   glyph = 40'h1C_22_41_41_7F;
      8'h45:   glyph = 40'h41_49_49_49_7F;
      8'h46:   glyph = 40'h01_09_09_09_7F;
      8'h47:   glyph = 40'h7A_49_49_41_3E;
      8'h48:   glyph = 40'h7F_08_08_08_7F;
      8'h49:   glyph = 40'h00_41_7F_41_00;
      8'h4A:   glyph = 40'h01_3F_41_40_20;
      8'h4B:   glyph = 40'h41_22_14_08_7F;
      8'h4C:   glyph = 40'h40_40_40_40_7F;
      8'h4D:   glyph = 40'h7F_02_0C_02_7F;
      8'h4E:   glyph = 40'h7F_10_08_04_7F;
      8'h4F:   glyph = 40'h3E_41_41_41_3E;
      8'h50:   glyph = 40'h06_09_09_09_7F;
      8'h51:   glyph = 40'h5E_21_51_41_3E;
      8'h52:   glyph = 40'h46_29_19_09_7F;
      8'h53:   glyph = 40'h31_49_49_49_46;
      8'h54:   glyph = 40'h01_01_7F_01_01;
      8'h55:   glyph = 40'h3F_40_40_40_3F;
      8'h56:   glyph = 40'h1F_20_40_20_1F;
      8'h57:   glyph = 40'h3F_40_38_40_3F;
      8'h58:   glyph = 40'h63_14_08_14_63;
      8'h59:   glyph = 40'h07_08_70_08_07;
      8'h5A:   glyph = 40'h43_45_49_51_61;
      8'h6D:   glyph = 40'h78_04_18_04_7C;
      8'h70:   glyph = 40'h08_14_14_14_7C;
      8'h73:   glyph = 40'h20_54_54_54_48;
      8'hB5:   glyph = 40'h20_1C_20_20_7C;
      default: glyph = 40'h7F_7F_7F_7F_7F;  // block, also code 0x7F
    endcase
  endfunction

  static function bit glyph_listed(byte unsigned code);
    return glyph(code) != 40'h7F_7F_7F_7F_7F || code == 8'h7F;
  endfunction

  // ---------------------------------------------------------------------------------------
  // formatter content of section 7.2 and 7.3 (before right alignment)
  static function void format_content(bit [8:0] lag, bit [1:0] flags, bit [1:0] mode_sel,
                                      bit [1:0] dec_sel, bit [15:0] sound_value,
                                      ref byte unsigned text[$]);
    longint value, half, rounded, divisor, int_part, frac_part;
    int lag_value, mag, dropped, dec_used;
    string digits;
    text.delete();
    if (flags[1]) begin
      digits = "NO RESULT";
      foreach (digits[i]) text.push_back(digits[i]);
      return;
    end
    if (flags[0]) begin
      digits = "OUT OF RANGE";
      foreach (digits[i]) text.push_back(digits[i]);
      return;
    end
    lag_value = $signed(lag);
    mag = lag_value < 0 ? -lag_value : lag_value;
    dec_used = mode_sel == 2'd0 ? 0 : int'(dec_sel);
    case (mode_sel)
      2'd0: begin
        value   = mag;
        dropped = 0;
      end
      2'd1: begin
        value   = longint'(mag) * 2272;
        dropped = 2 - dec_used;
      end
      default: begin
        value   = longint'(mag) * longint'(sound_value) * 2272;
        dropped = 6 - dec_used;
      end
    endcase
    divisor = 1;
    repeat (dropped) divisor = divisor * 10;
    half = dropped > 0 ? 5 * (divisor / 10) : 0;
    rounded = (value + half) / divisor;
    divisor = 1;
    repeat (dec_used) divisor = divisor * 10;
    int_part  = rounded / divisor;
    frac_part = rounded % divisor;
    if (lag_value < 0 && rounded > 0) text.push_back(8'h2D);
    digits = $sformatf("%0d", int_part);
    foreach (digits[i]) text.push_back(digits[i]);
    if (dec_used > 0) begin
      text.push_back(8'h2E);
      if (dec_used == 2) digits = $sformatf("%02d", frac_part);
      else digits = $sformatf("%01d", frac_part);
      foreach (digits[i]) text.push_back(digits[i]);
    end
    case (mode_sel)
      2'd0: begin
        text.push_back(8'h73);
        text.push_back(8'h6D);
        text.push_back(8'h70);
      end
      2'd1: begin
        text.push_back(8'hB5);
        text.push_back(8'h73);
      end
      default: begin
        text.push_back(8'h6D);
        text.push_back(8'h6D);
      end
    endcase
  endfunction

  // the string written to the back buffer: content right-aligned in CH characters
  function void format_string(bit [8:0] lag, bit [1:0] flags, bit [1:0] mode_sel, bit [1:0] dec_sel,
                              bit [15:0] sound_value, ref byte unsigned text[32], ref int length);
    byte unsigned content[$];
    int pad;
    format_content(lag, flags, mode_sel, dec_sel, sound_value, content);
    pad = chars_fit > content.size() ? chars_fit - content.size() : 0;
    length = pad + content.size();
    for (int i = 0; i < 32; i++) text[i] = 8'h20;
    foreach (content[i]) text[pad+i] = content[i];
  endfunction

  // ---------------------------------------------------------------------------------------
  function void reset_all();
    en = 1'b1;
    blank = 1'b0;
    mode = 1'b0;
    txt_src = 1'b1;
    irq_enable = '0;
    irq_status = '0;
    dead = 8'd50;
    shift_div = 3'd1;
    scan_step = 16'd96;
    bright = 7'd32;
    rate = 8'd40;
    fmt_mode = 2'd1;
    fmt_dec = 2'd0;
    sound = 16'd3430;
    res_lag = '0;
    res_flags = 2'b10;
    frame_count = '0;
    irq = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 32; i++) text_buf[b][i] = 8'h20;
      text_len[b] = 0;
      for (int i = 0; i < 256; i++) pix_buf[b][i] = 8'h00;
    end
    text_front = 1'b0;
    pix_front = 1'b0;
    txt_pend = 1'b0;
    pix_pend = 1'b0;
    mode_use = 1'b0;
    scroll_off = 0;
    scroll_cnt = 0;
    res_new = 1'b0;
    queue_lag = '0;
    queue_flags = '0;
    fmt_busy = 1'b0;
    fmt_count = 0;
    run = 1'b0;
    slot_row = -1;
    slot_k = 0;
    slot_ready = 1'b0;
    boundary_due = 1'b0;
    underrun_due = 1'b0;
    image_count = 0;
    shift_image = 0;
    lit_image = 0;
    compute_image(0);
    pin_stage0 = idle_pins();
    pin_stage1 = idle_pins();
    pins = idle_pins();
    prdata = '0;
    pslverr = 1'b0;
    prdata_known = 1'b1;
    access_refused = 1'b0;
    access_unknown = 1'b0;
  endfunction

  static function dm_pins_t idle_pins();
    dm_pins_t idle;
    idle.active = 1'b0;
    idle.slot_row = -1;
    idle.k = 0;
    idle.ready = 1'b0;
    idle.dead = 0;
    idle.step = 0;
    idle.hold = 0;
    idle.bright = 0;
    idle.blank = 1'b0;
    idle.lit_image = 0;
    idle.sdata = 1'b0;
    idle.sclk = 1'b0;
    idle.latch = 1'b0;
    idle.oe_n = 1'b1;
    idle.row = '0;
    return idle;
  endfunction

  function int front_len();
    return text_len[text_front];
  endfunction

  function bit scrolling();
    return 6 * front_len() > cols;
  endfunction

  // column byte x of the image from the front buffers, the mode in use and the offset
  function byte unsigned column_byte(int x);
    int virt, char_index, gcol, length;
    bit [39:0] glyph_bits;
    if (mode_use) return pix_buf[pix_front][x];
    length = front_len();
    virt = scrolling() ? (scroll_off + x) % (6 * (length + 1)) : x;
    char_index = virt / 6;
    gcol = virt % 6;
    if (gcol > 4 || char_index >= length) return 8'h00;
    glyph_bits = glyph(text_buf[text_front][char_index]);
    return glyph_bits[gcol*8+:8];
  endfunction

  function void compute_image(int number);
    for (int x = 0; x < cols; x++) image_hist[number%8][x] = column_byte(x);
  endfunction

  function bit image_bit(int number, int row_index, int x);
    byte unsigned column;
    column = image_hist[number%8][x];
    return column[row_index];
  endfunction

  // ---------------------------------------------------------------------------------------
  // register file: decode, read values and refusals (setup phase, state before the edge)
  function bit mapped(bit [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= 12'h034) return 1'b1;
    if (addr >= 12'h100 && addr <= 12'h11C) return 1'b1;
    if (addr >= 12'h400 && addr < 12'h400 + 4 * pixel_words) return 1'b1;
    return 1'b0;
  endfunction

  function bit [31:0] read_value(bit [11:0] addr);
    bit [31:0] value;
    int word;
    value = '0;
    case (addr)
      12'h000: value = 32'h444D_0100;
      12'h004: value = {28'd0, txt_src, mode, blank, en};
      12'h008:
      value = {
        18'd0,
        6'(front_len()),
        1'b0,
        mode_use,
        scrolling(),
        res_new,
        fmt_busy,
        txt_pend,
        pix_pend,
        run
      };
      12'h00C: value = {29'd0, irq_enable};
      12'h010: value = {29'd0, irq_status};
      12'h014: value = {scan_step, 5'd0, shift_div, dead};
      12'h018: value = {25'd0, bright};
      12'h01C: value = {24'd0, rate};
      12'h020: value = {26'd0, fmt_dec, 2'd0, fmt_mode};
      12'h024: value = {16'd0, sound};
      12'h028: value = {14'd0, res_flags, 7'd0, res_lag};
      12'h02C: value = 32'(text_len[!text_front]);
      12'h030: value = {18'd0, 6'(scroll_off / 6), 5'd0, 3'(scroll_off % 6)};
      12'h034: value = frame_count;
      default: begin
        if (addr >= 12'h100 && addr <= 12'h11C) begin
          word = (addr - 12'h100) / 4;
          for (int lane = 0; lane < 4; lane++)
          value[lane*8+:8] = text_buf[!text_front][4*word+lane];
        end else if (addr >= 12'h400) begin
          word = (addr - 12'h400) / 4;
          for (int lane = 0; lane < 4; lane++)
          if (4 * word + lane < cols) value[lane*8+:8] = pix_buf[!pix_front][4*word+lane];
        end
      end
    endcase
    return value;
  endfunction

  function bit refused(bit [11:0] addr, bit write, bit [31:0] merged);
    if (!mapped(addr)) return 1'b1;
    if (!write) return 1'b0;
    case (addr)
      12'h000, 12'h008, 12'h030, 12'h034: return 1'b1;
      12'h014:
      return merged[7:0] == 0 || merged[31:16] == 0 || merged[7:0] < {5'd0, merged[10:8]} + 1;
      12'h018: return merged[6:0] > 64;
      12'h020: return merged[1:0] == 2'd3 || merged[5:4] == 2'd3;
      12'h024: return merged[15:0] == 0;
      12'h02C: return merged[5:0] > 32 || txt_src || txt_pend || fmt_busy;
      default: begin
        if (addr >= 12'h100 && addr <= 12'h11C) return txt_src || txt_pend || fmt_busy;
        if (addr >= 12'h400) return pix_pend;
        return 1'b0;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // one clock edge: inputs as sampled at the edge, state before it; outputs after it
  function void step(bit rst_n, bit psel, bit penable, bit pwrite, bit [11:0] paddr,
                     bit [31:0] pwdata, bit [3:0] pstrb, bit res_valid, bit [8:0] port_lag,
                     bit [1:0] port_flags);
    bit [31:0] mask, merged, wr_merged, read_word;
    bit setup, complete, write_done;
    bit pre_en, pre_txt_src, pre_txt_pend, pre_pix_pend, pre_busy, pre_res_new, pre_mode;
    bit [7:0] pre_rate, pre_dead;
    bit [2:0] pre_shift_div, pre_status, pre_enable;
    bit [15:0] pre_step, pre_fmt_sound;
    bit [6:0] pre_bright;
    bit [1:0] pre_fmt_mode, pre_fmt_dec;
    bit boundary, underrun, fmt_start, fmt_done, capture, collision, queued, drop;
    bit pix_req, txt_req, pix_swap_now, txt_swap_now;
    bit [8:0] cap_lag;
    bit [1:0] cap_flags;
    bit [2:0] clear_bits;
    bit [2:0] causes;
    int word;
    dm_pins_t internal;

    ev_boundary = 0;
    ev_underrun = 0;
    ev_drop = 0;
    ev_fmt_start = 0;
    ev_fmt_done = 0;
    ev_capture = 0;
    ev_refused = 0;
    ev_text_swap = 0;
    ev_pix_swap = 0;
    if (!rst_n) begin
      reset_all();
      return;
    end

    pre_en = en;
    pre_txt_src = txt_src;
    pre_txt_pend = txt_pend;
    pre_pix_pend = pix_pend;
    pre_busy = fmt_busy;
    pre_res_new = res_new;
    pre_mode = mode;
    pre_rate = rate;
    pre_dead = dead;
    pre_shift_div = shift_div;
    pre_step = scan_step;
    pre_bright = bright;
    pre_fmt_mode = fmt_mode;
    pre_fmt_dec = fmt_dec;
    pre_fmt_sound = sound;
    pre_status = irq_status;
    pre_enable = irq_enable;

    mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    read_word = read_value(paddr);
    merged = (read_word & ~mask) | (pwdata & mask);

    // APB: decision and read word in the setup phase, completion in the access phase
    setup = psel && !penable;
    complete = psel && penable;
    write_done = complete && pwrite && !access_refused;
    wr_merged = merged;
    if (setup) begin
      access_refused = refused(paddr, pwrite, merged);
      access_unknown = !pwrite && fmt_busy &&
          (paddr == 12'h02C || (paddr >= 12'h100 && paddr <= 12'h11C));
      ev_refused = access_refused;
      if (access_refused) count_refused++;
    end

    // events of this edge
    boundary = boundary_due;
    underrun = underrun_due;
    fmt_start = !pre_busy && pre_res_new && pre_txt_src && !pre_txt_pend;
    fmt_done = pre_busy && fmt_count == 79;

    // result capture: port first, a RESULT write on the same edge is lost
    capture = res_valid || (write_done && paddr == 12'h028);
    collision = res_valid && write_done && paddr == 12'h028;
    cap_lag = res_valid ? port_lag : wr_merged[8:0];
    cap_flags = res_valid ? port_flags : wr_merged[17:16];
    queued = capture && pre_txt_src;
    drop = collision || (queued && pre_res_new && !fmt_start);
    if (collision) count_collision++;
    if (capture) begin
      res_lag = cap_lag;
      res_flags = cap_flags;
      ev_capture = 1;
    end

    // formatter
    if (fmt_start) begin
      format_string(queue_lag, queue_flags, pre_fmt_mode, pre_fmt_dec, pre_fmt_sound, fmt_string,
                    fmt_length);
      fmt_busy = 1'b1;
      fmt_count = 0;
      ev_fmt_start = 1;
      count_fmt++;
    end else if (pre_busy) begin
      fmt_count++;
    end
    if (queued) begin
      queue_lag = cap_lag;
      queue_flags = cap_flags;
      res_new = 1'b1;
    end else if (fmt_start) begin
      res_new = 1'b0;
    end

    // register writes
    pix_req = 1'b0;
    txt_req = 1'b0;
    clear_bits = '0;
    if (write_done) begin
      case (paddr)
        12'h004: begin
          en = wr_merged[0];
          blank = wr_merged[1];
          mode = wr_merged[2];
          txt_src = wr_merged[3];
          pix_req = wr_merged[8];
          txt_req = wr_merged[9] && !wr_merged[3] && !pre_busy && !fmt_start;
        end
        12'h00C: irq_enable = wr_merged[2:0];
        12'h010: clear_bits = pwdata[2:0] & mask[2:0];
        12'h014: begin
          dead = wr_merged[7:0];
          shift_div = wr_merged[10:8];
          scan_step = wr_merged[31:16];
        end
        12'h018: bright = wr_merged[6:0];
        12'h01C: rate = wr_merged[7:0];
        12'h020: begin
          fmt_mode = wr_merged[1:0];
          fmt_dec  = wr_merged[5:4];
        end
        12'h024: sound = wr_merged[15:0];
        12'h02C: text_len[!text_front] = int'(wr_merged[5:0]);
        default: begin
          if (paddr >= 12'h100 && paddr <= 12'h11C) begin
            word = (paddr - 12'h100) / 4;
            for (int lane = 0; lane < 4; lane++)
            if (pstrb[lane]) text_buf[!text_front][4*word+lane] = pwdata[lane*8+:8];
          end else if (paddr >= 12'h400) begin
            word = (paddr - 12'h400) / 4;
            for (int lane = 0; lane < 4; lane++)
            if (pstrb[lane] && 4 * word + lane < cols)
              pix_buf[!pix_front][4*word+lane] = pwdata[lane*8+:8];
          end
        end
      endcase
    end

    // formatter completion: string into the back buffer, text swap pending
    if (fmt_done) begin
      for (int i = 0; i < 32; i++) text_buf[!text_front][i] = fmt_string[i];
      text_len[!text_front] = fmt_length;
      fmt_busy = 1'b0;
      ev_fmt_done = 1;
    end

    // frame boundary: swaps flagged before it, mode, scroll step, count
    pix_swap_now = boundary && pre_pix_pend;
    txt_swap_now = boundary && pre_txt_pend;
    if (pix_swap_now) begin
      pix_front = !pix_front;
      pix_pend = 1'b0;
      ev_pix_swap = 1;
      count_pix_swap++;
    end else if (pix_req) begin
      pix_pend = 1'b1;
    end
    if (txt_swap_now) begin
      text_front = !text_front;
      txt_pend = 1'b0;
      ev_text_swap = 1;
      count_text_swap++;
    end else if (fmt_done || txt_req) begin
      txt_pend = 1'b1;
    end
    if (boundary) begin
      mode_use = pre_mode;
      scroll_step(pre_rate);
      frame_count++;
      image_count++;
      compute_image(image_count);
      ev_boundary = 1;
      count_boundary++;
    end

    // interrupt causes and the irq flop
    causes = {drop, underrun, boundary};
    irq_status = (irq_status & ~clear_bits) | causes;
    irq = |(pre_status & pre_enable);
    if (drop) begin
      ev_drop = 1;
      count_drop++;
    end
    if (underrun) begin
      ev_underrun = 1;
      count_underrun++;
    end

    // scanner: enable as held before the edge, slot settings from the registers before it
    boundary_due = 1'b0;
    underrun_due = 1'b0;
    if (!pre_en) begin
      run = 1'b0;
    end else if (!run) begin
      run = 1'b1;
      slot_row = -1;
      slot_k = 0;
      slot_ready = 1'b0;
      frame_dead = pre_dead;
      frame_step = pre_step;
      frame_hold = pre_shift_div + 1;
      frame_bright = pre_bright;
      boundary_due = 1'b1;
      lit_image = image_count;
    end else begin
      slot_k++;
      if (slot_k == 2 * frame_dead + 64 * frame_step) begin
        slot_ready = 2 * frame_hold * cols <= frame_dead + 64 * frame_step;
        slot_row = slot_row == 7 ? 0 : slot_row + 1;
        slot_k = 0;
        lit_image = shift_image;
        if (slot_row == 0) begin
          frame_dead   = pre_dead;
          frame_step   = pre_step;
          frame_hold   = pre_shift_div + 1;
          frame_bright = pre_bright;
        end
        underrun_due = !slot_ready;
        boundary_due = slot_row == 7;
      end
    end
    internal = idle_pins();
    if (run) begin
      internal.active = 1'b1;
      internal.slot_row = slot_row;
      internal.k = slot_k;
      internal.ready = slot_ready && slot_row >= 0;
      internal.dead = frame_dead;
      internal.step = frame_step;
      internal.hold = frame_hold;
      internal.bright = frame_bright;
      internal.blank = blank;
      internal.lit_image = lit_image;
      if (slot_k == frame_dead) shift_image = image_count;
      if (internal.ready) begin
        internal.latch = slot_k < frame_hold;
        if (!blank && slot_k >= frame_dead && slot_k < frame_dead + 64 * frame_step)
          internal.row = 8'(1 << slot_row);
        internal.oe_n = !(!blank && slot_k >= frame_dead &&
                          slot_k < frame_dead + frame_bright * frame_step);
      end
      if (slot_k >= frame_dead && slot_k < frame_dead + 2 * frame_hold * cols) begin
        int offset, bit_index;
        offset = slot_k - frame_dead;
        bit_index = offset / (2 * frame_hold);
        internal.sdata = image_bit(shift_image, slot_row == 7 ? 0 : slot_row + 1, bit_index);
        internal.sclk = offset % (2 * frame_hold) >= frame_hold;
      end
    end
    pins = pin_stage1;
    pin_stage1 = pin_stage0;
    pin_stage0 = internal;

    // APB response flops
    prdata = (setup && !pwrite && !access_refused) ? read_word : '0;
    prdata_known = !(setup && access_unknown);
    pslverr = setup && access_refused;
  endfunction

  function void scroll_step(bit [7:0] rate_value);
    int length, period;
    length = front_len();
    period = 6 * (length + 1);
    if (!scrolling() || scroll_off >= period) begin
      scroll_off = 0;
      scroll_cnt = 0;
    end else if (rate_value != 0) begin
      if (scroll_cnt + 1 >= rate_value) begin
        scroll_off = (scroll_off + 1) % period;
        scroll_cnt = 0;
        count_scroll_step++;
      end else begin
        scroll_cnt++;
      end
    end
  endfunction
endclass
