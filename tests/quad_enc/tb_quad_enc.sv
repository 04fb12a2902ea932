// Bench for quad_enc: encoder models on every axis, an APB4 master and the cycle-accurate
// reference model of doc/quad_enc.rst checking PRDATA, PSLVERR, PREADY, cmp_out and irq on
// every clock; directed cases add checks against the ideal motion. +case selects the case.
`timescale 1ns / 1ps
`include "quad_enc_defs.vh"

module tb_quad_enc #(
    parameter int NUM_AXES = `QE_NUM_AXES
);

  localparam int CLK_PERIOD = 20;
  localparam int FAIL_PRINT_MAX = 40;
  localparam longint CLK_HZ = 50_000_000;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                s_apb_psel = 1'b0;
  logic                s_apb_penable = 1'b0;
  logic                s_apb_pwrite = 1'b0;
  logic [        11:0] s_apb_paddr = '0;
  logic [        31:0] s_apb_pwdata = '0;
  logic [         3:0] s_apb_pstrb = '0;
  logic [         2:0] s_apb_pprot = '0;
  wire  [        31:0] s_apb_prdata;
  wire                 s_apb_pready;
  wire                 s_apb_pslverr;
  logic [         7:0] pin_a = '0;
  logic [         7:0] pin_b = '0;
  logic [         7:0] pin_z = '0;
  logic                pin_latch = 1'b0;
  wire  [NUM_AXES-1:0] cmp_out;
  wire                 irq;

  always #(CLK_PERIOD / 2) clk = ~clk;

  quad_enc #(
      .NUM_AXES(NUM_AXES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .enc_a        (pin_a[NUM_AXES-1:0]),
      .enc_b        (pin_b[NUM_AXES-1:0]),
      .enc_z        (pin_z[NUM_AXES-1:0]),
      .latch_in     (pin_latch),
      .cmp_out      (cmp_out),
      .irq          (irq)
  );

  qe_ref_model #(NUM_AXES) model;
  qe_encoder enc[NUM_AXES];

  string case_name;
  int error_count = 0;
  longint cycle = 0;
  longint watchdog_cycles = 20_000_000;
  longint cycle_checks = 0;
  longint read_checks = 0;
  longint ideal_checks = 0;
  longint apb_count = 0;
  bit checking = 1'b0;
  int reset_count = 0;
  // Clocks of a first reset out of the random initial state made before the case
  // (+first_reset=N); without it the case's own first reset is the first.
  int first_reset_clocks = 0;

  // Event counts seen by the model, so that no case passes without exercising its subject.
  longint cov_steps = 0;
  longint cov_illegal = 0;
  longint cov_index = 0;
  longint cov_match = 0;
  longint cov_snapshot = 0;
  longint cov_refused = 0;
  longint cov_b2b = 0;
  // Wraps set by the model's row "step" (section 4.4), per mode; modulo wraps at a TOP of
  // 2^31 - 2 or more (CPR 2^31 - 1 or 2^31) also counted apart.
  localparam bit [31:0] LARGE_TOP = 32'h7FFF_FFFE;
  longint cov_ovf_linear = 0;
  longint cov_unf_linear = 0;
  longint cov_ovf_modulo = 0;
  longint cov_unf_modulo = 0;
  longint cov_wrap_large_top = 0;
  // +edge_values=1: the random traffic draws PRESET, CMP0, CMP1 and CPR near the position
  // limits; 0 keeps the random stream of the other random tests.
  int edge_values = 0;

  function automatic void fail(input string msg);
    if (error_count < FAIL_PRINT_MAX) $display("FAIL cycle %0d t=%0t: %s", cycle, $time, msg);
    error_count++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference model: one step per rising edge, outputs compared in the middle of each cycle.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_cycles) begin
      $display("FAIL watchdog: %0d cycles without the end of case %s", cycle, case_name);
      $finish;
    end
    if (!rst_n) checking <= 1'b1;
    model.step(rst_n, s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_paddr, s_apb_pwdata,
               s_apb_pstrb, pin_a, pin_b, pin_z, pin_latch);
    if (rst_n) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        cov_steps += longint'(model.step_seen[n]);
        cov_illegal += longint'(model.illegal_seen[n]);
        cov_index += longint'(model.index_seen[n]);
        cov_match += longint'(model.match_seen[n]);
        if (model.wrap_modulo[n]) begin
          cov_ovf_modulo += longint'(model.ovf_seen[n]);
          cov_unf_modulo += longint'(model.unf_seen[n]);
          if (model.wrap_top[n] >= LARGE_TOP)
            cov_wrap_large_top += longint'(model.ovf_seen[n] || model.unf_seen[n]);
        end else begin
          cov_ovf_linear += longint'(model.ovf_seen[n]);
          cov_unf_linear += longint'(model.unf_seen[n]);
        end
      end
      cov_snapshot += longint'(model.snapshot_seen);
    end
  end

  always @(negedge clk) begin
    if (checking) begin
      cycle_checks++;
      if (s_apb_pready !== 1'b1) fail("PREADY not high");
      if (s_apb_pslverr !== model.gc.pslverr)
        fail($sformatf(
             "PSLVERR %b, model %b (addr 0x%03x)", s_apb_pslverr, model.gc.pslverr, s_apb_paddr));
      if (s_apb_prdata !== model.gc.prdata)
        fail($sformatf(
             "PRDATA 0x%08x, model 0x%08x (addr 0x%03x)", s_apb_prdata, model.gc.prdata, s_apb_paddr
             ));
      if (irq !== model.gc.irq) fail($sformatf("irq %b, model %b", irq, model.gc.irq));
      for (int n = 0; n < NUM_AXES; n++) begin
        if (cmp_out[n] !== model.ac[n].cmp_out)
          fail($sformatf("cmp_out[%0d] %b, model %b", n, cmp_out[n], model.ac[n].cmp_out));
      end
      if (s_apb_psel && s_apb_penable) begin
        read_checks++;
        if (s_apb_pslverr) cov_refused++;
      end
    end
  end

  // cmp_out high cycles per axis, counted against the ideal crossings
  longint cmp_pulses[NUM_AXES];
  always @(negedge clk) begin
    for (int n = 0; n < NUM_AXES; n++) if (rst_n && cmp_out[n] === 1'b1) cmp_pulses[n]++;
  end

  // The bench's tasks: APB master, encoder drive, ideal counter and the cases. A class, so
  // that each task is compiled once rather than inlined at every call.
  class qe_bench;

    // The linear limits of the signed 32-bit position, where a count wraps (section 4.4).
    localparam bit [31:0] POS_MAX = 32'h7FFF_FFFF;
    localparam bit [31:0] POS_MIN = 32'h8000_0000;

    // ---------------------------------------------------------------------------------------
    // APB4 master: setup on one falling edge, access on the next; the transfer completes at the
    // rising edge after that (PREADY is always high). last = 0 starts the next transfer back to
    // back.
    bit apb_open = 1'b0;

    task automatic apb_xfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                            input bit last = 1'b1);
      @(negedge clk);
      if (apb_open) cov_b2b++;
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = write;
      s_apb_paddr = addr;
      s_apb_pwdata = write ? wdata : 32'($urandom);
      s_apb_pstrb = write ? strb : 4'($urandom);
      s_apb_pprot = 3'($urandom);
      @(negedge clk);
      s_apb_penable = 1'b1;
      rdata = s_apb_prdata;
      err = s_apb_pslverr;
      apb_count++;
      apb_open = 1'b1;
      if (last) begin
        @(negedge clk);
        s_apb_psel = 1'b0;
        s_apb_penable = 1'b0;
        s_apb_pwrite = 1'($urandom);
        s_apb_paddr = 12'($urandom);
        s_apb_pwdata = 32'($urandom);
        apb_open = 1'b0;
      end
    endtask

    task automatic apb_write(input bit [11:0] addr, input bit [31:0] wdata,
                             input bit [3:0] strb = 4'hF, input int exp_err = 0);
      bit [31:0] rdata;
      bit err;
      apb_xfer(1'b1, addr, wdata, strb, rdata, err);
      if (exp_err >= 0 && err !== 1'(exp_err))
        fail($sformatf(
             "write 0x%03x <- 0x%08x strb %b: PSLVERR %b, spec %0d", addr, wdata, strb, err, exp_err
             ));
    endtask

    task automatic apb_read(input bit [11:0] addr, output bit [31:0] rdata, input int exp_err = 0);
      bit err;
      apb_xfer(1'b0, addr, 32'd0, 4'd0, rdata, err);
      if (exp_err >= 0 && err !== 1'(exp_err))
        fail($sformatf("read 0x%03x: PSLVERR %b, spec %0d", addr, err, exp_err));
    endtask

    // Reads a register and compares it with a value stated by the specification.
    task automatic expect_reg(input bit [11:0] addr, input bit [31:0] expected, input string what);
      bit [31:0] value;
      apb_read(addr, value);
      ideal_checks++;
      if (value !== expected)
        fail($sformatf("%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, value, expected));
    endtask

    function automatic bit [11:0] ax_addr(input int axis, input bit [6:0] offset);
      return 12'(`QE_AXIS_BASE + `QE_AXIS_STRIDE * axis + offset);
    endfunction

    // Ends a transfer left open for a back-to-back successor.
    task automatic apb_close();
      if (!apb_open) return;
      @(negedge clk);
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      apb_open = 1'b0;
    endtask

    task automatic clocks(input longint count);
      apb_close();
      if (count <= 0) return;
      @(negedge clk);
      // a timed wait to just before the last falling edge, then the edge itself, so that the
      // caller's next @(negedge clk) is always the following one
      if (count > 1) begin
        #((count - 1) * CLK_PERIOD - CLK_PERIOD / 4);
        @(negedge clk);
      end
    endtask

    task automatic do_reset(input int low_clocks);
      apb_close();
      @(negedge clk);
      rst_n = 1'b0;
      clocks(low_clocks);
      rst_n = 1'b1;
      reset_count++;
      for (int n = 0; n < NUM_AXES; n++) ideal_reset(n);
    endtask

    // ---------------------------------------------------------------------------------------
    // Encoder pins and the ideal counter kept beside the motion (the bench's shadow of the axis
    // configuration, set by the cases that use it).
    bit ideal_on[NUM_AXES];
    bit sh_swap[NUM_AXES];
    bit sh_modulo[NUM_AXES];
    bit [31:0] sh_cpr[NUM_AXES];
    bit [31:0] sh_cmp[NUM_AXES][2];
    bit sh_cmp_en[NUM_AXES][2];
    bit sh_qual_en[NUM_AXES];
    bit [1:0] sh_quad[NUM_AXES];
    int sh_idx_mode[NUM_AXES];
    bit sh_idx_check[NUM_AXES];
    bit [31:0] ideal_pos[NUM_AXES];
    longint ideal_hits[NUM_AXES];
    longint ideal_ovf[NUM_AXES];
    longint ideal_unf[NUM_AXES];
    // the index as a perfect counter sees it on the ideal motion (section 4.5)
    bit ideal_q_prev[NUM_AXES];
    bit ideal_has_prev[NUM_AXES];
    bit ideal_seen[NUM_AXES];
    bit ideal_idx_err[NUM_AXES];
    bit [31:0] ideal_dacc[NUM_AXES];
    bit [31:0] ideal_index_pos[NUM_AXES];
    bit [31:0] ideal_index_delta[NUM_AXES];
    longint ideal_events[NUM_AXES];

    function automatic void ideal_reset(input int n);
      ideal_on[n] = 0;
      sh_swap[n] = 0;
      sh_modulo[n] = 0;
      sh_cpr[n] = `QE_RST_CPR;
      sh_cmp[n][0] = 0;
      sh_cmp[n][1] = 0;
      sh_cmp_en[n][0] = 0;
      sh_cmp_en[n][1] = 0;
      sh_qual_en[n] = 0;
      sh_quad[n] = 0;
      sh_idx_mode[n] = 0;
      sh_idx_check[n] = 0;
      ideal_pos[n] = 0;
      ideal_hits[n] = 0;
      ideal_ovf[n] = 0;
      ideal_unf[n] = 0;
      ideal_q_prev[n] = 0;
      ideal_has_prev[n] = 0;
      ideal_seen[n] = 0;
      ideal_idx_err[n] = 0;
      ideal_dacc[n] = 0;
      ideal_index_pos[n] = 0;
      ideal_index_delta[n] = 0;
      ideal_events[n] = 0;
    endfunction

    function automatic bit ideal_q(input int n);
      return enc[n].z && (!sh_qual_en[n] || {enc[n].a, enc[n].b} == sh_quad[n]);
    endfunction

    // The count a perfect counter makes for one legal edge of the motion (the encoder has
    // already moved).
    function automatic void ideal_step(input int n, input int direction);
      int count_dir;
      bit [31:0] top;
      bit [31:0] pos_step;
      bit wrap_up;
      bit wrap_down;
      bit q;
      bit idx_reset;
      if (!ideal_on[n]) return;
      count_dir = sh_swap[n] ? -direction : direction;
      top = sh_cpr[n] - 1;
      wrap_up = 0;
      wrap_down = 0;
      if (!sh_modulo[n]) begin
        wrap_up   = (count_dir > 0 && ideal_pos[n] == 32'h7FFF_FFFF);
        wrap_down = (count_dir < 0 && ideal_pos[n] == 32'h8000_0000);
        pos_step  = ideal_pos[n] + 32'(count_dir);
      end else if (count_dir > 0) begin
        wrap_up  = (ideal_pos[n] >= top);
        pos_step = wrap_up ? 0 : ideal_pos[n] + 1;
      end else begin
        wrap_down = (ideal_pos[n] == 0 || ideal_pos[n] > top);
        pos_step  = wrap_down ? top : ideal_pos[n] - 1;
      end
      q = ideal_q(n);
      idx_reset = 0;
      if (q && !ideal_q_prev[n]) begin
        ideal_events[n]++;
        ideal_index_pos[n]   = pos_step;
        ideal_index_delta[n] = ideal_dacc[n] + 32'(count_dir);
        if (ideal_has_prev[n] && sh_idx_check[n] && ideal_index_delta[n] != 0 &&
          ideal_index_delta[n] != sh_cpr[n] && ideal_index_delta[n] != -sh_cpr[n])
          ideal_idx_err[n] = 1;
        idx_reset = (sh_idx_mode[n] == 2) || (sh_idx_mode[n] == 1 && !ideal_seen[n]);
        ideal_seen[n] = 1;
        ideal_has_prev[n] = 1;
        ideal_dacc[n] = 0;
      end else ideal_dacc[n] = ideal_dacc[n] + 32'(count_dir);
      ideal_q_prev[n] = q;
      if (idx_reset) begin
        ideal_pos[n] = 0;
        return;
      end
      ideal_pos[n] = pos_step;
      if (wrap_up) ideal_ovf[n]++;
      if (wrap_down) ideal_unf[n]++;
      if ((sh_cmp_en[n][0] && ideal_pos[n] == sh_cmp[n][0]) ||
        (sh_cmp_en[n][1] && ideal_pos[n] == sh_cmp[n][1]))
        ideal_hits[n]++;
    endfunction

    function automatic void drive_pins(input int n);
      pin_a[n] = enc[n].a;
      pin_b[n] = enc[n].b;
      pin_z[n] = enc[n].z;
    endfunction

    // Waits a pin delay, keeping pin changes at least 0.5 ns away from a rising clock edge
    // (the bench then samples the pins as the synchronizer's first flop does).
    task automatic pin_wait(input real delay_ns);
      real phase;
      if (delay_ns > 0.0) #(delay_ns);
      phase = $realtime - real'(CLK_PERIOD) * $floor($realtime / real'(CLK_PERIOD));
      if (phase > 9.4 && phase < 10.6) #(1.2);
    endtask

    // Constant speed or a linear change of the edge period (acceleration, deceleration).
    task automatic move_async(input int n, input int counts, input real period_ns,
                              input real end_period_ns = -1.0);
      int  direction;
      int  total;
      real period;
      direction = (counts >= 0) ? 1 : -1;
      total = (counts >= 0) ? counts : -counts;
      for (int i = 0; i < total; i++) begin
        period = period_ns;
        if (end_period_ns > 0.0 && total > 1)
          period = period_ns + (end_period_ns - period_ns) * real'(i) / real'(total - 1);
        pin_wait(period);
        enc[n].move(direction);
        ideal_step(n, direction);
        drive_pins(n);
      end
    endtask

    // Edges on falling clock edges, period_clk apart: the synchronized input changes exactly
    // period_clk cycles apart.
    task automatic move_sync(input int n, input int counts, input int period_clk);
      int direction;
      int total;
      direction = (counts >= 0) ? 1 : -1;
      total = (counts >= 0) ? counts : -counts;
      for (int i = 0; i < total; i++) begin
        repeat (period_clk) @(negedge clk);
        enc[n].move(direction);
        ideal_step(n, direction);
        drive_pins(n);
      end
    endtask

    // One edge with contact bounce: the new level appears and falls back bounce_count times,
    // each time for less than the filter's sure reject width, then settles.
    task automatic move_bounce(input int n, input int direction, input int bounce_count,
                               input real max_bounce_ns, input real gap_ns);
      bit [1:0] old_ab;
      bit [1:0] new_ab;
      old_ab = {enc[n].a, enc[n].b};
      new_ab = qe_encoder::quad_state(enc[n].phys + direction);
      // no pin width is surely rejected by this filter: a plain edge
      if (max_bounce_ns < 2.0) bounce_count = 0;
      for (int i = 0; i < bounce_count; i++) begin
        pin_wait(gap_ns);
        {pin_a[n], pin_b[n]} = new_ab;
        pin_wait(1.0 + (max_bounce_ns - 1.0) * real'($urandom_range(0, 1000)) / 1000.0);
        {pin_a[n], pin_b[n]} = old_ab;
      end
      pin_wait(gap_ns);
      enc[n].move(direction);
      ideal_step(n, direction);
      drive_pins(n);
    endtask

    // A pulse of one pin away from its present level (channel 0 A, 1 B, 2 Z).
    task automatic glitch_async(input int n, input int channel, input real width_ns,
                                output real actual_ns);
      realtime start;
      pin_wait(0.0);
      start = $realtime;
      case (channel)
        0: pin_a[n] = ~pin_a[n];
        1: pin_b[n] = ~pin_b[n];
        default: pin_z[n] = ~pin_z[n];
      endcase
      pin_wait(width_ns);
      drive_pins(n);
      actual_ns = $realtime - start;
    endtask

    task automatic glitch_sync(input int n, input int channel, input int width_clk);
      @(negedge clk);
      case (channel)
        0: pin_a[n] = ~pin_a[n];
        1: pin_b[n] = ~pin_b[n];
        default: pin_z[n] = ~pin_z[n];
      endcase
      clocks(width_clk);
      drive_pins(n);
    endtask

    task automatic jump_sync(input int n, input int direction, input int period_clk);
      repeat (period_clk) @(negedge clk);
      enc[n].jump(direction);
      drive_pins(n);
    endtask

    // Axis configuration with the bench's shadow.
    task automatic set_axis(input int n, input bit enable, input int filter_len, input bit swap = 0,
                            input bit modulo = 0, input int idx_mode = 0, input bit idx_check = 0,
                            input bit qual_en = 0, input bit [1:0] quad = 2'b00,
                            input bit cmp0_en = 0, input bit cmp1_en = 0);
      bit [31:0] value;
      value = 0;
      value[`QE_AX_CTRL_ENABLE] = enable;
      value[`QE_AX_CTRL_SWAP] = swap;
      value[`QE_AX_CTRL_MODULO] = modulo;
      value[`QE_AX_CTRL_IDX_MODE_MSB:`QE_AX_CTRL_IDX_MODE_LSB] = 2'(idx_mode);
      value[`QE_AX_CTRL_IDX_CHECK] = idx_check;
      value[`QE_AX_CTRL_QUAL_EN] = qual_en;
      value[`QE_AX_CTRL_QUAD_A] = quad[1];
      value[`QE_AX_CTRL_QUAD_B] = quad[0];
      value[`QE_AX_CTRL_CMP0_EN] = cmp0_en;
      value[`QE_AX_CTRL_CMP1_EN] = cmp1_en;
      value[`QE_AX_CTRL_FILTER_MSB:`QE_AX_CTRL_FILTER_LSB] = 8'(filter_len);
      apb_write(ax_addr(n, `QE_AX_CTRL), value);
      if (enable && !ideal_on[n]) begin
        ideal_has_prev[n] = 0;
        ideal_dacc[n] = 0;
      end
      sh_swap[n] = swap;
      sh_modulo[n] = modulo;
      sh_cmp_en[n][0] = cmp0_en;
      sh_cmp_en[n][1] = cmp1_en;
      sh_qual_en[n] = qual_en;
      sh_quad[n] = quad;
      sh_idx_mode[n] = idx_mode;
      sh_idx_check[n] = idx_check;
      ideal_on[n] = enable;
      ideal_q_prev[n] = ideal_q(n);
    endtask

    task automatic clear_idx_seen(input int n);
      apb_write(ax_addr(n, `QE_AX_STATUS), 32'd1 << `QE_AX_STATUS_IDX_SEEN);
      ideal_seen[n] = 0;
    endtask

    // INDEX_POS, INDEX_DELTA, IDX_SEEN and IDX_ERR against the ideal index.
    task automatic check_index_ideal(input int n, input string what);
      bit [31:0] value;
      apb_read(ax_addr(n, `QE_AX_INDEX_POS), value);
      ideal_checks++;
      if (value !== ideal_index_pos[n])
        fail($sformatf(
             "%s: axis %0d INDEX_POS 0x%08x, ideal 0x%08x", what, n, value, ideal_index_pos[n]));
      apb_read(ax_addr(n, `QE_AX_INDEX_DELTA), value);
      if (value !== ideal_index_delta[n])
        fail($sformatf(
             "%s: axis %0d INDEX_DELTA 0x%08x, ideal 0x%08x", what, n, value, ideal_index_delta[n]
             ));
      apb_read(ax_addr(n, `QE_AX_STATUS), value);
      if (value[`QE_AX_STATUS_IDX_SEEN] !== ideal_seen[n])
        fail($sformatf(
             "%s: axis %0d IDX_SEEN %b, ideal %b",
             what,
             n,
             value[`QE_AX_STATUS_IDX_SEEN],
             ideal_seen[n]
             ));
      apb_read(ax_addr(n, `QE_AX_IRQ_STATUS), value);
      if (value[`QE_AX_IRQ_IDX_ERR] !== ideal_idx_err[n])
        fail($sformatf(
             "%s: axis %0d IDX_ERR %b, ideal %b",
             what,
             n,
             value[`QE_AX_IRQ_IDX_ERR],
             ideal_idx_err[n]
             ));
    endtask

    task automatic load_pos(input int n, input bit [31:0] value);
      apb_write(ax_addr(n, `QE_AX_PRESET), value);
      apb_write(ax_addr(n, `QE_AX_CMD), 32'd1 << `QE_AX_CMD_LOAD);
      ideal_pos[n] = value;
    endtask

    task automatic set_cpr(input int n, input bit [31:0] value);
      apb_write(ax_addr(n, `QE_AX_CPR), value);
      sh_cpr[n] = value;
    endtask

    task automatic set_cmp(input int n, input int which, input bit [31:0] value);
      apb_write(ax_addr(n, which ? `QE_AX_CMP1 : `QE_AX_CMP0), value);
      sh_cmp[n][which] = value;
    endtask

    // POS, ERR_COUNT and the filtered levels against the ideal motion, after it has settled.
    task automatic check_ideal(input int n, input string what);
      bit [31:0] value;
      apb_read(ax_addr(n, `QE_AX_POS), value);
      ideal_checks++;
      if (value !== ideal_pos[n])
        fail($sformatf(
             "%s: axis %0d POS 0x%08x, ideal motion gives 0x%08x", what, n, value, ideal_pos[n]));
      apb_read(ax_addr(n, `QE_AX_STATUS), value);
      if (value[2:0] !== {enc[n].z, enc[n].b, enc[n].a})
        fail($sformatf(
             "%s: axis %0d filtered ZBA %b, pins %b",
             what,
             n,
             value[2:0],
             {
               enc[n].z, enc[n].b, enc[n].a
             }
             ));
      if (cmp_pulses[n] != ideal_hits[n])
        fail($sformatf(
             "%s: axis %0d %0d cmp_out pulses, %0d crossings in the motion",
             what,
             n,
             cmp_pulses[n],
             ideal_hits[n]
             ));
    endtask

    task automatic clear_axis_irq(input int n);
      apb_write(ax_addr(n, `QE_AX_IRQ_STATUS), 32'hFF);
      ideal_idx_err[n] = 0;
    endtask

    // Waits until every pin has been steady long enough for the filters to take it.
    task automatic settle(input int filter_len, input int prescale);
      clocks(longint'(filter_len) * longint'(prescale + 1) + 8);
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: registers. Reset values from the register tables, the whole address space, the
    // PSLVERR rules with PSTRB merging, SC and W1C bits, random traffic and resets in
    // operation.
    // pins_idle = 0: the encoder pins are not all low, so the filtered levels of AX_STATUS
    // follow them; only DIR, STALL and IDX_SEEN are checked there.
    task automatic check_reset_values(input string what, input bit pins_idle = 1);
      expect_reg(`QE_REG_ID, `QE_ID_VALUE, what);
      expect_reg(`QE_REG_CTRL, `QE_RST_CTRL, what);
      if (pins_idle) expect_reg(`QE_REG_STATUS, 32'(NUM_AXES) << `QE_STATUS_NUM_AXES_LSB, what);
      else begin
        bit [31:0] status;
        apb_read(`QE_REG_STATUS, status);
        ideal_checks++;
        if ((status & ~32'(1 << `QE_STATUS_LATCH)) != 32'(NUM_AXES) << `QE_STATUS_NUM_AXES_LSB)
          fail($sformatf("%s: STATUS 0x%08x", what, status));
      end
      expect_reg(`QE_REG_IRQ_ENABLE, `QE_RST_IRQ_ENABLE, what);
      expect_reg(`QE_REG_IRQ_STATUS, 32'd0, what);
      expect_reg(`QE_REG_PRESCALE, 32'(`QE_RST_PRESCALE), what);
      expect_reg(`QE_REG_SPEED_PERIOD, `QE_RST_SPEED_PERIOD, what);
      expect_reg(`QE_REG_SNAP_TIME, 32'd0, what);
      expect_reg(`QE_REG_SNAP_COUNT, 32'd0, what);
      for (int n = 0; n < NUM_AXES; n++) begin
        expect_reg(ax_addr(n, `QE_AX_CTRL), `QE_RST_AX_CTRL, what);
        expect_reg(ax_addr(n, `QE_AX_CMD), 32'd0, what);
        if (pins_idle) expect_reg(ax_addr(n, `QE_AX_STATUS), 32'd0, what);
        else begin
          bit [31:0] status;
          apb_read(ax_addr(n, `QE_AX_STATUS), status);
          ideal_checks++;
          if ((status & 32'h0000_0118) != 0)
            fail($sformatf("%s: AX_STATUS axis %0d DIR/STALL/IDX_SEEN 0x%08x", what, n, status));
        end
        expect_reg(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_POS), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_PRESET), `QE_RST_PRESET, what);
        expect_reg(ax_addr(n, `QE_AX_CPR), `QE_RST_CPR, what);
        expect_reg(ax_addr(n, `QE_AX_CMP0), `QE_RST_CMP, what);
        expect_reg(ax_addr(n, `QE_AX_CMP1), `QE_RST_CMP, what);
        expect_reg(ax_addr(n, `QE_AX_INDEX_POS), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_INDEX_DELTA), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_SPEED), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_EDGE_PERIOD), `QE_RST_EDGE_PERIOD, what);
        expect_reg(ax_addr(n, `QE_AX_STALL_TIMEOUT), `QE_RST_STALL_TIMEOUT, what);
        expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_SNAP_POS), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_SNAP_SPEED), 32'd0, what);
        expect_reg(ax_addr(n, `QE_AX_SNAP_PERIOD), `QE_RST_EDGE_PERIOD, what);
      end
    endtask

    // Whether an address is mapped, and read-only, by the tables of section 5 (written out
    // again here, apart from the model's decoder).
    function automatic void spec_map(input bit [11:0] addr, output bit mapped, output bit ro);
      int axis;
      int offset;
      mapped = 0;
      ro = 0;
      if (addr[1:0] != 0) return;
      if (addr <= 12'h024) begin
        mapped = 1;
        ro = (addr == 12'h000 || addr == 12'h008 || addr == 12'h01C || addr == 12'h020 ||
            addr == 12'h024);
        return;
      end
      if (addr < 12'h100) return;
      axis   = (int'(addr) - 256) / 128;
      offset = (int'(addr) - 256) % 128;
      if (axis >= NUM_AXES || offset > 'h48) return;
      mapped = 1;
      ro = (offset == 'h14 || (offset >= 'h28 && offset <= 'h34) || offset >= 'h3C);
    endfunction

    task automatic case_regs();
      bit [31:0] value;
      bit mapped, ro;
      do_reset(4);
      clocks(3);
      check_reset_values("reset value");

      // Every word and some unaligned addresses: read, then a write of random data.
      for (int addr = 0; addr < 4096; addr += 4) begin
        spec_map(12'(addr), mapped, ro);
        apb_read(12'(addr), value, mapped ? 0 : 1);
        apb_read(12'(addr + 1 + (addr / 4) % 3), value, 1);
      end
      for (int addr = 0; addr < 4096; addr += 4) begin
        bit [31:0] data;
        spec_map(12'(addr), mapped, ro);
        data = $urandom;
        // keep FILTER_LEN and IDX_MODE legal here; the refusals are tested below
        if (addr >= 'h100 && (addr - 'h100) % 'h80 == 0)
          data = (data & 32'hFF00_FFCF) | 32'h0001_0000;
        if (addr >= 'h100 && (addr - 'h100) % 'h80 == 'h1C) data = (data & 32'h3FFF_FFFF) | 32'd1;
        apb_write(12'(addr), data, 4'hF, (!mapped || ro) ? 1 : 0);
        apb_write(12'(addr + 2), data, 4'hF, 1);
      end
      do_reset(2);
      clocks(2);
      check_reset_values("reset after writes");

      // Read-only registers: refused, no effect
      apb_write(`QE_REG_ID, 32'h0, 4'hF, 1);
      apb_write(`QE_REG_TIMESTAMP, 32'h0, 4'hF, 1);
      apb_write(`QE_REG_SNAP_COUNT, 32'h5, 4'h1, 1);
      apb_write(ax_addr(0, `QE_AX_POS), 32'h1234, 4'hF, 1);
      apb_write(ax_addr(0, `QE_AX_EDGE_PERIOD), 32'h0, 4'h0, 1);
      expect_reg(`QE_REG_ID, `QE_ID_VALUE, "ID after refused write");
      expect_reg(ax_addr(0, `QE_AX_POS), 0, "POS after refused write");
      expect_reg(`QE_REG_SNAP_COUNT, 0, "SNAP_COUNT after refused write");

      // AX_CTRL refusals on the merged value
      for (int n = 0; n < NUM_AXES; n++) begin
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'h0000_0001, 4'hF, 1);  // FILTER_LEN 0
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'h0001_0030, 4'hF, 1);  // IDX_MODE 3
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'h0000_0030, 4'h1, 1);  // merged IDX_MODE 3
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'h0000_0000, 4'h4, 1);  // merged FILTER_LEN 0
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'hFFFF_FFFF, 4'h1, 1);  // merged IDX_MODE 3
        expect_reg(ax_addr(n, `QE_AX_CTRL), `QE_RST_AX_CTRL, "AX_CTRL after refusals");
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'h0000_0000, 4'h0, 0);  // no lane: merged legal
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'h0000_0006, 4'h1, 0);
        expect_reg(ax_addr(n, `QE_AX_CTRL), 32'h0003_0006, "AX_CTRL lane 0 write");
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'hFFFF_FFCE, 4'hF, 0);
        expect_reg(ax_addr(n, `QE_AX_CTRL), 32'h00FF_33C6, "AX_CTRL unlisted bits");
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'h0001_0020, 4'hF, 0);
        expect_reg(ax_addr(n, `QE_AX_CTRL), 32'h0001_0020, "AX_CTRL IDX_MODE 2");
        apb_write(ax_addr(n, `QE_AX_CTRL), 32'h0000_0010, 4'h1, 0);
        expect_reg(ax_addr(n, `QE_AX_CTRL), 32'h0001_0010, "AX_CTRL IDX_MODE 1");
        apb_write(ax_addr(n, `QE_AX_CTRL), `QE_RST_AX_CTRL, 4'hF, 0);
        // CPR: 1 to 2^31 on the merged value
        apb_write(ax_addr(n, `QE_AX_CPR), 32'h0, 4'hF, 1);
        apb_write(ax_addr(n, `QE_AX_CPR), 32'h8000_0001, 4'hF, 1);
        apb_write(ax_addr(n, `QE_AX_CPR), 32'hFFFF_FFFF, 4'hF, 1);
        apb_write(ax_addr(n, `QE_AX_CPR), 32'h8000_0000, 4'h8, 1);  // merged 0x80001000
        apb_write(ax_addr(n, `QE_AX_CPR), 32'h0000_0000, 4'h2, 1);  // merged 0
        expect_reg(ax_addr(n, `QE_AX_CPR), `QE_RST_CPR, "CPR after refusals");
        apb_write(ax_addr(n, `QE_AX_CPR), 32'h8000_0000, 4'hF, 0);
        expect_reg(ax_addr(n, `QE_AX_CPR), 32'h8000_0000, "CPR 2^31");
        apb_write(ax_addr(n, `QE_AX_CPR), 32'h0000_0001, 4'hF, 0);
        apb_write(ax_addr(n, `QE_AX_CPR), 32'hFFFF_FF00, 4'hE, 1);  // merged 0xFFFFFF01
        apb_write(ax_addr(n, `QE_AX_CPR), 32'h0000_0000, 4'hE, 0);  // merged 1
        apb_write(ax_addr(n, `QE_AX_CPR), 32'h0000_0000, 4'h1, 1);  // merged 0
        expect_reg(ax_addr(n, `QE_AX_CPR), 32'h0000_0001, "CPR 1");
        // PSTRB merging on plain RW registers
        apb_write(ax_addr(n, `QE_AX_PRESET), 32'h1122_3344, 4'hF, 0);
        apb_write(ax_addr(n, `QE_AX_PRESET), 32'hAABB_CCDD, 4'h5, 0);
        expect_reg(ax_addr(n, `QE_AX_PRESET), 32'h11BB_33DD, "PRESET lanes 0 and 2");
        apb_write(ax_addr(n, `QE_AX_CMP1), 32'hFFFF_FFFF, 4'hA, 0);
        expect_reg(ax_addr(n, `QE_AX_CMP1), 32'hFF00_FF00, "CMP1 lanes 1 and 3");
        apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'hFFFF_FFFF, 4'hF, 0);
        expect_reg(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'h0000_00FF, "AX_IRQ_ENABLE");
        apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'h0, 4'hF, 0);
        // SC and W1C registers read 0 / their status; writes never refused
        apb_write(ax_addr(n, `QE_AX_CMD), 32'hFFFF_FFF8, 4'hF, 0);
        expect_reg(ax_addr(n, `QE_AX_CMD), 0, "AX_CMD reads 0");
        apb_write(ax_addr(n, `QE_AX_STATUS), 32'hFFFF_FFFF, 4'hF, 0);
        apb_write(ax_addr(n, `QE_AX_IRQ_STATUS), 32'hFFFF_FFFF, 4'hF, 0);
        apb_write(ax_addr(n, `QE_AX_STALL_TIMEOUT), 32'hDEAD_BEEF, 4'h3, 0);
        expect_reg(ax_addr(n, `QE_AX_STALL_TIMEOUT), 32'h0000_BEEF, "STALL_TIMEOUT lanes");
        apb_write(ax_addr(n, `QE_AX_STALL_TIMEOUT), 32'h0, 4'hF, 0);
      end

      // Global registers
      apb_write(`QE_REG_PRESCALE, 32'hFFFF_FFFF, 4'hF, 0);
      expect_reg(`QE_REG_PRESCALE, 32'h0000_FFFF, "PRESCALE 16 bits");
      apb_write(`QE_REG_PRESCALE, 32'h0, 4'h2, 0);
      expect_reg(`QE_REG_PRESCALE, 32'h0000_00FF, "PRESCALE lane 1");
      apb_write(`QE_REG_PRESCALE, 32'h0, 4'hF, 0);
      apb_write(`QE_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, 0);
      expect_reg(`QE_REG_IRQ_ENABLE, 32'h0003_0000 | ((32'd1 << NUM_AXES) - 1), "IRQ_ENABLE bits");
      apb_write(`QE_REG_IRQ_ENABLE, 32'h0, 4'hF, 0);
      apb_write(`QE_REG_CTRL, 32'hFFFF_FFFE, 4'hF, 0);
      expect_reg(`QE_REG_CTRL, 32'h0000_0100, "CTRL LATCH_EN");
      apb_write(`QE_REG_CTRL, 32'h0, 4'hF, 0);
      // SNAPSHOT is SC and acts only with its lane's strobe; SNAP is W1C with its lane
      apb_write(`QE_REG_CTRL, 32'h1, 4'hE, 0);
      expect_reg(`QE_REG_SNAP_COUNT, 0, "SNAPSHOT without lane 0");
      apb_write(`QE_REG_CTRL, 32'h1, 4'h1, 0);
      expect_reg(`QE_REG_CTRL, 0, "CTRL.SNAPSHOT reads 0");
      expect_reg(`QE_REG_SNAP_COUNT, 1, "SNAP_COUNT after SNAPSHOT");
      expect_reg(`QE_REG_IRQ_STATUS, 32'h0001_0000, "IRQ_STATUS.SNAP");
      apb_write(`QE_REG_IRQ_ENABLE, 32'h0001_0000, 4'hF, 0);
      clocks(2);
      if (irq !== 1'b1) fail("irq low with SNAP set and enabled");
      apb_write(`QE_REG_IRQ_STATUS, 32'h0001_0000, 4'hB, 0);
      expect_reg(`QE_REG_IRQ_STATUS, 32'h0001_0000, "SNAP W1C without its lane");
      apb_write(`QE_REG_IRQ_STATUS, 32'h0001_0000, 4'h4, 0);
      clocks(2);
      if (irq !== 1'b0) fail("irq high after SNAP cleared");
      expect_reg(`QE_REG_IRQ_STATUS, 0, "SNAP cleared");
      // speed tick: IRQ_STATUS.SPEED every SPEED_PERIOD + 1 clocks
      apb_write(`QE_REG_SPEED_PERIOD, 32'd99, 4'hF, 0);
      apb_write(`QE_REG_IRQ_ENABLE, 32'h0002_0000, 4'hF, 0);
      clocks(110);
      expect_reg(`QE_REG_IRQ_STATUS, 32'h0002_0000, "IRQ_STATUS.SPEED");
      apb_write(`QE_REG_IRQ_STATUS, 32'h0002_0000, 4'hF, 0);
      apb_write(`QE_REG_SPEED_PERIOD, 32'hFFFF_FFFF, 4'hF, 0);
      apb_write(`QE_REG_IRQ_STATUS, 32'h0002_0000, 4'hF, 0);
      clocks(10);
      expect_reg(`QE_REG_IRQ_STATUS, 0, "SPEED cleared");
      apb_write(`QE_REG_IRQ_ENABLE, 32'h0, 4'hF, 0);

      // Random traffic with motion on every axis and resets in operation
      random_traffic(6000, 1500, 1);
      do_reset(3);
      clocks(2);
      check_reset_values("reset in operation", 0);
    endtask

    // ---------------------------------------------------------------------------------------
    // Random register traffic: reads and writes over the whole map with random strobes,
    // back-to-back transfers, commands, W1C clears and resets.
    function automatic bit [11:0] random_addr();
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 12) return 12'($urandom_range(0, 9) * 4);
      if (pick < 94)
        return ax_addr($urandom_range(0, NUM_AXES - 1), 7'($urandom_range(0, 'h48 / 4) * 4));
      if (pick < 97) return 12'($urandom);
      return 12'($urandom) | 12'h001;
    endfunction

    // The present draw of PRESET, CMP0 and CMP1: mostly small values around 0.
    function automatic bit [31:0] small_value(input bit [31:0] data);
      if ($urandom_range(0, 3) != 0) return 32'($signed($urandom_range(0, 60)) - 30);
      return data;
    endfunction

    // +edge_values=1: PRESET, CMP0 and CMP1 mostly within EDGE_SPAN counts of 0x7FFFFFFF (the
    // linear up limit, the TOP of a CPR of 2^31), 0x80000000 (the linear down limit) or
    // 0xFFFFFFFF (-1, beside the modulo down wrap at 0), so that a LOAD puts the random motion
    // across a wrap.
    localparam int EDGE_SPAN = 30;
    function automatic bit [31:0] edge_value(input bit [31:0] data);
      bit [31:0] offset;
      offset = 32'($signed($urandom_range(0, 2 * EDGE_SPAN)) - EDGE_SPAN);
      case ($urandom_range(
          0, 9
      ))
        0, 1: return small_value(data);
        2, 3, 4: return POS_MAX + offset;
        5, 6, 7: return POS_MIN + offset;
        default: return 32'hFFFF_FFFF + offset;
      endcase
    endfunction

    // +edge_values=1: now and then the largest CPRs, TOP = 2^31 - 1 or 2^31 - 2.
    function automatic bit [31:0] edge_cpr(input bit [31:0] data);
      case ($urandom_range(
          0, 4
      ))
        0: return `QE_CPR_MAX;
        1: return `QE_CPR_MAX - 32'd1;
        default: return ($urandom_range(0, 9) == 0) ? data : 32'($urandom_range(0, 40));
      endcase
    endfunction

    // +edge_values=1: OVF and UNF mostly enabled, often alone, so that irq shows their timing
    // rather than staying high on another cause.
    localparam bit [7:0] WRAP_CAUSES = 8'((1 << `QE_AX_IRQ_OVF) | (1 << `QE_AX_IRQ_UNF));
    function automatic bit [31:0] edge_irq_enable(input bit [31:0] data);
      case ($urandom_range(
          0, 3
      ))
        0: return data;
        1, 2: return 32'(WRAP_CAUSES);
        default: return data | 32'(WRAP_CAUSES);
      endcase
    endfunction

    function automatic bit [31:0] random_data(input bit [11:0] addr);
      bit [ 6:0] offset;
      bit [31:0] data;
      data = $urandom;
      if (addr < 12'h100) begin
        if (addr == `QE_REG_PRESCALE) return data & 32'h7;
        if (addr == `QE_REG_SPEED_PERIOD) return 32'($urandom_range(40, 3000));
        // +edge_values=1: mostly every axis on and SNAP, SPEED off, so that irq follows the
        // axis causes
        if (addr == `QE_REG_IRQ_ENABLE && edge_values != 0) begin
          if ($urandom_range(0, 3) != 0) return (32'd1 << NUM_AXES) - 32'd1;
        end
        return data;
      end
      offset = 7'((int'(addr) - 'h100) % 'h80);
      case (offset)
        `QE_AX_CTRL: begin
          data[`QE_AX_CTRL_FILTER_MSB:`QE_AX_CTRL_FILTER_LSB] = 8'($urandom_range(0, 6));
          if ($urandom_range(0, 3) != 0) data[`QE_AX_CTRL_ENABLE] = 1'b1;
        end
        `QE_AX_CPR:
        if (edge_values != 0) data = edge_cpr(data);
        else data = ($urandom_range(0, 9) == 0) ? data : 32'($urandom_range(0, 40));
        `QE_AX_PRESET, `QE_AX_CMP0, `QE_AX_CMP1:
        if (edge_values != 0) data = edge_value(data);
        else data = small_value(data);
        `QE_AX_IRQ_ENABLE: if (edge_values != 0) data = edge_irq_enable(data);
        `QE_AX_STALL_TIMEOUT: data = 32'($urandom_range(0, 400));
        default: ;
      endcase
      return data;
    endfunction

    bit motion_run = 0;

    // Random motion of one axis while motion_run is set: legal moves at random speeds (some
    // faster than the filter), illegal jumps, glitches, bounce, dwell.
    task automatic random_motion(input int n);
      while (motion_run) begin
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2:
          move_async(n, $urandom_range(1, 30) * (($urandom_range(0, 1) != 0) ? 1 : -1),
                     real'($urandom_range(25, 1200)));
          3:
          move_sync(n, $urandom_range(1, 20) * (($urandom_range(0, 1) != 0) ? 1 : -1),
                    $urandom_range(1, 12));
          4: begin
            pin_wait(real'($urandom_range(20, 600)));
            enc[n].jump(($urandom_range(0, 1) != 0) ? 1 : -1);
            drive_pins(n);
          end
          5: begin
            real width;
            glitch_async(n, $urandom_range(0, 2), real'($urandom_range(2, 300)), width);
          end
          6: move_bounce(n, ($urandom_range(0, 1) != 0) ? 1 : -1, $urandom_range(1, 4), 30.0, 35.0);
          7: pin_wait(real'($urandom_range(100, 8000)));
          8: move_async(n, $urandom_range(2, 40), 300.0, 40.0);
          default: begin
            enc[n].z_rev = $urandom_range(4, 24);
            enc[n].z_offset = $urandom_range(0, 7);
            enc[n].z_width = $urandom_range(1, 5);
            move_async(n, $urandom_range(5, 60) * (($urandom_range(0, 1) != 0) ? 1 : -1),
                       real'($urandom_range(60, 400)));
          end
        endcase
      end
    endtask

    task automatic random_latch();
      while (motion_run) begin
        pin_wait(real'($urandom_range(50, 20000)));
        pin_latch = ~pin_latch;
      end
    endtask

    // +edge_values=1: one axis loaded with a PRESET near a limit, once in EDGE_LOAD_EVERY
    // operations, so that the position often sits within a few counts of a wrap while the
    // random motion runs.
    localparam int EDGE_LOAD_EVERY = 20;
    task automatic edge_load();
      bit [31:0] value;
      bit err;
      int n;
      n = $urandom_range(0, NUM_AXES - 1);
      apb_xfer(1'b1, ax_addr(n, `QE_AX_PRESET), edge_value($urandom), 4'hF, value, err, 1'b0);
      apb_xfer(1'b1, ax_addr(n, `QE_AX_CMD), 32'd1 << `QE_AX_CMD_LOAD, 4'hF, value, err,
               ($urandom_range(0, 3) != 0));
    endtask

    task automatic random_traffic(input int ops, input int reset_every, input bit with_motion);
      bit [31:0] value;
      bit err;
      if (with_motion) begin
        motion_run = 1;
        for (int n = 0; n < NUM_AXES; n++) begin
          automatic int k = n;
          fork
            random_motion(k);
          join_none
        end
        fork
          random_latch();
        join_none
      end
      for (int op = 0; op < ops; op++) begin
        bit [11:0] addr;
        int kind;
        addr = random_addr();
        kind = $urandom_range(0, 99);
        if (reset_every > 0 && $urandom_range(1, reset_every) == 1) begin
          do_reset($urandom_range(1, 5));
          clocks($urandom_range(0, 40));
        end else if (edge_values != 0 && $urandom_range(1, EDGE_LOAD_EVERY) == 1) begin
          edge_load();
        end else if (kind < 60) begin
          apb_xfer(1'b0, addr, 0, 0, value, err, ($urandom_range(0, 3) != 0));
        end else if (kind < 70) begin
          // commands and W1C clears
          int n;
          n = $urandom_range(0, NUM_AXES - 1);
          case ($urandom_range(
              0, 4
          ))
            0:
            apb_xfer(1'b1, ax_addr(n, `QE_AX_CMD), 32'($urandom_range(0, 7)), 4'($urandom), value,
                     err);
            1: apb_xfer(1'b1, ax_addr(n, `QE_AX_IRQ_STATUS), $urandom, 4'($urandom), value, err);
            2: apb_xfer(1'b1, ax_addr(n, `QE_AX_STATUS), $urandom, 4'($urandom), value, err);
            3: apb_xfer(1'b1, `QE_REG_CTRL, $urandom, 4'($urandom), value, err);
            default: apb_xfer(1'b1, `QE_REG_IRQ_STATUS, $urandom, 4'($urandom), value, err);
          endcase
        end else if (kind < 97) begin
          apb_xfer(1'b1, addr, random_data(addr), ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF,
                   value, err, ($urandom_range(0, 3) != 0));
        end else begin
          clocks($urandom_range(1, 300));
        end
      end
      if (apb_open) begin
        apb_read(`QE_REG_ID, value, -1);
      end
      motion_run = 0;
      wait fork;
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: motion profiles on every axis. Constant speed with exact SPEED and EDGE_PERIOD,
    // then acceleration, reversal, dwell and bounce against the ideal counter.
    localparam int SPEED_T = 10000;
    int sync_periods[8] = '{40, 50, 80, 100, 125, 200, 250, 400};
    int filter_lens [8] = '{3, 1, 8, 2, 5, 4, 6, 7};

    task automatic motion_profile(input int n, input int filter_len, input int prescale);
      real fast;
      fast = real'((filter_len * (prescale + 1) + 2) * CLK_PERIOD);
      move_async(n, 120 + 10 * n, fast * 1.5);
      pin_wait(3000.0);
      move_async(n, -(90 + 7 * n), fast);
      move_async(n, 80, 4000.0, fast);  // acceleration
      move_async(n, 60, fast, 3000.0);  // deceleration
      move_async(n, -150, fast * 2.0);  // reversal
      pin_wait(real'(5000 + 700 * n));  // dwell
      for (int i = 0; i < 12; i++)
        move_bounce(n, (i % 3 == 2) ? -1 : 1, 1 + i % 3,
                    real'(((filter_len - 1) * (prescale + 1) - 1) * CLK_PERIOD) - 1.0, fast * 1.5);
      move_async(n, -40, fast, fast * 3.0);
    endtask

    task automatic case_motion();
      bit [31:0] value;
      do_reset(3);
      apb_write(`QE_REG_SPEED_PERIOD, SPEED_T - 1);
      for (int n = 0; n < NUM_AXES; n++) begin
        enc[n].place(0);
        drive_pins(n);
      end
      settle(8, 0);
      for (int n = 0; n < NUM_AXES; n++) set_axis(n, 1, filter_lens[n], n % 2 == 1);

      // Constant speed, synchronous edges: SPEED = +-T / period exactly, EDGE_PERIOD = period.
      for (int n = 0; n < NUM_AXES; n++) begin
        automatic int k = n;
        fork
          move_sync(k, ((k % 3 == 1) ? -1 : 1) * (3 * SPEED_T / sync_periods[k] + 10),
                    sync_periods[k]);
        join_none
      end
      clocks(2 * SPEED_T + 500);
      for (int n = 0; n < NUM_AXES; n++) begin
        int expected;
        expected = ((n % 3 == 1) ? -1 : 1) * ((n % 2 == 1) ? -1 : 1) * (SPEED_T / sync_periods[n]);
        expect_reg(ax_addr(n, `QE_AX_SPEED), 32'(expected), $sformatf("SPEED axis %0d", n));
        expect_reg(ax_addr(n, `QE_AX_EDGE_PERIOD), 32'(sync_periods[n]), $sformatf(
                   "EDGE_PERIOD axis %0d", n));
        apb_read(ax_addr(n, `QE_AX_STATUS), value);
        ideal_checks++;
        if (value[`QE_AX_STATUS_DIR] !== (expected > 0))
          fail($sformatf("DIR axis %0d is %b for SPEED %0d", n, value[`QE_AX_STATUS_DIR], expected
               ));
      end
      wait fork;
      settle(8, 0);
      for (int n = 0; n < NUM_AXES; n++) check_ideal(n, "constant speed");

      // Profiles, P = 1 then P = 4, with register reads in parallel.
      for (int pass = 0; pass < 2; pass++) begin
        int prescale;
        prescale = 3 * pass;
        apb_write(`QE_REG_PRESCALE, prescale);
        for (int n = 0; n < NUM_AXES; n++) begin
          automatic int k = n;
          fork
            motion_profile(k, filter_lens[k], prescale);
          join_none
        end
        fork
          begin
            bit [31:0] rd;
            repeat (400) begin
              apb_read(ax_addr($urandom_range(0, NUM_AXES - 1), 7'($urandom_range(0, 18) * 4)), rd);
              clocks($urandom_range(0, 200));
            end
          end
        join
        wait fork;
        settle(8, prescale);
        for (int n = 0; n < NUM_AXES; n++)
        check_ideal(n, $sformatf("profiles P=%0d", prescale + 1));
      end
      if (cov_steps < 2000) fail($sformatf("only %0d steps in the motion case", cov_steps));
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: filter pass and reject widths, measured on Z (index events, IDX_SEEN) at the
    // synchronized input over every sample phase, on A and B at the two sure widths (compare
    // matches), at the pins with asynchronous widths, and contact bounce.
    task automatic pulse_trial(input int n, input int channel, input int width_clk,
                               output bit passed);
      bit [31:0] value;
      glitch_sync(n, channel, width_clk);
      clocks(2 * width_clk + 8);
      if (channel == 2) begin
        apb_read(ax_addr(n, `QE_AX_STATUS), value);
        passed = value[`QE_AX_STATUS_IDX_SEEN];
        clear_idx_seen(n);
      end else begin
        apb_read(ax_addr(n, `QE_AX_IRQ_STATUS), value);
        passed = value[channel?`QE_AX_IRQ_CMP1 : `QE_AX_IRQ_CMP0];
        clear_axis_irq(n);
      end
    endtask

    task automatic measure_filter(input int n, input int filter_len, input int prescale);
      int period;
      int lo;
      int hi;
      int sure_pass;
      int sure_reject;
      int spec_pass;
      int spec_reject;
      int passes[int];
      bit passed;
      longint start;
      period = prescale + 1;
      apb_write(`QE_REG_PRESCALE, prescale);
      set_axis(n, 1, filter_len, 0, 0, 0, 0, 0, 2'b00, 1, 1);
      set_cmp(n, 0, ideal_pos[n] + 1);
      set_cmp(n, 1, ideal_pos[n] - 1);
      clear_axis_irq(n);
      clear_idx_seen(n);
      spec_pass = filter_len * period;
      spec_reject = (filter_len - 1) * period;
      lo = (spec_reject > 2) ? spec_reject - 2 : 1;
      hi = spec_pass + 2;
      // consecutive trials start one clock later in the sample period
      for (int width = lo; width <= hi; width++) begin
        passes[width] = 0;
        for (int phase = 0; phase < period; phase++) begin
          start = cycle;
          pulse_trial(n, 2, width, passed);
          passes[width] += int'(passed);
          while ((cycle - start) % period != 1 % period || cycle - start < 4 * width + 40)
          @(negedge clk);
        end
      end
      sure_pass = hi + 1;
      for (int width = hi; width >= lo && passes[width] == period; width--) sure_pass = width;
      sure_reject = lo - 1;
      for (int width = lo; width <= hi && passes[width] == 0; width++) sure_reject = width;
      $display(
          "MEASURE qe_filter N=%0d PRESCALE=%0d shortest_sure_pass=%0d clk longest_sure_reject=%0d clk (spec %0d / %0d)",
          filter_len, prescale, sure_pass, sure_reject, spec_pass, spec_reject);
      if (sure_pass != spec_pass)
        fail($sformatf(
             "N=%0d P=%0d: shortest sure pass %0d clocks, spec %0d",
             filter_len,
             period,
             sure_pass,
             spec_pass
             ));
      if (spec_reject >= 1 && sure_reject != spec_reject)
        fail($sformatf(
             "N=%0d P=%0d: longest sure reject %0d clocks, spec %0d",
             filter_len,
             period,
             sure_reject,
             spec_reject
             ));
      if (spec_reject == 0 && sure_reject >= 1)
        fail($sformatf(
             "N=1 P=%0d: a pulse of %0d clocks was rejected on every phase", period, sure_reject));
      // between the sure widths a pulse passes on some phases only (section 4.2)
      for (int width = spec_reject + 1; width < spec_pass; width++)
        if (period > 1 && width >= lo && (passes[width] == 0 || passes[width] == period))
          fail($sformatf(
               "N=%0d P=%0d: width %0d passed on %0d of %0d phases",
               filter_len,
               period,
               width,
               passes[width],
               period
               ));
      // A and B at the two sure widths: a passed pulse is a step out and a step back
      for (int channel = 0; channel < 2; channel++) begin
        if (spec_reject >= 1) begin
          pulse_trial(n, channel, spec_reject, passed);
          if (passed)
            fail($sformatf(
                 "N=%0d P=%0d: %s pulse of %0d clocks passed",
                 filter_len,
                 period,
                 channel ? "B" : "A",
                 spec_reject
                 ));
        end
        pulse_trial(n, channel, spec_pass, passed);
        if (!passed)
          fail($sformatf(
               "N=%0d P=%0d: %s pulse of %0d clocks rejected",
               filter_len,
               period,
               channel ? "B" : "A",
               spec_pass
               ));
      end
      set_axis(n, 0, filter_len);
    endtask

    // Asynchronous pulses at the pin: widths in ns over random phases.
    task automatic measure_filter_pin(input int n, input int filter_len, input int prescale,
                                      input real step_ns, input int phases);
      real spec_pass_ns;
      real spec_reject_ns;
      real longest_reject;
      real shortest_pass;
      real max_ns;
      bit [31:0] value;
      bit passed;
      real actual;
      bit all_pass[];
      bit none_pass[];
      int steps;
      int period;
      period = prescale + 1;
      apb_write(`QE_REG_PRESCALE, prescale);
      set_axis(n, 1, filter_len);
      spec_pass_ns = real'((filter_len * period + 1) * CLK_PERIOD);
      spec_reject_ns = real'(((filter_len - 1) * period - 1) * CLK_PERIOD);
      max_ns = spec_pass_ns + 3.0 * step_ns;
      apb_write(ax_addr(n, `QE_AX_STATUS), 32'd1 << `QE_AX_STATUS_IDX_SEEN);
      steps = int'(max_ns / step_ns);
      all_pass = new[steps + 1];
      none_pass = new[steps + 1];
      for (int index = 1; index <= steps; index++) begin
        real width;
        width = step_ns * real'(index);
        all_pass[index] = 1;
        none_pass[index] = 1;
        for (int phase = 0; phase < phases; phase++) begin
          pin_wait(real'($urandom_range(0, 1999)) / 100.0);
          glitch_async(n, 2, width, actual);
          clocks(2 * filter_len * period + 8);
          apb_read(ax_addr(n, `QE_AX_STATUS), value);
          passed = value[`QE_AX_STATUS_IDX_SEEN];
          apb_write(ax_addr(n, `QE_AX_STATUS), 32'd1 << `QE_AX_STATUS_IDX_SEEN);
          all_pass[index]  = all_pass[index] & passed;
          none_pass[index] = none_pass[index] & ~passed;
          ideal_checks++;
          if (passed && actual <= spec_reject_ns)
            fail($sformatf(
                 "N=%0d P=%0d: pin pulse of %0.1f ns passed (sure reject %0.0f ns)",
                 filter_len,
                 period,
                 actual,
                 spec_reject_ns
                 ));
          if (!passed && actual >= spec_pass_ns)
            fail($sformatf(
                 "N=%0d P=%0d: pin pulse of %0.1f ns rejected (sure pass %0.0f ns)",
                 filter_len,
                 period,
                 actual,
                 spec_pass_ns
                 ));
        end
      end
      // widths from which on every pulse passed, and up to which every pulse was rejected
      shortest_pass = max_ns + step_ns;
      for (int index = steps; index >= 1 && all_pass[index]; index--)
        shortest_pass = step_ns * real'(index);
      longest_reject = 0.0;
      for (int index = 1; index <= steps && none_pass[index]; index++)
        longest_reject = step_ns * real'(index);
      $display(
          "MEASURE qe_filter_pin N=%0d PRESCALE=%0d all_passed_from=%0.0f ns all_rejected_up_to=%0.0f ns (spec sure pass %0.0f ns / sure reject %0.0f ns; %0d random phases, %0.0f ns steps)",
          filter_len, prescale, shortest_pass, longest_reject, spec_pass_ns,
          (spec_reject_ns > 0.0) ? spec_reject_ns : 0.0, phases, step_ns);
      set_axis(n, 0, filter_len);
    endtask

    task automatic case_filter(input bit long_run);
      int settings[9][2];
      do_reset(3);
      enc[0].place(0);
      drive_pins(0);
      settle(8, 0);
      settings = '{
          '{1, 0},
          '{2, 0},
          '{3, 0},
          '{3, 9},
          '{5, 3},
          '{1, 4},
          '{8, 1},
          '{255, 0},
          '{4, 15}
      };
      foreach (settings[i]) measure_filter(0, settings[i][0], settings[i][1]);
      measure_filter_pin(0, 3, 0, 2.0, 10);
      measure_filter_pin(0, 3, 9, 10.0, 6);
      measure_filter_pin(0, 1, 0, 2.0, 10);
      if (long_run) begin
        bit passed;
        int sure_pass;
        int sure_reject;
        // the longest setting, at the two sure widths only
        apb_write(`QE_REG_PRESCALE, 65535);
        set_axis(0, 1, 255);
        clear_idx_seen(0);
        watchdog_cycles = cycle + 75_000_000;
        for (int trial = 0; trial < 2; trial++) begin
          bit [31:0] value;
          // a passed pulse needs N*P more clocks for the filter to fall back
          glitch_sync(0, 2, (255 - trial) * 65536);
          clocks(255 * 65536 + 100);
          apb_read(ax_addr(0, `QE_AX_STATUS), value);
          passed = value[`QE_AX_STATUS_IDX_SEEN];
          clear_idx_seen(0);
          if (trial == 0) sure_pass = passed ? 255 * 65536 : -1;
          else sure_reject = passed ? -1 : 254 * 65536;
        end
        $display(
            "MEASURE qe_filter N=255 PRESCALE=65535 pass_at=%0d clk reject_at=%0d clk (spec 16711680 / 16646144)",
            sure_pass, sure_reject);
        if (sure_pass < 0) fail("N=255 P=65536: pulse of N*P clocks rejected");
        if (sure_reject < 0) fail("N=255 P=65536: pulse of (N-1)*P clocks passed");
        set_axis(0, 0, 3);
        apb_write(`QE_REG_PRESCALE, 0);
      end

      // Contact bounce: every edge counted once
      cmp_pulses[0] = 0;
      ideal_hits[0] = 0;
      for (int pass = 0; pass < 2; pass++) begin
        int prescale;
        int filter_len;
        prescale   = pass ? 9 : 0;
        filter_len = 3;
        apb_write(`QE_REG_PRESCALE, prescale);
        set_axis(0, 1, filter_len);
        load_pos(0, 32'd100);
        for (int i = 0; i < 40; i++)
        move_bounce(0, (i % 5 == 4) ? -1 : 1, 1 + i % 4,
                    real'(((filter_len - 1) * (prescale + 1) - 1) * CLK_PERIOD) - 0.5,
                    real'((filter_len * (prescale + 1) + 2) * CLK_PERIOD));
        settle(filter_len, prescale);
        check_ideal(0, $sformatf("bounce P=%0d", prescale + 1));
      end
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: count rate for the shortest filter (N = 1, PRESCALE = 0), and N*P spacing for a
    // longer one; the position must equal the ideal count with no illegal transition.
    task automatic rate_run(input bit sync_drive, input int spacing_clk, input int counts,
                            input int filter_len, input int prescale, input string label);
      bit [31:0] value;
      bit [31:0] err_count;
      realtime t_start;
      realtime t_end;
      real rate;
      longint edges0;
      apb_write(`QE_REG_PRESCALE, prescale);
      for (int n = 0; n < NUM_AXES; n++) begin
        set_axis(n, 1, filter_len, n % 2 == 1);
        clear_axis_irq(n);
        apb_write(ax_addr(n, `QE_AX_CMD), 32'd1 << `QE_AX_CMD_ERR_CLEAR);
        cmp_pulses[n] = 0;
        ideal_hits[n] = 0;
      end
      edges0  = enc[0].edges;
      t_start = $realtime;
      for (int n = 0; n < NUM_AXES; n++) begin
        automatic int k = n;
        fork
          begin
            if (sync_drive) begin
              move_sync(k, counts, spacing_clk);
              move_sync(k, -counts / 2, spacing_clk);
            end else begin
              pin_wait(real'($urandom_range(0, 1999)) / 100.0);
              move_async(k, counts, real'(spacing_clk * CLK_PERIOD));
              move_async(k, -counts / 2, real'(spacing_clk * CLK_PERIOD));
            end
          end
        join_none
      end
      wait fork;
      t_end = $realtime;
      settle(filter_len, prescale);
      rate = real'(enc[0].edges - edges0) * 1.0e9 / (t_end - t_start);
      for (int n = 0; n < NUM_AXES; n++) begin
        check_ideal(n, label);
        expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 0, {label, " ERR_COUNT"});
        apb_read(ax_addr(n, `QE_AX_IRQ_STATUS), value);
        if (value[`QE_AX_IRQ_ILLEGAL]) fail({label, ": ILLEGAL set"});
      end
      apb_read(ax_addr(0, `QE_AX_POS), value);
      apb_read(ax_addr(0, `QE_AX_ERR_COUNT), err_count);
      $display(
          "MEASURE qe_rate %s N=%0d PRESCALE=%0d edge_spacing=%0d clk counts_per_s=%0.0f edges=%0d lost=%0d illegal=%0d",
          label, filter_len, prescale, spacing_clk, rate, enc[0].edges - edges0,
          $signed(ideal_pos[0] - value), err_count);
    endtask

    task automatic case_rate();
      bit [31:0] value;
      do_reset(3);
      apb_write(`QE_REG_SPEED_PERIOD, SPEED_T - 1);
      for (int n = 0; n < NUM_AXES; n++) begin
        enc[n].place(0);
        drive_pins(n);
      end
      settle(8, 0);
      // one count per clock, synchronous to clk
      rate_run(1, 1, 30000, 1, 0, "sync_1clk");
      expect_reg(ax_addr(0, `QE_AX_EDGE_PERIOD), 1, "EDGE_PERIOD at one count per clock");
      // SPEED of a full period at one count per clock: T counts
      for (int n = 0; n < NUM_AXES; n++) begin
        automatic int k = n;
        fork
          move_sync(k, 3 * SPEED_T, 1);
        join_none
      end
      // the last full speed period lies inside the motion
      clocks(2 * SPEED_T + 100);
      apb_read(ax_addr(0, `QE_AX_SPEED), value);
      wait fork;
      ideal_checks++;
      if (value != SPEED_T)
        fail($sformatf("SPEED at one count per clock %0d, expected %0d", value, SPEED_T));
      $display("MEASURE qe_rate SPEED_at_1clk=%0d per %0d clk -> %0.0f counts/s (target 50000000)",
               value, SPEED_T, real'(value) * real'(CLK_HZ) / real'(SPEED_T));
      settle(1, 0);
      // asynchronous pins, edges 2 clocks (40 ns) apart: 25 M counts/s guaranteed
      rate_run(0, 2, 30000, 1, 0, "async_40ns");
      // N = 3, P = 2: N*P clocks synchronous, N*P + 1 asynchronous
      rate_run(1, 6, 3000, 3, 1, "sync_NP");
      rate_run(0, 7, 3000, 3, 1, "async_NP_plus_1");
      // faster than the rate: counts are lost but never more than one count per sample (the
      // reference model and the checkers follow it clock by clock)
      apb_write(`QE_REG_PRESCALE, 0);
      for (int n = 0; n < NUM_AXES; n++) set_axis(n, 1, 3);
      for (int n = 0; n < NUM_AXES; n++) begin
        automatic int k = n;
        fork
          move_async(k, 2000, 41.0 + 3.0 * k);
        join_none
      end
      wait fork;
      settle(3, 0);
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: illegal jumps, ERR_COUNT saturation, linear wraps, modulo, commands.
    task automatic case_events();
      bit [31:0] value;
      int n;
      n = 0;
      do_reset(3);
      enc[n].place(0);
      drive_pins(n);
      settle(8, 0);
      set_axis(n, 1, 1);
      apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'd1 << `QE_AX_IRQ_ILLEGAL);
      apb_write(`QE_REG_IRQ_ENABLE, 32'd1 << n);
      // legal moves, then a jump: no count, ILLEGAL, ERR_COUNT; direction kept
      move_async(n, 10, 200.0);
      clocks(10);
      jump_sync(n, 1, 5);
      clocks(10);
      check_ideal(n, "after jump");
      expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 1, "ERR_COUNT after one jump");
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 32'd1 << `QE_AX_IRQ_ILLEGAL, "ILLEGAL");
      if (irq !== 1'b1) fail("irq low with ILLEGAL enabled");
      apb_read(ax_addr(n, `QE_AX_STATUS), value);
      if (!value[`QE_AX_STATUS_DIR]) fail("DIR changed by an illegal transition");
      move_async(n, -5, 200.0);
      jump_sync(n, -1, 5);
      move_async(n, 7, 200.0);
      clocks(10);
      check_ideal(n, "moves after jumps");
      expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 2, "ERR_COUNT after two jumps");
      apb_write(ax_addr(n, `QE_AX_CMD), 32'd1 << `QE_AX_CMD_ERR_CLEAR);
      expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 0, "ERR_CLEAR");
      clear_axis_irq(n);
      clocks(3);
      if (irq !== 1'b0) fail("irq high after ILLEGAL cleared");
      // saturation: 65 600 illegal transitions, every second clock
      for (int i = 0; i < 65600; i++) jump_sync(n, 1, 2);
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 32'h0000_FFFF, "ERR_COUNT saturated");
      check_ideal(n, "after 65600 jumps");
      apb_write(ax_addr(n, `QE_AX_CMD), 32'd1 << `QE_AX_CMD_ERR_CLEAR, 4'h2);  // no lane 0
      expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 32'h0000_FFFF, "ERR_CLEAR without its lane");
      apb_write(ax_addr(n, `QE_AX_CMD), 32'd1 << `QE_AX_CMD_ERR_CLEAR);
      expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 0, "ERR_CLEAR after saturation");
      clear_axis_irq(n);

      // linear wraps after LOAD near the limits
      load_pos(n, 32'h7FFF_FFFD);
      move_async(n, 5, 120.0);
      clocks(10);
      check_ideal(n, "linear up past 0x7FFFFFFF");
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 32'd1 << `QE_AX_IRQ_OVF, "OVF");
      clear_axis_irq(n);
      move_async(n, -6, 120.0);
      clocks(10);
      check_ideal(n, "linear down past 0x80000000");
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 32'd1 << `QE_AX_IRQ_UNF, "UNF");
      clear_axis_irq(n);
      load_pos(n, 32'h0000_0002);
      move_async(n, -5, 120.0);
      clocks(10);
      check_ideal(n, "linear through 0");
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 0, "no flag through 0 in linear mode");
      // CLEAR wins over LOAD
      apb_write(ax_addr(n, `QE_AX_PRESET), 32'h55);
      apb_write(ax_addr(n, `QE_AX_CMD), 32'h3);
      ideal_pos[n] = 0;
      check_ideal(n, "CLEAR with LOAD");

      // modulo: several CPR, both directions, wraps counted, out-of-range LOAD
      begin
        bit [31:0] cprs[6] = '{32'd1, 32'd2, 32'd3, 32'd7, 32'd4096, 32'h8000_0000};
        foreach (cprs[i]) begin
          set_cpr(n, cprs[i]);
          set_axis(n, 1, 1, i % 2 == 1, 1);
          load_pos(n, (cprs[i] > 100) ? cprs[i] - 3 : 0);
          clear_axis_irq(n);
          ideal_ovf[n] = 0;
          ideal_unf[n] = 0;
          move_async(n, 2 * ((cprs[i] > 100) ? 4 : int'(cprs[i])) + 3, 100.0);
          clocks(8);
          check_ideal(n, $sformatf("modulo CPR %0d up", cprs[i]));
          move_async(n, -(4 * ((cprs[i] > 100) ? 4 : int'(cprs[i])) + 1), 100.0);
          clocks(8);
          check_ideal(n, $sformatf("modulo CPR %0d down", cprs[i]));
          apb_read(ax_addr(n, `QE_AX_IRQ_STATUS), value);
          ideal_checks++;
          if (value[`QE_AX_IRQ_OVF] !== (ideal_ovf[n] > 0) ||
            value[`QE_AX_IRQ_UNF] !== (ideal_unf[n] > 0))
            fail($sformatf(
                 "modulo CPR %0d: OVF/UNF %b%b, ideal wraps up %0d down %0d",
                 cprs[i],
                 value[0],
                 value[1],
                 ideal_ovf[n],
                 ideal_unf[n]
                 ));
        end
        // out of range: above TOP goes to 0 up and to TOP down
        set_cpr(n, 100);
        set_axis(n, 1, 1, 0, 1);
        load_pos(n, 500);
        move_async(n, 1, 100.0);
        clocks(8);
        check_ideal(n, "modulo LOAD above TOP, up");
        load_pos(n, 500);
        move_async(n, -1, 100.0);
        clocks(8);
        check_ideal(n, "modulo LOAD above TOP, down");
        load_pos(n, 32'hFFFF_FFFB);
        move_async(n, -3, 100.0);
        clocks(8);
        check_ideal(n, "modulo LOAD negative, down");
        // mode change with the position outside the range
        set_axis(n, 1, 1, 0, 0);
        load_pos(n, 32'hFFFF_FFF0);
        set_cpr(n, 10);
        set_axis(n, 1, 1, 0, 1);
        move_async(n, 3, 100.0);
        clocks(8);
        check_ideal(n, "linear to modulo");
        // CPR lowered below the position
        set_cpr(n, 2);
        move_async(n, -3, 100.0);
        clocks(8);
        check_ideal(n, "CPR lowered");
      end
      // LOAD and CLEAR while counting: the model follows each cycle
      set_axis(n, 1, 1, 0, 0);
      fork
        move_sync(n, 400, 1);
        repeat (30) begin
          apb_write(ax_addr(n, `QE_AX_CMD), 32'($urandom_range(1, 3)));
          apb_write(ax_addr(n, `QE_AX_PRESET), $urandom);
        end
      join
      clocks(10);
      // ERR_CLEAR and the W1C clear of ILLEGAL on the clock of an illegal transition: the
      // jumps come every second clock and the writes drift against them
      set_axis(n, 1, 1, 0, 0);
      fork
        for (int i = 0; i < 600; i++) jump_sync(n, 1, 2);
        for (int i = 0; i < 40; i++) begin
          apb_write(ax_addr(n, `QE_AX_CMD), 32'd1 << `QE_AX_CMD_ERR_CLEAR);
          clocks(1 + i % 3);
          clear_axis_irq(n);
          apb_read(ax_addr(n, `QE_AX_ERR_COUNT), value);
        end
      join
      clocks(10);
      if (cov_illegal < 66000) fail("fewer illegal transitions than driven");
    endtask

    // ---------------------------------------------------------------------------------------
    // One single count of the wrap-flag case: the LOAD of its start first where load is set,
    // its direction (+1 up, -1 down), the mode and CPR it runs in, and its name in messages.
    typedef struct {
      bit        load;
      bit [31:0] start;
      int        dir;
      bit        modulo;
      bit [31:0] cpr;
      string     what;
    } wrap_count_t;

    function automatic string direction_name(input int direction);
      return (direction > 0) ? "up" : "down";
    endfunction

    // Case: the wrap flags count by count. Single counts from loads at and beside the linear
    // limits and the modulo range ends, and walks across the linear limits, on the first and
    // the last axis; after every count POS, AX_IRQ_STATUS and irq against the POS_STEP table
    // (section 4.4) and the OVF/UNF causes (section 5.3); then counts that a CLEAR, a LOAD or
    // an index reset in the step's cycle replaces, with no wrap flag.
    task automatic case_wrap_edges();
      // counts per axis, planned from the table: 8 linear starts both ways, walks of 8 + 8 and
      // 4 + 4 counts, and 3 + 4 + 6 + 6 modulo starts both ways (CPR 1, 2, 5, 2^31)
      localparam int LINEAR_STARTS = 8;
      localparam int MODULO_STARTS = 19;
      localparam int WALK_COUNTS = 24;
      localparam int COUNTS_PER_AXIS = 2 * LINEAR_STARTS + WALK_COUNTS + 2 * MODULO_STARTS;
      // wrapping counts per axis and per flag: 1 linear, 2 in the walks, 12 modulo
      localparam int OVF_PER_AXIS = 15;
      localparam int UNF_PER_AXIS = 15;
      // a pin driven in cycle k gives the step in cycle k+3 (synchronizer, filter N = 1) and
      // irq from cycle k+5 (cause at edge k+4, then the irq flop)
      localparam int IRQ_RISE_CLOCKS = 5;
      // and irq watched two clocks past its rise, to see it stay high
      localparam int WATCH_CLOCKS = 7;
      bit [31:0] linear_starts[LINEAR_STARTS] = '{
          32'h7FFF_FFFD,
          32'h7FFF_FFFE,
          32'h7FFF_FFFF,
          32'h8000_0000,
          32'h8000_0001,
          32'h8000_0002,
          32'hFFFF_FFFF,
          32'h0000_0000
      };
      bit [31:0] walk_starts[4] = '{32'h7FFF_FFFB, 32'h8000_0004, 32'h8000_0001, 32'h7FFF_FFFE};
      int walk_dirs[4] = '{1, -1, -1, 1};
      int walk_lengths[4] = '{8, 8, 4, 4};
      bit [31:0] modulo_cprs[4] = '{32'd1, 32'd2, 32'd5, 32'h8000_0000};
      // the plan: one entry per count, LOAD of its start first where load is set
      wrap_count_t plan[$];
      string label;
      int axes[$];
      bit [31:0] pos;
      bit [31:0] top;
      bit [31:0] pos_next;
      bit [31:0] candidates[6];
      bit [31:0] starts[$];
      bit ovf;
      bit unf;
      bit mode_modulo;
      bit [31:0] mode_cpr;
      int counts_run;
      int ovf_run;
      int unf_run;
      longint steps_before;

      foreach (linear_starts[i]) begin
        for (int direction = 1; direction >= -1; direction -= 2) begin
          label = $sformatf("linear from 0x%08x %s", linear_starts[i], direction_name(direction));
          plan.push_back('{1, linear_starts[i], direction, 0, `QE_RST_CPR, label});
        end
      end
      // walks: eight counts up through 0x7FFFFFFF and down through 0x80000000, each wrapping
      // on its fifth count, then four each way from a LOAD beside the limit, wrapping on the
      // second count, so that the flag's count is not always the same after a LOAD
      foreach (walk_starts[w]) begin
        for (int count = 1; count <= walk_lengths[w]; count++) begin
          label = $sformatf("walk from 0x%08x, count %0d %s", walk_starts[w], count,
                            direction_name(walk_dirs[w]));
          plan.push_back('{count == 1, walk_starts[w], walk_dirs[w], 0, `QE_RST_CPR, label});
        end
      end
      // modulo: TOP-1, TOP, TOP+1 (out of range), 0, 1 and 0xFFFFFFFF, each once
      foreach (modulo_cprs[c]) begin
        top = modulo_cprs[c] - 1;
        candidates = '{top - 1, top, top + 1, 32'd0, 32'd1, 32'hFFFF_FFFF};
        starts.delete();
        foreach (candidates[i]) begin
          if (i == 0 && top == 0) continue;  // no TOP-1 in a range of one count
          if (candidates[i] inside {starts}) continue;
          starts.push_back(candidates[i]);
        end
        foreach (starts[i]) begin
          for (int direction = 1; direction >= -1; direction -= 2) begin
            label = $sformatf("modulo CPR 0x%08x from 0x%08x ", modulo_cprs[c], starts[i]);
            label = {label, direction_name(direction)};
            plan.push_back('{1, starts[i], direction, 1, modulo_cprs[c], label});
          end
        end
      end

      axes.push_back(0);
      if (NUM_AXES > 1) axes.push_back(NUM_AXES - 1);
      do_reset(3);
      for (int n = 0; n < NUM_AXES; n++) begin
        enc[n].place(0);
        drive_pins(n);
      end
      settle(8, 0);
      counts_run = 0;
      ovf_run = 0;
      unf_run = 0;
      steps_before = cov_steps;
      foreach (axes[a]) begin
        int n;
        n = axes[a];
        apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE),
                  (32'd1 << `QE_AX_IRQ_OVF) | (32'd1 << `QE_AX_IRQ_UNF));
        apb_write(`QE_REG_IRQ_ENABLE, 32'd1 << n);
        set_cpr(n, `QE_RST_CPR);
        set_axis(n, 1, 1);
        mode_modulo = 0;
        mode_cpr = `QE_RST_CPR;
        pos = 0;
        foreach (plan[i]) begin
          string what;
          what = $sformatf("axis %0d, %s", n, plan[i].what);
          if (plan[i].modulo != mode_modulo || plan[i].cpr != mode_cpr) begin
            set_cpr(n, plan[i].cpr);
            set_axis(n, 1, 1, 0, plan[i].modulo);
            mode_modulo = plan[i].modulo;
            mode_cpr = plan[i].cpr;
          end
          if (plan[i].load) begin
            load_pos(n, plan[i].start);
            pos = plan[i].start;
          end
          clear_axis_irq(n);
          expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 0, {what, ", before the count"});
          if (irq !== 1'b0) fail($sformatf("%s: irq %b before the count", what, irq));
          // the expectation, from the POS_STEP table
          top = mode_cpr - 1;
          ovf = 0;
          unf = 0;
          if (!mode_modulo) begin
            pos_next = pos + 32'(plan[i].dir);
            ovf = (plan[i].dir > 0 && pos == POS_MAX);
            unf = (plan[i].dir < 0 && pos == POS_MIN);
          end else if (plan[i].dir > 0) begin
            ovf = (pos >= top);
            pos_next = ovf ? 32'd0 : pos + 32'd1;
          end else begin
            unf = (pos == 0 || pos > top);
            pos_next = unf ? top : pos - 32'd1;
          end
          move_sync(n, plan[i].dir, 1);
          for (int clk_count = 1; clk_count <= WATCH_CLOCKS; clk_count++) begin
            @(negedge clk);
            if (irq !== ((ovf || unf) && clk_count >= IRQ_RISE_CLOCKS))
              fail($sformatf("%s: irq %b %0d clocks after the pin edge", what, irq, clk_count));
          end
          expect_reg(ax_addr(n, `QE_AX_POS), pos_next, what);
          expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS),
                     (32'(ovf) << `QE_AX_IRQ_OVF) | (32'(unf) << `QE_AX_IRQ_UNF), what);
          pos = pos_next;
          counts_run++;
          ovf_run += int'(ovf);
          unf_run += int'(unf);
        end
        clear_axis_irq(n);
      end
      clocks(5);
      $display("tb_quad_enc: wrap_edges: %0d single counts checked, %0d OVF, %0d UNF", counts_run,
               ovf_run, unf_run);
      if (counts_run != COUNTS_PER_AXIS * axes.size() || ovf_run != OVF_PER_AXIS * axes.size() ||
          unf_run != UNF_PER_AXIS * axes.size())
        fail($sformatf(
             "wrap_edges ran %0d counts (%0d OVF, %0d UNF), planned %0d (%0d, %0d)",
             counts_run,
             ovf_run,
             unf_run,
             COUNTS_PER_AXIS * axes.size(),
             OVF_PER_AXIS * axes.size(),
             UNF_PER_AXIS * axes.size()
             ));
      if (cov_steps - steps_before != longint'(counts_run))
        fail($sformatf(
             "the model saw %0d steps for %0d counts", cov_steps - steps_before, counts_run));
      wrap_replaced_counts();
    endtask

    // Second part of the wrap-flag case: single counts whose step falls in the very cycle of
    // an AX_CMD CLEAR, an AX_CMD LOAD or an index reset (IDX_MODE every index), which replace
    // the count and give no wrap flag (section 4.4); each from a start that would wrap and, as
    // a control, from the start beside it that would not. The reference model's events show
    // that the step and the command or reset fell in one cycle; a miss fails the case.
    typedef enum int {
      REPLACE_CLEAR,
      REPLACE_LOAD,
      REPLACE_INDEX
    } replace_kind_t;

    typedef struct {
      replace_kind_t kind;
      bit [31:0]     start;
      int            dir;
      bit            modulo;
      string         what;
    } replace_count_t;

    function automatic string replace_name(input replace_kind_t kind);
      case (kind)
        REPLACE_CLEAR: return "CLEAR";
        REPLACE_LOAD: return "LOAD";
        default: return "index reset";
      endcase
    endfunction

    // The kind's event in the cycle the model last stepped (LOAD only where CLEAR is absent).
    function automatic bit replace_seen(input int n, input replace_kind_t kind);
      case (kind)
        REPLACE_CLEAR: return model.clear_seen[n];
        REPLACE_LOAD: return model.load_seen[n] && !model.clear_seen[n];
        default: return model.idx_reset_seen[n];
      endcase
    endfunction

    // Whether a step from pos wraps, from the POS_STEP table of section 4.4.
    function automatic bit step_wraps(input bit [31:0] pos, input int direction, input bit modulo,
                                      input bit [31:0] cpr);
      bit [31:0] top;
      top = cpr - 1;
      if (!modulo) return (direction > 0) ? (pos == POS_MAX) : (pos == POS_MIN);
      return (direction > 0) ? (pos >= top) : (pos == 0 || pos > top);
    endfunction

    task automatic wrap_replaced_counts();
      // CPR of the modulo counts, and a PRESET that neither a count nor a reset gives
      localparam bit [31:0] REPLACE_CPR = 32'd5;
      localparam bit [31:0] MODULO_TOP = REPLACE_CPR - 1;
      localparam bit [31:0] REPLACE_PRESET = 32'h2B5C_3E71;
      // a pin edge at the falling clock edge of cycle k gives the step in cycle k+3; an APB
      // transfer started after the falling edge of cycle k+1 has its setup phase in cycle k+2
      // and its access phase, the write's cycle w, in cycle k+3
      localparam int PIN_TO_STEP = 3;
      localparam int SETUP_TO_ACCESS = 1;
      localparam int CMD_START_NEGEDGES = PIN_TO_STEP - SETUP_TO_ACCESS - 1;
      // the watch starts at the pin edge's falling edge and sees the modelled cycles k-1 ..
      // k+WATCH_NEGEDGES-2; irq from the falling edge IRQ_RISE_CLOCKS later where INDEX (set
      // at edge k+4) is the cause
      localparam int WATCH_NEGEDGES = 10;
      localparam int IRQ_RISE_CLOCKS = 5;
      localparam bit [31:0] IRQ_CAUSES = (32'd1 << `QE_AX_IRQ_OVF) | (32'd1 << `QE_AX_IRQ_UNF) |
          (32'd1 << `QE_AX_IRQ_INDEX);
      // an index track one count wide, its next pulse far beyond the motion of a count
      localparam int INDEX_REV = 1024;
      // per axis: three kinds, four wrapping starts, each with its control
      localparam int KINDS = 3;
      localparam int WRAP_STARTS = 4;
      localparam int WRAPPING_PER_AXIS = KINDS * WRAP_STARTS;
      localparam int COINCIDENCES_PER_AXIS = 2 * WRAPPING_PER_AXIS;
      // linear up, linear down, modulo up, modulo down
      bit [31:0] wrap_starts[WRAP_STARTS] = '{POS_MAX, POS_MIN, MODULO_TOP, 32'd0};
      bit [31:0] control_starts[WRAP_STARTS] = '{
          32'h7FFF_FFFE,
          32'h8000_0001,
          MODULO_TOP - 1,
          32'd1
      };
      int start_dirs[WRAP_STARTS] = '{1, -1, 1, -1};
      bit start_modulo[WRAP_STARTS] = '{0, 0, 1, 1};
      replace_count_t plan[$];
      int axes[$];
      string label;
      bit [31:0] start;
      bit [31:0] pos_expected;
      bit [31:0] status_expected;
      bit [31:0] status;
      bit mode_modulo;
      int mode_idx;
      int idx_mode;
      bit wraps;
      int step_cycles;
      int event_cycles;
      int together_cycles;
      int aligned_run;
      int aligned_wrapping;

      for (int kind = 0; kind < KINDS; kind++) begin
        foreach (wrap_starts[s]) begin
          for (int control = 0; control <= 1; control++) begin
            start = control ? control_starts[s] : wrap_starts[s];
            label = $sformatf("%s in the step's cycle, ", replace_name(replace_kind_t'(kind)));
            if (start_modulo[s]) label = {label, $sformatf("modulo CPR %0d", REPLACE_CPR)};
            else label = {label, "linear"};
            label = {label, $sformatf(" from 0x%08x %s", start, direction_name(start_dirs[s]))};
            if (control) label = {label, ", no wrap"};
            plan.push_back('{replace_kind_t'(kind), start, start_dirs[s], start_modulo[s], label});
          end
        end
      end

      axes.push_back(0);
      if (NUM_AXES > 1) axes.push_back(NUM_AXES - 1);
      aligned_run = 0;
      aligned_wrapping = 0;
      foreach (axes[a]) begin
        int n;
        n = axes[a];
        apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), IRQ_CAUSES);
        apb_write(`QE_REG_IRQ_ENABLE, 32'd1 << n);
        set_cpr(n, REPLACE_CPR);
        set_axis(n, 1, 1);
        mode_modulo = 0;
        mode_idx = `QE_IDX_MODE_CAPTURE;
        foreach (plan[i]) begin
          string what;
          string event_name;
          what = $sformatf("axis %0d, %s", n, plan[i].what);
          event_name = replace_name(plan[i].kind);
          idx_mode = (plan[i].kind == REPLACE_INDEX) ? `QE_IDX_MODE_EVERY : `QE_IDX_MODE_CAPTURE;
          if (plan[i].modulo != mode_modulo || idx_mode != mode_idx) begin
            set_axis(n, 1, 1, 0, plan[i].modulo, idx_mode);
            mode_modulo = plan[i].modulo;
            mode_idx = idx_mode;
          end
          load_pos(n, plan[i].start);
          if (plan[i].kind == REPLACE_LOAD) apb_write(ax_addr(n, `QE_AX_PRESET), REPLACE_PRESET);
          if (plan[i].kind == REPLACE_INDEX) begin
            // Z rises with the count's edge: both pass the same synchronizer and filter, so
            // the qualified index rises in the step's cycle
            enc[n].z_rev = INDEX_REV;
            enc[n].z_width = 1;
            enc[n].z_offset = int'(enc[n].phys) + plan[i].dir;
            enc[n].update();
            if (enc[n].z) fail($sformatf("%s: index track high before the count", what));
          end
          clear_axis_irq(n);
          expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 0, {what, ", before the count"});
          if (irq !== 1'b0) fail($sformatf("%s: irq %b before the count", what, irq));
          wraps = step_wraps(plan[i].start, plan[i].dir, plan[i].modulo, REPLACE_CPR);
          step_cycles = 0;
          event_cycles = 0;
          together_cycles = 0;
          fork
            begin
              @(negedge clk);
              enc[n].move(plan[i].dir);
              drive_pins(n);
              if (plan[i].kind != REPLACE_INDEX) begin
                repeat (CMD_START_NEGEDGES) @(negedge clk);
                apb_write(ax_addr(n, `QE_AX_CMD),
                          32'd1 << ((plan[i].kind == REPLACE_CLEAR) ? `QE_AX_CMD_CLEAR :
                                                                      `QE_AX_CMD_LOAD));
              end
            end
            begin
              for (int watch = 0; watch < WATCH_NEGEDGES; watch++) begin
                @(negedge clk);
                step_cycles += int'(model.step_seen[n]);
                event_cycles += int'(replace_seen(n, plan[i].kind));
                together_cycles += int'(model.step_seen[n] && replace_seen(n, plan[i].kind));
                if (irq !== (plan[i].kind == REPLACE_INDEX && watch >= IRQ_RISE_CLOCKS))
                  fail($sformatf("%s: irq %b %0d clocks after the pin edge", what, irq, watch));
              end
            end
          join
          if (step_cycles != 1 || event_cycles != 1 || together_cycles != 1)
            fail($sformatf(
                 "%s: not aligned: %0d step cycles, %0d %s cycles, %0d with both",
                 what,
                 step_cycles,
                 event_cycles,
                 event_name,
                 together_cycles
                 ));
          else begin
            aligned_run++;
            aligned_wrapping += int'(wraps);
          end
          // POS from the command or the reset; of the causes only INDEX, from the index event
          // (section 5.3)
          case (plan[i].kind)
            REPLACE_LOAD: pos_expected = REPLACE_PRESET;
            default: pos_expected = 32'd0;
          endcase
          status_expected = (plan[i].kind == REPLACE_INDEX) ? (32'd1 << `QE_AX_IRQ_INDEX) : 32'd0;
          expect_reg(ax_addr(n, `QE_AX_POS), pos_expected, what);
          expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), status_expected, what);
          // the replaced step still sets DIR (section 4.4)
          apb_read(ax_addr(n, `QE_AX_STATUS), status);
          ideal_checks++;
          if (status[`QE_AX_STATUS_DIR] !== (plan[i].dir > 0))
            fail($sformatf("%s: DIR %b after the count", what, status[`QE_AX_STATUS_DIR]));
          if (plan[i].kind == REPLACE_INDEX) begin
            enc[n].z_rev = 0;
            enc[n].update();
            drive_pins(n);
            settle(1, 0);
          end
        end
        clear_axis_irq(n);
        set_axis(n, 1, 1);
      end
      clocks(5);
      $display(
          "tb_quad_enc: wrap_edges: %0d counts replaced in their step's cycle by CLEAR, LOAD or an index reset, aligned (%0d from wrapping starts)",
          aligned_run, aligned_wrapping);
      if (aligned_run != COINCIDENCES_PER_AXIS * axes.size() ||
          aligned_wrapping != WRAPPING_PER_AXIS * axes.size())
        fail($sformatf(
             "wrap_edges: %0d aligned coincidences (%0d from wrapping starts), planned %0d (%0d)",
             aligned_run,
             aligned_wrapping,
             COINCIDENCES_PER_AXIS * axes.size(),
             WRAPPING_PER_AXIS * axes.size()
             ));
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: index capture, qualification, reset modes, IDX_SEEN re-arm and the index check.
    task automatic case_index();
      bit [31:0] value;
      int n;
      int rev;
      n   = 0;
      rev = 64;
      do_reset(3);
      enc[n].z_rev = rev;
      enc[n].z_offset = 0;
      enc[n].z_width = 4;
      enc[n].place(-10);
      drive_pins(n);
      settle(8, 0);
      apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'd1 << `QE_AX_IRQ_INDEX);
      apb_write(`QE_REG_IRQ_ENABLE, 32'd1 << n);

      // Z over one full cycle, qualified in quadrant 11 (position 2 mod 64): the same position
      // from both directions
      set_axis(n, 1, 2, 0, 0, 0, 0, 1, 2'b11);
      load_pos(n, 1000);
      move_async(n, 20, 150.0);  // to +10: passes position 2
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_INDEX_POS), 1012, "qualified index, up");
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 32'd1 << `QE_AX_IRQ_INDEX, "INDEX cause");
      if (irq !== 1'b1) fail("irq low with INDEX enabled");
      clear_axis_irq(n);
      clear_idx_seen(n);
      move_async(n, -15, 150.0);  // back to -5: passes position 2 downwards
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_INDEX_POS), 1012, "qualified index, down");
      expect_reg(ax_addr(n, `QE_AX_INDEX_DELTA), 0, "INDEX_DELTA after reversal");
      check_index_ideal(n, "qualified index");
      check_ideal(n, "qualified index");

      // several widths and offsets, qualified (in a covered quadrant or not) and not, both
      // directions, with the index check at the right CPR
      for (int width = 1; width <= 5; width++) begin
        for (int offset = 0; offset < 4; offset++) begin
          bit qual;
          bit [1:0] quad;
          enc[n].z_width  = width;
          enc[n].z_offset = offset;
          set_axis(n, 0, 2);
          enc[n].place(offset - 7);
          drive_pins(n);
          settle(2, 0);
          qual = ((width + offset) % 3 != 0);
          quad = qe_encoder::quad_state(offset + (width + offset) % width);
          set_cpr(n, rev);
          set_axis(n, 1, 2, 0, 0, 0, 1, qual, quad);
          clear_axis_irq(n);
          move_async(n, 3 * rev + 5, 120.0);
          clocks(10);
          check_index_ideal(n, $sformatf(
                            "index width %0d offset %0d qual %b up", width, offset, qual));
          move_async(n, -(2 * rev + 7), 120.0);
          clocks(10);
          check_index_ideal(n, $sformatf(
                            "index width %0d offset %0d qual %b down", width, offset, qual));
          check_ideal(n, "index widths");
        end
      end

      // wrong CPR: IDX_ERR after the second index
      enc[n].z_width  = 2;
      enc[n].z_offset = 1;
      set_axis(n, 0, 2);
      drive_pins(n);
      settle(2, 0);
      set_cpr(n, rev - 4);
      set_axis(n, 1, 2, 0, 0, 0, 1);
      clear_axis_irq(n);
      move_async(n, 2 * rev + 3, 120.0);
      clocks(10);
      apb_read(ax_addr(n, `QE_AX_IRQ_STATUS), value);
      if (!value[`QE_AX_IRQ_IDX_ERR]) fail("no IDX_ERR with a wrong CPR");
      expect_reg(ax_addr(n, `QE_AX_INDEX_DELTA), rev, "INDEX_DELTA one revolution up");
      check_index_ideal(n, "wrong CPR");
      // right CPR, a reversal over a qualified index: distance 0, no IDX_ERR
      enc[n].z_width  = 4;
      enc[n].z_offset = 0;
      set_axis(n, 0, 2);
      enc[n].place(-10);
      drive_pins(n);
      settle(2, 0);
      set_cpr(n, rev);
      set_axis(n, 1, 2, 0, 0, 0, 1, 1, 2'b11);
      clear_axis_irq(n);
      move_async(n, rev + 20, 150.0);
      move_async(n, -15, 150.0);
      move_async(n, 10, 150.0);
      clocks(10);
      check_index_ideal(n, "reversal over the index");
      apb_read(ax_addr(n, `QE_AX_IRQ_STATUS), value);
      if (value[`QE_AX_IRQ_IDX_ERR]) fail("IDX_ERR on a reversal over the index");

      // IDX_MODE 1: reset on the first index only, re-armed by clearing IDX_SEEN
      set_axis(n, 0, 2);
      enc[n].place(-10);
      drive_pins(n);
      settle(2, 0);
      clear_idx_seen(n);
      set_axis(n, 1, 2, 0, 0, 1, 0, 1, 2'b11);
      load_pos(n, 777);
      move_async(n, 30, 150.0);  // index at +2, then to +20
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_POS), 18, "IDX_MODE 1 first index");
      move_async(n, rev, 150.0);  // index at 66: no reset
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_POS), 18 + rev, "IDX_MODE 1 second index");
      clear_idx_seen(n);
      move_async(n, rev, 150.0);  // index at 130: re-armed, reset
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_POS), 148 - 130, "IDX_MODE 1 re-armed");
      check_ideal(n, "IDX_MODE 1");
      // IDX_MODE 2: every index
      set_axis(n, 1, 2, 0, 0, 2, 0, 1, 2'b11);
      move_async(n, 2 * rev + 5, 150.0);  // 148 -> 281, indices at 194 and 258
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_POS), 281 - 258, "IDX_MODE 2 up");
      move_async(n, -30, 150.0);  // 281 -> 251, index at 258 from above
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_POS), 32'(251 - 258), "IDX_MODE 2 down");
      check_ideal(n, "IDX_MODE 2");
      check_index_ideal(n, "IDX_MODE 2");
      // IDX_MODE 0 with a swapped axis and modulo: capture only
      set_cpr(n, 50);
      set_axis(n, 1, 2, 1, 1, 0, 1, 1, 2'b11);
      move_async(n, 2 * rev, 150.0);
      move_async(n, -rev - 3, 150.0);
      clocks(10);
      check_ideal(n, "IDX_MODE 0 swapped modulo");
      check_index_ideal(n, "IDX_MODE 0 swapped modulo");
      // disabled: no events, D held, no previous event counted
      set_axis(n, 0, 2, 0, 0, 2, 1, 1, 2'b11);
      clear_axis_irq(n);
      move_async(n, 2 * rev, 150.0);
      clocks(10);
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 0, "no index event while disabled");
      set_cpr(n, 5);
      set_axis(n, 1, 2, 0, 0, 0, 1, 1, 2'b11);
      move_async(n, rev, 150.0);  // first index since enable: no check
      clocks(10);
      apb_read(ax_addr(n, `QE_AX_IRQ_STATUS), value);
      if (value[`QE_AX_IRQ_IDX_ERR]) fail("IDX_ERR on the first index after enable");
      check_index_ideal(n, "first index after enable");
      // IDX_SEEN and INDEX cleared on the clock of an index event, IDX_MODE 1 re-arming: a
      // one-count revolution at one count per clock, W1C writes drifting against it
      enc[n].z_rev   = 8;
      enc[n].z_width = 1;
      set_axis(n, 1, 1, 0, 0, 1, 1);
      fork
        move_sync(n, 1200, 1);
        for (int i = 0; i < 60; i++) begin
          clear_idx_seen(n);
          clocks(1 + i % 4);
          clear_axis_irq(n);
        end
      join
      clocks(10);
      if (cov_index < 40) fail($sformatf("only %0d index events", cov_index));
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: compare crossings, dwell, both compares on one value, LOAD onto the value, modulo
    // wrap onto the value; cmp_out pulses against the ideal crossings.
    task automatic case_compare();
      int n;
      n = 0;
      do_reset(3);
      enc[n].place(0);
      drive_pins(n);
      settle(8, 0);
      apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'h60);
      apb_write(`QE_REG_IRQ_ENABLE, 32'd1 << n);
      set_cmp(n, 0, 10);
      set_cmp(n, 1, 10);
      set_axis(n, 1, 2, 0, 0, 0, 0, 0, 2'b00, 1, 1);
      move_async(n, 20, 150.0);  // up through 10
      clocks(10);
      check_ideal(n, "both compares one value, up");
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 32'h60, "CMP0 and CMP1");
      clear_axis_irq(n);
      move_async(n, -20, 150.0);  // down through 10
      clocks(10);
      check_ideal(n, "down through the value");
      // dwell on the value, leave and come back
      move_async(n, 10, 150.0);
      clocks(3000);
      move_async(n, 1, 150.0);
      move_async(n, -1, 150.0);
      clocks(10);
      check_ideal(n, "dwell and return");
      // LOAD and CLEAR onto the value: no crossing
      set_cmp(n, 1, 0);
      load_pos(n, 10);
      apb_write(ax_addr(n, `QE_AX_CMD), 32'd1 << `QE_AX_CMD_CLEAR);
      ideal_pos[n] = 0;
      clocks(10);
      check_ideal(n, "LOAD and CLEAR onto the value");
      // compares on consecutive values at one count per clock: two consecutive pulses
      set_axis(n, 1, 1, 0, 0, 0, 0, 0, 2'b00, 1, 1);
      set_cmp(n, 0, 20);
      set_cmp(n, 1, 21);
      move_sync(n, 30, 1);
      move_sync(n, -30, 1);
      clocks(10);
      check_ideal(n, "consecutive compares");
      // one compare disabled
      set_axis(n, 1, 1, 0, 0, 0, 0, 0, 2'b00, 0, 1);
      move_sync(n, 30, 3);
      clocks(10);
      check_ideal(n, "CMP0 disabled");
      // modulo wrap onto the value, both ways, and negative values in linear mode
      set_cpr(n, 16);
      set_cmp(n, 0, 0);
      set_cmp(n, 1, 15);
      load_pos(n, 12);
      set_axis(n, 1, 1, 1, 1, 0, 0, 0, 2'b00, 1, 1);
      move_async(n, 40, 100.0);
      move_async(n, -40, 100.0);
      clocks(10);
      check_ideal(n, "modulo wrap onto the values");
      set_axis(n, 1, 1, 0, 0, 0, 0, 0, 2'b00, 1, 1);
      set_cmp(n, 0, 32'hFFFF_FFFB);
      set_cmp(n, 1, 32'h8000_0000);
      load_pos(n, 0);
      move_async(n, 10, 100.0);
      move_async(n, -5, 100.0);
      load_pos(n, 32'h7FFF_FFFE);
      move_async(n, 3, 100.0);
      move_async(n, -3, 100.0);
      clocks(10);
      check_ideal(n, "negative and extreme compare values");
      // all axes together, random crossings
      for (int k = 0; k < NUM_AXES; k++) begin
        set_cmp(k, 0, 32'($urandom_range(0, 8)) - 4);
        set_cmp(k, 1, 32'($urandom_range(0, 8)) - 4);
        set_axis(k, 1, 1 + k % 3, k % 2 == 1, 0, 0, 0, 0, 2'b00, 1, 1);
      end
      for (int k = 0; k < NUM_AXES; k++) begin
        automatic int m = k;
        fork
          for (int i = 0; i < 20; i++)
          move_async(m, $urandom_range(1, 9) * (($urandom_range(0, 1) != 0) ? 1 : -1), 180.0);
        join_none
      end
      wait fork;
      clocks(20);
      for (int k = 0; k < NUM_AXES; k++) check_ideal(k, "random crossings");
      if (cov_match < 20) fail($sformatf("only %0d compare matches", cov_match));
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: stall flag; snapshots by register and by latch_in, coherent across the axes, and
    // the pin-to-position and pin-to-cmp_out latencies.
    longint edge_cycle[NUM_AXES][$];

    task automatic move_sync_logged(input int n, input int counts, input int period_clk);
      for (int i = 0; i < counts; i++) begin
        repeat (period_clk) @(negedge clk);
        enc[n].move(1);
        ideal_step(n, 1);
        drive_pins(n);
        edge_cycle[n].push_back(cycle);
      end
    endtask

    task automatic case_stall_snap();
      bit [31:0] value;
      bit [31:0] snap_time;
      bit [31:0] stamp;
      longint pin_cycle;
      int n;
      n = 0;
      do_reset(3);
      for (int k = 0; k < NUM_AXES; k++) begin
        enc[k].place(0);
        drive_pins(k);
      end
      settle(8, 0);
      // stall: no step since reset, so an enabled axis with a timeout stalls at once
      apb_write(ax_addr(n, `QE_AX_STALL_TIMEOUT), 100);
      apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'd1 << `QE_AX_IRQ_STALL);
      apb_write(`QE_REG_IRQ_ENABLE, 32'd1 << n);
      expect_reg(ax_addr(n, `QE_AX_STATUS), 0, "no stall while disabled");
      set_axis(n, 1, 1);
      apb_read(ax_addr(n, `QE_AX_STATUS), value);
      if (!value[`QE_AX_STATUS_STALL]) fail("no stall after enable with no step since reset");
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 32'd1 << `QE_AX_IRQ_STALL, "STALL cause");
      clear_axis_irq(n);
      move_sync(n, 1, 1);
      clocks(6);
      apb_read(ax_addr(n, `QE_AX_STATUS), value);
      if (value[`QE_AX_STATUS_STALL]) fail("stall not cleared by a step");
      clocks(60);
      apb_read(ax_addr(n, `QE_AX_STATUS), value);
      if (value[`QE_AX_STATUS_STALL]) fail("stall before the timeout");
      clocks(60);
      apb_read(ax_addr(n, `QE_AX_STATUS), value);
      if (!value[`QE_AX_STATUS_STALL]) fail("no stall after the timeout");
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 32'd1 << `QE_AX_IRQ_STALL, "STALL cause again");
      clear_axis_irq(n);
      // steps closer than the timeout: no stall
      move_sync(n, 20, 90);
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 0, "no stall with steps inside the timeout");
      apb_write(ax_addr(n, `QE_AX_STALL_TIMEOUT), 0);
      clocks(500);
      expect_reg(ax_addr(n, `QE_AX_IRQ_STATUS), 0, "timeout 0 disables the stall");
      apb_write(ax_addr(n, `QE_AX_STALL_TIMEOUT), 1);
      clocks(5);
      apb_write(ax_addr(n, `QE_AX_STALL_TIMEOUT), 32'hFFFF_FFFF);
      clear_axis_irq(n);

      // snapshot by register: SNAP_TIME is the TIMESTAMP of the write's completion cycle
      for (int k = 0; k < NUM_AXES; k++) set_axis(k, 1, (k % 2 == 0) ? 1 : 3);
      apb_read(`QE_REG_TIMESTAMP, stamp);
      apb_write(`QE_REG_CTRL, 32'd1 << `QE_CTRL_SNAPSHOT);
      expect_reg(`QE_REG_SNAP_TIME, stamp + 4, "SNAP_TIME of a register snapshot");
      expect_reg(`QE_REG_SNAP_COUNT, 1, "SNAP_COUNT");
      // latch_in ignored while LATCH_EN = 0
      pin_wait(50.0);
      pin_latch = 1'b1;
      clocks(10);
      pin_latch = 1'b0;
      clocks(10);
      expect_reg(`QE_REG_SNAP_COUNT, 1, "latch_in with LATCH_EN = 0");
      apb_write(`QE_REG_CTRL, 32'd1 << `QE_CTRL_LATCH_EN);
      // latch_in rising before edge k: snapshot in cycle k+1
      @(negedge clk);
      pin_latch = 1'b1;
      pin_cycle = cycle + 1;
      clocks(10);
      expect_reg(`QE_REG_SNAP_TIME, 32'(pin_cycle + 1 + (model.gc.timestamp - cycle)),
                 "SNAP_TIME of latch_in");
      pin_latch = 1'b0;
      clocks(5);
      // latch_in and the SNAPSHOT write in one cycle: one snapshot
      apb_read(`QE_REG_SNAP_COUNT, value);
      @(negedge clk);
      pin_latch = 1'b1;
      apb_write(`QE_REG_CTRL, (32'd1 << `QE_CTRL_LATCH_EN) | (32'd1 << `QE_CTRL_SNAPSHOT));
      expect_reg(`QE_REG_SNAP_COUNT, value + 1, "latch_in with SNAPSHOT in one cycle");
      pin_latch = 1'b0;
      clocks(5);

      // coherent snapshots of moving axes: SNAP_POS of every axis against its edges and the
      // stated pin-to-position latency (k+3 for N = 1, k+N+2 for P = 1)
      for (int round = 0; round < 12; round++) begin
        bit [31:0] pos0[NUM_AXES];
        for (int k = 0; k < NUM_AXES; k++) begin
          apb_read(ax_addr(k, `QE_AX_POS), pos0[k]);
          edge_cycle[k].delete();
        end
        for (int k = 0; k < NUM_AXES; k++) begin
          automatic int m = k;
          fork
            move_sync_logged(m, 40, 3 + m);
          join_none
        end
        clocks(30 + 7 * round);
        if (round % 2 == 0) apb_write(`QE_REG_CTRL, (32'd1 << `QE_CTRL_LATCH_EN) | 32'd1);
        else begin
          @(negedge clk);
          pin_latch = 1'b1;
        end
        wait fork;
        pin_latch = 1'b0;
        settle(3, 0);
        apb_read(`QE_REG_SNAP_TIME, snap_time);
        for (int k = 0; k < NUM_AXES; k++) begin
          longint seen;
          int filter_len;
          filter_len = (k % 2 == 0) ? 1 : 3;
          seen = 0;
          // pin set in cycle c (before edge k = c+1): POS new from cycle k + N + 2 (P = 1)
          foreach (edge_cycle[k][i]) begin
            longint pos_cycle;
            pos_cycle = edge_cycle[k][i] + 1 + filter_len + 2;
            if (pos_cycle <= longint'(snap_time) + (cycle - longint'(model.gc.timestamp))) seen++;
          end
          expect_reg(ax_addr(k, `QE_AX_SNAP_POS), pos0[k] + 32'(seen), $sformatf(
                     "SNAP_POS axis %0d, round %0d", k, round));
        end
      end
      expect_reg(`QE_REG_SNAP_COUNT, 15, "SNAP_COUNT after the rounds");

      // pin to POS: pin before edge k, POS new in cycle k+3 (N = 1, PRESCALE = 0); one edge
      // per trial, POS read with its setup phase d cycles after edge k
      begin
        int latency;
        set_axis(n, 1, 1);
        latency = -1;
        for (int delay = 0; delay < 8; delay++) begin
          bit [31:0] pos_before;
          apb_read(ax_addr(n, `QE_AX_POS), pos_before);
          @(negedge clk);
          enc[n].move(1);
          drive_pins(n);
          repeat (delay) @(negedge clk);
          apb_read(ax_addr(n, `QE_AX_POS), value);
          if (value == pos_before + 1 && latency < 0) latency = delay;
          clocks(8);
        end
        $display("MEASURE qe_latency pin_to_POS=k+%0d (spec k+3, N=1 PRESCALE=0)", latency);
        if (latency != 3) fail($sformatf("pin to POS k+%0d, spec k+3", latency));
      end
      // pin to cmp_out: pin before edge k, pulse in cycle k+4 (N = 1, PRESCALE = 0); irq one
      // cycle after the cause reads 1, so k+5
      begin
        longint pulse_cycle;
        longint irq_cycle;
        set_axis(n, 1, 1, 0, 0, 0, 0, 0, 2'b00, 1, 0);
        clear_axis_irq(n);
        apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'd1 << `QE_AX_IRQ_CMP0);
        apb_write(`QE_REG_IRQ_ENABLE, 32'd1 << n);
        apb_read(ax_addr(n, `QE_AX_POS), value);
        set_cmp(n, 0, value + 1);
        @(negedge clk);
        enc[n].move(1);
        drive_pins(n);
        pin_cycle   = cycle;  // the pin changes before edge k = cycle + 1
        pulse_cycle = -1;
        irq_cycle   = -1;
        for (int i = 0; i < 10; i++) begin
          @(negedge clk);
          if (cmp_out[n] === 1'b1 && pulse_cycle < 0) pulse_cycle = cycle;
          if (irq === 1'b1 && irq_cycle < 0) irq_cycle = cycle;
        end
        $display(
            "MEASURE qe_latency pin_to_cmp_out=k+%0d (spec k+4) pin_to_irq=k+%0d (spec k+5), N=1 PRESCALE=0",
            pulse_cycle - (pin_cycle + 1), irq_cycle - (pin_cycle + 1));
        if (pulse_cycle - (pin_cycle + 1) != 4)
          fail($sformatf("pin to cmp_out k+%0d, spec k+4", pulse_cycle - (pin_cycle + 1)));
        if (irq_cycle - (pin_cycle + 1) != 5)
          fail($sformatf("pin to irq k+%0d, spec k+5", irq_cycle - (pin_cycle + 1)));
        ideal_hits[n]++;
      end

      // PRESCALE written in cycle w: the next sample tick in cycle w + 1 + PRESCALE, so with
      // N = 1 a pin level that came before it gives its step in w + 2 + PRESCALE and POS new
      // in w + 3 + PRESCALE (w + 102 here); SPEED_PERIOD written in cycle w: IRQ_STATUS.SPEED
      // reads 1 from w + 2 + SPEED_PERIOD (w + 201 here)
      for (int trial = 0; trial < 2; trial++) begin
        longint write_cycle;
        bit [31:0] pos_start;
        int read_at;
        set_axis(n, 1, 1);
        apb_write(`QE_REG_PRESCALE, 0);
        clocks(4);
        apb_read(ax_addr(n, `QE_AX_POS), pos_start);
        apb_write(`QE_REG_PRESCALE, 99);
        write_cycle = cycle - 1;
        enc[n].move(1);
        drive_pins(n);
        read_at = 101 + trial;  // the read's setup phase, cycles after the write
        while (cycle < write_cycle + read_at - 1) @(negedge clk);
        apb_read(ax_addr(n, `QE_AX_POS), value);
        ideal_checks++;
        if (value != pos_start + 32'(trial))
          fail($sformatf("POS 0x%08x in cycle w+%0d after a PRESCALE write", value, read_at));
        apb_write(`QE_REG_PRESCALE, 0);
        apb_write(`QE_REG_SPEED_PERIOD, 32'hFFFF_FFFF);
        apb_write(`QE_REG_IRQ_STATUS, 32'd1 << `QE_IRQ_SPEED);
        apb_write(`QE_REG_SPEED_PERIOD, 199);
        write_cycle = cycle - 1;
        read_at = 200 + trial;
        while (cycle < write_cycle + read_at - 1) @(negedge clk);
        apb_read(`QE_REG_IRQ_STATUS, value);
        ideal_checks++;
        if (value[`QE_IRQ_SPEED] !== 1'(trial))
          fail($sformatf(
               "IRQ_STATUS.SPEED %b in cycle w+%0d after a SPEED_PERIOD write",
               value[`QE_IRQ_SPEED],
               read_at
               ));
      end

      // time base from reset: TIMESTAMP = cycle number, first speed tick in cycle 49 999 at the
      // reset SPEED_PERIOD (IRQ_STATUS.SPEED reads 1 from cycle 50 000)
      for (int trial = 0; trial < 2; trial++) begin
        longint cycle0;
        bit [31:0] stamp_read;
        do_reset(2);
        cycle0 = cycle;  // rst_n sampled low last at the edge that starts this cycle: cycle 0
        apb_read(`QE_REG_TIMESTAMP, stamp_read);
        ideal_checks++;
        if (stamp_read != 32'd1) fail($sformatf("TIMESTAMP %0d in cycle 1", stamp_read));
        while (cycle < cycle0 + 49_998 + trial) @(negedge clk);
        apb_read(`QE_REG_IRQ_STATUS, value);  // setup phase in cycle 49 999 + trial
        ideal_checks++;
        if (value[`QE_IRQ_SPEED] !== 1'(trial))
          fail($sformatf(
               "IRQ_STATUS.SPEED %b in cycle %0d after reset", value[`QE_IRQ_SPEED], 49_999 + trial
               ));
      end
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: random configuration, motion and register traffic with resets in operation.
    // With +edge_values=1, at least EDGE_WRAP_MIN wraps of each kind in the model.
    localparam int EDGE_WRAP_MIN = 20;
    task automatic case_random(input int ops);
      do_reset(3);
      random_traffic(ops, 800, 1);
      if (reset_count < 2) fail("no reset in operation");
      if (cov_steps < 500 || cov_illegal < 5 || cov_index < 5 || cov_match < 5 ||
        cov_snapshot < 5 || cov_refused < 20)
        fail($sformatf(
             "random run too thin: steps %0d illegal %0d index %0d match %0d snap %0d refused %0d",
             cov_steps,
             cov_illegal,
             cov_index,
             cov_match,
             cov_snapshot,
             cov_refused
             ));
      if (edge_values != 0 &&
          (cov_ovf_linear < EDGE_WRAP_MIN || cov_unf_linear < EDGE_WRAP_MIN ||
           cov_ovf_modulo < EDGE_WRAP_MIN || cov_unf_modulo < EDGE_WRAP_MIN ||
           cov_wrap_large_top < EDGE_WRAP_MIN))
        fail($sformatf(
             "edge values too thin: linear OVF %0d UNF %0d, modulo OVF %0d UNF %0d, large TOP %0d (minimum %0d each)",
             cov_ovf_linear,
             cov_unf_linear,
             cov_ovf_modulo,
             cov_unf_modulo,
             cov_wrap_large_top,
             EDGE_WRAP_MIN
             ));
    endtask

    // ---------------------------------------------------------------------------------------
    // Case: hard resets one clock long (rst_n sampled low at one edge only, section 4.10)
    // while the axes count (at a drawn clock), with a snapshot or a compare pending (on each
    // edge of the pending window in turn), causes pending and every count away from 0; each
    // followed by the reset values of section 5 and a motion checked against the model and
    // the ideal counter.
    localparam int R1_COUNTING = 0;
    localparam int R1_SNAPSHOT = 1;
    localparam int R1_COMPARE = 2;
    localparam int R1_PHASES = 3;
    localparam int R1_ROUNDS = 8;  // the snapshot and compare offsets each taken in turn
    string r1_phase_names[R1_PHASES] = '{"counting", "snapshot", "compare"};
    bit r1_motion = 0;
    int r1_threads = 0;
    bit r1_latch_on = 0;
    int r1_latch_threads = 0;
    int r1_prescale = 0;

    // Legal moves one count at a time (the filter takes each), now and then an illegal jump,
    // while r1_motion is set; the compare phase keeps axis 0 still.
    task automatic r1_move(input int n);
      int direction;
      direction = 1;
      while (r1_motion) begin
        if ($urandom_range(0, 15) == 0) jump_sync(n, direction, 6);
        else begin
          if ($urandom_range(0, 9) == 0) direction = -direction;
          move_sync(n, direction, $urandom_range(2 * (r1_prescale + 1) + 1, 12));
        end
      end
      r1_threads--;
    endtask

    // latch_in toggles while r1_latch_on is set (falling edges only: no APB access here)
    task automatic r1_latch();
      while (r1_latch_on) begin
        repeat ($urandom_range(20, 400)) @(negedge clk);
        pin_latch = ~pin_latch;
      end
      r1_latch_threads--;
    endtask

    // rst_n low at exactly one rising edge: the first after `negedges` more falling edges.
    task automatic r1_reset(input int negedges, input string what);
      if (irq !== 1'b1) fail($sformatf("%s: irq low before the reset (no cause pending)", what));
      repeat (negedges) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      reset_count++;
      for (int n = 0; n < NUM_AXES; n++) begin
        ideal_reset(n);
        cmp_pulses[n] = 0;
      end
      // cycle 0: the flops loaded at the reset edge
      if (irq !== 1'b0) fail($sformatf("%s: irq %b in cycle 0 after the reset", what, irq));
      for (int n = 0; n < NUM_AXES; n++)
        if (cmp_out[n] !== 1'b0)
          fail($sformatf("%s: cmp_out[%0d] %b in cycle 0 after the reset", what, n, cmp_out[n]));
    endtask

    // Configuration and state away from reset: sample period, speed period, interrupts, latch
    // enable; per axis a position, compares, preset, CPR, stall timeout, index track, modes.
    task automatic r1_prepare(input int phase, input string what);
      r1_prescale = $urandom_range(0, 1);
      apb_write(`QE_REG_PRESCALE, 32'(r1_prescale));
      apb_write(`QE_REG_SPEED_PERIOD, 32'($urandom_range(300, 900)));
      apb_write(`QE_REG_IRQ_ENABLE, 32'h0003_0000 | ((32'd1 << NUM_AXES) - 1));
      apb_write(`QE_REG_CTRL, 32'd1 << `QE_CTRL_LATCH_EN);
      for (int n = 0; n < NUM_AXES; n++) begin
        enc[n].z_rev = 24 + n;
        enc[n].z_offset = n;
        enc[n].z_width = 2;
        enc[n].place($urandom_range(0, 400));
        drive_pins(n);
      end
      settle(3, r1_prescale);
      for (int n = 0; n < NUM_AXES; n++) begin
        set_cpr(n, 32'(24 + n));
        apb_write(ax_addr(n, `QE_AX_STALL_TIMEOUT), 32'($urandom_range(60, 400)));
        apb_write(ax_addr(n, `QE_AX_IRQ_ENABLE), 32'hFF);
        set_axis(n, 1, 1 + n % 2, n % 3 == 1, n % 3 == 2, (n % 3 == 1) ? 2 : 0, 1, 0, 2'b00, 1, 1);
        load_pos(n, (n % 3 == 2) ? 32'(5 + n) : 32'(1000 * (n + 1)) - 32'd7);
        set_cmp(n, 0, ideal_pos[n] + 32'd3);
        set_cmp(n, 1, ideal_pos[n] - 32'd2);
        apb_write(ax_addr(n, `QE_AX_PRESET), 32'hCAFE_0000 + 32'(n));
      end
      pin_latch = 1'b0;
      r1_motion = 1;
      for (int n = (phase == R1_COMPARE) ? 1 : 0; n < NUM_AXES; n++) begin
        automatic int k = n;
        r1_threads++;
        fork
          r1_move(k);
        join_none
      end
      r1_latch_on = 1;
      r1_latch_threads++;
      fork
        r1_latch();
      join_none
      // counts, a snapshot and the causes before the reset
      clocks($urandom_range(400, 1200));
      apb_write(`QE_REG_CTRL, (32'd1 << `QE_CTRL_LATCH_EN) | (32'd1 << `QE_CTRL_SNAPSHOT));
    endtask

    task automatic r1_phase(input int phase, input int round);
      string what;
      int delay;
      int negedges;
      what = $sformatf("reset1 %s %0d", r1_phase_names[phase], round);
      r1_prepare(phase, what);
      case (phase)
        R1_COUNTING: begin
          delay = $urandom_range(1, 2000);
          clocks(delay);
          negedges = 0;
        end
        R1_SNAPSHOT: begin
          // latch_in rising before edge k gives a snapshot at edge k + 2 (section 4.8): the
          // reset lands on one of the edges k .. k + 3
          r1_latch_on = 0;
          wait (r1_latch_threads == 0);
          if (pin_latch) begin
            pin_latch = 1'b0;
            clocks(4);
          end
          delay = round % 4;
          pin_latch = 1'b1;
          negedges = delay;
        end
        default: begin
          // a count of axis 0 onto CMP0: pin before edge k, step on k + 2, match k + 3,
          // cmp_out and the cause k + 4 (N = 1, P = 1; a clock later at most with P = 2); the
          // reset on one of k .. k + 7
          set_cmp(0, 0, ideal_pos[0] + (sh_swap[0] ? -32'd1 : 32'd1));
          clocks(8);
          move_sync(0, 1, 1);
          delay = round % 8;
          negedges = delay;
        end
      endcase
      $display("reset1: %s, one-clock reset %0d falling edges after cycle %0d (drawn %0d)", what,
               negedges, cycle, delay);
      r1_reset(negedges, what);
      r1_after_reset(what, 0);
    endtask

    // After a hard reset: the reset values of section 5 (read while the pins may still move:
    // every axis is disabled), then a motion per axis checked against the ideal counter and a
    // snapshot, with the model checking every clock.
    task automatic r1_after_reset(input string what, input bit pins_idle);
      expect_reg(`QE_REG_TIMESTAMP, 32'd1, {what, ": TIMESTAMP in cycle 1"});
      check_reset_values(what, pins_idle);
      r1_motion   = 0;
      r1_latch_on = 0;
      wait (r1_threads == 0 && r1_latch_threads == 0);
      pin_latch = 1'b0;
      for (int n = 0; n < NUM_AXES; n++) begin
        enc[n].z_rev = 12 + n;
        drive_pins(n);
      end
      settle(3, 0);
      for (int n = 0; n < NUM_AXES; n++) begin
        set_cmp(n, 0, 32'd5);
        set_cmp(n, 1, -32'd4);
        set_axis(n, 1, 1 + n % 2, 0, 0, 0, 0, 0, 2'b00, 1, 1);
      end
      for (int n = 0; n < NUM_AXES; n++) begin
        automatic int k = n;
        fork
          begin
            move_async(k, 12 + 3 * k, 180.0);
            move_async(k, -(20 + k), 240.0);
          end
        join_none
      end
      wait fork;
      clocks(12);
      for (int n = 0; n < NUM_AXES; n++) begin
        check_ideal(n, what);
        check_index_ideal(n, what);
        expect_reg(ax_addr(n, `QE_AX_ERR_COUNT), 32'd0, {what, ": ERR_COUNT after legal moves"});
      end
      apb_write(`QE_REG_CTRL, 32'd1 << `QE_CTRL_SNAPSHOT);
      expect_reg(`QE_REG_SNAP_COUNT, 32'd1, {what, ": SNAP_COUNT, the first snapshot since reset"});
      for (int n = 0; n < NUM_AXES; n++)
        expect_reg(ax_addr(n, `QE_AX_SNAP_POS), ideal_pos[n], {what, ": SNAP_POS"});
      for (int n = 0; n < NUM_AXES; n++) set_axis(n, 0, 3);
    endtask

    task automatic case_reset1();
      do_reset(3);
      for (int round = 0; round < R1_ROUNDS; round++)
        for (int phase = 0; phase < R1_PHASES; phase++) r1_phase(phase, round);
      if (cov_steps < 1000 || cov_illegal < 5 || cov_index < 5 || cov_match < 5 || cov_snapshot < 5)
        fail($sformatf(
             "reset1 too thin: steps %0d illegal %0d index %0d match %0d snap %0d",
             cov_steps,
             cov_illegal,
             cov_index,
             cov_match,
             cov_snapshot
             ));
    endtask

    // The bench's first reset (+first_reset=1: one clock out of the random initial state).
    task automatic case_reset1_first();
      r1_after_reset($sformatf("first reset (%0d clocks)", first_reset_clocks), 1);
    endtask

  endclass

  qe_bench bench;

  // ---------------------------------------------------------------------------------------
  initial begin
    int ops;
    model = new();
    bench = new();
    for (int n = 0; n < NUM_AXES; n++) begin
      enc[n] = new();
      bench.ideal_reset(n);
      cmp_pulses[n] = 0;
    end
    if (!$value$plusargs("case=%s", case_name)) case_name = "regs";
    if ($value$plusargs("first_reset=%d", first_reset_clocks) && first_reset_clocks > 0) begin
      repeat (first_reset_clocks) @(negedge clk);
      rst_n = 1'b1;
      reset_count++;
    end
    if (!$value$plusargs("ops=%d", ops)) ops = 20000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("edge_values=%d", edge_values));
    $display("tb_quad_enc: case %s, NUM_AXES %0d, edge values %0d", case_name, NUM_AXES,
             edge_values);
    case (case_name)
      "regs": bench.case_regs();
      "motion": bench.case_motion();
      "filter": bench.case_filter(0);
      "filter_long": bench.case_filter(1);
      "rate": bench.case_rate();
      "events": bench.case_events();
      "wrap_edges": bench.case_wrap_edges();
      "index": bench.case_index();
      "compare": bench.case_compare();
      "stall_snap": bench.case_stall_snap();
      "random": bench.case_random(ops);
      "reset1": bench.case_reset1();
      "reset1_first": bench.case_reset1_first();
      "smoke": begin
        bench.case_regs();
        bench.case_random(ops);
      end
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    bench.clocks(5);
    $display(
        "tb_quad_enc: %0d cycles, %0d cycle checks, %0d APB transfers (%0d back to back, %0d refused), %0d spec/ideal checks",
        cycle, cycle_checks, apb_count, cov_b2b, cov_refused, ideal_checks);
    $display(
        "tb_quad_enc: model events: %0d steps, %0d illegal, %0d index, %0d matches, %0d snapshots, %0d resets",
        cov_steps, cov_illegal, cov_index, cov_match, cov_snapshot, reset_count);
    $display(
        "tb_quad_enc: model wraps: linear %0d OVF %0d UNF, modulo %0d OVF %0d UNF (%0d at TOP >= 0x%08x)",
        cov_ovf_linear, cov_unf_linear, cov_ovf_modulo, cov_unf_modulo, cov_wrap_large_top,
        LARGE_TOP);
    if (apb_count == 0 || cycle_checks == 0) fail("nothing was checked");
    if (error_count == 0) $display("PASS tb_quad_enc %s", case_name);
    else $display("FAIL tb_quad_enc %s: %0d errors", case_name, error_count);
    $finish;
  end

endmodule
