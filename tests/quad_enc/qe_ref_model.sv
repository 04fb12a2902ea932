// Cycle-accurate reference model of quad_enc, written from doc/quad_enc.rst: it sees the
// pins and the APB bus as the block does, one call per rising clock edge, and predicts every
// register, the APB response, cmp_out and irq of the next cycle.
`include "quad_enc_defs.vh"

class qe_ref_model #(
    int NAXES = 3
);

  typedef struct packed {
    bit        a_meta;
    bit        a_sync;
    bit        b_meta;
    bit        b_sync;
    bit        z_meta;
    bit        z_sync;
    bit        fa;
    bit        fb;
    bit        fz;
    bit [7:0]  ka;
    bit [7:0]  kb;
    bit [7:0]  kz;
    bit [1:0]  prev_ab;
    bit        q_prev;
    bit [31:0] ctrl;
    bit [7:0]  irq_en;
    bit [7:0]  irq_st;
    bit        idx_seen;
    bit [31:0] pos;
    bit [31:0] preset;
    bit [31:0] cpr;
    bit [31:0] cmp0;
    bit [31:0] cmp1;
    bit [31:0] index_pos;
    bit [31:0] index_delta;
    bit [31:0] dacc;
    bit        has_prev;
    bit        check_pend;
    bit [31:0] speed;
    bit [31:0] sacc;
    bit [31:0] etimer;
    bit [31:0] edge_period;
    bit [31:0] stall_to;
    bit        stall;
    bit        dir;
    bit [15:0] err_count;
    bit [31:0] snap_pos;
    bit [31:0] snap_speed;
    bit [31:0] snap_period;
    bit        stepped;
    bit        cmp_out;
  } axis_t;

  typedef struct packed {
    bit        latch_meta;
    bit        latch_sync;
    bit        latch_prev;
    bit        latch_en;
    bit [31:0] irq_en;
    bit        snap_st;
    bit        speed_st;
    bit [15:0] prescale;
    bit [15:0] samp_cnt;
    bit [31:0] speed_period;
    bit [31:0] spd_cnt;
    bit [31:0] timestamp;
    bit [31:0] snap_time;
    bit [31:0] snap_count;
    bit        irq;
    bit        apb_write;
    bit        apb_accept;
    bit [31:0] prdata;
    bit        pslverr;
  } glob_t;

  localparam bit [31:0] AX_CTRL_MASK = 32'h00FF_33F7;
  localparam bit [31:0] GLOBAL_IRQ_MASK = (32'd1 << `QE_IRQ_SNAP) | (32'd1 << `QE_IRQ_SPEED);

  glob_t gc;
  axis_t ac[NAXES];

  // Events of the last modelled cycle, for the bench's scoreboard and coverage counts.
  bit step_seen[NAXES];
  bit illegal_seen[NAXES];
  bit index_seen[NAXES];
  bit match_seen[NAXES];
  bit snapshot_seen;
  // Wrap flags set by the row "step" in the last modelled cycle, with the mode and TOP in
  // force in that cycle (section 4.4), so that a bench can count wraps per mode.
  bit ovf_seen[NAXES];
  bit unf_seen[NAXES];
  bit wrap_modulo[NAXES];
  bit [31:0] wrap_top[NAXES];
  // AX_CMD CLEAR and LOAD writes and index resets of the last modelled cycle (the first rows
  // of section 4.4), so that a bench can show that one fell in the cycle of a step.
  bit clear_seen[NAXES];
  bit load_seen[NAXES];
  bit idx_reset_seen[NAXES];

  function new();
    reset();
  endfunction

  function void reset();
    gc = '0;
    gc.speed_period = `QE_RST_SPEED_PERIOD;
    gc.spd_cnt = `QE_RST_SPEED_PERIOD;
    gc.prescale = `QE_RST_PRESCALE;
    gc.samp_cnt = `QE_RST_PRESCALE;
    gc.apb_accept = 1'b0;
    for (int n = 0; n < NAXES; n++) begin
      ac[n] = '0;
      ac[n].ctrl = `QE_RST_AX_CTRL;
      ac[n].cpr = `QE_RST_CPR;
      ac[n].etimer = `QE_RST_EDGE_PERIOD;
      ac[n].edge_period = `QE_RST_EDGE_PERIOD;
      ac[n].snap_period = `QE_RST_EDGE_PERIOD;
      step_seen[n] = 0;
      illegal_seen[n] = 0;
      index_seen[n] = 0;
      match_seen[n] = 0;
      ovf_seen[n] = 0;
      unf_seen[n] = 0;
      wrap_modulo[n] = 0;
      wrap_top[n] = 0;
      clear_seen[n] = 0;
      load_seen[n] = 0;
      idx_reset_seen[n] = 0;
    end
    snapshot_seen = 0;
  endfunction

  static function bit [31:0] merge(bit [31:0] old_value, bit [31:0] wdata, bit [31:0] wmask);
    return (old_value & ~wmask) | (wdata & wmask);
  endfunction

  static function bit [31:0] sat_add(bit [31:0] acc, int delta);
    longint sum;
    sum = longint'($signed(acc)) + longint'(delta);
    if (sum > 64'sh7FFF_FFFF) return 32'h7FFF_FFFF;
    if (sum < -64'sh8000_0000) return 32'h8000_0000;
    return sum[31:0];
  endfunction

  function bit [7:0] axis_mask();
    return 8'((16'd1 << NAXES) - 1);
  endfunction

  function bit [31:0] irq_status_value();
    bit [31:0] value;
    value = '0;
    for (int n = 0; n < NAXES; n++) value[n] = |(ac[n].irq_st & ac[n].irq_en);
    value[`QE_IRQ_SNAP]  = gc.snap_st;
    value[`QE_IRQ_SPEED] = gc.speed_st;
    return value;
  endfunction

  function bit [31:0] ax_status_value(int n);
    bit [31:0] value;
    value = '0;
    value[`QE_AX_STATUS_A] = ac[n].fa;
    value[`QE_AX_STATUS_B] = ac[n].fb;
    value[`QE_AX_STATUS_Z] = ac[n].fz;
    value[`QE_AX_STATUS_DIR] = ac[n].dir;
    value[`QE_AX_STATUS_STALL] = ac[n].stall;
    value[`QE_AX_STATUS_IDX_SEEN] = ac[n].idx_seen;
    return value;
  endfunction

  // Address decode: mapped, read-only, axis number and register offset.
  static function void locate(bit [11:0] addr, output bit mapped, output bit read_only,
                              output int axis, output bit [6:0] offset);
    mapped = 0;
    read_only = 0;
    axis = -1;
    offset = 7'(addr);
    if (addr[1:0] != 2'b00) return;
    if (addr < 12'h100) begin
      case (addr)
        `QE_REG_ID, `QE_REG_STATUS, `QE_REG_TIMESTAMP, `QE_REG_SNAP_TIME, `QE_REG_SNAP_COUNT: begin
          mapped = 1;
          read_only = 1;
        end
        `QE_REG_CTRL, `QE_REG_IRQ_ENABLE, `QE_REG_IRQ_STATUS, `QE_REG_PRESCALE,
            `QE_REG_SPEED_PERIOD:
        mapped = 1;
        default: mapped = 0;
      endcase
      return;
    end
    axis   = (int'(addr) - 'h100) / 'h80;
    offset = 7'((int'(addr) - 'h100) % 'h80);
    if (axis >= NAXES || offset > `QE_AX_SNAP_PERIOD) begin
      mapped = 0;
      return;
    end
    mapped = 1;
    case (offset)
      `QE_AX_POS, `QE_AX_INDEX_POS, `QE_AX_INDEX_DELTA, `QE_AX_SPEED, `QE_AX_EDGE_PERIOD,
          `QE_AX_ERR_COUNT, `QE_AX_SNAP_POS, `QE_AX_SNAP_SPEED, `QE_AX_SNAP_PERIOD:
      read_only = 1;
      default: read_only = 0;
    endcase
  endfunction

  // Register value of the present cycle and the refusal decision (section 5.4).
  function void decode(bit [11:0] addr, bit write, bit [31:0] wdata, bit [31:0] wmask,
                       output bit [31:0] rdata, output bit refuse);
    bit mapped, read_only;
    int axis;
    bit [6:0] offset;
    bit [31:0] merged;
    locate(addr, mapped, read_only, axis, offset);
    rdata  = '0;
    refuse = !mapped || (write && read_only);
    if (!mapped) return;
    if (axis < 0) begin
      case (addr)
        `QE_REG_ID: rdata = `QE_ID_VALUE;
        `QE_REG_CTRL: rdata = 32'(gc.latch_en) << `QE_CTRL_LATCH_EN;
        `QE_REG_STATUS: rdata = (32'(NAXES) << `QE_STATUS_NUM_AXES_LSB) | 32'(gc.latch_sync);
        `QE_REG_IRQ_ENABLE: rdata = gc.irq_en;
        `QE_REG_IRQ_STATUS: rdata = irq_status_value();
        `QE_REG_PRESCALE: rdata = 32'(gc.prescale);
        `QE_REG_SPEED_PERIOD: rdata = gc.speed_period;
        `QE_REG_TIMESTAMP: rdata = gc.timestamp;
        `QE_REG_SNAP_TIME: rdata = gc.snap_time;
        `QE_REG_SNAP_COUNT: rdata = gc.snap_count;
        default: rdata = '0;
      endcase
    end else begin
      case (offset)
        `QE_AX_CTRL: begin
          rdata  = ac[axis].ctrl;
          merged = merge(ac[axis].ctrl, wdata, wmask) & AX_CTRL_MASK;
          if (write && (merged[`QE_AX_CTRL_FILTER_MSB:`QE_AX_CTRL_FILTER_LSB] == 8'd0 ||
                        merged[`QE_AX_CTRL_IDX_MODE_MSB:`QE_AX_CTRL_IDX_MODE_LSB] == 2'd3))
            refuse = 1;
        end
        `QE_AX_CMD: rdata = '0;
        `QE_AX_STATUS: rdata = ax_status_value(axis);
        `QE_AX_IRQ_ENABLE: rdata = 32'(ac[axis].irq_en);
        `QE_AX_IRQ_STATUS: rdata = 32'(ac[axis].irq_st);
        `QE_AX_POS: rdata = ac[axis].pos;
        `QE_AX_PRESET: rdata = ac[axis].preset;
        `QE_AX_CPR: begin
          rdata  = ac[axis].cpr;
          merged = merge(ac[axis].cpr, wdata, wmask);
          if (write && (merged == 32'd0 || merged > `QE_CPR_MAX)) refuse = 1;
        end
        `QE_AX_CMP0: rdata = ac[axis].cmp0;
        `QE_AX_CMP1: rdata = ac[axis].cmp1;
        `QE_AX_INDEX_POS: rdata = ac[axis].index_pos;
        `QE_AX_INDEX_DELTA: rdata = ac[axis].index_delta;
        `QE_AX_SPEED: rdata = ac[axis].speed;
        `QE_AX_EDGE_PERIOD: rdata = ac[axis].edge_period;
        `QE_AX_STALL_TIMEOUT: rdata = ac[axis].stall_to;
        `QE_AX_ERR_COUNT: rdata = 32'(ac[axis].err_count);
        `QE_AX_SNAP_POS: rdata = ac[axis].snap_pos;
        `QE_AX_SNAP_SPEED: rdata = ac[axis].snap_speed;
        `QE_AX_SNAP_PERIOD: rdata = ac[axis].snap_period;
        default: rdata = '0;
      endcase
    end
    if (refuse) rdata = '0;
  endfunction

  // One filter of section 4.2: returns the next {level, count}.
  static function void filter_step(bit tick, bit sync_in, bit level, bit [7:0] count, bit [7:0] len,
                                   output bit level_next, output bit [7:0] count_next);
    level_next = level;
    count_next = count;
    if (!tick) return;
    if (sync_in == level) count_next = 8'd0;
    else if (int'(count) + 1 >= int'(len)) begin
      level_next = sync_in;
      count_next = 8'd0;
    end else count_next = count + 8'd1;
  endfunction

  // One rising clock edge: inputs are the values of the cycle that the edge ends.
  function void step(bit rst_n, bit psel, bit penable, bit pwrite, bit [11:0] paddr,
                     bit [31:0] pwdata, bit [3:0] pstrb, bit [7:0] pin_a, bit [7:0] pin_b,
                     bit [7:0] pin_z, bit pin_latch);
    glob_t g;
    axis_t x;
    bit sample_tick, speed_tick, latch_rise, setup, access, wr_en, snapshot;
    bit [31:0] wmask, rdata, wr_merged_g;
    bit refuse;
    bit wr_mapped, wr_ro;
    int wr_axis;
    bit [6:0] wr_off;
    bit [31:0] irq_st_full;

    if (!rst_n) begin
      reset();
      return;
    end
    g = gc;
    sample_tick = (gc.samp_cnt == 16'd0);
    speed_tick = (gc.spd_cnt == 32'd0);
    latch_rise = gc.latch_sync & ~gc.latch_prev;
    wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

    // APB front end: decision and read value in the setup phase, effect at completion.
    setup = psel & ~penable;
    access = psel & penable;
    wr_en = access & gc.apb_write & gc.apb_accept;
    decode(paddr, pwrite, pwdata, wmask, rdata, refuse);
    if (setup) begin
      g.apb_write  = pwrite;
      g.apb_accept = ~refuse;
    end
    g.prdata  = (setup && !pwrite && !refuse) ? rdata : 32'd0;
    g.pslverr = setup & refuse;
    locate(paddr, wr_mapped, wr_ro, wr_axis, wr_off);
    if (!wr_en) wr_axis = -2;

    // Global registers
    if (wr_en && wr_axis == -1) begin
      case (paddr)
        `QE_REG_CTRL: begin
          wr_merged_g = merge(32'(gc.latch_en) << `QE_CTRL_LATCH_EN, pwdata, wmask);
          g.latch_en  = wr_merged_g[`QE_CTRL_LATCH_EN];
        end
        `QE_REG_IRQ_ENABLE:
        g.irq_en = merge(gc.irq_en, pwdata, wmask) & (32'(axis_mask()) | GLOBAL_IRQ_MASK);
        `QE_REG_PRESCALE: g.prescale = merge(32'(gc.prescale), pwdata, wmask) & 32'hFFFF;
        `QE_REG_SPEED_PERIOD: g.speed_period = merge(gc.speed_period, pwdata, wmask);
        default: ;
      endcase
    end
    snapshot = (wr_en && wr_axis == -1 && paddr == `QE_REG_CTRL &&
                pwdata[`QE_CTRL_SNAPSHOT] && wmask[`QE_CTRL_SNAPSHOT]) ||
               (latch_rise && gc.latch_en);
    snapshot_seen = snapshot;

    // Time bases
    if (wr_en && wr_axis == -1 && paddr == `QE_REG_PRESCALE) g.samp_cnt = g.prescale;
    else if (gc.samp_cnt == 16'd0) g.samp_cnt = gc.prescale;
    else g.samp_cnt = gc.samp_cnt - 16'd1;
    if (wr_en && wr_axis == -1 && paddr == `QE_REG_SPEED_PERIOD) g.spd_cnt = g.speed_period;
    else if (gc.spd_cnt == 32'd0) g.spd_cnt = gc.speed_period;
    else g.spd_cnt = gc.spd_cnt - 32'd1;
    g.timestamp  = gc.timestamp + 32'd1;
    g.latch_meta = pin_latch;
    g.latch_sync = gc.latch_meta;
    g.latch_prev = gc.latch_sync;
    if (snapshot) begin
      g.snap_time  = gc.timestamp;
      g.snap_count = gc.snap_count + 32'd1;
    end
    if (wr_en && wr_axis == -1 && paddr == `QE_REG_IRQ_STATUS) begin
      if (pwdata[`QE_IRQ_SNAP] && wmask[`QE_IRQ_SNAP]) g.snap_st = 1'b0;
      if (pwdata[`QE_IRQ_SPEED] && wmask[`QE_IRQ_SPEED]) g.speed_st = 1'b0;
    end
    if (snapshot) g.snap_st = 1'b1;
    if (speed_tick) g.speed_st = 1'b1;
    irq_st_full = irq_status_value();
    g.irq = |(irq_st_full & gc.irq_en);

    // Axes
    for (int n = 0; n < NAXES; n++) begin
      axis_t a;
      bit enable, swap, modulo, idx_check, qual_en, cmp0_en, cmp1_en;
      bit [1:0] idx_mode, quad, present;
      bit up_raw, down_raw, illegal_raw, step, up, illegal, q, idx_event, idx_reset;
      bit cmd_clear, cmd_load, cmd_err_clear, row_step, wrap, match0, match1;
      bit [31:0] pos_step, top;
      bit [7:0] irq_set, irq_clr, len;
      int delta;
      bit wr_here;
      a = ac[n];
      x = a;
      wr_here = (wr_axis == n);
      enable = a.ctrl[`QE_AX_CTRL_ENABLE];
      swap = a.ctrl[`QE_AX_CTRL_SWAP];
      modulo = a.ctrl[`QE_AX_CTRL_MODULO];
      idx_mode = a.ctrl[`QE_AX_CTRL_IDX_MODE_MSB:`QE_AX_CTRL_IDX_MODE_LSB];
      idx_check = a.ctrl[`QE_AX_CTRL_IDX_CHECK];
      qual_en = a.ctrl[`QE_AX_CTRL_QUAL_EN];
      quad = {a.ctrl[`QE_AX_CTRL_QUAD_A], a.ctrl[`QE_AX_CTRL_QUAD_B]};
      cmp0_en = a.ctrl[`QE_AX_CTRL_CMP0_EN];
      cmp1_en = a.ctrl[`QE_AX_CTRL_CMP1_EN];
      len = a.ctrl[`QE_AX_CTRL_FILTER_MSB:`QE_AX_CTRL_FILTER_LSB];
      irq_set = '0;
      irq_clr = '0;

      // synchronizers and filters
      x.a_meta = pin_a[n];
      x.a_sync = a.a_meta;
      x.b_meta = pin_b[n];
      x.b_sync = a.b_meta;
      x.z_meta = pin_z[n];
      x.z_sync = a.z_meta;
      filter_step(sample_tick, a.a_sync, a.fa, a.ka, len, x.fa, x.ka);
      filter_step(sample_tick, a.b_sync, a.fb, a.kb, len, x.fb, x.kb);
      filter_step(sample_tick, a.z_sync, a.fz, a.kz, len, x.fz, x.kz);

      // 4X decode: up sequence 00, 10, 11, 01
      present = {a.fa, a.fb};
      x.prev_ab = present;
      up_raw = (a.prev_ab == 2'b00 && present == 2'b10) || (a.prev_ab == 2'b10 && present == 2'b11)
          || (a.prev_ab == 2'b11 && present == 2'b01) || (a.prev_ab == 2'b01 && present == 2'b00);
      down_raw = (present == 2'b00 && a.prev_ab == 2'b10) ||
          (present == 2'b10 && a.prev_ab == 2'b11) || (present == 2'b11 && a.prev_ab == 2'b01) ||
          (present == 2'b01 && a.prev_ab == 2'b00);
      illegal_raw = (a.prev_ab ^ present) == 2'b11;
      step = enable && (up_raw || down_raw);
      up = swap ? down_raw : up_raw;
      illegal = enable && illegal_raw;
      delta = step ? (up ? 1 : -1) : 0;

      // index qualification and event
      q = a.fz && (!qual_en || present == quad);
      x.q_prev = q;
      idx_event = enable && q && !a.q_prev;

      // commands
      cmd_clear = wr_here && wr_off == `QE_AX_CMD && pwdata[`QE_AX_CMD_CLEAR] &&
          wmask[`QE_AX_CMD_CLEAR];
      cmd_load = wr_here && wr_off == `QE_AX_CMD && pwdata[`QE_AX_CMD_LOAD] &&
          wmask[`QE_AX_CMD_LOAD];
      cmd_err_clear = wr_here && wr_off == `QE_AX_CMD && pwdata[`QE_AX_CMD_ERR_CLEAR] &&
          wmask[`QE_AX_CMD_ERR_CLEAR];

      // position step (section 4.4)
      top = a.cpr - 32'd1;
      wrap = 0;
      if (!modulo) begin
        if (up) begin
          pos_step = a.pos + 32'd1;
          wrap = (a.pos == 32'h7FFF_FFFF);
        end else begin
          pos_step = a.pos - 32'd1;
          wrap = (a.pos == 32'h8000_0000);
        end
      end else begin
        if (up) begin
          wrap = (a.pos >= top);
          pos_step = wrap ? 32'd0 : a.pos + 32'd1;
        end else begin
          wrap = (a.pos == 32'd0) || (a.pos > top);
          pos_step = wrap ? top : a.pos - 32'd1;
        end
      end
      idx_reset = idx_event && (idx_mode == `QE_IDX_MODE_EVERY ||
                                (idx_mode == `QE_IDX_MODE_FIRST && !a.idx_seen));
      row_step = 0;
      if (cmd_clear) x.pos = 32'd0;
      else if (cmd_load) x.pos = a.preset;
      else if (idx_reset) x.pos = 32'd0;
      else if (step) begin
        x.pos = pos_step;
        row_step = 1;
      end
      x.stepped = row_step;
      if (row_step && wrap) irq_set[up?`QE_AX_IRQ_OVF : `QE_AX_IRQ_UNF] = 1'b1;

      // illegal transitions
      if (illegal) irq_set[`QE_AX_IRQ_ILLEGAL] = 1'b1;
      if (cmd_err_clear) x.err_count = 16'd0;
      else if (illegal && a.err_count != `QE_ERR_COUNT_MAX) x.err_count = a.err_count + 16'd1;

      // index capture, distance and check (section 4.5)
      if (idx_event) begin
        x.index_pos = step ? pos_step : a.pos;
        x.index_delta = a.dacc + 32'(delta);
        x.idx_seen = 1'b1;
        irq_set[`QE_AX_IRQ_INDEX] = 1'b1;
      end
      if (!enable || idx_event) x.dacc = 32'd0;
      else x.dacc = a.dacc + 32'(delta);
      x.has_prev   = enable && (a.has_prev || idx_event);
      x.check_pend = idx_event && a.has_prev;
      if (a.check_pend && idx_check && a.index_delta != 32'd0 && a.index_delta != a.cpr &&
          a.index_delta != (32'd0 - a.cpr))
        irq_set[`QE_AX_IRQ_IDX_ERR] = 1'b1;
      if (wr_here && wr_off == `QE_AX_STATUS && pwdata[`QE_AX_STATUS_IDX_SEEN] &&
          wmask[`QE_AX_STATUS_IDX_SEEN] && !idx_event)
        x.idx_seen = 1'b0;

      // compare (section 4.6)
      match0 = a.stepped && a.pos == a.cmp0 && cmp0_en;
      match1 = a.stepped && a.pos == a.cmp1 && cmp1_en;
      x.cmp_out = match0 || match1;
      if (match0) irq_set[`QE_AX_IRQ_CMP0] = 1'b1;
      if (match1) irq_set[`QE_AX_IRQ_CMP1] = 1'b1;

      // speed, edge time, stall, direction (section 4.7)
      if (speed_tick) begin
        x.speed = sat_add(a.sacc, delta);
        x.sacc  = 32'd0;
      end else x.sacc = sat_add(a.sacc, delta);
      if (step) begin
        x.etimer = 32'd1;
        x.edge_period = a.etimer;
        x.dir = up;
      end else if (a.etimer != 32'hFFFF_FFFF) x.etimer = a.etimer + 32'd1;
      x.stall = enable && a.stall_to != 32'd0 && a.etimer >= a.stall_to && !step;
      if (x.stall && !a.stall) irq_set[`QE_AX_IRQ_STALL] = 1'b1;

      // snapshot (section 4.8)
      if (snapshot) begin
        x.snap_pos = a.pos;
        x.snap_speed = a.speed;
        x.snap_period = a.edge_period;
      end

      // register writes
      if (wr_here) begin
        case (wr_off)
          `QE_AX_CTRL: x.ctrl = merge(a.ctrl, pwdata, wmask) & AX_CTRL_MASK;
          `QE_AX_IRQ_ENABLE: x.irq_en = 8'(merge(32'(a.irq_en), pwdata, wmask));
          `QE_AX_IRQ_STATUS: irq_clr = 8'(pwdata & wmask);
          `QE_AX_PRESET: x.preset = merge(a.preset, pwdata, wmask);
          `QE_AX_CPR: x.cpr = merge(a.cpr, pwdata, wmask);
          `QE_AX_CMP0: x.cmp0 = merge(a.cmp0, pwdata, wmask);
          `QE_AX_CMP1: x.cmp1 = merge(a.cmp1, pwdata, wmask);
          `QE_AX_STALL_TIMEOUT: x.stall_to = merge(a.stall_to, pwdata, wmask);
          default: ;
        endcase
      end
      x.irq_st = (a.irq_st & ~irq_clr) | irq_set;

      step_seen[n] = step;
      illegal_seen[n] = illegal;
      index_seen[n] = idx_event;
      match_seen[n] = match0 || match1;
      ovf_seen[n] = row_step && wrap && up;
      unf_seen[n] = row_step && wrap && !up;
      wrap_modulo[n] = modulo;
      wrap_top[n] = top;
      clear_seen[n] = cmd_clear;
      load_seen[n] = cmd_load;
      idx_reset_seen[n] = idx_reset;
      ac[n] = x;
    end
    gc = g;
  endfunction

endclass
