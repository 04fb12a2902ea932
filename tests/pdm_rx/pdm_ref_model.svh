// Cycle-accurate reference model of pdm_rx, written from doc/pdm_rx.rst sections 4 to 9:
// run control, PDM clock, capture, windows, CIC, scaling, FIR, high-pass, gain, mute, stream,
// FIFO, interrupts and the register file. One step per rising clock edge, from the inputs of
// the clock before the edge; the bench compares its outputs in the middle of the next clock.

localparam int CIC_N = 5;
localparam int FIR1_TAPS = 32;
localparam int FIR2_TAPS = 56;
localparam int FIR_MAX_TAPS = (FIR2_TAPS > FIR1_TAPS) ? FIR2_TAPS : FIR1_TAPS;
// one MAC sweep of 56 steps a channel for both tables (section 6)
localparam int MAC_STEPS = 56;
localparam int LAT = MAC_STEPS * NCH + 14;
// channel c's lane of a set is computed, and MUTED[c] falls, at F(m) + 56 (c + 1) + 13
localparam int LANE_DELAY = 13;
localparam int FRAME_DELAY = 6;
localparam bit [11:0] A_ID = 12'h000;
localparam bit [11:0] A_CTRL = 12'h004;
localparam bit [11:0] A_PDM_CLK = 12'h008;
localparam bit [11:0] A_DECIM = 12'h00C;
localparam bit [11:0] A_FILTER = 12'h010;
localparam bit [11:0] A_SETTLE = 12'h014;
localparam bit [11:0] A_STATUS = 12'h018;
localparam bit [11:0] A_IRQ_ENABLE = 12'h01C;
localparam bit [11:0] A_IRQ_STATUS = 12'h020;
localparam bit [11:0] A_FIFO_CTRL = 12'h024;
localparam bit [11:0] A_FIFO_STATUS = 12'h028;
localparam bit [11:0] A_FIFO_DATA0 = 12'h02C;
localparam bit [11:0] A_FIFO_DATA1 = 12'h030;
localparam bit [11:0] A_CONFIG = 12'h034;
localparam bit [3:0] CH_PRESENT = (NCH == 4) ? 4'hF : 4'h3;

// The coefficient tables of section 5.3 (first halves; both symmetric)
localparam int FIR1_HALF[FIR1_TAPS/2] = '{
    36,
    -449,
    1119,
    -2107,
    3426,
    -4892,
    6267,
    -7100,
    6893,
    -4986,
    726,
    6648,
    -17896,
    33846,
    -54076,
    65313
};
localparam int FIR2_HALF[FIR2_TAPS/2] = '{
    115,
    -235,
    -481,
    64,
    849,
    78,
    -1264,
    -381,
    1758,
    908,
    -2100,
    -1594,
    2268,
    2453,
    -2022,
    -3296,
    1329,
    4013,
    -7,
    -4276,
    -1914,
    3794,
    4568,
    -1825,
    -8058,
    -3689,
    12877,
    28836
};

function automatic longint fir_coef(input int decim, input int tap);
  if (decim == 1) return longint'(FIR1_HALF[(tap<FIR1_TAPS/2)?tap : FIR1_TAPS-1-tap]);
  return longint'(FIR2_HALF[(tap<FIR2_TAPS/2)?tap : FIR2_TAPS-1-tap]);
endfunction

typedef struct {
  longint at_edge;
  longint lanes[4];
  bit     clip[4];
} set_t;

typedef struct {
  longint at_edge;
  longint window;
  longint y_f[4];
  bit     act[4];
} frame_t;

class pdm_ref_model;
  // registers
  bit en_r;
  bit [3:0] ch_en_r;
  int div_r, capt_a_r, capt_b_r, r_r;
  bit d2_r;
  int hpf_k_r, gain_r, settle_r;
  bit bypass_r;
  bit [2:0] irq_en_r, irq_st_r;
  int thresh_r;
  bit [3:0] clip_st_r;
  bit overrun_st_r;
  bit req_pending;
  // run control and timing
  bit running;
  int phase;
  longint period;
  int div_a, capt_a_a, capt_b_a, r_a, d_a;
  // channels
  bit active[4];
  bit clear_after_frame[4];
  longint integ[4][CIC_N];
  longint comb_prev[4][CIC_N];
  longint snap[4];
  longint hist[4][FIR_MAX_TAPS];
  longint dc_state[4];
  int mute_count[4];
  bit muted_now[4];
  longint muted_change[4];
  longint unmute_at[4];
  frame_t frames[$];
  set_t sets[$];
  // FIFO and outputs
  bit [63:0] fifo[$];
  int depth;
  bit pdm_clk_o, valid_o, irq_o;
  bit [63:0] mch_o;
  bit [3:0] set_clip_o;
  // APB response of the transfer in its access phase
  bit [31:0] exp_prdata;
  bit exp_pslverr;
  bit l_refuse;
  bit [11:0] l_addr;
  bit l_write;
  bit [31:0] l_wdata, l_wmask;
  longint edge_count;
  bit debug;
  // event counts, so that a case can prove it exercised its subject
  longint n_sets, n_restarts, n_stops, n_dropped, n_clip_sets, n_flushes, n_pops, n_refused;
  longint n_unmuted_lanes, n_starts, n_push_pop_full;
  // corner events: a flush on the edge of a push (of a push into a full FIFO), a request
  // served on the edge where a set was due, on the edge after it, on a window boundary
  longint n_flush_on_push, n_flush_on_full_push, n_serve_on_set, n_serve_after_set;
  longint n_serve_on_window;
  bit last_set_valid;
  set_t last_set;

  function new(input int fifo_depth);
    depth = fifo_depth;
    do_reset();
    n_sets = 0;
    n_restarts = 0;
    n_stops = 0;
    n_dropped = 0;
    n_clip_sets = 0;
    n_flushes = 0;
    n_pops = 0;
    n_refused = 0;
    n_unmuted_lanes = 0;
    n_starts = 0;
    n_push_pop_full = 0;
    n_flush_on_push = 0;
    n_flush_on_full_push = 0;
    n_serve_on_set = 0;
    n_serve_after_set = 0;
    n_serve_on_window = 0;
    edge_count = 0;
  endfunction

  function automatic void clear_channel(input int ch);
    for (int k = 0; k < CIC_N; k++) begin
      integ[ch][k] = 0;
      comb_prev[ch][k] = 0;
    end
    snap[ch] = 0;
    for (int t = 0; t < FIR_MAX_TAPS; t++) hist[ch][t] = 0;
  endfunction

  function automatic void do_reset();
    en_r = 0;
    ch_en_r = CH_PRESENT;
    div_r = 16;
    capt_a_r = 8;
    capt_b_r = 0;
    r_r = 71;
    d2_r = 0;
    hpf_k_r = 10;
    bypass_r = 0;
    gain_r = 4;
    settle_r = 256;
    irq_en_r = 0;
    irq_st_r = 0;
    thresh_r = 8;
    clip_st_r = 0;
    overrun_st_r = 0;
    req_pending = 0;
    running = 0;
    phase = 0;
    period = 0;
    div_a = 16;
    capt_a_a = 8;
    capt_b_a = 0;
    r_a = 71;
    d_a = 1;
    for (int ch = 0; ch < 4; ch++) begin
      active[ch] = 0;
      clear_after_frame[ch] = 0;
      clear_channel(ch);
      dc_state[ch]   = 0;
      mute_count[ch] = 0;
      muted_now[ch]  = 1;
      unmute_at[ch]  = 0;
    end
    frames.delete();
    sets.delete();
    fifo.delete();
    pdm_clk_o = 0;
    valid_o = 0;
    irq_o = 0;
    mch_o = 0;
    set_clip_o = 0;
    exp_prdata = 0;
    exp_pslverr = 0;
    l_refuse = 0;
    l_addr = 0;
    l_write = 0;
    l_wdata = 0;
    l_wmask = 0;
    last_set_valid = 0;
  endfunction

  function automatic int scale_shift(input int r_decim);
    int bits_r = 0;
    while ((1 << bits_r) < r_decim) bits_r++;
    return (5 * bits_r > 22) ? 5 * bits_r - 22 : 0;
  endfunction

  // Window m ends at its last period boundary: combs, scaling, FIR input, FIR output.
  function automatic void window_end(input longint window);
    frame_t frame;
    bit output_window;
    int shift;
    output_window = (d_a == 1) || (window % 2 == 1);
    shift = scale_shift(r_a);
    frame.at_edge = edge_count + FRAME_DELAY;
    frame.window = window;
    for (int ch = 0; ch < 4; ch++) begin
      frame.act[ch] = (ch < NCH) && active[ch];
      frame.y_f[ch] = 0;
      if (frame.act[ch]) begin
        longint stage_in, comb_out, x_f, acc;
        stage_in = snap[ch];
        for (int k = 0; k < CIC_N; k++) begin
          comb_out = stage_in - comb_prev[ch][k];
          comb_prev[ch][k] = stage_in;
          stage_in = comb_out;
        end
        x_f = (shift == 0) ? stage_in : ((stage_in + (64'sd1 <<< (shift - 1))) >>> shift);
        for (int t = FIR_MAX_TAPS - 1; t > 0; t--) hist[ch][t] = hist[ch][t-1];
        hist[ch][0] = x_f;
        if (output_window) begin
          acc = 0;
          for (int t = 0; t < ((d_a == 1) ? FIR1_TAPS : FIR2_TAPS); t++)
          acc += fir_coef(d_a, t) * hist[ch][t];
          frame.y_f[ch] = (acc + 64'sd32768) >>> 16;
        end
      end
    end
    if (output_window) frames.push_back(frame);
  endfunction

  // Window m begins: channel activity from CH_EN in the clock before the boundary.
  function automatic void window_start(input bit pending_frame);
    for (int ch = 0; ch < NCH; ch++) begin
      bit now_active;
      now_active = ch_en_r[ch];
      if (now_active && !active[ch]) begin
        clear_channel(ch);
        dc_state[ch] = 0;
        mute_count[ch] = settle_r;
        clear_after_frame[ch] = 0;
        n_starts++;
        if (debug)
          $display(
              "model edge %0d: channel %0d starts, period %0d, M %0d",
              edge_count,
              ch,
              period,
              settle_r
          );
      end else if (!now_active && active[ch]) begin
        clear_channel(ch);
        if (debug)
          $display(
              "model edge %0d: channel %0d stops, period %0d, pending %0d",
              edge_count,
              ch,
              period,
              pending_frame
          );
        if (pending_frame) clear_after_frame[ch] = 1;
        else begin
          dc_state[ch]   = 0;
          mute_count[ch] = 0;
        end
      end
      active[ch] = now_active;
    end
  endfunction

  function automatic void abandon_all();
    for (int ch = 0; ch < 4; ch++) begin
      active[ch] = 0;
      clear_after_frame[ch] = 0;
      clear_channel(ch);
      dc_state[ch]   = 0;
      mute_count[ch] = 0;
    end
    frames.delete();
    sets.delete();
  endfunction

  // The set of a frame edge: high-pass, gain, rounding, saturation, mute (sections 5.4-5.7)
  function automatic void frame_edge(input frame_t frame);
    set_t set_out;
    set_out.at_edge = edge_count + LAT;
    for (int ch = 0; ch < 4; ch++) begin
      set_out.lanes[ch] = 0;
      set_out.clip[ch]  = 0;
      if (frame.act[ch]) begin
        longint y_h, gained, rounded, sat;
        if (bypass_r) begin
          y_h = frame.y_f[ch];
          dc_state[ch] = 0;
        end else begin
          y_h = frame.y_f[ch] - (dc_state[ch] >>> 16);
          dc_state[ch] = dc_state[ch] + (y_h <<< (16 - hpf_k_r));
        end
        gained = y_h <<< gain_r;
        rounded = (gained + 64) >>> 7;
        sat = (rounded > 32767) ? 32767 : (rounded < -32768) ? -32768 : rounded;
        if (mute_count[ch] > 0) begin
          mute_count[ch]--;
          // the channel's last muted set: MUTED[c] falls when its lane is computed
          if (mute_count[ch] == 0) unmute_at[ch] = edge_count + MAC_STEPS * (ch + 1) + LANE_DELAY;
        end else begin
          set_out.lanes[ch] = sat;
          set_out.clip[ch]  = (rounded != sat);
          n_unmuted_lanes++;
        end
        if (clear_after_frame[ch]) begin
          dc_state[ch] = 0;
          mute_count[ch] = 0;
          clear_after_frame[ch] = 0;
        end
      end
    end
    sets.push_back(set_out);
  endfunction

  function automatic bit [63:0] pack_set(input set_t set_in);
    bit [63:0] word = 0;
    for (int ch = 0; ch < NCH; ch++) word[16*ch+:16] = 16'(set_in.lanes[ch]);
    return word;
  endfunction

  function automatic bit [31:0] status_value();
    bit [31:0] value = 0;
    value[3:0] = clip_st_r;
    value[8]   = overrun_st_r;
    for (int ch = 0; ch < 4; ch++) value[16+ch] = muted_now[ch];
    value[24] = running;
    return value;
  endfunction

  // Setup-phase decision of a transfer: read value and refusal.
  function automatic void apb_setup(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                                    input bit [3:0] strb);
    bit [31:0] mask, rdata, cur, merged;
    bit refuse;
    int new_div, new_a, new_b, new_r;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    refuse = 0;
    rdata = 0;
    cur = 0;
    case (addr)
      A_ID: cur = 32'h5044_0100;
      A_CTRL: cur = {24'd0, ch_en_r & CH_PRESENT, 3'd0, en_r};
      A_PDM_CLK: cur = {8'd0, 8'(capt_b_r), 8'(capt_a_r), 8'(div_r)};
      A_DECIM: cur = {23'd0, d2_r, 8'(r_r)};
      A_FILTER: cur = {20'd0, 4'(gain_r), 3'd0, bypass_r, 4'(hpf_k_r)};
      A_SETTLE: cur = {20'd0, 12'(settle_r)};
      A_STATUS: cur = status_value();
      A_IRQ_ENABLE: cur = {29'd0, irq_en_r};
      A_IRQ_STATUS: cur = {29'd0, irq_st_r};
      A_FIFO_CTRL: cur = {24'd0, 8'(thresh_r)};
      A_FIFO_STATUS: cur = {22'd0, fifo.size() == depth, fifo.size() == 0, 8'(fifo.size())};
      A_FIFO_DATA0: begin
        if (fifo.size() == 0) refuse = 1;
        else cur = fifo[0][31:0];
      end
      A_FIFO_DATA1: begin
        if (NCH != 4 || fifo.size() == 0) refuse = 1;
        else cur = fifo[0][63:32];
      end
      A_CONFIG: cur = {16'd0, 8'(depth), 4'd0, 4'(NCH)};
      default: refuse = 1;
    endcase
    if (NCH != 4 && addr == A_FIFO_DATA1) refuse = 1;
    merged = (cur & ~mask) | (wdata & mask);
    if (write && !refuse) begin
      case (addr)
        A_ID, A_FIFO_STATUS, A_FIFO_DATA0, A_FIFO_DATA1, A_CONFIG: refuse = 1;
        A_PDM_CLK: begin
          new_div = merged[7:0];
          new_a   = merged[15:8];
          new_b   = merged[23:16];
          if (new_div % 2 != 0 || new_div < 8 || new_a >= new_div || new_b >= new_div ||
              new_div * r_r < 256)
            refuse = 1;
        end
        A_DECIM: begin
          new_r = merged[7:0];
          if (new_r < 8 || new_r > 128 || div_r * new_r < 256) refuse = 1;
        end
        A_FILTER: if (merged[3:0] < 4) refuse = 1;
        A_SETTLE: if (merged[11:0] < 40) refuse = 1;
        A_FIFO_CTRL: if (merged[7:0] == 0 || merged[7:0] > depth) refuse = 1;
        default: ;
      endcase
    end
    if (!write && !refuse) rdata = cur;
    l_refuse = refuse;
    l_addr = addr;
    l_write = write;
    l_wdata = wdata;
    l_wmask = mask;
    exp_prdata = refuse ? 32'd0 : rdata;
    exp_pslverr = refuse;
    if (refuse) n_refused++;
  endfunction

  // Completion of an accepted write at this edge.
  function automatic void apb_write_apply();
    bit [31:0] cur, merged;
    case (l_addr)
      A_CTRL: begin
        bit new_en;
        cur = {24'd0, ch_en_r & CH_PRESENT, 3'd0, en_r};
        merged = (cur & ~l_wmask) | (l_wdata & l_wmask);
        new_en = merged[0];
        if (new_en != en_r) req_pending = 1;
        en_r = new_en;
        ch_en_r = merged[7:4] & CH_PRESENT;
      end
      A_PDM_CLK: begin
        cur = {8'd0, 8'(capt_b_r), 8'(capt_a_r), 8'(div_r)};
        merged = (cur & ~l_wmask) | (l_wdata & l_wmask);
        div_r = merged[7:0];
        capt_a_r = merged[15:8];
        capt_b_r = merged[23:16];
        if (en_r) req_pending = 1;
      end
      A_DECIM: begin
        cur = {23'd0, d2_r, 8'(r_r)};
        merged = (cur & ~l_wmask) | (l_wdata & l_wmask);
        r_r = merged[7:0];
        d2_r = merged[8];
        if (en_r) req_pending = 1;
      end
      A_FILTER: begin
        cur = {20'd0, 4'(gain_r), 3'd0, bypass_r, 4'(hpf_k_r)};
        merged = (cur & ~l_wmask) | (l_wdata & l_wmask);
        hpf_k_r = merged[3:0];
        bypass_r = merged[4];
        gain_r = merged[11:8];
      end
      A_SETTLE: begin
        merged   = ({20'd0, 12'(settle_r)} & ~l_wmask) | (l_wdata & l_wmask);
        settle_r = merged[11:0];
      end
      A_IRQ_ENABLE: begin
        merged   = ({29'd0, irq_en_r} & ~l_wmask) | (l_wdata & l_wmask);
        irq_en_r = merged[2:0];
      end
      A_FIFO_CTRL: begin
        merged   = ({24'd0, 8'(thresh_r)} & ~l_wmask) | (l_wdata & l_wmask);
        thresh_r = merged[7:0];
        if (merged[8]) n_flushes++;  // the FIFO itself was emptied by step() at this edge
      end
      default: ;  // STATUS and IRQ_STATUS are cleared by the caller (W1C)
    endcase
  endfunction

  // One rising clock edge.
  function automatic void step(input bit rst_n, input bit psel, input bit penable, input bit pwrite,
                               input bit [11:0] paddr, input bit [31:0] pwdata,
                               input bit [3:0] pstrb, input bit [1:0] pins);
    bit in_setup, in_access, wr_now, rd_now, push, pop, clear, dropped, lvl_cause, clip_cause;
    bit [2:0] irq_clr;
    bit [3:0] clip_clr;
    bit overrun_clr, boundary;
    int lvl_before;
    edge_count++;
    if (!rst_n) begin
      do_reset();
      return;
    end
    in_setup  = psel && !penable;
    in_access = psel && penable;
    // the transfer in its setup phase sees the state of this clock: response for its access
    if (in_setup) apb_setup(pwrite, paddr, pwdata, pstrb);
    wr_now = in_access && l_write && !l_refuse;
    rd_now = in_access && !l_write && !l_refuse;
    // FIFO, status and interrupt causes, from the state of the clock before the edge
    push = valid_o;
    pop = rd_now && (l_addr == ((NCH == 4) ? A_FIFO_DATA1 : A_FIFO_DATA0));
    // FIFO_CTRL.FLUSH empties the FIFO at the edge where its write completes (edge W, this
    // edge): a push at W is discarded with the rest, without OVERRUN; a push at W + 1 is
    // kept; a read whose setup phase is sampled at W + 1 sees the level after W. FLUSH reads
    // 0, so the merged bit is the written bit of an enabled lane.
    clear = wr_now && (l_addr == A_FIFO_CTRL) && l_wdata[8] && l_wmask[8];
    lvl_cause = (fifo.size() >= thresh_r);
    lvl_before = fifo.size();
    dropped = 0;
    if (debug && (clear || push))
      $display(
          "model edge %0d: clear %0d push %0d pop %0d level %0d",
          edge_count,
          clear,
          push,
          pop,
          lvl_before
      );
    if (clear && push) n_flush_on_push++;
    if (clear && push && lvl_before == depth) n_flush_on_full_push++;
    if (clear) fifo.delete();
    else begin
      if (pop) begin
        void'(fifo.pop_front());
        n_pops++;
      end
      if (push) begin
        if (lvl_before == depth && !pop) dropped = 1;
        else fifo.push_back(mch_o);
      end
    end
    if (dropped) n_dropped++;
    if (push && pop && lvl_before == depth && !clear) n_push_pop_full++;
    clip_cause = push && (set_clip_o != 0);
    irq_clr = 0;
    clip_clr = 0;
    overrun_clr = 0;
    if (wr_now && l_addr == A_IRQ_STATUS) irq_clr = l_wdata[2:0] & l_wmask[2:0];
    if (wr_now && l_addr == A_STATUS) begin
      clip_clr = l_wdata[3:0] & l_wmask[3:0];
      overrun_clr = l_wdata[8] & l_wmask[8];
    end
    irq_o = |(irq_st_r & irq_en_r);
    irq_st_r = (irq_st_r & ~irq_clr) | {clip_cause, dropped, lvl_cause};
    clip_st_r = (clip_st_r & ~clip_clr) | (push ? set_clip_o : 4'd0);
    overrun_st_r = (overrun_st_r & ~overrun_clr) | dropped;
    // run control, phase, windows and capture
    boundary = !running || (phase == div_a - 1);
    if (req_pending && boundary) begin
      req_pending = 0;
      if (sets.size() != 0 && sets[0].at_edge == edge_count) n_serve_on_set++;
      if (valid_o) n_serve_after_set++;
      if (running && (period + 1) % r_a == 0) n_serve_on_window++;
      abandon_all();
      if (en_r) begin
        running = 1;
        div_a = div_r;
        capt_a_a = capt_a_r;
        capt_b_a = capt_b_r;
        r_a = r_r;
        d_a = d2_r ? 2 : 1;
        phase = 0;
        period = 0;
        window_start(0);
        n_restarts++;
      end else begin
        running = 0;
        phase   = 0;
        period  = 0;
        n_stops++;
      end
    end else if (running) begin
      if (phase == div_a - 1) begin
        phase = 0;
        period++;
        if (period % r_a == 0) begin
          window_end(period / r_a - 1);
          window_start(frames.size() != 0);
        end
      end else phase++;
    end
    if (running) begin
      for (int ch = 0; ch < NCH; ch++) begin
        int capt;
        capt = (ch % 2 == 0) ? capt_a_a : capt_b_a;
        if (phase == capt && active[ch]) begin
          longint x;
          x = pins[ch/2] ? 1 : -1;
          integ[ch][0] += x;
          for (int k = 1; k < CIC_N; k++) integ[ch][k] += integ[ch][k-1];
          if (period % r_a == r_a - 1) snap[ch] = integ[ch][CIC_N-1];
        end
      end
    end
    if (frames.size() != 0 && frames[0].at_edge == edge_count) frame_edge(frames.pop_front());
    // stream outputs
    pdm_clk_o = running && (phase < div_a / 2);
    valid_o = 0;
    set_clip_o = 0;
    if (sets.size() != 0 && sets[0].at_edge == edge_count) begin
      set_t set_now;
      set_now = sets.pop_front();
      valid_o = 1;
      mch_o   = pack_set(set_now);
      for (int ch = 0; ch < NCH; ch++) set_clip_o[ch] = set_now.clip[ch];
      n_sets++;
      if (set_clip_o != 0) n_clip_sets++;
      last_set = set_now;
      last_set_valid = 1;
    end
    for (int ch = 0; ch < 4; ch++) begin
      bit muted;
      muted = !running || ch >= NCH || !active[ch] || mute_count[ch] > 0 ||
          edge_count < unmute_at[ch];
      if (muted != muted_now[ch]) muted_change[ch] = edge_count;
      muted_now[ch] = muted;
    end
    // register writes complete at this edge; requests are served from the next edge on
    if (wr_now) apb_write_apply();
    if (!in_setup) begin
      exp_prdata  = 0;
      exp_pslverr = 0;
    end
  endfunction
endclass
