// pdm_rx bench cases, included in tb_pdm_rx. Each drives the block through APB and the
// microphone models; the reference model checks every clock; each case also requires the
// events it exists for, so that it cannot pass without exercising them.

localparam int F_TONE_A = SRC_FILE + 0;
localparam int F_TONE_B = SRC_FILE + 1;
localparam int F_SWEEP = SRC_FILE + 2;
localparam int F_SILENCE = SRC_FILE + 3;
localparam int F_OVERLOAD = SRC_FILE + 4;
localparam int F_DC_POS = SRC_FILE + 5;
localparam int F_DC_NEG = SRC_FILE + 6;
localparam int F_TONE_A_D12 = SRC_FILE + 7;
localparam int F_TONE_B_D12 = SRC_FILE + 8;

// Settings of section 6: the default, the 48 kHz class that carries the targets (DIV 12,
// R 43, D 2) and the other 48 kHz-class setting (DIV 16, R 32, D 2)
localparam int SET_DEFAULT = 0;
localparam int SET_K48_R32 = 1;
localparam int SET_K48_R43 = 2;
localparam bit [31:0] PDM_CLK_DEFAULT = 32'h0000_0810;
localparam bit [31:0] PDM_CLK_D12 = 32'h0000_060C;
localparam bit [31:0] DECIM_DEFAULT = 32'h0000_0047;
localparam bit [31:0] DECIM_K48_R32 = 32'h0000_0120;
localparam bit [31:0] DECIM_K48_R43 = 32'h0000_012B;
// GAIN at R 43: full scale at the FIR input is 43^5 / 2^8 = 574252; G 3 puts a -6 dBFS tone
// at 17945 (-5.2 dBFS of the 16-bit output)
localparam int GAIN_K48_R43 = 3;

bit [31:0] ch_en_all = {24'd0, (NCH == 4) ? 4'hF : 4'h3, 4'd0};

task automatic start_run(input bit [3:0] ch_en);
  apb_write(A_CTRL, {24'd0, ch_en, 4'h1});
endtask

task automatic set_sources(input int src_a, input int src_b);
  for (int ch = 0; ch < NCH; ch++) mic_src[ch] = (ch % 2 == 0) ? src_a : src_b;
endtask

// FILTER word: HPF_K 10, BYPASS, GAIN
function automatic bit [31:0] filter_word(input bit bypass, input int gain);
  return {20'd0, 4'(gain), 3'd0, bypass, 4'd10};
endfunction

// Default or 48 kHz-class setting, tones on every channel, FIFO drained on its interrupt
task automatic case_stream(input int setting, input bit bypass, input longint sets);
  set_sources(F_TONE_A, F_TONE_B);
  apb_write(A_SETTLE, 32'd40);
  if (setting == SET_K48_R32) begin
    apb_write(A_DECIM, DECIM_K48_R32);
    apb_write(A_FILTER, bypass ? 32'h0000_001A : 32'h0000_000A);
  end else if (setting == SET_K48_R43) begin
    set_sources(F_TONE_A_D12, F_TONE_B_D12);
    apb_write(A_PDM_CLK, PDM_CLK_D12);
    set_mic_delays(12, 1'b0);
    apb_write(A_DECIM, DECIM_K48_R43);
    apb_write(A_FILTER, filter_word(bypass, GAIN_K48_R43));
  end else if (bypass) apb_write(A_FILTER, filter_word(1'b1, 5));  // GAIN 5 for the SNR, 5.5
  apb_write(A_IRQ_ENABLE, 32'h1);
  start_run(ch_en_all[7:4]);
  run_sets_irq(sets);
  require(model.n_unmuted_lanes > (sets - 60) * NCH, "unmuted lanes");
  require(fifo_word_checks >= sets - 60, "FIFO reads");
endtask

// Random PDM bits at R = 8 (no scaling) and GAIN 7 with the high-pass bypassed: every lane
// is y_f itself, so every coefficient of both tables is seen bit for bit.
task automatic case_response();
  set_sources(SRC_RANDOM, SRC_RANDOM);
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_PDM_CLK, pdm_clk_word(32, 16, 0));
  set_mic_delays(32, 1'b0);
  apb_write(A_DECIM, 32'd8);
  apb_write(A_FILTER, 32'h0000_071A);
  start_run(ch_en_all[7:4]);
  wait_sets(200);
  drain_fifo();
  apb_write(A_DECIM, 32'h0000_0108);
  wait_sets(200);
  drain_fifo();
  // the 48 kHz-class setting itself: DIV 12, R 43, D 2
  apb_write(A_CTRL, {24'd0, ch_en_all[7:4], 4'h0});
  apb_write(A_DECIM, DECIM_K48_R43);  // first: DIV 12 x R 8 would be refused
  apb_write(A_PDM_CLK, PDM_CLK_D12);
  set_mic_delays(12, 1'b0);
  apb_write(A_FILTER, filter_word(1'b1, GAIN_K48_R43));
  start_run(ch_en_all[7:4]);
  wait_sets(200);
  drain_fifo();
  require(model.n_restarts == 3, "three settings");
  require(nonzero_lane_checks > 450 * NCH, "non-zero lanes");
endtask

// Reset values, every field, PSTRB merging and every PSLVERR rule of section 8.1
task automatic case_regs();
  bit [31:0] value;
  expect_reg(A_ID, 32'h5044_0100, "ID");
  expect_reg(A_CTRL, (NCH == 4) ? 32'h0000_00F0 : 32'h0000_0030, "CTRL reset");
  expect_reg(A_PDM_CLK, 32'h0000_0810, "PDM_CLK reset");
  expect_reg(A_DECIM, 32'h0000_0047, "DECIM reset");
  expect_reg(A_FILTER, 32'h0000_040A, "FILTER reset");
  expect_reg(A_SETTLE, 32'h0000_0100, "SETTLE reset");
  expect_reg(A_STATUS, 32'h000F_0000, "STATUS reset");
  expect_reg(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
  expect_reg(A_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
  expect_reg(A_FIFO_CTRL, 32'h0000_0008, "FIFO_CTRL reset");
  expect_reg(A_FIFO_STATUS, 32'h0000_0100, "FIFO_STATUS reset");
  expect_reg(A_CONFIG, {16'd0, 8'(FIFO_DEPTH), 4'd0, 4'(NCH)}, "CONFIG");
  // unmapped, unaligned, read-only
  for (int addr = 12'h038; addr < 12'h100; addr += 4) apb_read(12'(addr), value, 1);
  apb_read(12'hFFC, value, 1);
  apb_write(12'h800, 32'hFFFF_FFFF, 4'hF, 1);
  for (int off = 1; off < 4; off++) begin
    apb_read(12'(A_CTRL + off), value, 1);
    apb_write(12'(A_FILTER + off), 32'h0000_0F0F, 4'hF, 1);
  end
  apb_read(A_FIFO_DATA1, value, 1);
  apb_read(A_FIFO_DATA0, value, 1);
  apb_write(A_ID, 32'h0, 4'hF, 1);
  apb_write(A_FIFO_STATUS, 32'h0, 4'hF, 1);
  apb_write(A_FIFO_DATA0, 32'h0, 4'hF, 1);
  apb_write(A_FIFO_DATA1, 32'h0, 4'hF, 1);
  apb_write(A_CONFIG, 32'h0, 4'hF, 1);
  expect_reg(A_FILTER, 32'h0000_040A, "FILTER after refused writes");
  // PDM_CLK rules
  apb_write(A_PDM_CLK, pdm_clk_word(17, 0, 0), 4'hF, 1);
  apb_write(A_PDM_CLK, pdm_clk_word(6, 0, 0), 4'hF, 1);
  apb_write(A_PDM_CLK, pdm_clk_word(0, 0, 0), 4'hF, 1);
  apb_write(A_PDM_CLK, pdm_clk_word(16, 16, 0), 4'hF, 1);
  apb_write(A_PDM_CLK, pdm_clk_word(16, 0, 16), 4'hF, 1);
  apb_write(A_PDM_CLK, pdm_clk_word(16, 15, 15), 4'hF, 0);
  apb_write(A_PDM_CLK, pdm_clk_word(254, 253, 200), 4'hF, 0);
  apb_write(A_PDM_CLK, pdm_clk_word(8, 7, 0), 4'hF, 0);
  expect_reg(A_PDM_CLK, pdm_clk_word(8, 7, 0), "PDM_CLK");
  // DIV x R below 256, either order: 8 x 31 refused, 8 x 32 accepted
  apb_write(A_DECIM, 32'd31, 4'hF, 1);
  apb_write(A_DECIM, 32'd32, 4'hF, 0);
  apb_write(A_PDM_CLK, pdm_clk_word(6, 0, 0), 4'hF, 1);
  apb_write(A_DECIM, 32'd8, 4'hF, 1);
  apb_write(A_PDM_CLK, pdm_clk_word(32, 31, 31), 4'hF, 0);
  apb_write(A_DECIM, 32'd8, 4'hF, 0);
  apb_write(A_PDM_CLK, pdm_clk_word(30, 0, 0), 4'hF, 1);
  apb_write(A_DECIM, 32'd7, 4'hF, 1);
  apb_write(A_DECIM, 32'd129, 4'hF, 1);
  apb_write(A_DECIM, 32'd255, 4'hF, 1);
  apb_write(A_DECIM, 32'h0000_0180, 4'hF, 0);
  expect_reg(A_DECIM, 32'h0000_0180, "DECIM R 128 D 2");
  // PSTRB: lane 1 alone changes CAPT_A; checks apply to the merged value
  apb_write(A_PDM_CLK, pdm_clk_word(16, 8, 0), 4'hF, 0);
  apb_write(A_PDM_CLK, 32'hFFFF_05FF, 4'h2, 0);
  expect_reg(A_PDM_CLK, pdm_clk_word(16, 5, 0), "PDM_CLK after lane-1 write");
  apb_write(A_PDM_CLK, 32'h0000_1200, 4'h2, 1);  // CAPT_A 18 >= DIV 16 after the merge
  apb_write(A_PDM_CLK, 32'h0000_0009, 4'h1, 1);  // DIV 9 odd after the merge
  apb_write(A_PDM_CLK, 32'h0000_0014, 4'h1, 0);  // DIV 20, CAPT_A 5 kept
  expect_reg(A_PDM_CLK, pdm_clk_word(20, 5, 0), "PDM_CLK after lane-0 write");
  apb_write(A_PDM_CLK, 32'h0000_0000, 4'h0, 0);  // no lane: nothing changes
  expect_reg(A_PDM_CLK, pdm_clk_word(20, 5, 0), "PDM_CLK after a no-lane write");
  // FILTER, SETTLE
  apb_write(A_FILTER, 32'h0000_0003, 4'hF, 1);
  apb_write(A_FILTER, 32'h0000_0004, 4'hF, 0);
  apb_write(A_FILTER, 32'hFFFF_FFFF, 4'hF, 0);
  expect_reg(A_FILTER, 32'h0000_0F1F, "FILTER all fields");
  apb_write(A_FILTER, 32'h0000_0000, 4'h2, 0);  // GAIN 0 through lane 1, HPF_K kept
  expect_reg(A_FILTER, 32'h0000_001F, "FILTER lane 1");
  apb_write(A_SETTLE, 32'd39, 4'hF, 1);
  apb_write(A_SETTLE, 32'd40, 4'hF, 0);
  apb_write(A_SETTLE, 32'hFFFF_FFFF, 4'hF, 0);
  expect_reg(A_SETTLE, 32'h0000_0FFF, "SETTLE 4095");
  apb_write(A_SETTLE, 32'h0000_0000, 4'h2, 0);  // 0x0FFF -> 0x00FF, still >= 40
  apb_write(A_SETTLE, 32'h0000_0000, 4'h3, 1);  // 0 after the merge
  // IRQ_ENABLE, FIFO_CTRL
  apb_write(A_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, 0);
  expect_reg(A_IRQ_ENABLE, 32'h7, "IRQ_ENABLE");
  apb_write(A_FIFO_CTRL, 32'h0, 4'hF, 1);
  apb_write(A_FIFO_CTRL, FIFO_DEPTH + 1, 4'hF, 1);
  apb_write(A_FIFO_CTRL, FIFO_DEPTH, 4'hF, 0);
  apb_write(A_FIFO_CTRL, 32'h0000_0101, 4'hF, 0);
  expect_reg(A_FIFO_CTRL, 32'h1, "FIFO_CTRL (FLUSH reads 0)");
  // STATUS, IRQ_STATUS, CTRL are never refused
  apb_write(A_STATUS, 32'hFFFF_FFFF, 4'hF, 0);
  apb_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, 0);
  apb_write(A_CTRL, 32'hFFFF_FFFE, 4'hF, 0);
  expect_reg(A_CTRL, (NCH == 4) ? 32'h0000_00F0 : 32'h0000_0030, "CTRL absent channels");
  apb_write(A_CTRL, 32'h0000_0010, 4'hF, 0);
  expect_reg(A_CTRL, 32'h0000_0010, "CTRL CH_EN 1");
  // running: PDM_CLK and DECIM still checked; accepted writes restart
  apb_write(A_SETTLE, 32'd40, 4'hF, 0);
  apb_write(A_PDM_CLK, pdm_clk_word(16, 8, 0), 4'hF, 0);
  apb_write(A_DECIM, 32'd71, 4'hF, 0);
  start_run(ch_en_all[7:4]);
  expect_reg(A_STATUS, 32'h010F_0000, "STATUS running, muted");
  wait_sets(5);
  apb_write(A_DECIM, 32'd71, 4'hF, 0);  // same value: still a restart
  wait_sets(3);
  apb_write(A_PDM_CLK, pdm_clk_word(16, 16, 0), 4'hF, 1);
  apb_write(A_DECIM, 32'd15, 4'hF, 1);
  wait_sets(3);
  require(model.n_restarts == 2, "restart on a same-value DECIM write");
  // FIFO_DATA read while empty after a flush
  apb_write(A_FIFO_CTRL, 32'h0000_0108, 4'hF, 0);
  apb_read(A_FIFO_STATUS, value);
  apb_read(A_FIFO_DATA0, value, -1);
  apb_write(A_CTRL, 32'h0, 4'hF, 0);
  wait_clocks(40);
  apb_read(A_STATUS, value);
  if (value[24] !== 1'b0 || value[19:16] !== 4'hF) fail("STATUS stopped: RUNNING 0, MUTED all 1");
  require(model.n_refused > 60, "refusals");
endtask

// Restarts and stops at random clocks, divisor, decimation and capture changes on the fly
task automatic case_restart(input int count);
  set_sources(F_TONE_A, F_SWEEP);
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_FIFO_CTRL, 32'd4);
  apb_write(A_IRQ_ENABLE, 32'h3);
  start_run(ch_en_all[7:4]);
  wait_sets(50);
  for (int n = 0; n < count; n++) begin
    int choice, div, r_decim;
    choice = $urandom_range(5);
    wait_clocks($urandom_range(3000));
    if (irq === 1'b1) begin
      drain_fifo();
      apb_write(A_IRQ_STATUS, 32'h7);
    end
    case (choice)
      0, 1: begin
        do div = 2 * $urandom_range(4, 32); while (div * model.r_r < 256);
        apb_write(A_PDM_CLK, pdm_clk_word(div, div / 2, 0));
        set_mic_delays(div, 1'b0);
      end
      2: begin
        do r_decim = $urandom_range(8, 128); while (model.div_r * r_decim < 256);
        apb_write(A_DECIM, {23'd0, 1'($urandom), 8'(r_decim)});
      end
      3: begin
        apb_write(A_CTRL, {24'd0, ch_en_all[7:4], 4'h0});
        wait_clocks($urandom_range(50));
        start_run(ch_en_all[7:4]);
      end
      4: begin
        // two requests before the boundary: the second replaces the first
        apb_write(A_CTRL, {24'd0, ch_en_all[7:4], 4'h0});
        start_run(ch_en_all[7:4]);
      end
      default:
      apb_write(A_FILTER, {20'd0, 4'($urandom), 3'd0, 1'($urandom), 4'($urandom_range(4, 15))});
    endcase
    if ($urandom_range(3) == 0) wait_sets(45);
  end
  wait_sets(45);
  drain_fifo();
  require(model.n_restarts > count / 3, "restarts");
  require(model.n_stops > 0, "stops");
  require(model.n_unmuted_lanes > 0, "unmuted lanes");
  $display("MEASURE pdm_clk_min_high_clocks %0d", pdm_min_high);
  $display("MEASURE pdm_clk_min_low_clocks %0d", pdm_min_low);
endtask

// Reset in operation, at random clocks, then operation resumes from the reset values
task automatic case_reset(input int count);
  for (int n = 0; n < count; n++) begin
    set_sources(F_TONE_B, SRC_RANDOM);
    apb_write(A_SETTLE, 32'd40);
    apb_write(A_IRQ_ENABLE, 32'h7);
    apb_write(A_FIFO_CTRL, 32'd2);
    if (n % 2 == 1) apb_write(A_DECIM, 32'h0000_0120);
    start_run(ch_en_all[7:4]);
    wait_sets(42 + $urandom_range(10));
    wait_clocks($urandom_range(2000));
    do_reset(1 + $urandom_range(3));
    expect_reg(A_STATUS, 32'h000F_0000, "STATUS after reset");
    expect_reg(A_FIFO_STATUS, 32'h0000_0100, "FIFO_STATUS after reset");
    expect_reg(A_CTRL, (NCH == 4) ? 32'h0000_00F0 : 32'h0000_0030, "CTRL after reset");
    if (irq !== 1'b0 || m_valid !== 1'b0 || m_pdm_clk !== 1'b0 || m_ch !== '0)
      fail("outputs not at their reset values");
  end
  require(model.n_unmuted_lanes > 0, "unmuted lanes");
endtask

// FIFO: level interrupt at THRESH, overrun and dropped sets, flush, empty reads
task automatic case_fifo();
  bit [31:0] value;
  set_sources(F_TONE_A, F_DC_NEG);
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_PDM_CLK, pdm_clk_word(8, 4, 0));
  set_mic_delays(8, 1'b0);
  apb_write(A_DECIM, 32'd32);
  apb_write(A_FIFO_CTRL, 32'd5);
  apb_write(A_IRQ_ENABLE, 32'h3);
  start_run(ch_en_all[7:4]);
  wait_sets(45);
  // let it fill and overrun
  wait_sets(FIFO_DEPTH + 6);
  require(model.n_dropped > 0, "overrun");
  apb_read(A_STATUS, value);
  apb_write(A_STATUS, 32'h100);
  apb_write(A_IRQ_STATUS, 32'h2);
  drain_fifo();
  apb_read(A_FIFO_DATA0, value, -1);
  apb_write(A_IRQ_STATUS, 32'h7);
  // flush at random clocks, some on a push
  for (int n = 0; n < 30; n++) begin
    wait_clocks($urandom_range(300));
    apb_write(A_FIFO_CTRL, 32'h0000_0105);
    apb_read(A_FIFO_STATUS, value);
    if (n % 5 == 0) drain_fifo();
  end
  // THRESH at every value of a short range, reads while empty
  for (int thr = 1; thr <= FIFO_DEPTH; thr += (FIFO_DEPTH > 16 ? 7 : 3)) begin
    apb_write(A_FIFO_CTRL, 32'h100 | thr);
    apb_write(A_IRQ_STATUS, 32'h1);
    while (irq !== 1'b1) @(posedge clk);
    apb_read(A_FIFO_STATUS, value);
    drain_fifo();
    apb_read(A_FIFO_DATA0, value, -1);
    apb_write(A_IRQ_STATUS, 32'h1);
  end
  // push and pop on the same clock while full: a read timed around each set's push
  apb_write(A_FIFO_CTRL, 32'h0000_0100 | FIFO_DEPTH);
  for (int n = 0; n < 24; n++) begin
    while (model.fifo.size() != FIFO_DEPTH || model.sets.size() != 0) @(posedge clk);
    while (model.sets.size() == 0) @(posedge clk);
    wait_clocks(LAT - 6 + $urandom_range(6));
    apb_read((NCH == 4) ? A_FIFO_DATA1 : A_FIFO_DATA0, value, -1);
  end
  wait_sets(FIFO_DEPTH + 2);
  require(model.n_push_pop_full > 0, "push and pop on one clock while full");
  require(model.n_flushes >= 30, "flushes");
  require(model.n_pops > 2 * FIFO_DEPTH, "pops");
endtask

// A data line stuck high, then low: full-scale clip, CLIP sticky, CLIP interrupt; then the
// modulator overloaded; R 32, GAIN 0 (full scale is 2^15, one above the 16-bit maximum)
task automatic case_stuck();
  bit [31:0] value;
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_DECIM, 32'd32);
  apb_write(A_FILTER, 32'h0000_001A);
  apb_write(A_IRQ_ENABLE, 32'h4);
  set_sources(F_OVERLOAD, F_DC_POS);
  start_run(ch_en_all[7:4]);
  wait_sets(60);
  for (int l = 0; l < NUM_LINES; l++) stuck[l] = 1;
  wait_sets(60);
  require(model.n_clip_sets > 0, "clip on a line stuck high");
  apb_read(A_STATUS, value);
  apb_write(A_STATUS, 32'h0000_000F);
  apb_write(A_IRQ_STATUS, 32'h4);
  wait_sets(5);
  for (int l = 0; l < NUM_LINES; l++) stuck[l] = 0;
  wait_sets(60);
  apb_read(A_STATUS, value);
  apb_write(A_STATUS, 32'h0000_000F);
  apb_write(A_IRQ_STATUS, 32'h4);
  for (int l = 0; l < NUM_LINES; l++) stuck[l] = -1;
  apb_write(A_FILTER, 32'h0000_0F0A);
  wait_sets(80);
  apb_read(A_STATUS, value);
  drain_fifo();
endtask

// Channel enables and disables at random clocks; the other settings fixed. Each round
// first disables one channel drawn at random (with a random draw for the others) for at
// least one whole window, then enables it again with a second random draw: every round
// makes at least one channel start, whatever the draws.
task automatic case_chen(input int count);
  localparam int WINDOW_CLOCKS = 8 * 32;
  set_sources(F_TONE_A, F_TONE_B);
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_PDM_CLK, pdm_clk_word(8, 4, 0));
  set_mic_delays(8, 1'b0);
  apb_write(A_DECIM, 32'h0000_0020);
  start_run(ch_en_all[7:4]);
  for (int n = 0; n < count; n++) begin
    bit [ 3:0] ch_en;
    bit [ 3:0] leaving;
    bit [31:0] value;
    leaving = 4'(1 << $urandom_range(NCH - 1));
    ch_en   = 4'($urandom) & ch_en_all[7:4] & ~leaving;
    wait_clocks($urandom_range(8000));
    apb_write(A_CTRL, {24'd0, ch_en, 4'h1});
    wait_clocks(WINDOW_CLOCKS + 8 + $urandom_range(4000));
    ch_en = (4'($urandom) & ch_en_all[7:4]) | leaving;
    apb_write(A_CTRL, {24'd0, ch_en, 4'h1});
    if (n % 4 == 3) apb_write(A_DECIM, {23'd0, 1'($urandom), 8'd32});
    if (n % 3 == 0) wait_sets(42);
    apb_read(A_STATUS, value);
    drain_fifo();
  end
  require(model.n_starts > count, "channel starts");
  require(model.n_unmuted_lanes > 0, "unmuted lanes");
endtask

// The generated stimuli one after the other on every channel: sweep, silence, DC, overload
task automatic case_stimuli();
  int files[5] = '{F_SWEEP, F_SILENCE, F_DC_POS, F_DC_NEG, F_OVERLOAD};
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_FILTER, 32'h0000_0408);
  apb_write(A_IRQ_ENABLE, 32'h1);
  for (int n = 0; n < 5; n++) begin
    set_sources(files[n], files[(n+1)%5]);
    for (int ch = 0; ch < 4; ch++) mic_pos[ch] = 0;
    if (n == 3) apb_write(A_DECIM, 32'h0000_0120);
    start_run(ch_en_all[7:4]);
    run_sets_irq(100);
    apb_write(A_CTRL, {24'd0, ch_en_all[7:4], 4'h0});
    wait_clocks(100);
  end
  require(model.n_unmuted_lanes > 250 * NCH, "unmuted lanes");
endtask

// Random settings on the bench's seed: every field of section 11.1, random mic delays and
// capture points, random channel enables, sets compared bit for bit
task automatic case_random(input int settings);
  for (int n = 0; n < settings; n++) begin
    int div, r_decim, d2, capt_a, capt_b, window_clocks;
    bit [3:0] ch_en;
    do begin
      div = 2 * $urandom_range(4, 127);
      if ($urandom_range(3) != 0) div = 2 * $urandom_range(4, 20);
      r_decim = $urandom_range(8, 128);
      d2 = $urandom_range(1);
      window_clocks = div * r_decim * (d2 + 1);
    end while (div * r_decim < 256 || window_clocks > 12000);
    capt_a = $urandom_range(div - 1);
    capt_b = $urandom_range(div - 1);
    if ($urandom_range(1) == 0) begin
      capt_a = div / 2 + $urandom_range(div / 2 - 1);
      capt_b = $urandom_range(div / 2 - 1);
    end
    set_mic_delays(div, 1'b1);
    case ($urandom_range(
        3
    ))
      0: set_sources(SRC_RANDOM, SRC_RANDOM);
      1: set_sources(F_TONE_A, F_SWEEP);
      2: set_sources(F_DC_NEG, F_OVERLOAD);
      default: set_sources(F_SILENCE, F_TONE_B);
    endcase
    ch_en = ($urandom_range(3) == 0) ? 4'($urandom) & ch_en_all[7:4] : ch_en_all[7:4];
    apb_write(A_CTRL, {24'd0, ch_en, 4'h0});
    apb_write(A_PDM_CLK, pdm_clk_word(32, 16, 0), 4'hF, -1);
    apb_write(A_DECIM, {23'd0, 1'(d2), 8'(r_decim)}, 4'hF, -1);
    apb_write(A_PDM_CLK, pdm_clk_word(div, capt_a, capt_b), 4'hF, -1);
    apb_write(A_FILTER, {20'd0, 4'($urandom), 3'd0, 1'($urandom), 4'($urandom_range(4, 15))});
    apb_write(A_SETTLE, 32'($urandom_range(40, 60)));
    apb_write(A_FIFO_CTRL, 32'h100 | $urandom_range(1, FIFO_DEPTH));
    apb_write(A_IRQ_ENABLE, 32'($urandom_range(7)));
    start_run(ch_en);
    for (int k = 0; k < 4; k++) begin
      wait_sets(15 + $urandom_range(10));
      if ($urandom_range(3) == 0) apb_write(A_CTRL, {24'd0, 4'($urandom) & ch_en_all[7:4], 4'h1});
      if ($urandom_range(2) == 0)
        apb_write(A_FILTER, {20'd0, 4'($urandom), 3'd0, 1'($urandom), 4'($urandom_range(4, 15))});
      drain_fifo();
      apb_write(A_IRQ_STATUS, 32'h7);
      apb_write(A_STATUS, 32'hFFFF_FFFF);
    end
  end
  require(model.n_unmuted_lanes > settings * 10, "unmuted lanes");
endtask

// Divisor and decimation changes on the fly between the three settings of section 6, each
// PDM_CLK and DECIM pair written back to back, a few clocks apart or far apart (so the first
// write's restart is served, or replaced by the second's request)
task automatic case_onfly(input int count);
  bit [31:0] pdm_clk_words[3] = '{PDM_CLK_DEFAULT, PDM_CLK_DEFAULT, PDM_CLK_D12};
  bit [31:0] decim_words[3] = '{DECIM_DEFAULT, DECIM_K48_R32, DECIM_K48_R43};
  int gains[3] = '{4, 0, GAIN_K48_R43};
  longint unmuted_at[3] = '{0, 0, 0};
  int setting = SET_DEFAULT;
  set_sources(F_TONE_A, F_TONE_B_D12);
  set_mic_delays(12, 1'b0);  // the same drive delays serve DIV 12 and DIV 16
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_IRQ_ENABLE, 32'h1);
  start_run(ch_en_all[7:4]);
  run_sets_irq(45);
  for (int n = 0; n < count; n++) begin
    int next, gap;
    longint lanes_before;
    do next = $urandom_range(2); while (next == setting);
    wait_clocks($urandom_range(2000));
    gap = $urandom_range(3);
    if (pdm_clk_words[next] != pdm_clk_words[setting] || gap == 0)
      apb_write(A_PDM_CLK, pdm_clk_words[next]);
    case (gap)
      0, 1: ;  // the next transfer
      2: wait_clocks($urandom_range(16));
      default: wait_clocks($urandom_range(3000));
    endcase
    apb_write(A_DECIM, decim_words[next]);
    apb_write(A_FILTER, filter_word(1'($urandom), gains[next]));
    setting = next;
    lanes_before = model.n_unmuted_lanes;
    run_sets_irq(44 + $urandom_range(12));
    unmuted_at[setting] += model.n_unmuted_lanes - lanes_before;
  end
  drain_fifo();
  require(model.n_restarts > count, "restarts");
  for (int k = 0; k < 3; k++)
    require(unmuted_at[k] > 0, $sformatf("unmuted lanes at setting %0d", k));
  require(pdm_min_high >= 6 && pdm_min_low >= 6, "no m_pdm_clk phase below DIV_old / 2 = 6");
  $display("MEASURE pdm_onfly_clk_min_high_clocks %0d", pdm_min_high);
  $display("MEASURE pdm_onfly_clk_min_low_clocks %0d", pdm_min_low);
endtask

// Waits until a set is scheduled and returns the edge of its push into the FIFO (the edge
// after V(m), section 6).
task automatic next_push_edge(output longint push_edge);
  while (model.sets.size() == 0 || model.sets[0].at_edge - model.edge_count < 8) @(negedge clk);
  push_edge = model.sets[0].at_edge + 1;
endtask

// FIFO_CTRL.FLUSH whose write completes one edge before, on and one edge after a set's push
// (section 7), with the FIFO part full or full, each followed back to back by two
// FIFO_STATUS reads; then OVERRUN and the FIFO contents are checked by the model.
task automatic case_flush_edge(input int count);
  bit [31:0] value;
  set_sources(F_TONE_A, F_DC_NEG);
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_FIFO_CTRL, 32'd4);
  apb_write(A_IRQ_ENABLE, 32'h3);
  start_run(ch_en_all[7:4]);
  wait_sets(45);
  for (int n = 0; n < count; n++) begin
    longint push_edge;
    int offset;
    bit fill;
    offset = n % 3 - 1;
    fill   = (n / 3) % 2;
    if (fill) while (model.fifo.size() != FIFO_DEPTH) @(negedge clk);
    else if (model.fifo.size() > FIFO_DEPTH / 2) drain_fifo();
    next_push_edge(push_edge);
    wait_for_write_edge(push_edge + offset);
    apb_write_reads_b2b(A_FIFO_CTRL, 32'h0000_0104, A_FIFO_STATUS, 2);
    apb_read(A_STATUS, value);
    apb_write(A_STATUS, 32'h100);
    apb_write(A_IRQ_STATUS, 32'h7);
    if (n % 4 == 1) drain_fifo();
  end
  wait_sets(FIFO_DEPTH / 2);
  drain_fifo();
  require(model.n_flush_on_push >= count / 3, "flushes on the edge of a push");
  require(model.n_flush_on_full_push >= count / 6,
          "flushes on the edge of a push into a full FIFO");
endtask

// Restart and stop requests served exactly on the edge V(m) of a set (section 4.1), one
// period before it, one period after it and on the window boundary that ends its window.
// DIV is chosen so that V(m) is a period boundary: (6 + LAT) a multiple of DIV.
task automatic case_restart_edge(input int count);
  localparam int R_DECIM = 32;
  int div = 0;
  for (int cand = 254; cand >= 8; cand -= 2) if ((FRAME_DELAY + LAT) % cand == 0) div = cand;
  if (div == 0) begin
    fail("no legal DIV puts a set on a period boundary");
    return;
  end
  $display("restart_edge: DIV %0d, R %0d, (6 + LAT) = %0d", div, R_DECIM, FRAME_DELAY + LAT);
  set_sources(F_TONE_A, F_SWEEP);
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_PDM_CLK, pdm_clk_word(div, div / 2, 0));
  set_mic_delays(div, 1'b0);
  apb_write(A_DECIM, R_DECIM);
  apb_write(A_IRQ_ENABLE, 32'h1);
  start_run(ch_en_all[7:4]);
  wait_sets(42);
  for (int n = 0; n < count; n++) begin
    longint set_edge, write_edge;
    int kind;
    kind = n % 7;
    // the next set comes one window after the one on m_valid now (D = 1)
    @(negedge clk);
    while (!model.valid_o) @(negedge clk);
    set_edge = model.edge_count + R_DECIM * div;
    case (kind)
      0, 1: write_edge = set_edge - div / 2;  // served at V(m)
      2, 3: write_edge = set_edge - 1;  // the last edge that is still served at V(m)
      4: write_edge = set_edge - div - div / 2;  // served one period before V(m)
      5: write_edge = set_edge;  // served one period after V(m)
      default: write_edge = set_edge - LAT - FRAME_DELAY - div / 2;  // the window's boundary
    endcase
    $display("restart_edge %0d: kind %0d, write completes at edge %0d, set due at edge %0d", n,
             kind, write_edge, set_edge);
    wait_for_write_edge(write_edge);
    if (kind % 2 == 0) apb_write(A_DECIM, R_DECIM);  // restart, same value
    else begin
      apb_write(A_CTRL, {24'd0, ch_en_all[7:4], 4'h0});  // stop
      wait_clocks($urandom_range(200));
      start_run(ch_en_all[7:4]);
    end
    run_sets_irq(42);
  end
  drain_fifo();
  require(model.n_serve_on_set >= (4 * count) / 7 - 1, "requests served on the edge of a set");
  require(model.n_serve_on_window >= count / 7, "requests served on a window boundary");
endtask

// STATUS.MUTED read on every clock (back-to-back reads, every other clock, in two passes
// one clock apart) around the end of the mute after a restart and after a channel start at
// a window boundary, at the default and the 48 kHz-class setting; the model gives the
// exact clock (section 5.7) and the bench counts the changes it saw between two reads.
task automatic case_muted_edge();
  int set_clocks;
  report_muted = 1'b1;
  set_sources(F_TONE_A, F_TONE_B);
  apb_write(A_SETTLE, 32'd40);
  for (int pass = 0; pass < 4; pass++) begin
    longint base;
    if (pass == 2) begin
      apb_write(A_PDM_CLK, PDM_CLK_D12);
      set_mic_delays(12, 1'b0);
      apb_write(A_DECIM, DECIM_K48_R43);
    end
    set_clocks = (pass < 2) ? 1136 : 1032;
    start_run(ch_en_all[7:4]);
    base = model.n_sets;
    while (model.n_sets < base + 37) @(negedge clk);
    wait_clocks(pass % 2);
    apb_reads_b2b(A_STATUS, 2 * set_clocks);
    // a channel start at a window boundary: channel 1 off for a whole window, then on
    apb_write(A_CTRL, {24'd0, ch_en_all[7:4] & 4'hD, 4'h1});
    wait_clocks(2 * set_clocks);
    apb_write(A_CTRL, {24'd0, ch_en_all[7:4], 4'h1});
    base = model.n_sets;
    while (model.n_sets < base + 37) @(negedge clk);
    wait_clocks(pass % 2);
    apb_reads_b2b(A_STATUS, 2 * set_clocks);
    drain_fifo();
    apb_write(A_CTRL, {24'd0, ch_en_all[7:4], 4'h0});
    wait_clocks(200);
  end
  $display("MEASURE pdm_muted_changes_seen %0d (between STATUS reads two clocks apart)",
           muted_changes_seen);
  require(muted_changes_seen >= 8, "MUTED falls inside the read bursts");
endtask

// ---------------------------------------------------------------------------------------
// One-clock hard resets. A reset is complete with rst_n sampled low at one edge only
// (section 9, common conventions section 1): every register at its reset value of section
// 8, the pins of section 9, the FIFO empty; the values checked here are the page's.

// Pins of section 9 in the clock the call is made in and the clocks after it, `clocks` in all
task automatic expect_reset_pins(input int clocks, input string when);
  for (int k = 0; k < clocks; k++) begin
    if (k > 0) @(negedge clk);
    if (m_pdm_clk !== 1'b0)
      fail($sformatf("%s, clock %0d: m_pdm_clk %b, spec 0", when, k, m_pdm_clk));
    if (m_valid !== 1'b0) fail($sformatf("%s, clock %0d: m_valid %b, spec 0", when, k, m_valid));
    if (m_ch !== '0) fail($sformatf("%s, clock %0d: m_ch 0x%0h, spec 0", when, k, m_ch));
    if (irq !== 1'b0) fail($sformatf("%s, clock %0d: irq %b, spec 0", when, k, irq));
  end
endtask

// Every register's reset value of section 8, the FIFO empty (FIFO_DATA reads refused)
task automatic expect_reset_registers(input string when);
  bit [31:0] value;
  expect_reg(A_ID, 32'h5044_0100, {when, ": ID"});
  expect_reg(A_CTRL, (NCH == 4) ? 32'h0000_00F0 : 32'h0000_0030, {when, ": CTRL"});
  expect_reg(A_PDM_CLK, 32'h0000_0810, {when, ": PDM_CLK"});
  expect_reg(A_DECIM, 32'h0000_0047, {when, ": DECIM"});
  expect_reg(A_FILTER, 32'h0000_040A, {when, ": FILTER"});
  expect_reg(A_SETTLE, 32'h0000_0100, {when, ": SETTLE"});
  expect_reg(A_STATUS, 32'h000F_0000, {when, ": STATUS"});
  expect_reg(A_IRQ_ENABLE, 32'h0, {when, ": IRQ_ENABLE"});
  expect_reg(A_IRQ_STATUS, 32'h0, {when, ": IRQ_STATUS"});
  expect_reg(A_FIFO_CTRL, 32'h0000_0008, {when, ": FIFO_CTRL"});
  expect_reg(A_FIFO_STATUS, 32'h0000_0100, {when, ": FIFO_STATUS"});
  expect_reg(A_CONFIG, {16'd0, 8'(FIFO_DEPTH), 4'd0, 4'(NCH)}, {when, ": CONFIG"});
  apb_read(A_FIFO_DATA0, value, 1);
  if (value !== 32'd0) fail($sformatf("%s: refused FIFO_DATA0 read gives 0x%08x", when, value));
  if (NCH == 4) apb_read(A_FIFO_DATA1, value, 1);
endtask

// rst_n low for one clock, sampled low at edge `reset_edge` of the model's count and high at
// the next; returns in the clock after the reset edge, with the state seen in the clock
// before it. The APB is idle: every caller is between transfers.
task automatic reset_one_clock_at(input longint reset_edge, output bit lanes_set,
                                  output bit fifo_held, output bit irq_high,
                                  output bit pdm_clk_high);
  longint edges_before;
  @(negedge clk);
  while (model.edge_count < reset_edge - 1) @(negedge clk);
  if (model.edge_count != reset_edge - 1)
    fail($sformatf(
         "bench timing: edge %0d passed, reset at %0d missed", model.edge_count, reset_edge));
  lanes_set = (m_ch !== '0);
  fifo_held = (model.fifo.size() != 0);
  irq_high = (irq === 1'b1);
  pdm_clk_high = (m_pdm_clk === 1'b1);
  edges_before = reset_edges;
  rst_n = 1'b0;
  @(negedge clk);
  rst_n = 1'b1;
  if (reset_edges != edges_before + 1 || model.edge_count != reset_edge)
    fail($sformatf(
         "bench timing: reset of %0d edges ending at edge %0d, planned one at %0d",
         reset_edges - edges_before,
         model.edge_count,
         reset_edge
         ));
endtask

// Both microphones at full scale, HPF bypassed, GAIN 4, CH_EN 3, 45 sets: the set
// on m_ch is the model's (section 5.5: 220243 x 2^4 / 2^7 rounds to 27530 = 0x6B8A on both
// lanes); then rst_n low for one clock and 20 clocks of reset pins, the registers' reset
// values, and the same run again checked against the model.
task automatic case_reset1_fullscale();
  bit lanes_set, fifo_held, irq_high, pdm_clk_high;
  set_sources(SRC_ONE, SRC_ONE);
  for (int run = 0; run < 2; run++) begin
    apb_write(A_SETTLE, 32'd40);
    apb_write(A_FILTER, 32'h0000_041A);
    apb_write(A_CTRL, 32'h0000_0031);
    wait_sets(45);
    @(negedge clk);
    $display("reset1_fullscale run %0d: m_ch 0x%08h, model 0x%08h", run, m_ch, model.mch_o[31:0]);
    if (m_ch[31:0] !== model.mch_o[31:0])
      fail($sformatf("m_ch 0x%08h after 45 sets, model 0x%08h", m_ch, model.mch_o[31:0]));
    if (model.mch_o[31:0] !== 32'h6B8A_6B8A)
      fail($sformatf("model set 0x%08h, section 5.5 gives 0x6B8A6B8A", model.mch_o[31:0]));
    if (run == 1) break;
    reset_one_clock_at(model.edge_count + 2, lanes_set, fifo_held, irq_high, pdm_clk_high);
    require(lanes_set && fifo_held, "a reset with the lanes and the FIFO not at reset values");
    expect_reset_pins(20, "after a one-clock reset");
    expect_reset_registers("after a one-clock reset");
  end
  drain_fifo();
  require(reset_edges == 7, "one reset of one clock after the bench's two of three");
endtask

// One-clock resets at phases drawn from the bench's seed, on the default, the DIV 8 / R 32
// and the 48 kHz-class setting, each with the lanes non-zero, the FIFO holding sets (part
// drained, after an overrun) and irq high: on the edge V(m) of a set, on its push edge
// V(m) + 1, on its frame edge F(m), inside its MAC sweep, while the integrators run, on the
// window boundary. Each is followed by the reset pins and registers, then a new run whose
// stream and FIFO reads the model checks.
localparam int RESET_KINDS = 6;
task automatic case_reset1(input int count);
  int kind_seen[RESET_KINDS];
  int lanes_seen = 0, fifo_seen = 0, irq_seen = 0, pdm_high_seen = 0, pdm_low_seen = 0;
  longint lanes_before, words_before;
  for (int k = 0; k < RESET_KINDS; k++) kind_seen[k] = 0;
  for (int n = 0; n <= count; n++) begin
    int setting, kind, set_clocks, drained;
    longint set_edge, reset_edge;
    bit lanes_set, fifo_held, irq_high, pdm_clk_high;
    setting = (n / RESET_KINDS + n) % 3;
    kind = n % RESET_KINDS;
    lanes_before = model.n_unmuted_lanes;
    words_before = fifo_word_checks;
    if (setting == SET_DEFAULT) begin
      set_sources(F_TONE_A, F_TONE_B);
      set_mic_delays(16, 1'b0);
      apb_write(A_FILTER, filter_word(1'($urandom), 4));
      set_clocks = 1136;
    end else if (setting == SET_K48_R43) begin
      set_sources(F_TONE_A_D12, F_TONE_B_D12);
      apb_write(A_PDM_CLK, PDM_CLK_D12);
      set_mic_delays(12, 1'b0);
      apb_write(A_DECIM, DECIM_K48_R43);
      apb_write(A_FILTER, filter_word(1'($urandom), GAIN_K48_R43));
      set_clocks = 1032;
    end else begin
      set_sources(F_TONE_A, F_DC_NEG);
      apb_write(A_PDM_CLK, pdm_clk_word(8, 4, 0));
      set_mic_delays(8, 1'b0);
      apb_write(A_DECIM, 32'd32);
      apb_write(A_FILTER, filter_word(1'($urandom), 0));
      set_clocks = 256;
    end
    apb_write(A_SETTLE, 32'd40);
    apb_write(A_FIFO_CTRL, 32'($urandom_range(1, FIFO_DEPTH / 2)));
    apb_write(A_IRQ_ENABLE, 32'h7);
    start_run(ch_en_all[7:4]);
    wait_sets(41 + $urandom_range(4));
    // part of the FIFO read (checked by the model), at least one set left in it
    drained = $urandom_range(1, FIFO_DEPTH - 1);
    for (int s = 0; s < drained; s++) begin
      bit [31:0] value;
      if (NCH == 4) apb_read(A_FIFO_DATA0, value);
      apb_read((NCH == 4) ? A_FIFO_DATA1 : A_FIFO_DATA0, value);
    end
    require(model.n_unmuted_lanes > lanes_before && fifo_word_checks > words_before, $sformatf(
            "run %0d: unmuted lanes and FIFO reads", n));
    if (n == count) break;
    // the next set after the one on m_valid now comes set_clocks later
    @(negedge clk);
    while (!model.valid_o) @(negedge clk);
    set_edge = model.edge_count + set_clocks;
    case (kind)
      0: reset_edge = set_edge;  // the set is loaded on this edge
      1: reset_edge = set_edge + 1;  // m_valid high before it: the push edge
      2: reset_edge = set_edge - LAT + 1 + $urandom_range(LAT - 2);  // inside the MAC sweep
      3: reset_edge = set_edge - LAT;  // the frame edge F(m)
      4: reset_edge = model.edge_count + 2 + $urandom_range(set_clocks - LAT - 3);  // integrating
      default: reset_edge = set_edge - LAT - FRAME_DELAY;  // the window boundary E_r((m + 1) R)
    endcase
    $display("reset1 %0d: setting %0d, kind %0d, reset at edge %0d, set due at edge %0d", n,
             setting, kind, reset_edge, set_edge);
    reset_one_clock_at(reset_edge, lanes_set, fifo_held, irq_high, pdm_clk_high);
    kind_seen[kind]++;
    lanes_seen += lanes_set;
    fifo_seen += fifo_held;
    irq_seen += irq_high;
    pdm_high_seen += pdm_clk_high;
    pdm_low_seen += !pdm_clk_high;
    expect_reset_pins(20, $sformatf("reset1 %0d", n));
    expect_reset_registers($sformatf("reset1 %0d", n));
  end
  drain_fifo();
  for (int k = 0; k < RESET_KINDS; k++)
    require(kind_seen[k] > 0, $sformatf("one-clock reset of kind %0d", k));
  require(lanes_seen == count && fifo_seen == count, "every reset with lanes and FIFO set");
  require(irq_seen > 0, "a reset with irq high");
  require(pdm_high_seen > 0 && pdm_low_seen > 0, "resets with m_pdm_clk high and low");
  require(reset_edges == 6 + count, "every reset in the case one clock long");
endtask

// The first reset out of the random initial state, one clock long (+first_reset=1): the
// reset pins and registers, then a run at DIV 8 / R 32 checked against the model.
task automatic case_first_reset();
  longint lanes_before;
  require(reset_edges == 1, "a first reset of one clock, and no other (+first_reset=1)");
  expect_reset_pins(20, "after the first reset");
  expect_reset_registers("after the first reset");
  lanes_before = model.n_unmuted_lanes;
  set_sources(F_TONE_A, F_SWEEP);
  apb_write(A_PDM_CLK, pdm_clk_word(8, 4, 0));
  set_mic_delays(8, 1'b0);
  apb_write(A_DECIM, 32'd32);
  apb_write(A_SETTLE, 32'd40);
  apb_write(A_FIFO_CTRL, 32'd4);
  apb_write(A_IRQ_ENABLE, 32'h1);
  start_run(ch_en_all[7:4]);
  run_sets_irq(60);
  drain_fifo();
  require(model.n_unmuted_lanes > lanes_before, "unmuted lanes after the first reset");
  require(fifo_word_checks > 0, "FIFO reads after the first reset");
endtask

task automatic run_case(input string name);
  longint sets;
  int count;
  if (!$value$plusargs("sets=%d", sets)) sets = 300;
  if (!$value$plusargs("count=%d", count)) count = 40;
  set_mic_delays(16, 1'b0);
  case (name)
    "basic": case_stream(SET_DEFAULT, 1'b0, sets);
    "k48": case_stream(SET_K48_R32, 1'b0, sets);
    "k48_r43": case_stream(SET_K48_R43, 1'b0, sets);
    "snr_default": case_stream(SET_DEFAULT, 1'b1, sets);
    "snr_k48": case_stream(SET_K48_R32, 1'b1, sets);
    "snr_k48_r43": case_stream(SET_K48_R43, 1'b1, sets);
    "onfly": case_onfly(count);
    "flush_edge": case_flush_edge(count);
    "restart_edge": case_restart_edge(count);
    "muted_edge": case_muted_edge();
    "reset1_fullscale": case_reset1_fullscale();
    "reset1": case_reset1(count);
    "first_reset": case_first_reset();
    "response": case_response();
    "regs": case_regs();
    "restart": case_restart(count);
    "reset": case_reset(count);
    "fifo": case_fifo();
    "stuck": case_stuck();
    "chen": case_chen(count);
    "stimuli": case_stimuli();
    "random": case_random(count);
    default: fail({"unknown case ", name});
  endcase
endtask
