// Bench for pdm_rx: stereo PDM microphone models on every line, an APB4 master and the
// cycle-accurate reference model of doc/pdm_rx.rst, which checks m_pdm_clk, m_valid, m_ch,
// irq, PRDATA, PSLVERR and PREADY on every clock. +case selects the case.
`timescale 1ns / 1ps

module tb_pdm_rx #(
    parameter int NUM_LINES  = 1,
    parameter int FIFO_DEPTH = 16
);

  localparam int NCH = 2 * NUM_LINES;
  localparam int CLK_PERIOD = 20;
  localparam int FAIL_PRINT_MAX = 40;
  localparam int NUM_FILES = 9;
  localparam int SRC_RANDOM = 0;
  localparam int SRC_ZERO = 1;
  localparam int SRC_ONE = 2;
  localparam int SRC_FILE = 3;  // SRC_FILE + file index

  `include "pdm_ref_model.svh"

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    s_apb_psel = 1'b0;
  logic                    s_apb_penable = 1'b0;
  logic                    s_apb_pwrite = 1'b0;
  logic [            11:0] s_apb_paddr = '0;
  logic [            31:0] s_apb_pwdata = '0;
  logic [             3:0] s_apb_pstrb = '0;
  logic [             2:0] s_apb_pprot = '0;
  wire  [            31:0] s_apb_prdata;
  wire                     s_apb_pready;
  wire                     s_apb_pslverr;
  wire                     m_pdm_clk;
  logic [   NUM_LINES-1:0] pdm_line;
  wire                     m_valid;
  wire  [32*NUM_LINES-1:0] m_ch;
  wire                     irq;

  always #(CLK_PERIOD / 2) clk = ~clk;

  pdm_rx #(
      .NUM_LINES (NUM_LINES),
      .FIFO_DEPTH(FIFO_DEPTH)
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
      .m_pdm_clk    (m_pdm_clk),
      .s_pdm_data   (pdm_line),
      .m_valid      (m_valid),
      .m_ch         (m_ch),
      .irq          (irq)
  );

  pdm_ref_model model = new(FIFO_DEPTH);

  string case_name;
  string case_dir;
  int error_count = 0;
  longint cycle = 0;
  longint watchdog_cycles = 30_000_000;
  longint cycle_checks = 0;
  longint set_checks = 0;
  longint nonzero_lane_checks = 0;
  longint fifo_word_checks = 0;
  longint read_checks = 0;
  bit checking = 1'b0;
  // STATUS reads of back-to-back bursts: MUTED changes seen between two reads 2 clocks apart
  longint muted_changes_seen = 0;
  bit report_muted = 1'b0;
  longint last_status_cycle = -10;
  bit [3:0] last_status_muted = 4'h0;
  int dump_fd = 0;
  // +first_reset=N: the reset out of the random initial state lasts N clocks and is the only
  // one before the case; without it the bench gives two resets of three clocks
  int first_reset_clocks = 3;
  bit first_reset_only = 1'b0;
  longint reset_edges = 0;

  function automatic void fail(input string msg);
    if (error_count < FAIL_PRINT_MAX) $display("FAIL cycle %0d t=%0t: %s", cycle, $time, msg);
    error_count++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stereo PDM microphones: on line l, A (channel 2l) drives dly_a ns after each rise of
  // m_pdm_clk and releases hold_a ns after the fall; B (channel 2l+1) drives dly_b ns after
  // the fall and releases hold_b ns after the rise. A released line reads a random level
  // (no keeper is assumed), so a capture at a wrong point is caught by the model.
  int mic_src[4];
  int mic_pos[4];
  int dly_a = 37, hold_a = 7, dly_b = 41, hold_b = 9;
  int stuck[2] = '{-1, -1};
  bit a_drv[2], b_drv[2], a_val[2], b_val[2], junk[2];
  bit [31:0] stream_words[NUM_FILES][$];
  string file_names[NUM_FILES] = '{
      "tone1k_a",
      "tone1k_b",
      "sweep",
      "silence",
      "overload",
      "dc_pos",
      "dc_neg",
      "tone1k_a_d12",
      "tone1k_b_d12"
  };

  function automatic void load_streams();
    for (int f = 0; f < NUM_FILES; f++) begin
      int fd;
      string line, path;
      bit [31:0] word;
      path = {case_dir, "/", file_names[f], ".hex"};
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        fail({"cannot open stimulus ", path});
        continue;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() < 8 || line.substr(0, 1) == "//") continue;
        if ($sscanf(line, "%h", word) == 1) stream_words[f].push_back(word);
      end
      $fclose(fd);
      if (stream_words[f].size() < 1000) fail({"stimulus too short: ", path});
    end
  endfunction

  function automatic bit next_bit(input int ch);
    int src, idx;
    src = mic_src[ch];
    if (src == SRC_RANDOM) return 1'($urandom);
    if (src == SRC_ZERO) return 1'b0;
    if (src == SRC_ONE) return 1'b1;
    idx = src - SRC_FILE;
    if (stream_words[idx].size() == 0) return 1'b0;
    if (mic_pos[ch] >= 32 * stream_words[idx].size()) mic_pos[ch] = 0;
    next_bit = stream_words[idx][mic_pos[ch]/32][mic_pos[ch]%32];
    mic_pos[ch]++;
  endfunction

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_mic
    always @(posedge m_pdm_clk) begin
      fork
        begin
          #(hold_b);
          b_drv[l] = 1'b0;
          junk[l]  = 1'($urandom);
        end
        begin
          #(dly_a);
          a_val[l] = next_bit(2 * l);
          a_drv[l] = 1'b1;
        end
      join_none
    end
    always @(negedge m_pdm_clk) begin
      fork
        begin
          #(hold_a);
          a_drv[l] = 1'b0;
          junk[l]  = 1'($urandom);
        end
        begin
          #(dly_b);
          b_val[l] = next_bit(2 * l + 1);
          b_drv[l] = 1'b1;
        end
      join_none
    end
    always_comb begin
      if (stuck[l] >= 0) pdm_line[l] = 1'(stuck[l]);
      else if (a_drv[l] && !b_drv[l]) pdm_line[l] = a_val[l];
      else if (b_drv[l] && !a_drv[l]) pdm_line[l] = b_val[l];
      else pdm_line[l] = junk[l];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reference model: one step per rising edge; outputs compared in the middle of each cycle.
  always @(posedge clk) begin
    bit [1:0] pins;
    cycle <= cycle + 1;
    if (cycle >= watchdog_cycles) begin
      $display("FAIL watchdog: %0d cycles without the end of case %s", cycle, case_name);
      $finish;
    end
    if (!rst_n) begin
      checking <= 1'b1;
      reset_edges <= reset_edges + 1;
    end
    pins = 2'(pdm_line);
    model.step(rst_n, s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_paddr, s_apb_pwdata,
               s_apb_pstrb, pins);
  end

  always @(negedge clk) begin
    if (checking) begin
      cycle_checks++;
      if (s_apb_pready !== 1'b1) fail("PREADY not high");
      if (m_pdm_clk !== model.pdm_clk_o)
        fail($sformatf("m_pdm_clk %b, model %b (phase %0d)", m_pdm_clk, model.pdm_clk_o, model.phase
             ));
      if (m_valid !== model.valid_o)
        fail($sformatf("m_valid %b, model %b", m_valid, model.valid_o));
      if (m_ch !== model.mch_o[32*NUM_LINES-1:0])
        fail($sformatf("m_ch 0x%0h, model 0x%0h", m_ch, model.mch_o[32*NUM_LINES-1:0]));
      if (irq !== model.irq_o) fail($sformatf("irq %b, model %b", irq, model.irq_o));
      if (model.valid_o) begin
        set_checks++;
        for (int ch = 0; ch < NCH; ch++) if (model.mch_o[16*ch+:16] != 0) nonzero_lane_checks++;
        if (dump_fd != 0) begin
          $fwrite(dump_fd, "%0d", cycle);
          for (int ch = 0; ch < NCH; ch++) begin
            shortint lane;
            lane = m_ch[16*ch+:16];
            $fwrite(dump_fd, " %0d", lane);
          end
          $fwrite(dump_fd, "\n");
        end
      end
      if (s_apb_psel && s_apb_penable) begin
        bit [31:0] expected;
        expected = model.exp_prdata;
        read_checks++;
        if (!s_apb_pwrite && model.l_addr == A_STATUS && !model.exp_pslverr) begin
          if (cycle - last_status_cycle == 2 && s_apb_prdata[19:16] != last_status_muted) begin
            muted_changes_seen++;
            if (report_muted)
              $display(
                  "MUTED %b -> %b: changed at edge %0d or %0d (model: %0d %0d %0d %0d)",
                  last_status_muted,
                  s_apb_prdata[19:16],
                  model.edge_count - 2,
                  model.edge_count - 1,
                  model.muted_change[0],
                  model.muted_change[1],
                  model.muted_change[2],
                  model.muted_change[3]
              );
          end
          last_status_cycle = cycle;
          last_status_muted = s_apb_prdata[19:16];
        end
        if (s_apb_pslverr !== model.exp_pslverr)
          fail($sformatf(
               "PSLVERR %b, model %b (addr 0x%03x %s)",
               s_apb_pslverr,
               model.exp_pslverr,
               s_apb_paddr,
               s_apb_pwrite ? "write" : "read"
               ));
        if (s_apb_prdata !== expected)
          fail($sformatf(
               "PRDATA 0x%08x, model 0x%08x (addr 0x%03x %s)",
               s_apb_prdata,
               expected,
               s_apb_paddr,
               s_apb_pwrite ? "write" : "read"
               ));
        if (!s_apb_pwrite && !model.exp_pslverr &&
            (s_apb_paddr == A_FIFO_DATA0 || s_apb_paddr == A_FIFO_DATA1))
          fifo_word_checks++;
      end else if (s_apb_prdata !== 32'd0) fail("PRDATA not 0 outside an access phase");
    end
  end

  // m_pdm_clk pulse widths: never below DIV_MIN / 2 clocks, whatever the divisor changes
  int pdm_run = 0;
  bit pdm_last = 1'b0;
  int pdm_min_high = 1 << 30, pdm_min_low = 1 << 30;
  always @(posedge clk) begin
    if (!rst_n) begin
      pdm_run  <= 0;
      pdm_last <= 1'b0;
    end else begin
      if (m_pdm_clk !== pdm_last) begin
        if (pdm_last && pdm_run < pdm_min_high) pdm_min_high = pdm_run;
        if (!pdm_last && model.running && pdm_run < pdm_min_low && cycle > 10)
          pdm_min_low = pdm_run;
        if (pdm_run < 4) fail($sformatf("m_pdm_clk pulse of %0d clocks", pdm_run));
        pdm_run <= 1;
      end else pdm_run <= pdm_run + 1;
      pdm_last <= m_pdm_clk;
    end
  end

  // ---------------------------------------------------------------------------------------
  // APB4 master: setup on one falling edge, access on the next; the transfer completes at
  // the rising edge after that (PREADY is always high).
  task automatic apb_xfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = write ? wdata : 32'($urandom);
    s_apb_pstrb = write ? strb : 4'($urandom);
    s_apb_pprot = 3'($urandom);
    @(negedge clk);
    s_apb_penable = 1'b1;
    #1;
    rdata = s_apb_prdata;
    err   = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'($urandom);
    s_apb_paddr = 12'($urandom);
    s_apb_pwdata = 32'($urandom);
  endtask

  // Back-to-back transfers: the setup phase of each follows the access phase of the one
  // before with no idle clock. Responses are checked by the model on every access phase.
  task automatic apb_b2b_phase(input bit write, input bit [11:0] addr, input bit [31:0] wdata);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = write ? wdata : 32'($urandom);
    s_apb_pstrb = write ? 4'hF : 4'($urandom);
    s_apb_pprot = 3'($urandom);
    @(negedge clk);
    s_apb_penable = 1'b1;
  endtask

  task automatic apb_b2b_end();
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'($urandom);
    s_apb_paddr = 12'($urandom);
    s_apb_pwdata = 32'($urandom);
  endtask

  // A write (completing at the third rising edge after the call's first falling edge) and
  // then `reads` reads of read_addr, all back to back
  task automatic apb_write_reads_b2b(input bit [11:0] addr, input bit [31:0] wdata,
                                     input bit [11:0] read_addr, input int reads);
    apb_b2b_phase(1'b1, addr, wdata);
    for (int n = 0; n < reads; n++) apb_b2b_phase(1'b0, read_addr, 32'd0);
    apb_b2b_end();
  endtask

  task automatic apb_reads_b2b(input bit [11:0] read_addr, input int reads);
    for (int n = 0; n < reads; n++) apb_b2b_phase(1'b0, read_addr, 32'd0);
    apb_b2b_end();
  endtask

  // Waits, in the middle of a clock, until a write started now completes at edge `edge_w`
  // of the model's count (apb_write's transfer completes 3 edges after this point).
  task automatic wait_for_write_edge(input longint edge_w);
    @(negedge clk);
    while (model.edge_count < edge_w - 3) @(negedge clk);
    if (model.edge_count != edge_w - 3)
      fail($sformatf("bench timing: edge %0d passed, write at %0d missed", model.edge_count, edge_w
           ));
  endtask

  // exp_err: 0 or 1 as the specification states, -1 to leave it to the model alone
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

  task automatic expect_reg(input bit [11:0] addr, input bit [31:0] expected, input string what);
    bit [31:0] value;
    apb_read(addr, value);
    if (value !== expected)
      fail($sformatf("%s: 0x%03x reads 0x%08x, spec 0x%08x", what, addr, value, expected));
  endtask

  task automatic wait_clocks(input longint clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic wait_sets(input longint sets);
    longint target;
    target = model.n_sets + sets;
    while (model.n_sets < target) @(posedge clk);
  endtask

  // Reads every set the FIFO holds, through FIFO_DATA0 (and FIFO_DATA1).
  task automatic drain_fifo();
    bit [31:0] value;
    bit [31:0] level;
    apb_read(A_FIFO_STATUS, level);
    for (int n = 0; n < int'(level[7:0]); n++) begin
      if (NCH == 4) apb_read(A_FIFO_DATA0, value);
      apb_read((NCH == 4) ? A_FIFO_DATA1 : A_FIFO_DATA0, value);
    end
  endtask

  // Runs sets, draining the FIFO on its level interrupt.
  task automatic run_sets_irq(input longint sets);
    longint target;
    bit [31:0] value;
    target = model.n_sets + sets;
    while (model.n_sets < target) begin
      @(posedge clk);
      if (irq === 1'b1) begin
        drain_fifo();
        apb_write(A_IRQ_STATUS, 32'h1);
      end
    end
  endtask

  task automatic do_reset(input int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic bit [31:0] pdm_clk_word(input int div, input int capt_a, input int capt_b);
    return {8'd0, 8'(capt_b), 8'(capt_a), 8'(div)};
  endfunction

  // Mic delays: below half a PDM period and never a whole number of clocks.
  task automatic set_mic_delays(input int div, input bit random_delays);
    int half_ns;
    half_ns = div / 2 * CLK_PERIOD;
    if (random_delays) begin
      dly_a  = 1 + $urandom_range(half_ns - 6);
      dly_b  = 1 + $urandom_range(half_ns - 6);
      hold_a = 1 + $urandom_range((dly_b > 12) ? 10 : dly_b - 2);
      hold_b = 1 + $urandom_range((dly_a > 12) ? 10 : dly_a - 2);
    end else begin
      dly_a  = (half_ns > 60) ? 37 : 17;
      dly_b  = (half_ns > 60) ? 41 : 19;
      hold_a = 7;
      hold_b = 9;
    end
    if (dly_a % 20 == 0) dly_a++;
    if (dly_b % 20 == 0) dly_b++;
    if (hold_a % 20 == 0) hold_a++;
    if (hold_b % 20 == 0) hold_b++;
  endtask

  task automatic require(input bit cond, input string what);
    if (!cond) fail({"case did not exercise: ", what});
  endtask

  // ---------------------------------------------------------------------------------------
  `include "pdm_cases.svh"

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "basic";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "../../tests/cases/pdm_rx";
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    model.debug = $test$plusargs("debug");
    if ($test$plusargs("dump")) dump_fd = $fopen("samples.txt", "w");
    load_streams();
    for (int ch = 0; ch < 4; ch++) begin
      mic_src[ch] = SRC_RANDOM;
      mic_pos[ch] = 0;
    end
    for (int l = 0; l < 2; l++) begin
      a_drv[l] = 1'b0;
      b_drv[l] = 1'b0;
      junk[l]  = 1'b0;
    end
    first_reset_only = $value$plusargs("first_reset=%d", first_reset_clocks);
    if (first_reset_clocks < 1) begin
      fail("+first_reset below one clock");
      first_reset_clocks = 1;
    end
    repeat (first_reset_clocks) @(negedge clk);
    rst_n = 1'b1;
    if (!first_reset_only) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end
    run_case(case_name);
    wait_clocks(4 * LAT);
    if (dump_fd != 0) $fclose(dump_fd);
    $display("checks: %0d clocks, %0d sets (%0d non-zero lanes), %0d FIFO words, %0d APB",
             cycle_checks, set_checks, nonzero_lane_checks, fifo_word_checks, read_checks);
    $display("model: %0d restarts, %0d stops, %0d dropped, %0d clipped sets, %0d refused",
             model.n_restarts, model.n_stops, model.n_dropped, model.n_clip_sets, model.n_refused);
    $display(
        "model: %0d starts, %0d flushes (%0d on a push, %0d full), %0d requests served on V(m)",
        model.n_starts, model.n_flushes, model.n_flush_on_push, model.n_flush_on_full_push,
        model.n_serve_on_set);
    if (set_checks == 0) fail("no sample set compared");
    if (error_count == 0) $display("PASS %s", case_name);
    else $display("FAIL %s: %0d errors", case_name, error_count);
    $finish;
  end

endmodule
