// Unit bench for ld4_regs behind apb_reg_if, with meas_ctrl (reused unchanged) and bench stubs
// of the datapath: reset values, RW and W1C with PSTRB, every refusal of the register page,
// STATUS fields and aliases, pair blocks, CORR_INDEX over three pairs and its wrap, fetch wait
// states, interrupts, the result overrun through each LAG alias, publishes met by ABORT, ARM
// and SOFT_RESET around ready, and the lock back to back with ARM, ABORT and SOFT_RESET.
`timescale 1ns / 1ps
`include "loran_delay4_defs.vh"

module tb_ld4_regs;

  localparam int NumPairs = `L4_NUM_PAIRS;
  localparam int NumLags = `L4_NUM_LAGS;
  localparam int AccBits = `L4_ACC_WIDTH;
  localparam int BufDepth = `L4_BUF_DEPTH;
  localparam int CorrCount = `L4_CORR_INDEX_COUNT;
  localparam int ReadWaitMax = `L4_READ_WAIT_MAX;
  localparam int FetchLatency = 2;  // capbuf and corr readback: data 2 clocks after the request
  localparam int ReadyToDone = 2;  // ld4_interp: done 2 clocks after ready
  localparam int WatchdogCycles = 2_000_000;
  localparam int MaxFailLines = 40;

  // ---------------------------------------------------------------------------------------
  // APB side
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         reg_setup;
  wire  [11:0] reg_addr;
  wire         reg_write;
  wire  [31:0] reg_wdata;
  wire  [31:0] reg_wmask;
  wire  [31:0] reg_rdata;
  wire         reg_refuse;
  wire         reg_fetch;
  wire         reg_fetch_valid;
  wire  [31:0] reg_fetch_data;
  wire         reg_wr_en;
  wire         reg_rd_en;

  // Register file outputs
  wire cmd_arm, cmd_abort, cmd_soft_reset, cmd_sw_trig, cfg_auto_rearm;
  wire [3:0] cfg_ch_en;
  wire [7:0] cfg_level;
  wire [7:0] cfg_hyst;
  wire [3:0] cfg_shift;
  wire [15:0] cfg_holdoff;
  wire [10:0] cfg_pretrig;
  wire [10:0] cfg_window;
  wire buf_rd_req;
  wire [10:0] buf_rd_index;
  wire corr_rd_req;
  wire [8:0] corr_rd_index;
  wire irq;

  // meas_ctrl outputs
  wire mc_soft_reset, mc_arm, mc_abort, mc_trig_enable, mc_sw_trig_req;
  wire [1:0] mc_state;
  wire mc_armed, mc_result_valid, mc_meas_done;

  // Datapath stubs driven by the bench
  logic s_valid = 1'b0;
  logic [7:0] s_x0 = '0;
  logic [23:0] s_x1 = '0;
  logic [3:0] s_err = '0;
  logic s_trig = 1'b0;
  logic [3:0] s_first = '0;
  logic [15:0] base0 = '0;
  logic [47:0] base1 = '0;
  logic primed = 1'b0;  // corr's: the bench primes it; a soft reset drops it
  logic rec_done = 1'b0;
  logic rec_valid_reg = 1'b0;
  wire rec_valid = rec_valid_reg && !mc_abort && !mc_soft_reset;
  logic interp_ready = 1'b0;
  logic res_done = 1'b0;
  logic [26:0] res_lag = '0;
  logic [77:0] res_value = '0;
  logic [77:0] res_prev = '0;
  logic [77:0] res_next = '0;
  logic [2:0] res_oor = '0;
  logic [2:0] res_flat = '0;
  logic [50:0] res_delta = '0;
  logic [74:0] res_frac_lag = '0;
  logic [74:0] res_ns = '0;
  logic [1:0] buf_pipe = '0;
  logic [10:0] buf_index_pipe[2];
  logic buf_rd_valid = 1'b0;
  logic [7:0] buf_rd_x0 = '0;
  logic [23:0] buf_rd_x1 = '0;
  logic [1:0] corr_pipe = '0;
  logic [8:0] corr_index_pipe[2];
  logic corr_rd_valid = 1'b0;
  logic [77:0] corr_rd_data = '0;

  always #10 clk = ~clk;

  apb_reg_if u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_pprot    (pprot),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .reg_setup      (reg_setup),
      .reg_addr       (reg_addr),
      .reg_write      (reg_write),
      .reg_wdata      (reg_wdata),
      .reg_wmask      (reg_wmask),
      .reg_rdata      (reg_rdata),
      .reg_refuse     (reg_refuse),
      .reg_fetch      (reg_fetch),
      .reg_fetch_valid(reg_fetch_valid),
      .reg_fetch_data (reg_fetch_data),
      .reg_wr_en      (reg_wr_en),
      .reg_rd_en      (reg_rd_en)
  );

  ld4_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_setup      (reg_setup),
      .reg_addr       (reg_addr),
      .reg_write      (reg_write),
      .reg_wdata      (reg_wdata),
      .reg_wmask      (reg_wmask),
      .reg_wr_en      (reg_wr_en),
      .reg_rd_en      (reg_rd_en),
      .reg_rdata      (reg_rdata),
      .reg_refuse     (reg_refuse),
      .reg_fetch      (reg_fetch),
      .reg_fetch_valid(reg_fetch_valid),
      .reg_fetch_data (reg_fetch_data),
      .cmd_arm        (cmd_arm),
      .cmd_abort      (cmd_abort),
      .cmd_soft_reset (cmd_soft_reset),
      .cmd_sw_trig    (cmd_sw_trig),
      .cfg_auto_rearm (cfg_auto_rearm),
      .cfg_ch_en      (cfg_ch_en),
      .cfg_level      (cfg_level),
      .cfg_hyst       (cfg_hyst),
      .cfg_shift      (cfg_shift),
      .cfg_holdoff    (cfg_holdoff),
      .cfg_pretrig    (cfg_pretrig),
      .cfg_window     (cfg_window),
      .state          (mc_state),
      .armed          (mc_armed),
      .result_valid   (mc_result_valid),
      .soft_reset     (mc_soft_reset),
      .rec_valid      (rec_valid),
      .rec_done       (rec_done),
      .primed         (primed),
      .s_valid        (s_valid),
      .s_x0           (s_x0),
      .s_x1           (s_x1),
      .s_err          (s_err),
      .s_trig         (s_trig),
      .s_first        (s_first),
      .base0          (base0),
      .base1          (base1),
      .res_done       (res_done),
      .res_lag        (res_lag),
      .res_value      (res_value),
      .res_prev       (res_prev),
      .res_next       (res_next),
      .res_oor        (res_oor),
      .res_flat       (res_flat),
      .res_delta      (res_delta),
      .res_frac_lag   (res_frac_lag),
      .res_ns         (res_ns),
      .buf_rd_req     (buf_rd_req),
      .buf_rd_index   (buf_rd_index),
      .buf_rd_valid   (buf_rd_valid),
      .buf_rd_x0      (buf_rd_x0),
      .buf_rd_x1      (buf_rd_x1),
      .corr_rd_req    (corr_rd_req),
      .corr_rd_index  (corr_rd_index),
      .corr_rd_valid  (corr_rd_valid),
      .corr_rd_data   (corr_rd_data),
      .irq            (irq)
  );

  // The top feeds meas_ctrl's win_done with ld4_interp's ready.
  meas_ctrl u_meas_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_arm       (cmd_arm),
      .cmd_abort     (cmd_abort),
      .cmd_soft_reset(cmd_soft_reset),
      .cmd_sw_trig   (cmd_sw_trig),
      .cfg_auto_rearm(cfg_auto_rearm),
      .cfg_holdoff   (cfg_holdoff),
      .cfg_pretrig   (cfg_pretrig),
      .s_valid       (s_valid),
      .s_trig        (s_trig),
      .primed        (primed),
      .win_done      (interp_ready),
      .rec_done      (rec_done),
      .soft_reset    (mc_soft_reset),
      .arm           (mc_arm),
      .abort         (mc_abort),
      .trig_enable   (mc_trig_enable),
      .sw_trig_req   (mc_sw_trig_req),
      .state         (mc_state),
      .armed         (mc_armed),
      .result_valid  (mc_result_valid),
      .meas_done     (mc_meas_done)
  );

  // ---------------------------------------------------------------------------------------
  // Stubs: the record and the correlation values the readback ports return, capbuf's
  // rec_valid, ld4_interp's result hold and clear.
  logic [31:0] record_mem[BufDepth];
  logic [AccBits-1:0] corr_mem[NumPairs][NumLags];

  always @(posedge clk) begin
    buf_pipe <= {buf_pipe[0], buf_rd_req};
    buf_index_pipe[0] <= buf_rd_index;
    buf_index_pipe[1] <= buf_index_pipe[0];
    buf_rd_valid <= buf_pipe[0];
    {buf_rd_x1, buf_rd_x0} <= buf_pipe[0] ? record_mem[buf_index_pipe[0]] : 32'($urandom);
    corr_pipe <= {corr_pipe[0], corr_rd_req};
    corr_index_pipe[0] <= corr_rd_index;
    corr_index_pipe[1] <= corr_index_pipe[0];
    corr_rd_valid <= corr_pipe[0];
    for (int lane = 0; lane < NumPairs; lane++)
    corr_rd_data[AccBits*lane+:AccBits] <= corr_pipe[0] ?
        corr_mem[lane][corr_index_pipe[0]] : AccBits'($urandom);
    if (!rst_n || mc_soft_reset) primed <= 1'b0;
    if (!rst_n || mc_arm || mc_abort || mc_soft_reset) rec_valid_reg <= 1'b0;
    else if (rec_done) rec_valid_reg <= 1'b1;
    if (!rst_n || mc_soft_reset) begin
      res_lag <= '0;
      res_value <= '0;
      res_prev <= '0;
      res_next <= '0;
      res_oor <= '0;
      res_flat <= '0;
      res_delta <= '0;
      res_frac_lag <= '0;
      res_ns <= '0;
    end
  end

  // The latest tagged sample, for LIVE and LIVE_HI.
  logic [ 7:0] s_x0_last;
  logic [23:0] s_x1_last;
  always @(posedge clk)
    if (s_valid) begin
      s_x0_last <= s_x0;
      s_x1_last <= s_x1;
    end

  // ---------------------------------------------------------------------------------------
  // Bench bookkeeping
  int unsigned cycle = 0;
  int fail_count = 0;
  int transfer_count = 0;
  int refused_count = 0;
  int fetch_count = 0;
  int wait_min = 99;
  int wait_max = 0;
  int cmd_count[4];  // arm, abort, soft reset, sw trig pulses seen
  int unsigned tagged_count = 0;
  int unsigned trig_time = 0;
  int irq_high_clocks = 0;  // clocks with irq high, to catch a pulse between two reads
  int soft_reset_latency = 0;  // clocks from the start of a SOFT_RESET write to meas_ctrl's pulse

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      cmd_count[0] += cmd_arm;
      cmd_count[1] += cmd_abort;
      cmd_count[2] += cmd_soft_reset;
      cmd_count[3] += cmd_sw_trig;
      if (irq === 1'b1) irq_high_clocks++;
      if (s_valid) begin
        if (s_trig) trig_time = tagged_count;
        tagged_count++;
      end
    end
  end

  task automatic fail(input string msg);
    fail_count++;
    if (fail_count <= MaxFailLines) $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  // Tasks start and end 1 ns after a rising edge.
  task automatic tick(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // One APB transfer; back-to-back when called again at once (the next setup phase follows
  // the completion edge). Wait states are counted in the access phase.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'($urandom);
    pprot   = 3'($urandom);
    tick(1);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > 20) begin
        fail($sformatf("no PREADY after 20 clocks at 0x%03h", addr));
        break;
      end
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    if (write && prdata !== 32'd0) fail($sformatf("PRDATA %h on a write to 0x%03h", prdata, addr));
    if (err && prdata !== 32'd0) fail($sformatf("PRDATA %h with PSLVERR at 0x%03h", prdata, addr));
    tick(1);
    psel    = 1'b0;
    penable = 1'b0;
    pwdata  = 32'($urandom);
    paddr   = 12'($urandom);
    transfer_count++;
    refused_count += err;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, strb, rdata, err, waits);
    if (err !== expect_err)
      fail($sformatf(
           "write 0x%08h (strobes %b) to 0x%03h: PSLVERR %b, expected %b",
           data,
           strb,
           addr,
           err,
           expect_err
           ));
    if (waits != 0) fail($sformatf("write to 0x%03h with %0d wait states", addr, waits));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data, output bit err);
    int waits;
    apb(1'b0, addr, 32'($urandom), 4'h0, data, err, waits);
    if (waits != 0) fail($sformatf("read of 0x%03h with %0d wait states", addr, waits));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    bit err;
    read_reg(addr, data, err);
    if (err) fail($sformatf("%s: read of 0x%03h refused", what, addr));
    else if ((data & mask) !== (want & mask))
      fail($sformatf(
           "%s: 0x%03h reads 0x%08h, expected 0x%08h (mask %08h)", what, addr, data, want, mask));
  endtask

  task automatic expect_refused_read(input logic [11:0] addr, input string what);
    logic [31:0] data;
    bit err;
    int waits;
    apb(1'b0, addr, 32'($urandom), 4'h0, data, err, waits);
    if (!err) fail($sformatf("%s: read of 0x%03h not refused (0x%08h)", what, addr, data));
    if (waits != 0) fail($sformatf("%s: refused read with %0d wait states", what, waits));
  endtask

  // A fetched read (BUF_DATA, CORR_DATA): 1 to ReadWaitMax wait states.
  task automatic fetch_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    int waits;
    apb(1'b0, addr, 32'($urandom), 4'h0, data, err, waits);
    if (err) fail($sformatf("fetch from 0x%03h refused", addr));
    if (waits < 1 || waits > ReadWaitMax)
      fail($sformatf("fetch from 0x%03h with %0d wait states (1..%0d)", addr, waits, ReadWaitMax));
    if (waits < wait_min) wait_min = waits;
    if (waits > wait_max) wait_max = waits;
    fetch_count++;
  endtask

  function automatic logic [31:0] sext(input int value, input int bits);
    logic [31:0] word;
    word = 32'(value);
    for (int b = bits; b < 32; b++) word[b] = word[bits-1];
    return word;
  endfunction

  // ---------------------------------------------------------------------------------------
  // The map and its shadow of the writable registers
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_CTRL,
    ACC_W1C,
    ACC_FETCH
  } access_e;

  logic [31:0] shadow[int];

  // The writable registers' reset values (hard reset).
  function automatic void reset_shadow();
    shadow[`L4_REG_CTRL] = `L4_CTRL_RESET;
    shadow[`L4_REG_IRQ_ENABLE] = 32'd0;
    shadow[`L4_REG_THRESH] = `L4_THRESH_RESET;
    shadow[`L4_REG_HOLDOFF] = `L4_HOLDOFF_RESET;
    shadow[`L4_REG_PRETRIG] = `L4_PRETRIG_RESET;
    shadow[`L4_REG_WINDOW] = `L4_WINDOW_RESET;
    shadow[`L4_REG_BUF_INDEX] = 32'd0;
    shadow[`L4_REG_CORR_INDEX] = 32'd0;
  endfunction

  function automatic bit is_mapped(input int addr);
    if (addr % 4 != 0) return 1'b0;
    if (addr <= `L4_REG_CONFIG) return 1'b1;
    return addr >= `L4_REG_P1_LAG && addr <= `L4_REG_P3_FLAGS;
  endfunction

  function automatic access_e access_of(input int addr);
    case (addr)
      `L4_REG_CTRL: return ACC_CTRL;
      `L4_REG_STATUS, `L4_REG_IRQ_STATUS: return ACC_W1C;
      `L4_REG_IRQ_ENABLE, `L4_REG_THRESH, `L4_REG_HOLDOFF, `L4_REG_PRETRIG, `L4_REG_WINDOW,
          `L4_REG_BUF_INDEX, `L4_REG_CORR_INDEX:
      return ACC_RW;
      `L4_REG_BUF_DATA, `L4_REG_CORR_DATA: return ACC_FETCH;
      default: return ACC_RO;
    endcase
  endfunction

  // Bits a RW register keeps of a write.
  function automatic logic [31:0] rw_mask(input int addr);
    case (addr)
      `L4_REG_IRQ_ENABLE: return 32'h0000_000F;
      `L4_REG_THRESH: return 32'h000F_FFFF;
      `L4_REG_HOLDOFF: return 32'h0000_FFFF;
      `L4_REG_PRETRIG, `L4_REG_WINDOW, `L4_REG_BUF_INDEX: return 32'h0000_07FF;
      `L4_REG_CORR_INDEX: return 32'h0000_03FF;
      default: return 32'h0000_0000;
    endcase
  endfunction

  // The value check of the register page on a merged value: 1 when refused.
  function automatic bit value_refused(input int addr, input logic [31:0] value);
    case (addr)
      `L4_REG_WINDOW: return value == 0 || value > 1024;
      `L4_REG_PRETRIG: return value >= 2048;
      `L4_REG_BUF_INDEX: return value >= BufDepth;
      `L4_REG_CORR_INDEX: return value >= CorrCount;
      `L4_REG_THRESH: return value[7:0] == 0 || value[15:8] >= value[7:0];
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  // A write to a RW register through the strobes, checked against the rules while idle.
  task automatic rw_write(input int addr, input logic [31:0] data, input logic [3:0] strb,
                          input bit locked = 1'b0);
    logic [31:0] merged;
    bit refused;
    merged = (shadow[addr] & ~strobe_mask(strb)) | (data & strobe_mask(strb));
    refused = value_refused(addr, merged) ||
        (locked && addr >= `L4_REG_THRESH && addr <= `L4_REG_WINDOW);
    write_reg(12'(addr), data, refused, strb);
    if (!refused) shadow[addr] = merged & rw_mask(addr);
    expect_reg(12'(addr), shadow[addr], $sformatf(
               "RW 0x%03h after a write of %08h/%b", addr, data, strb));
  endtask

  task automatic check_config_outputs(input string what);
    if (cfg_level !== shadow[`L4_REG_THRESH][7:0] || cfg_hyst !== shadow[`L4_REG_THRESH][15:8] ||
        cfg_shift !== shadow[`L4_REG_THRESH][19:16] ||
        cfg_holdoff !== shadow[`L4_REG_HOLDOFF][15:0] ||
        cfg_pretrig !== shadow[`L4_REG_PRETRIG][10:0] ||
        cfg_window !== shadow[`L4_REG_WINDOW][10:0])
      fail($sformatf("%s: configuration outputs differ from the registers", what));
  endtask

  // ---------------------------------------------------------------------------------------
  // Datapath stimulus
  task automatic tagged_sample(input logic [3:0] err, input bit trig, input logic [3:0] first);
    s_valid = 1'b1;
    s_x0    = 8'($urandom);
    s_x1    = 24'($urandom);
    s_err   = err;
    s_trig  = trig;
    s_first = first;
    tick(1);
    s_valid = 1'b0;
    s_trig  = 1'b0;
    s_err   = 4'($urandom);
    s_first = 4'($urandom);
    s_x0    = 8'($urandom);
    s_x1    = 24'($urandom);
  endtask

  task automatic pulse_rec_done();
    rec_done = 1'b1;
    tick(1);
    rec_done = 1'b0;
  endtask

  typedef struct {
    int lag;
    int value;
    int prev;
    int next;
    int oor;
    int flat;
    int delta;
    int frac;
    int ns;
  } pair_result_t;
  pair_result_t published[NumPairs];

  function automatic pair_result_t random_result();
    pair_result_t result;
    result.oor = $urandom_range(0, 3) == 0;
    result.flat = !result.oor && $urandom_range(0, 3) == 0;
    result.lag = result.oor ? ($urandom_range(0, 1) ? 146 : -146) : $urandom_range(0, 290) - 145;
    result.value = int'($signed(AccBits'($urandom)));
    result.prev = int'($signed(AccBits'($urandom)));
    result.next = int'($signed(AccBits'($urandom)));
    result.delta = (result.oor || result.flat) ? 0 : $urandom_range(0, 65536) - 32768;
    result.frac = result.lag * 65536 + result.delta;
    result.ns = int'($signed(25'($urandom)));
    return result;
  endfunction

  // ld4_interp's side: ready to meas_ctrl, then done with new results 2 clocks later.
  task automatic publish(input pair_result_t results[NumPairs], input bit with_ready = 1'b1);
    if (with_ready) begin
      interp_ready = 1'b1;
      tick(1);
      interp_ready = 1'b0;
      tick(ReadyToDone - 1);
    end
    res_done = 1'b1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      res_lag[9*pair+:9] = 9'(results[pair].lag);
      res_value[AccBits*pair+:AccBits] = AccBits'(results[pair].value);
      res_prev[AccBits*pair+:AccBits] = AccBits'(results[pair].prev);
      res_next[AccBits*pair+:AccBits] = AccBits'(results[pair].next);
      res_oor[pair] = results[pair].oor[0];
      res_flat[pair] = results[pair].flat[0];
      res_delta[17*pair+:17] = 17'(results[pair].delta);
      res_frac_lag[25*pair+:25] = 25'(results[pair].frac);
      res_ns[25*pair+:25] = 25'(results[pair].ns);
    end
    published = results;
    tick(1);
    res_done = 1'b0;
  endtask

  task automatic check_pair_blocks(input string what, input bit zero = 1'b0);
    for (int pair = 0; pair < NumPairs; pair++) begin
      int base;
      pair_result_t want;
      base = `L4_PAIR_BASE + `L4_PAIR_STRIDE * pair;
      want = zero ? '{default: 0} : published[pair];
      expect_reg(12'(base + `L4_PAIR_LAG), sext(want.lag, 9), what);
      expect_reg(12'(base + `L4_PAIR_VALUE), sext(want.value, 26), what);
      expect_reg(12'(base + `L4_PAIR_PREV), sext(want.prev, 26), what);
      expect_reg(12'(base + `L4_PAIR_NEXT), sext(want.next, 26), what);
      expect_reg(12'(base + `L4_PAIR_FRAC), sext(want.frac, 25), what);
      expect_reg(12'(base + `L4_PAIR_NS), sext(want.ns, 25), what);
      expect_reg(12'(base + `L4_PAIR_DELTA), sext(want.delta, 17), what);
      expect_reg(12'(base + `L4_PAIR_FLAGS), 32'({want.flat[0], want.oor[0]}), what);
    end
    expect_reg(`L4_REG_RESULT_LAG, zero ? 32'd0 : sext(published[0].lag, 9), what);
    expect_reg(`L4_REG_PEAK_VALUE, zero ? 32'd0 : sext(published[0].value, 26), what);
    expect_reg(`L4_REG_PEAK_PREV, zero ? 32'd0 : sext(published[0].prev, 26), what);
    expect_reg(`L4_REG_PEAK_NEXT, zero ? 32'd0 : sext(published[0].next, 26), what);
  endtask

  task automatic read_status(output logic [31:0] status);
    bit err;
    read_reg(`L4_REG_STATUS, status, err);
    if (err) fail("STATUS read refused");
  endtask

  // ARM with a STATUS read back to back (STATE ARMED, the measurement's flags 0, FIRST_CH
  // kept), then run to WAIT_TRIG (HOLDOFF and PRETRIG 0, history primed).
  logic [3:0] first_kept = 4'b0000;
  task automatic arm_to_wait_trig();
    logic [31:0] status;
    primed = 1'b1;
    write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h1);
    read_status(status);
    if (status[1:0] != `L4_STATE_ARMED || !status[2] || status[3] || status[6] || status[7] ||
        status[8] || status[15:12] != first_kept || status[5:4] != first_kept[1:0])
      fail($sformatf("STATUS 0x%08h back to back with ARM (FIRST_CH kept %b)", status, first_kept));
    for (int i = 0; i < 20 && mc_state != `L4_STATE_WAIT_TRIG; i++) tick(1);
    if (mc_state != `L4_STATE_WAIT_TRIG) fail("measurement did not reach WAIT_TRIG");
  endtask

  // SOFT_RESET with a STATUS read back to back: every state field 0, sticky bits kept.
  task automatic soft_reset_checked();
    logic [31:0] status_before;
    logic [31:0] status;
    read_status(status_before);
    write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h4);
    read_status(status);
    if (status[15:0] != 16'd0 || status[20:16] != status_before[20:16])
      fail($sformatf(
           "STATUS 0x%08h back to back with SOFT_RESET (before 0x%08h)", status, status_before));
    first_kept = 4'b0000;
    foreach (published[pair]) published[pair] = '{default: 0};
    tick(4);
    expect_reg(`L4_REG_TRIG_TIME, 32'd0, "TRIG_TIME after soft reset");
    expect_reg(`L4_REG_SAMPLE_COUNT, tagged_count, "SAMPLE_COUNT kept by soft reset");
    expect_reg(`L4_REG_LIVE, {16'd0, s_x1_last[7:0], s_x0_last}, "LIVE samples kept by soft reset",
               32'h0000_FFFF);
    expect_reg(`L4_REG_LIVE_HI, {16'd0, s_x1_last[23:8]}, "LIVE_HI samples kept by soft reset",
               32'h0000_FFFF);
    foreach (shadow[addr]) expect_reg(12'(addr), shadow[addr], "configuration kept by soft reset");
  endtask

  // A whole measurement: trigger with a first-channel mask, record, ready and done.
  task automatic measurement(input logic [3:0] first, input pair_result_t results[NumPairs]);
    arm_to_wait_trig();
    tagged_sample(4'b0000, 1'b1, first);
    first_kept = first;
    tick(3);
    pulse_rec_done();
    tick(2);
    publish(results);
    tick(3);
    if (mc_state != `L4_STATE_IDLE) fail("measurement did not end");
  endtask

  function automatic void new_results(output pair_result_t results[NumPairs]);
    foreach (results[pair]) results[pair] = random_result();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Cases
  task automatic case_reset_values();
    expect_reg(`L4_REG_ID, `L4_ID_VALUE, "reset");
    expect_reg(`L4_REG_CTRL, `L4_CTRL_RESET, "reset");
    expect_reg(`L4_REG_STATUS, 32'd0, "reset");
    expect_reg(`L4_REG_IRQ_ENABLE, 32'd0, "reset");
    expect_reg(`L4_REG_IRQ_STATUS, 32'd0, "reset");
    expect_reg(`L4_REG_THRESH, `L4_THRESH_RESET, "reset");
    expect_reg(`L4_REG_HOLDOFF, `L4_HOLDOFF_RESET, "reset");
    expect_reg(`L4_REG_PRETRIG, `L4_PRETRIG_RESET, "reset");
    expect_reg(`L4_REG_WINDOW, `L4_WINDOW_RESET, "reset");
    expect_reg(`L4_REG_TRIG_TIME, 32'd0, "reset");
    expect_reg(`L4_REG_SAMPLE_COUNT, 32'd0, "reset");
    expect_reg(`L4_REG_LIVE, 32'd0, "reset");
    expect_reg(`L4_REG_BUF_INDEX, 32'd0, "reset");
    expect_reg(`L4_REG_CORR_INDEX, 32'd0, "reset");
    expect_reg(`L4_REG_LIVE_HI, 32'd0, "reset");
    expect_reg(`L4_REG_CONFIG, `L4_CONFIG_RESET, "reset");
    check_pair_blocks("reset", 1'b1);
    expect_refused_read(`L4_REG_BUF_DATA, "no record after reset");
    expect_refused_read(`L4_REG_CORR_DATA, "no result after reset");
    if (irq !== 1'b0) fail("irq after reset");
    // The literal values of the register page, against the header's constants.
    if (`L4_ID_VALUE != 32'h4C34_0100 || `L4_CTRL_RESET != 32'h0000_0F00 ||
        `L4_THRESH_RESET != 32'h0004_0820 || `L4_CONFIG_RESET != 32'h0410_58C0)
      fail("a reset constant of the header differs from the register page");
  endtask

  task automatic case_unmapped_and_ro();
    logic [31:0] data;
    bit err;
    int waits;
    int addr;
    // Every word offset and every unaligned address of a sample of registers.
    for (addr = 0; addr < 4096; addr += 4) begin
      if (is_mapped(addr)) continue;
      apb(1'b0, 12'(addr), 32'd0, 4'h0, data, err, waits);
      if (!err) fail($sformatf("read of unmapped 0x%03h not refused", addr));
      apb(1'b1, 12'(addr), 32'($urandom), 4'hF, data, err, waits);
      if (!err) fail($sformatf("write to unmapped 0x%03h not refused", addr));
    end
    for (addr = 0; addr <= `L4_REG_P3_FLAGS; addr += 4) begin
      if (!is_mapped(addr)) continue;
      for (int offset = 1; offset < 4; offset++) begin
        apb(1'b0, 12'(addr + offset), 32'd0, 4'h0, data, err, waits);
        if (!err) fail($sformatf("unaligned read of 0x%03h not refused", addr + offset));
        apb(1'b1, 12'(addr + offset), 32'hFFFF_FFFF, 4'hF, data, err, waits);
        if (!err) fail($sformatf("unaligned write to 0x%03h not refused", addr + offset));
      end
      // Writes to read-only registers: refused, no effect.
      if (access_of(addr) == ACC_RO || access_of(addr) == ACC_FETCH)
        write_reg(12'(addr), 32'($urandom), 1'b1, 4'($urandom_range(1, 15)));
    end
    // Nothing changed.
    foreach (shadow[reg_addr_i])
      if (access_of(reg_addr_i) == ACC_RW)
        expect_reg(12'(reg_addr_i), shadow[reg_addr_i], "after refused writes");
    expect_reg(`L4_REG_ID, `L4_ID_VALUE, "after refused writes");
    expect_reg(`L4_REG_CONFIG, `L4_CONFIG_RESET, "after refused writes");
    expect_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL], "after refused writes");
    check_pair_blocks("after refused writes", 1'b1);
    if (cmd_count[0] + cmd_count[1] + cmd_count[2] + cmd_count[3] != 0)
      fail("a command pulse from a refused write");
  endtask

  task automatic case_rw_strobes();
    int rw_regs[7] = '{
        `L4_REG_IRQ_ENABLE,
        `L4_REG_THRESH,
        `L4_REG_HOLDOFF,
        `L4_REG_PRETRIG,
        `L4_REG_WINDOW,
        `L4_REG_BUF_INDEX,
        `L4_REG_CORR_INDEX
    };
    // Edges of every value check, then random values and strobes.
    rw_write(`L4_REG_WINDOW, 32'd0, 4'hF);
    rw_write(`L4_REG_WINDOW, 32'd1025, 4'hF);
    rw_write(`L4_REG_WINDOW, 32'd1, 4'hF);
    rw_write(`L4_REG_WINDOW, 32'd1024, 4'hF);
    rw_write(`L4_REG_WINDOW, 32'h0001_0001, 4'hF);
    rw_write(`L4_REG_WINDOW, 32'h0001_0003, 4'h1);
    rw_write(`L4_REG_PRETRIG, 32'd2048, 4'hF);
    rw_write(`L4_REG_PRETRIG, 32'd2047, 4'hF);
    rw_write(`L4_REG_PRETRIG, 32'h8000_0000, 4'h8);
    rw_write(`L4_REG_PRETRIG, 32'd0, 4'hF);
    rw_write(`L4_REG_BUF_INDEX, 32'd2048, 4'hF);
    rw_write(`L4_REG_BUF_INDEX, 32'd2047, 4'hF);
    rw_write(`L4_REG_CORR_INDEX, 32'd879, 4'hF);
    rw_write(`L4_REG_CORR_INDEX, 32'd878, 4'hF);
    rw_write(`L4_REG_CORR_INDEX, 32'h0000_0300, 4'h2);
    rw_write(`L4_REG_CORR_INDEX, 32'd293, 4'hF);
    rw_write(`L4_REG_THRESH, 32'h0000_0000, 4'hF);
    rw_write(`L4_REG_THRESH, 32'h0000_1010, 4'hF);
    rw_write(`L4_REG_THRESH, 32'h0000_0F10, 4'hF);
    rw_write(`L4_REG_THRESH, 32'hFFF7_0001, 4'hF);
    rw_write(`L4_REG_THRESH, 32'h0000_2000, 4'h2);
    rw_write(`L4_REG_THRESH, 32'h0000_0040, 4'h1);
    rw_write(`L4_REG_THRESH, 32'h0000_2000, 4'h2);
    rw_write(`L4_REG_HOLDOFF, 32'hFFFF_FFFF, 4'h5);
    rw_write(`L4_REG_IRQ_ENABLE, 32'hFFFF_FFF5, 4'hE);
    rw_write(`L4_REG_IRQ_ENABLE, 32'hFFFF_FFF5, 4'h1);
    for (int i = 0; i < 300; i++) begin
      int addr;
      logic [31:0] data;
      addr = rw_regs[$urandom_range(0, 6)];
      case ($urandom_range(
          0, 3
      ))
        0: data = $urandom;
        1: data = $urandom_range(0, 2100);
        2:
        data = {$urandom_range(0, 15), 4'h0, 8'($urandom_range(0, 40)), 8'($urandom_range(0, 40))};
        default: data = 32'($urandom) & rw_mask(addr);
      endcase
      rw_write(addr, data, 4'($urandom));
    end
    check_config_outputs("after RW writes");
    // Leave usable settings: HOLDOFF and PRETRIG 0, a legal THRESH and WINDOW.
    rw_write(`L4_REG_HOLDOFF, 32'd0, 4'hF);
    rw_write(`L4_REG_PRETRIG, 32'd0, 4'hF);
    rw_write(`L4_REG_THRESH, `L4_THRESH_RESET, 4'hF);
    rw_write(`L4_REG_WINDOW, 32'd16, 4'hF);
    rw_write(`L4_REG_IRQ_ENABLE, 32'd0, 4'hF);
    check_config_outputs("after RW writes");
  endtask

  // CTRL: the RW fields with strobes, the commands only with lane 0, one command per write
  // in the order SOFT_RESET, ABORT, ARM, SW_TRIG.
  task automatic case_ctrl();
    int cmd_before[4];
    int want;
    write_reg(`L4_REG_CTRL, 32'h0000_0A10, 1'b0, 4'h2);
    shadow[`L4_REG_CTRL] = 32'h0000_0A00;
    expect_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL], "CTRL CH_EN through lane 1");
    if (cfg_ch_en !== 4'hA || cfg_auto_rearm !== 1'b0) fail("CTRL outputs after CH_EN write");
    write_reg(`L4_REG_CTRL, 32'h0000_0510, 1'b0, 4'h1);
    shadow[`L4_REG_CTRL] = 32'h0000_0A10;
    expect_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL], "CTRL AUTO_REARM through lane 0");
    if (cfg_auto_rearm !== 1'b1) fail("cfg_auto_rearm after write");
    write_reg(`L4_REG_CTRL, 32'h0000_0F00, 1'b0, 4'h3);
    shadow[`L4_REG_CTRL] = 32'h0000_0F00;
    expect_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL], "CTRL both lanes");
    // Command bits without lane 0: nothing acts.
    cmd_before = cmd_count;
    write_reg(`L4_REG_CTRL, 32'h0000_0F0F, 1'b0, 4'hE);
    tick(2);
    if (cmd_count != cmd_before) fail("a command acted without its lane strobe");
    for (int bits = 1; bits < 16; bits++) begin
      cmd_before = cmd_count;
      write_reg(`L4_REG_CTRL, 32'h0000_0F00 | bits, 1'b0, 4'h1);
      tick(4);
      want = bits[2] ? 2 : bits[1] ? 1 : bits[0] ? 0 : 3;
      for (int cmd = 0; cmd < 4; cmd++)
      if (cmd_count[cmd] - cmd_before[cmd] != (cmd == want))
        fail($sformatf(
             "CTRL command bits %b: command %0d pulsed %0d times",
             bits,
             cmd,
             cmd_count[cmd] - cmd_before[cmd]
             ));
      expect_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL], "CTRL commands read 0");
      // Back to idle for the next one.
      write_reg(`L4_REG_CTRL, 32'h0000_0F04, 1'b0, 4'h1);
      tick(4);
    end
  endtask

  task automatic case_locks_and_status();
    logic [31:0] status;
    pair_result_t results[NumPairs];
    primed = 1'b1;
    tick(2);
    read_status(status);
    if (status[`L4_STATUS_PRIMED] !== 1'b1 || status[1:0] != `L4_STATE_IDLE || status[2])
      fail($sformatf("STATUS 0x%08h idle and primed", status));
    // ARM, then a locked write back to back: refused; STATUS back to back shows ARMED.
    write_reg(`L4_REG_CTRL, 32'h0000_0F01);
    write_reg(`L4_REG_THRESH, 32'h0000_0830, 1'b1);
    read_status(status);
    if (status[2] !== 1'b1 || status[3] !== 1'b0)
      fail($sformatf("STATUS 0x%08h after ARM: ARMED or TRIGGERED wrong", status));
    foreach (shadow[addr])
      if (addr >= `L4_REG_THRESH && addr <= `L4_REG_WINDOW) begin
        write_reg(12'(addr), shadow[addr], 1'b1);
        write_reg(12'(addr), shadow[addr], 1'b1, 4'h1);
        expect_reg(12'(addr), shadow[addr], "locked register while armed");
      end
    expect_refused_read(`L4_REG_BUF_DATA, "BUF_DATA while armed");
    expect_refused_read(`L4_REG_CORR_DATA, "CORR_DATA while armed");
    // Still writable while armed: IRQ_ENABLE, the indices, CTRL, STATUS and IRQ_STATUS.
    rw_write(`L4_REG_BUF_INDEX, 32'd5, 4'hF, 1'b1);
    rw_write(`L4_REG_CORR_INDEX, 32'd7, 4'hF, 1'b1);
    // Trigger on a 4-bit mask: FIRST_CH in bits 15:12 and its low half in 5:4.
    for (int i = 0; i < 20 && mc_state != `L4_STATE_WAIT_TRIG; i++) tick(1);
    tagged_sample(4'b0000, 1'b1, 4'b1101);
    first_kept = 4'b1101;
    tick(2);
    read_status(status);
    if (status[1:0] != `L4_STATE_ACQUIRE || !status[3] || status[15:12] != 4'b1101 ||
        status[5:4] != 2'b01 || status[6])
      fail($sformatf("STATUS 0x%08h in ACQUIRE after a trigger on mask 1101", status));
    expect_reg(`L4_REG_TRIG_TIME, trig_time, "TRIG_TIME");
    pulse_rec_done();
    tick(2);
    read_status(status);
    if (status[8]) fail($sformatf("STATUS 0x%08h: RECORD_READY while armed", status));
    new_results(results);
    results[1].oor   = 1;
    results[1].flat  = 0;
    results[1].lag   = 146;
    results[1].delta = 0;
    results[1].frac  = 146 * 65536;
    publish(results);
    tick(2);
    read_status(status);
    if (status[1:0] != `L4_STATE_IDLE || status[2] || !status[6] || !status[7] || !status[8])
      fail($sformatf("STATUS 0x%08h after the measurement (OOR on pair 2)", status));
    check_pair_blocks("after a measurement");
    // Writable again.
    rw_write(`L4_REG_THRESH, 32'h0003_0A20, 4'hF);
  endtask

  // CORR_DATA over the three pairs: 879 reads in a row and past the wrap; BUF_DATA past 2047.
  task automatic case_readback();
    logic [31:0] data;
    int index;
    foreach (corr_mem[lane, kk]) corr_mem[lane][kk] = AccBits'($urandom);
    corr_mem[0][0]   = 26'h200_0000;
    corr_mem[2][292] = 26'h1FF_FFFF;
    foreach (record_mem[i]) record_mem[i] = $urandom;
    rw_write(`L4_REG_CORR_INDEX, 32'd0, 4'hF);
    for (int i = 0; i < CorrCount + 5; i++) begin
      index = i % CorrCount;
      fetch_read(`L4_REG_CORR_DATA, data);
      if (data !== sext(int'($signed(corr_mem[index/NumLags][index%NumLags])), AccBits))
        fail($sformatf(
             "CORR_DATA at index %0d (pair %0d kk %0d): 0x%08h, expected 0x%08h",
             index,
             index / NumLags + 1,
             index % NumLags,
             data,
             sext(
                 int'($signed(corr_mem[index/NumLags][index%NumLags])), AccBits
             )
             ));
    end
    expect_reg(`L4_REG_CORR_INDEX, 32'd5, "CORR_INDEX after 884 reads");
    shadow[`L4_REG_CORR_INDEX] = 32'd5;
    for (int i = 0; i < 12; i++) begin
      index = $urandom_range(0, CorrCount - 1);
      rw_write(`L4_REG_CORR_INDEX, index, 4'hF);
      fetch_read(`L4_REG_CORR_DATA, data);
      if (data !== sext(int'($signed(corr_mem[index/NumLags][index%NumLags])), AccBits))
        fail($sformatf("CORR_DATA at index %0d: 0x%08h", index, data));
      shadow[`L4_REG_CORR_INDEX] = (index + 1) % CorrCount;
    end
    rw_write(`L4_REG_BUF_INDEX, 32'd2040, 4'hF);
    for (int i = 0; i < 16; i++) begin
      index = (2040 + i) % BufDepth;
      fetch_read(`L4_REG_BUF_DATA, data);
      if (data !== record_mem[index])
        fail($sformatf(
             "BUF_DATA at index %0d: 0x%08h, expected 0x%08h", index, data, record_mem[index]));
    end
    expect_reg(`L4_REG_BUF_INDEX, 32'd8, "BUF_INDEX after the wrap");
    shadow[`L4_REG_BUF_INDEX] = 32'd8;
    // A refused read leaves the index: after SOFT_RESET, no record and no result (the reads
    // back to back with the command).
    write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h4);
    expect_refused_read(`L4_REG_BUF_DATA, "BUF_DATA after SOFT_RESET");
    expect_refused_read(`L4_REG_CORR_DATA, "CORR_DATA after SOFT_RESET");
    first_kept = 4'b0000;
    foreach (published[pair]) published[pair] = '{default: 0};
    expect_reg(`L4_REG_BUF_INDEX, 32'd8, "BUF_INDEX after a refused read");
    expect_reg(`L4_REG_CORR_INDEX, shadow[`L4_REG_CORR_INDEX], "CORR_INDEX kept by soft reset");
    tick(4);
    check_pair_blocks("after soft reset", 1'b1);
  endtask

  // LIVE, LIVE_HI, SAMPLE_COUNT, ADCc_ERR and their W1C.
  task automatic case_live_and_errors();
    logic [31:0] status;
    int unsigned count_before;
    count_before = tagged_count;
    base0 = 16'($urandom);
    base1 = 48'({$urandom, $urandom});
    tagged_sample(4'b0000, 1'b0, 4'b0000);
    tick(1);
    expect_reg(`L4_REG_LIVE, {base1[15:8], base0[15:8], s_x1_last[7:0], s_x0_last}, "LIVE");
    expect_reg(`L4_REG_LIVE_HI, {base1[47:40], base1[31:24], s_x1_last[23:8]}, "LIVE_HI");
    expect_reg(`L4_REG_SAMPLE_COUNT, tagged_count, "SAMPLE_COUNT");
    for (int ch = 0; ch < 4; ch++) begin
      int bit_pos;
      bit_pos = (ch < 2) ? `L4_STATUS_ADC0_ERR + ch : `L4_STATUS_ADC2_ERR + ch - 2;
      tagged_sample(4'(1 << ch), 1'b0, 4'b0000);
      tick(1);
      read_status(status);
      if (status[bit_pos] !== 1'b1 || $countones(status[20:16]) != 1)
        fail($sformatf("STATUS 0x%08h after a bad frame on channel %0d", status, ch));
      write_reg(`L4_REG_STATUS, ~(32'd1 << bit_pos));
      read_status(status);
      if (status[bit_pos] !== 1'b1) fail("ADC error bit cleared by a write of 0");
      write_reg(`L4_REG_STATUS, 32'd1 << bit_pos, 1'b0, 4'($urandom) | 4'b0100);
      read_status(status);
      if (status[20:16] != 0) fail($sformatf("STATUS 0x%08h after W1C of channel %0d", status, ch));
    end
    // A strobe without lane 2 clears nothing.
    tagged_sample(4'b1111, 1'b0, 4'b0000);
    tick(1);
    write_reg(`L4_REG_STATUS, 32'hFFFF_FFFF, 1'b0, 4'b1011);
    read_status(status);
    if (status[20:16] != 5'b11011) fail($sformatf("STATUS 0x%08h: W1C without lane 2", status));
    write_reg(`L4_REG_STATUS, 32'h001B_0000);
    read_status(status);
    if (status[20:16] != 0) fail($sformatf("STATUS 0x%08h after clearing every error", status));
    if (tagged_count - count_before != 6) fail("bench: tagged sample count");
  endtask

  // Interrupt causes, W1C with a cause on the same clock, irq registered from status & enable.
  task automatic case_interrupts();
    logic [31:0] data;
    bit err;
    int waits;
    pair_result_t results[NumPairs];
    write_reg(`L4_REG_IRQ_STATUS, 32'hF);
    shadow[`L4_REG_IRQ_ENABLE] = 32'h0;
    rw_write(`L4_REG_IRQ_ENABLE, 32'h0, 4'hF);
    new_results(results);
    measurement(4'b0010, results);
    expect_reg(`L4_REG_IRQ_STATUS, 32'h7, "IRQ_STATUS after a measurement");
    if (irq !== 1'b0) fail("irq with nothing enabled");
    tagged_sample(4'b0100, 1'b0, 4'b0000);
    tick(1);
    expect_reg(`L4_REG_IRQ_STATUS, 32'hF, "IRQ_STATUS after a bad frame");
    for (int cause = 0; cause < 4; cause++) begin
      rw_write(`L4_REG_IRQ_ENABLE, 32'(1 << cause), 4'hF);
      tick(1);
      if (irq !== 1'b1) fail($sformatf("irq low with cause %0d pending and enabled", cause));
    end
    // W1C honours the strobes: without lane 0 nothing clears.
    write_reg(`L4_REG_IRQ_STATUS, 32'hF, 1'b0, 4'hE);
    expect_reg(`L4_REG_IRQ_STATUS, 32'hF, "IRQ_STATUS after a W1C without lane 0");
    for (int cause = 0; cause < 4; cause++) begin
      rw_write(`L4_REG_IRQ_ENABLE, 32'hF, 4'hF);
      write_reg(`L4_REG_IRQ_STATUS, 32'(1 << cause));
      expect_reg(`L4_REG_IRQ_STATUS, 32'hF & ~((32'd2 << cause) - 1), "IRQ_STATUS W1C in turn");
    end
    tick(1);
    if (irq !== 1'b0) fail("irq high with IRQ_STATUS clear");
    // RECORD cause on the clock the W1C write completes: the cause wins.
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = `L4_REG_IRQ_STATUS;
    pwdata = 32'hF;
    pstrb = 4'hF;
    tick(1);
    penable  = 1'b1;
    rec_done = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1) fail("IRQ_STATUS write not ready");
    tick(1);
    rec_done = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    expect_reg(`L4_REG_IRQ_STATUS, 32'h1 << `L4_IRQ_RECORD, "RECORD cause on the W1C clock");
    tick(1);
    if (irq !== 1'b1) fail("irq low with RECORD pending");
    write_reg(`L4_REG_IRQ_STATUS, 32'hF);
    apb(1'b0, `L4_REG_ID, 0, 0, data, err, waits);
    if (irq !== 1'b0) fail("irq after clearing");
  endtask

  // AUTO_REARM: the measurement ends straight into ARMED with RESULT_VALID kept; readback is
  // refused while armed although a result and a record exist; ABORT clears RESULT_VALID.
  task automatic case_auto_rearm();
    logic [31:0] status;
    pair_result_t results[NumPairs];
    write_reg(`L4_REG_CTRL, 32'h0000_0F10);
    shadow[`L4_REG_CTRL] = 32'h0000_0F10;
    new_results(results);
    arm_to_wait_trig();
    tagged_sample(4'b0000, 1'b1, 4'b0110);
    first_kept = 4'b0110;
    pulse_rec_done();
    publish(results);
    tick(2);
    read_status(status);
    if (!status[2] || !status[6] || status[8] || status[15:12] != 4'b0110)
      fail($sformatf("STATUS 0x%08h after an automatic re-arm", status));
    check_pair_blocks("after an automatic re-arm");
    expect_refused_read(`L4_REG_CORR_DATA, "CORR_DATA re-armed with a valid result");
    expect_refused_read(`L4_REG_BUF_DATA, "BUF_DATA re-armed after a record");
    write_reg(`L4_REG_WINDOW, shadow[`L4_REG_WINDOW], 1'b1);
    // ABORT meeting the running measurement: STATUS, the lock rule and the readback rule
    // follow it from the clock after its write (back to back), TRIGGERED and FIRST_CH kept.
    read_status(status);
    begin
      logic [31:0] status_before;
      status_before = status;
      write_reg(`L4_REG_CTRL, 32'h0000_0F02);
      shadow[`L4_REG_CTRL] = 32'h0000_0F00;
      read_status(status);
      if (status[1:0] != `L4_STATE_IDLE || status[2] || status[6] || status[7] || status[8] ||
          status[3] != status_before[3] || status[15:12] != status_before[15:12] ||
          status[5:4] != status_before[5:4] || status[9] != status_before[9])
        fail($sformatf(
             "STATUS 0x%08h back to back with ABORT (before 0x%08h)", status, status_before));
    end
    write_reg(`L4_REG_CTRL, 32'h0000_0F01);
    tick(4);
    write_reg(`L4_REG_CTRL, 32'h0000_0F02);
    write_reg(`L4_REG_WINDOW, shadow[`L4_REG_WINDOW]);
    expect_refused_read(`L4_REG_CORR_DATA, "CORR_DATA after ABORT");
    tick(4);
    read_status(status);
    if (status[2] || status[6] || status[1:0] != `L4_STATE_IDLE)
      fail($sformatf("STATUS 0x%08h after ABORT of a re-armed measurement", status));
    check_pair_blocks("results kept by ABORT");
  endtask

  // A SOFT_RESET write with ld4_interp's done `offset` clocks from meas_ctrl's soft-reset
  // pulse: 0 on its clock, -1 the clock before, +1 the clock after. The offset 0 call
  // measures the pulse's latency from the write, which the offset -1 call needs.
  task automatic soft_reset_near_publish(input int offset, input pair_result_t results[NumPairs]);
    fork
      write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h4);
      begin
        if (offset < 0) begin
          if (soft_reset_latency < 1) fail("bench: soft-reset latency not measured");
          tick(soft_reset_latency - 1);
          if (mc_soft_reset === 1'b1) fail("bench: soft-reset pulse before the publish");
          publish(results, 1'b0);
          if (mc_soft_reset !== 1'b1)
            fail("bench: no soft-reset pulse on the clock after the publish");
        end else begin
          int clocks = 0;
          while (clocks < 10 && mc_soft_reset !== 1'b1) begin
            tick(1);
            clocks++;
          end
          if (mc_soft_reset !== 1'b1) fail("bench: no soft-reset pulse after SOFT_RESET");
          if (offset == 0) soft_reset_latency = clocks;
          else begin
            tick(offset);
            if (mc_soft_reset === 1'b1) fail("bench: soft-reset pulse longer than one clock");
          end
          publish(results, 1'b0);
        end
      end
    join
  endtask

  // The overrun rule through every LAG alias, and a read on the publish clock.
  task automatic case_overrun();
    logic [31:0] status;
    pair_result_t results[NumPairs];
    int irq_count_before;
    int publish_offset[2] = '{-1, 1};
    logic [11:0] lag_alias[4] = '{
        `L4_REG_RESULT_LAG,
        `L4_REG_P1_LAG,
        `L4_REG_P2_LAG,
        `L4_REG_P3_LAG
    };
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
    new_results(results);
    measurement(4'b0001, results);
    new_results(results);
    measurement(4'b0001, results);
    read_status(status);
    if (!status[`L4_STATUS_RESULT_OVERRUN]) fail("no RESULT_OVERRUN after two unread sets");
    check_pair_blocks("second set");
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
    foreach (lag_alias[i]) begin
      logic [31:0] data;
      bit err;
      new_results(results);
      measurement(4'b0100, results);
      read_reg(lag_alias[i], data, err);
      read_reg(`L4_REG_P1_VALUE, data, err);  // not a LAG alias: does not count as a read
      new_results(results);
      measurement(4'b1000, results);
      read_status(status);
      if (status[`L4_STATUS_RESULT_OVERRUN])
        fail($sformatf("RESULT_OVERRUN although 0x%03h was read", lag_alias[i]));
      read_reg(lag_alias[i], data, err);
    end
    // Reading other registers of the block does not count.
    new_results(results);
    measurement(4'b0001, results);
    expect_reg(`L4_REG_P2_FRAC, sext(results[1].frac, 25), "P2_FRAC");
    expect_reg(`L4_REG_PEAK_VALUE, sext(results[0].value, 26), "PEAK_VALUE");
    new_results(results);
    measurement(4'b0001, results);
    read_status(status);
    if (!status[`L4_STATUS_RESULT_OVERRUN]) fail("no RESULT_OVERRUN after reading no LAG");
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
    expect_reg(`L4_REG_P3_LAG, sext(results[2].lag, 9), "P3_LAG");
    // A LAG read that completes on the clock of done (setup the clock before) returns the old
    // set and counts as its read; the new set stays unread.
    new_results(results);
    arm_to_wait_trig();
    tagged_sample(4'b0000, 1'b1, 4'b0001);
    first_kept = 4'b0001;
    pulse_rec_done();
    interp_ready = 1'b1;
    tick(1);
    interp_ready = 1'b0;
    fork
      begin
        logic [31:0] data;
        logic [31:0] old_lag;
        bit err;
        old_lag = sext(published[1].lag, 9);
        read_reg(`L4_REG_P2_LAG, data, err);
        if (data !== old_lag)
          fail($sformatf(
               "P2_LAG read completing with done: 0x%08h, the old set 0x%08h", data, old_lag));
      end
      begin
        tick(1);
        publish(results, 1'b0);
      end
    join
    tick(3);
    // (No LAG read here: that would read the new set.)
    expect_reg(`L4_REG_P2_VALUE, sext(results[1].value, 26),
               "P2_VALUE of the set published during a read");
    expect_reg(`L4_REG_P3_NS, sext(results[2].ns, 25), "P3_NS of the set published during a read");
    read_status(status);
    if (status[`L4_STATUS_RESULT_OVERRUN])
      fail("RESULT_OVERRUN set by the set read on its publish");
    new_results(results);
    measurement(4'b0001, results);
    read_status(status);
    if (!status[`L4_STATUS_RESULT_OVERRUN])
      fail("no RESULT_OVERRUN: the set published during a read was counted as read");
    // A soft reset clears the unread state: no overrun from the next set; the overrun bit
    // itself is sticky across it.
    new_results(results);
    measurement(4'b0001, results);
    soft_reset_checked();
    read_status(status);
    if (!status[`L4_STATUS_RESULT_OVERRUN]) fail("RESULT_OVERRUN not kept by soft reset");
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
    check_pair_blocks("after soft reset", 1'b1);
    new_results(results);
    measurement(4'b0001, results);
    read_status(status);
    if (status[`L4_STATUS_RESULT_OVERRUN]) fail("RESULT_OVERRUN after a soft reset");
    // A soft reset on the clock of done wins: the set is cleared, is not unread and sets no
    // overrun, although the set before it was unread. (done meets the soft-reset pulse of
    // meas_ctrl on its clock.) The set of the check above is read first, so that only the
    // set below is unread when the soft reset meets the next done.
    expect_reg(`L4_REG_RESULT_LAG, sext(results[0].lag, 9), "RESULT_LAG after a soft reset");
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
    new_results(results);
    measurement(4'b0001, results);
    // It raises no RESULT interrupt either: IRQ_STATUS clear before, RESULT the only enabled
    // cause, and neither the RESULT bit nor irq afterwards.
    write_reg(`L4_REG_IRQ_STATUS, 32'hF);
    rw_write(`L4_REG_IRQ_ENABLE, 32'h1 << `L4_IRQ_RESULT, 4'hF);
    tick(1);
    if (irq !== 1'b0) fail("irq high with IRQ_STATUS cleared before the soft reset");
    irq_count_before = irq_high_clocks;
    new_results(results);
    soft_reset_near_publish(0, results);
    first_kept = 4'b0000;
    foreach (published[pair]) published[pair] = '{default: 0};
    tick(3);
    if (irq !== 1'b0 || irq_high_clocks != irq_count_before)
      fail($sformatf(
           "irq high for %0d clocks from a set published on the soft-reset clock",
           irq_high_clocks - irq_count_before
           ));
    expect_reg(`L4_REG_IRQ_STATUS, 32'h0,
               "IRQ_STATUS.RESULT from a set published on the soft-reset clock",
               32'h1 << `L4_IRQ_RESULT);
    read_status(status);
    if (status[`L4_STATUS_RESULT_OVERRUN])
      fail("RESULT_OVERRUN from a set published on the soft-reset clock");
    check_pair_blocks("set published on the soft-reset clock", 1'b1);
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
    new_results(results);
    measurement(4'b0001, results);
    read_status(status);
    if (status[`L4_STATUS_RESULT_OVERRUN])
      fail("RESULT_OVERRUN: the set published on the soft-reset clock was left unread");
    // A publish one clock before the soft-reset pulse comes when STATUS already shows the soft
    // reset (from the clock after its write): it counts for nothing although the set before it
    // is unread (no RESULT, no overrun), and the pulse clears it. One clock after the pulse
    // RESULT_VALID is 0 (no ready since): nothing either, but the registers take the set.
    foreach (publish_offset[i]) begin
      write_reg(`L4_REG_IRQ_STATUS, 32'hF);
      write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
      tick(1);
      if (irq !== 1'b0) fail("irq high with IRQ_STATUS cleared before the soft reset");
      irq_count_before = irq_high_clocks;
      new_results(results);
      soft_reset_near_publish(publish_offset[i], results);
      first_kept = 4'b0000;
      if (publish_offset[i] < 0) foreach (published[pair]) published[pair] = '{default: 0};
      tick(3);
      expect_reg(`L4_REG_IRQ_STATUS, 32'h0, $sformatf(
                 "IRQ_STATUS.RESULT from a publish %0d clock(s) from the soft-reset pulse",
                 publish_offset[i]
                 ), 32'h1 << `L4_IRQ_RESULT);
      if (irq !== 1'b0 || irq_high_clocks != irq_count_before)
        fail($sformatf(
             "irq high for %0d clocks from a publish %0d clock(s) from the soft-reset pulse",
             irq_high_clocks - irq_count_before,
             publish_offset[i]
             ));
      read_status(status);
      if (status[`L4_STATUS_RESULT_OVERRUN] || status[`L4_STATUS_RESULT_VALID])
        fail($sformatf(
             "STATUS 0x%08h after a publish %0d clock(s) from the soft-reset pulse",
             status,
             publish_offset[i]
             ));
      check_pair_blocks($sformatf(
                        "publish %0d clock(s) from the soft-reset pulse", publish_offset[i]),
                        publish_offset[i] < 0);
    end
    write_reg(`L4_REG_IRQ_STATUS, 32'hF);
    rw_write(`L4_REG_IRQ_ENABLE, 32'h0, 4'hF);
  endtask

  // A publish met by a command: the write completes `offset` clocks after ld4_interp's ready
  // (0: on ready's clock, clock r), done comes on r + 2. STATUS shows the command from the
  // clock after its write, meas_ctrl takes it then; the window counts as done from r + 1, so
  // with the record complete the measurement ends on r + 2 and is in ACQUIRE up to r + 1. The
  // publish is a new set only when STATUS shows RESULT_VALID on r + 2: then it raises RESULT,
  // is unread, and sets RESULT_OVERRUN over an unread set; else it counts for nothing, but the
  // registers take it (a soft reset clears them). The next ordinary set shows the unread state
  // through RESULT_OVERRUN.
  typedef enum int {
    MET_NONE,
    MET_ABORT,
    MET_ARM,
    MET_SOFT_RESET
  } met_e;
  int met_cases = 0;
  int met_new = 0;

  task automatic publish_met(input met_e command, input int offset, input bit record_complete,
                             input bit prev_unread);
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] command_bits;
    pair_result_t results[NumPairs];
    bit err;
    bit idle_at_publish;  // meas_ctrl IDLE on r + 2: the record was complete
    bit taken;  // meas_ctrl acts on the command (on r + offset + 1)
    bit shown_at_publish;  // STATUS shows the command on r + 2
    bit counted;
    bit ended;  // the measurement ended with its result (not aborted, reset or re-armed)
    bit unread_after;
    string what;
    what = $sformatf("%s written %0d clock(s) after ready", command.name(), offset);
    if (record_complete) what = {what, ", record complete"};
    else what = {what, ", record running"};
    if (prev_unread) what = {what, ", set before unread"};
    else what = {what, ", set before read"};
    // The expected outcome, from the rules above.
    idle_at_publish = record_complete;
    case (command)
      MET_ABORT: taken = offset == 0 || (offset <= 2 && !record_complete);
      MET_ARM: taken = offset >= 1 && record_complete;
      MET_SOFT_RESET: taken = 1'b1;
      default: taken = 1'b0;
    endcase
    shown_at_publish = taken && offset <= 1;
    // An ABORT or soft reset taken on r + 1 clears meas_ctrl's RESULT_VALID before r + 2.
    counted = command == MET_NONE || !shown_at_publish;
    if (command == MET_ABORT && offset == 0) counted = 1'b0;
    if (command == MET_SOFT_RESET && offset == 0) counted = 1'b0;
    ended = !taken;
    unread_after = command == MET_SOFT_RESET ? 1'b0 : (counted || prev_unread);
    command_bits = command == MET_ABORT ? 32'h2 : command == MET_ARM ? 32'h1 : 32'h4;
    if (idle_at_publish && !record_complete) fail("bench: inconsistent case");

    // The set before: unread, or read through RESULT_LAG. Causes and sticky bits cleared.
    new_results(results);
    measurement(4'b0001, results);
    if (!prev_unread) read_reg(`L4_REG_RESULT_LAG, data, err);
    write_reg(`L4_REG_IRQ_STATUS, 32'hF);
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);

    // The measurement up to ACQUIRE, its record complete or not, then ready and the command.
    arm_to_wait_trig();
    tagged_sample(4'b0000, 1'b1, 4'b0010);
    first_kept = 4'b0010;
    if (record_complete) begin
      tick(3);
      pulse_rec_done();
    end
    tick(2);
    new_results(results);
    fork
      begin
        tick(2);
        publish(results);
      end
      if (command != MET_NONE) begin
        tick(2 + offset - 1);
        write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | command_bits);
      end
    join
    tick(4);
    if (command == MET_SOFT_RESET) begin
      first_kept = 4'b0000;
      foreach (published[pair]) published[pair] = '{default: 0};
    end
    // A measurement the command did not end runs on to its record.
    if (!record_complete && ended) begin
      read_status(status);
      if (status[1:0] != `L4_STATE_ACQUIRE || !status[`L4_STATUS_RESULT_VALID])
        fail($sformatf("%s: STATUS 0x%08h before the record completes", what, status));
      pulse_rec_done();
      tick(3);
    end
    // An ARM taken on the publish clock or after it starts a new measurement: ABORT it.
    if (command == MET_ARM && taken) begin
      read_status(status);
      if (status[1:0] == `L4_STATE_IDLE || status[`L4_STATUS_RESULT_VALID])
        fail($sformatf("%s: STATUS 0x%08h after the ARM", what, status));
      write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h2);
      tick(3);
    end

    read_status(status);
    if (status[1:0] != `L4_STATE_IDLE || status[`L4_STATUS_ARMED] ||
        status[`L4_STATUS_RESULT_VALID] != ended || status[`L4_STATUS_RECORD_READY] != ended ||
        status[`L4_STATUS_OUT_OF_RANGE] != (ended && (|res_oor)) ||
        status[`L4_STATUS_RESULT_OVERRUN] != (counted && prev_unread))
      fail($sformatf(
           "%s: STATUS 0x%08h; expected IDLE, RESULT_VALID and RECORD_READY %b, RESULT_OVERRUN %b",
           what,
           status,
           ended,
           counted && prev_unread
           ));
    expect_reg(`L4_REG_IRQ_STATUS, 32'(counted) << `L4_IRQ_RESULT, $sformatf(
               "%s: IRQ_STATUS.RESULT", what), 32'h1 << `L4_IRQ_RESULT);
    // The registers hold the set (no LAG read yet: that would take the unread state).
    expect_reg(`L4_REG_P1_VALUE, sext(published[0].value, 26), what);
    expect_reg(`L4_REG_P2_FRAC, sext(published[1].frac, 25), what);
    expect_reg(`L4_REG_P3_FLAGS, 32'({published[2].flat[0], published[2].oor[0]}), what);
    // The unread state, through the overrun of the next ordinary set.
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
    new_results(results);
    measurement(4'b0001, results);
    read_status(status);
    if (status[`L4_STATUS_RESULT_OVERRUN] != unread_after)
      fail($sformatf(
           "%s: RESULT_OVERRUN %b from the next set, expected %b (a set left unread)",
           what,
           status[`L4_STATUS_RESULT_OVERRUN],
           unread_after
           ));
    read_reg(`L4_REG_RESULT_LAG, data, err);
    write_reg(`L4_REG_STATUS, 32'h1 << `L4_STATUS_RESULT_OVERRUN);
    write_reg(`L4_REG_IRQ_STATUS, 32'hF);
    met_cases++;
    met_new += counted;
  endtask

  task automatic case_publish_met();
    met_e commands[4] = '{MET_NONE, MET_ABORT, MET_ARM, MET_SOFT_RESET};
    foreach (commands[c])
      for (int offset = 0; offset <= 2; offset++)
        for (int complete = 0; complete <= 1; complete++)
          for (int unread = 0; unread <= 1; unread++)
            if (commands[c] != MET_NONE || offset == 0)
              publish_met(commands[c], offset, complete[0], unread[0]);
    $display("ld4_regs_unit: %0d publishes met by a command, %0d of them new sets", met_cases,
             met_new);
    if (met_cases != 40) fail($sformatf("bench: %0d publish cases, expected 40", met_cases));
  endtask

  // The lock of THRESH, HOLDOFF, PRETRIG and WINDOW follows STATUS.ARMED from the clock after
  // each command write: refused back to back with ARM; accepted back to back with an ABORT
  // that meets the measurement and with a SOFT_RESET while armed, on a setup phase on which
  // meas_ctrl still reports armed. Each write is read back.
  task automatic case_locks_after_commands();
    logic [31:0] status;
    int locked_regs[4] = '{`L4_REG_THRESH, `L4_REG_HOLDOFF, `L4_REG_PRETRIG, `L4_REG_WINDOW};
    // per register: the value written after ARM and ABORT, then the one after SOFT_RESET
    logic [31:0] values[4][2] = '{
        '{32'h0002_0630, `L4_THRESH_RESET},
        '{32'd5, 32'd0},
        '{32'd17, 32'd0},
        '{32'd33, 32'd16}
    };
    foreach (locked_regs[i]) begin
      int addr;
      addr = locked_regs[i];
      if (values[i][0] == shadow[addr] || values[i][1] == values[i][0])
        fail("bench: the locked-register values do not change the register");
      write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h1);
      write_reg(12'(addr), values[i][0], 1'b1);
      expect_reg(12'(addr), shadow[addr], $sformatf(
                 "0x%03h after a write back to back with ARM", addr));
      tick(10);
      if (mc_armed !== 1'b1) fail("bench: meas_ctrl not armed before the ABORT");
      write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h2);
      if (mc_armed !== 1'b1) fail("bench: meas_ctrl not armed on the setup phase after ABORT");
      write_reg(12'(addr), values[i][0]);
      shadow[addr] = values[i][0];
      expect_reg(12'(addr), shadow[addr], $sformatf(
                 "0x%03h after a write back to back with ABORT", addr));
      write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h1);
      tick(10);
      write_reg(`L4_REG_CTRL, shadow[`L4_REG_CTRL] | 32'h4);
      if (mc_armed !== 1'b1) fail("bench: meas_ctrl not armed on the setup phase after SOFT_RESET");
      write_reg(12'(addr), values[i][1]);
      shadow[addr] = values[i][1];
      first_kept   = 4'b0000;
      foreach (published[pair]) published[pair] = '{default: 0};
      read_status(status);
      if (status[2] || status[1:0] != `L4_STATE_IDLE)
        fail($sformatf("STATUS 0x%08h after SOFT_RESET and a locked write", status));
      expect_reg(12'(addr), shadow[addr], $sformatf(
                 "0x%03h after a write back to back with SOFT_RESET", addr));
    end
    check_config_outputs("after the locked writes around commands");
  endtask

  // ---------------------------------------------------------------------------------------
  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL watchdog: %0d clocks without the end of the bench", WatchdogCycles);
    $finish;
  end

  initial begin : main
    reset_shadow();
    foreach (cmd_count[i]) cmd_count[i] = 0;
    foreach (published[pair]) published[pair] = '{default: 0};
    foreach (record_mem[i]) record_mem[i] = $urandom;
    foreach (corr_mem[lane, kk]) corr_mem[lane][kk] = AccBits'($urandom);
    tick(6);
    rst_n = 1'b1;
    tick(2);
    case_reset_values();
    case_unmapped_and_ro();
    case_rw_strobes();
    case_ctrl();
    case_locks_and_status();
    case_readback();
    case_live_and_errors();
    case_interrupts();
    case_auto_rearm();
    case_overrun();
    case_publish_met();
    case_locks_after_commands();
    // Hard reset after all of it: every register back to its reset value (trig's baselines,
    // which LIVE shows, reset with it).
    rst_n = 1'b0;
    base0 = '0;
    base1 = '0;
    tick(3);
    rst_n = 1'b1;
    reset_shadow();
    tick(2);
    case_reset_values();
    tick(10);
    $display("MEASURE ld4_regs fetch wait states: min %0d max %0d over %0d reads (1..%0d)",
             wait_min, wait_max, fetch_count, ReadWaitMax);
    $display("ld4_regs_unit: %0d transfers, %0d refused", transfer_count, refused_count);
    if (fetch_count == 0) fail("no fetched read");
    if (fail_count == 0) $display("PASS ld4_regs_unit");
    else $display("FAIL ld4_regs_unit: %0d failures", fail_count);
    $finish;
  end

endmodule
