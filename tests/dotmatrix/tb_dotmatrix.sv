// Bench for dotmatrix: APB4 master, result-port driver, the cycle-accurate reference model
// (dm_ref_model.svh) checking PRDATA, PSLVERR, PREADY, irq and every pin on every clock, and
// the board model (dm_display_model.svh) rebuilding the image; +case selects the case.
`timescale 1ns / 1ps
`include "dotmatrix_defs.vh"

module tb_dotmatrix #(
    parameter int COLS = `DM_COLS
);

  localparam int CLK_PERIOD = 20;
  localparam int FAIL_PRINT_MAX = 30;
  localparam real CLK_HZ = 50.0e6;

  `include "dm_ref_model.svh"
  `include "dm_display_model.svh"

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        s_apb_psel = 1'b0;
  logic        s_apb_penable = 1'b0;
  logic        s_apb_pwrite = 1'b0;
  logic [11:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [ 3:0] s_apb_pstrb = '0;
  logic [ 2:0] s_apb_pprot = '0;
  wire  [31:0] s_apb_prdata;
  wire         s_apb_pready;
  wire         s_apb_pslverr;
  logic        s_res_valid = 1'b0;
  logic [ 8:0] s_res_lag = '0;
  logic [ 1:0] s_res_flags = '0;
  wire         m_col_sdata;
  wire         m_col_sclk;
  wire         m_col_latch;
  wire         m_col_oe_n;
  wire  [ 7:0] m_row;
  wire         irq;

  always #(CLK_PERIOD / 2) clk = ~clk;

  dotmatrix #(
      .COLS(COLS)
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
      .s_res_valid  (s_res_valid),
      .s_res_lag    (s_res_lag),
      .s_res_flags  (s_res_flags),
      .m_col_sdata  (m_col_sdata),
      .m_col_sclk   (m_col_sclk),
      .m_col_latch  (m_col_latch),
      .m_col_oe_n   (m_col_oe_n),
      .m_row        (m_row),
      .irq          (irq)
  );

  dm_ref_model model;
  dm_display_model display;

  string case_name;
  int error_count = 0;
  longint cycle = 0;
  longint watchdog_cycles = 20_000_000;
  bit model_valid = 1'b0;
  bit trace_on = 1'b0;
  longint cycle_checks = 0;
  longint read_checks = 0;
  longint direct_checks = 0;
  longint apb_count = 0;
  int reset_count = 0;
  longint first_error_cycle = -1;
  int first_reset_clocks = 4;  // the first reset out of the random initial state (+first_reset=N)

  // ---------------------------------------------------------------------------------------
  // every clock: the model takes the inputs of the edge and both are compared after it
  always @(posedge clk) begin
    bit in_rst_n, in_psel, in_penable, in_pwrite, in_valid;
    bit [11:0] in_paddr;
    bit [31:0] in_pwdata;
    bit [ 3:0] in_pstrb;
    bit [ 8:0] in_lag;
    bit [ 1:0] in_flags;
    in_rst_n = rst_n;
    in_psel = s_apb_psel;
    in_penable = s_apb_penable;
    in_pwrite = s_apb_pwrite;
    in_paddr = s_apb_paddr;
    in_pwdata = s_apb_pwdata;
    in_pstrb = s_apb_pstrb;
    in_valid = s_res_valid;
    in_lag = s_res_lag;
    in_flags = s_res_flags;
    #1;
    cycle++;
    if (!in_rst_n) begin
      model_valid = 1'b1;
      display.clear();
    end
    if (model_valid) begin
      model.step(in_rst_n, in_psel, in_penable, in_pwrite, in_paddr, in_pwdata, in_pstrb, in_valid,
                 in_lag, in_flags);
      compare_outputs();
      if (trace_on && (model.ev_boundary || model.ev_fmt_start || model.ev_fmt_done ||
                       model.ev_capture || model.ev_drop || model.ev_underrun))
        $display(
            "TRACE %0d: boundary %b fmt start %b done %b capture %b drop %b underrun %b txt_pend %b res_new %b front %0d len %0d",
            cycle,
            model.ev_boundary,
            model.ev_fmt_start,
            model.ev_fmt_done,
            model.ev_capture,
            model.ev_drop,
            model.ev_underrun,
            model.txt_pend,
            model.res_new,
            model.text_front,
            model.front_len()
        );
      if (trace_on && (model.ev_boundary || model.ev_fmt_start)) begin
        string front_text;
        front_text = "";
        for (int i = 0; i < model.front_len(); i++)
        front_text = {front_text, $sformatf("%02h", model.text_buf[model.text_front][i])};
        $display("TRACE %0d: front %s queue lag %0d flags %0d result %h", cycle, front_text,
                 $signed(model.queue_lag), model.queue_flags, {model.res_flags, model.res_lag});
      end
      display.step(cycle, m_col_sdata, m_col_sclk, m_col_latch, m_col_oe_n, m_row, model.pins,
                   model);
    end
    if (cycle > watchdog_cycles) begin
      $display("FAIL watchdog: %0d cycles in case %s", cycle, case_name);
      $finish;
    end
  end

  function void fail(string text);
    error_count++;
    if (first_error_cycle < 0) first_error_cycle = cycle;
    if (error_count <= FAIL_PRINT_MAX) $display("ERROR cycle %0d (%0t): %s", cycle, $time, text);
  endfunction

  function void compare_outputs();
    dm_pins_t want;
    want = model.pins;
    cycle_checks++;
    if (s_apb_pready !== 1'b1) fail("PREADY low");
    if (s_apb_pslverr !== model.pslverr)
      fail($sformatf("PSLVERR %b, model %b", s_apb_pslverr, model.pslverr));
    if (model.prdata_known && s_apb_prdata !== model.prdata)
      fail($sformatf("PRDATA %h, model %h (addr %h)", s_apb_prdata, model.prdata, s_apb_paddr));
    if (irq !== model.irq) fail($sformatf("irq %b, model %b", irq, model.irq));
    if (m_col_sdata !== want.sdata || m_col_sclk !== want.sclk || m_col_latch !== want.latch ||
        m_col_oe_n !== want.oe_n || m_row !== want.row)
      fail($sformatf(
           "pins sdata %b sclk %b latch %b oe_n %b row %b; model %b %b %b %b %b (slot %0d k %0d)",
           m_col_sdata,
           m_col_sclk,
           m_col_latch,
           m_col_oe_n,
           m_row,
           want.sdata,
           want.sclk,
           want.latch,
           want.oe_n,
           want.row,
           want.slot_row,
           want.k
           ));
  endfunction

  function void check(bit condition, string text);
    direct_checks++;
    if (!condition) fail(text);
  endfunction

  // ---------------------------------------------------------------------------------------
  // drivers: inputs change after the falling edge; cycle counts rising edges
  task automatic next_cycle(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            output bit [31:0] rdata, output bit err);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    s_apb_pstrb = write ? strb : 4'h0;
    s_apb_pprot = 3'($urandom);
    @(negedge clk);
    rdata = s_apb_prdata;
    err = s_apb_pslverr;
    s_apb_penable = 1'b1;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 12'($urandom);
    s_apb_pwdata = $urandom;
    s_apb_pstrb = 4'($urandom);
    apb_count++;
  endtask

  task automatic apb_write(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb = 4'hF,
                           int expect_err = -1);
    bit [31:0] rdata;
    bit err;
    apb_access(1'b1, addr, wdata, strb, rdata, err);
    if (expect_err >= 0)
      check(err == expect_err[0], $sformatf(
            "write %h <= %h strb %h: PSLVERR %b, the specification says %0d",
            addr,
            wdata,
            strb,
            err,
            expect_err
            ));
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] rdata, input int expect_err = -1);
    bit err;
    apb_access(1'b0, addr, 32'h0, 4'h0, rdata, err);
    read_checks++;
    if (expect_err >= 0)
      check(err == expect_err[0], $sformatf(
            "read %h: PSLVERR %b, the specification says %0d", addr, err, expect_err));
  endtask

  task automatic read_expect(bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] rdata;
    apb_read(addr, rdata, 0);
    check(rdata == want, $sformatf("%s: read %h, the specification says %h", what, rdata, want));
  endtask

  task automatic send_result(int lag, bit [1:0] flags);
    s_res_valid = 1'b1;
    s_res_lag   = 9'(lag);
    s_res_flags = flags;
    @(negedge clk);
    s_res_valid = 1'b0;
    s_res_lag   = 9'($urandom);
    s_res_flags = 2'($urandom);
  endtask

  task automatic do_reset(int length);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_res_valid = 1'b0;
    rst_n = 1'b0;
    next_cycle(length);
    rst_n = 1'b1;
    reset_count++;
  endtask

  // wait for the negedge after edge number target
  task automatic wait_edge(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic wait_frames(int count);
    longint start;
    start = model.count_boundary;
    while (model.count_boundary < start + count) @(negedge clk);
  endtask

  task automatic wait_fmt_idle();
    while (model.fmt_busy || model.res_new && model.txt_src && !model.txt_pend) @(negedge clk);
  endtask

  task automatic wait_text_shown();
    while (model.fmt_busy || model.txt_pend || model.res_new && model.txt_src) @(negedge clk);
  endtask

  function int slot_clocks(int dead, int step);
    return 2 * dead + 64 * step;
  endfunction

  // short scan settings that fit the shift (SHIFT_DIV 0, DEAD 2)
  function bit [31:0] short_scan(int dead = 2);
    int step_value;
    step_value = (2 * COLS - dead + 63) / 64;
    if (step_value < 2) step_value = 2;
    return {16'(step_value), 5'd0, 3'd0, 8'(dead)};
  endfunction

  function int frame_clocks();
    return 8 * slot_clocks(model.dead, model.scan_step);
  endfunction

  task automatic set_scan(bit [31:0] value);
    apb_write(`DM_REG_SCAN, value, 4'hF, 0);
  endtask

  // CTRL with the swaps zero
  task automatic set_ctrl(bit enable, bit blank_value, bit mode_value, bit source);
    apb_write(`DM_REG_CTRL, {28'd0, source, mode_value, blank_value, enable}, 4'hF, 0);
  endtask

  task automatic write_text(string text);
    bit [31:0] word;
    for (int w = 0; w < 8; w++) begin
      word = 32'h2020_2020;
      for (int lane = 0; lane < 4; lane++)
      if (4 * w + lane < text.len()) word[lane*8+:8] = text[4*w+lane];
      apb_write(`DM_TEXT_BASE + 12'(4 * w), word, 4'hF, 0);
    end
    apb_write(`DM_REG_TEXT_LEN, text.len(), 4'hF, 0);
  endtask

  // ---------------------------------------------------------------------------------------
  `include "dm_cases.svh"
  `include "dm_reset1_cases.svh"

  initial begin
    bit [31:0] rdata;
    if (!$value$plusargs("case=%s", case_name)) case_name = "basic";
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    trace_on = $test$plusargs("trace");
    model = new(COLS);
    display = new(COLS);
    $display("tb_dotmatrix: case %s, COLS %0d", case_name, COLS);
    if (!$value$plusargs("first_reset=%d", first_reset_clocks)) first_reset_clocks = 4;
    do_reset(first_reset_clocks);
    case (case_name)
      "regs": case_regs();
      "basic": case_basic();
      "fmt": case_fmt();
      "fmt_timing": case_fmt_timing();
      "font": case_font();
      "scroll": case_scroll();
      "pixel": case_pixel();
      "bright": case_bright();
      "timing": case_timing();
      "underrun": case_underrun();
      "reset": case_reset();
      "random": case_random();
      "reset1": case_reset1();
      "reset1_first": case_reset1_first();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    next_cycle(4);
    if (display.errors != 0) fail($sformatf("%0d display model errors", display.errors));
    if (cycle_checks < 1000) fail("fewer than 1000 clocks compared");
    if (display.rows_compared == 0) fail("no latched row compared with the image");
    $display("checks: %0d clocks, %0d reads, %0d direct, %0d APB transfers, %0d rows, %0d frames",
             cycle_checks, read_checks, direct_checks, apb_count, display.rows_compared,
             display.frames_compared);
    $display(
        "events: %0d boundaries, %0d underruns, %0d drops, %0d formats, %0d refusals, %0d text swaps, %0d pixel swaps, %0d scroll steps, %0d resets",
        model.count_boundary, model.count_underrun, model.count_drop, model.count_fmt,
        model.count_refused, model.count_text_swap, model.count_pix_swap, model.count_scroll_step,
        reset_count);
    if (error_count == 0) $display("PASS tb_dotmatrix case %s", case_name);
    else
      $display(
          "FAIL tb_dotmatrix case %s: %0d errors, first at cycle %0d",
          case_name,
          error_count,
          first_error_cycle
      );
    $finish;
  end

endmodule
