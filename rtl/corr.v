// Real-time cross-correlator over lags -MAX_LAG..+MAX_LAG for NUM_PAIRS pairs (channel p against
// channel 0): sample history in a one-port SRAM, one lag a clock through NUM_PAIRS multiply-
// accumulate lanes in lockstep into two accumulator SRAM banks split by lag parity, window
// sequencing, the final sweep streamed to the peak finders, and readback of the result.
`include "loran_delay_defs.vh"

module corr #(
    parameter integer MAX_LAG    = `LD_MAX_LAG,
    parameter integer HIST_DEPTH = `LD_HIST_DEPTH,
    parameter integer WINDOW_MAX = `LD_WINDOW_MAX,
    parameter integer ACC_WIDTH  = `LD_ACC_WIDTH,
    parameter integer NUM_PAIRS  = 1
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           soft_reset,
    // The specified port name is also a C library symbol; Verilator only renames it.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                           abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire [                   10:0] cfg_window,
    input  wire                           s_valid,
    input  wire [                    7:0] s_x0,
    input  wire [        8*NUM_PAIRS-1:0] s_x1,
    input  wire                           s_trig,
    output wire                           primed,
    output wire                           busy,
    output wire                           win_done,
    output wire                           m_pk_valid,
    output wire [                    8:0] m_pk_index,
    output wire [ACC_WIDTH*NUM_PAIRS-1:0] m_pk_value,
    output wire                           m_pk_first,
    output wire                           m_pk_last,
    output wire                           acc_wr_valid,
    output wire [                    8:0] acc_wr_index,
    input  wire                           rd_req,
    input  wire [                    8:0] rd_index,
    output wire                           rd_valid,
    output wire [ACC_WIDTH*NUM_PAIRS-1:0] rd_data
);

  // The RAM plans (one pair: a 512x16 history and two 256x32 banks; three pairs: a 512x32
  // history and two banks of 256x32 + 256x48; 26-bit accumulators) are sized for these values
  // only; anything else must fail the build rather than misbehave.
  localparam integer PAIRS_ONE = 1;
  localparam integer PAIRS_THREE = 3;

  generate
    if (MAX_LAG != `LD_MAX_LAG) begin : gen_bad_max_lag
      corr_illegal_max_lag u_illegal ();
    end
    if (HIST_DEPTH != `LD_HIST_DEPTH) begin : gen_bad_hist_depth
      corr_illegal_hist_depth u_illegal ();
    end
    if (WINDOW_MAX != `LD_WINDOW_MAX) begin : gen_bad_window_max
      corr_illegal_window_max u_illegal ();
    end
    if (ACC_WIDTH != `LD_ACC_WIDTH) begin : gen_bad_acc_width
      corr_illegal_acc_width u_illegal ();
    end
    if (NUM_PAIRS != PAIRS_ONE && NUM_PAIRS != PAIRS_THREE) begin : gen_bad_num_pairs
      corr_illegal_num_pairs u_illegal ();
    end
  endgenerate

  localparam HIST_AW = 9;
  localparam LAG_W = 9;
  localparam BANK_AW = 8;
  localparam BANK_DW = 32;
  localparam BANK_HI_DW = 48;
  localparam SAMPLE_W = `LD_SAMPLE_BITS;
  // History word: the samples of one instant, x0 in the low lane. Lag word: one ACC_WIDTH lane
  // per pair from bit 0 up, bits 31:0 in the 256x32 bank macro, bits 79:32 in its 256x48.
  localparam HIST_W = SAMPLE_W * (NUM_PAIRS + 1);
  localparam LANES_W = ACC_WIDTH * NUM_PAIRS;
  localparam WORD_W = (NUM_PAIRS == PAIRS_ONE) ? BANK_DW : BANK_DW + BANK_HI_DW;
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam SWEEP_W = 10;
  localparam PRIME_W = 9;

  localparam integer LAST_LAG_INT = 2 * MAX_LAG;
  localparam [LAG_W-1:0] LAST_LAG = LAST_LAG_INT[LAG_W-1:0];
  localparam [PRIME_W-1:0] PRIME_SAMPLES = `LD_PRIME_SAMPLES;
  // History offsets from the newest sample n: x0[n - MAX_LAG], then x1[n - 2 MAX_LAG] upwards.
  localparam [HIST_AW-1:0] X0_BACK = MAX_LAG[HIST_AW-1:0];
  localparam [HIST_AW-1:0] X1_FROM_X0 = MAX_LAG[HIST_AW-1:0];

  // History port sequence of one sample period; each state names what the port does in it.
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_WRITE = 2'd1;
  localparam [1:0] SEQ_X0 = 2'd2;
  localparam [1:0] SEQ_X1 = 2'd3;

  wire               kill = abort | soft_reset;

  // ---------------------------------------------------------------------------------------
  // Priming: a saturating count of samples written since the hard or soft reset. A sample on
  // the clock of a soft reset is written but not counted.
  reg  [PRIME_W-1:0] prime_count_reg;
  reg  [PRIME_W-1:0] prime_count_next;
  reg                primed_reg;
  wire               primed_next = (prime_count_next == PRIME_SAMPLES);

  always @* begin
    prime_count_next = prime_count_reg;
    if (soft_reset) prime_count_next = {PRIME_W{1'b0}};
    else if (s_valid && (prime_count_reg != PRIME_SAMPLES))
      prime_count_next = prime_count_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prime_count_reg <= {PRIME_W{1'b0}};
      primed_reg      <= 1'b0;
    end else begin
      prime_count_reg <= prime_count_next;
      primed_reg      <= primed_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Window: sweep j of W runs on the j-th sample from the trigger sample on. The last-sweep
  // index (W - 1) mod 1024 is kept in 10 bits, so W = 1024 needs no eleventh bit, a window
  // never exceeds WINDOW_MAX sweeps and the accumulators cannot overflow whatever cfg_window
  // holds.
  reg                busy_reg;
  reg                busy_next;
  reg  [SWEEP_W-1:0] sweep_count_reg;
  reg  [SWEEP_W-1:0] sweep_count_next;
  reg  [SWEEP_W-1:0] sweep_final_reg;
  reg  [SWEEP_W-1:0] sweep_final_next;
  reg                sweep_first_reg;
  reg                sweep_first_next;
  reg                sweep_last_reg;
  reg                sweep_last_next;
  reg                sweep_go_reg;
  reg                win_done_reg;
  wire               win_done_next;

  wire [SWEEP_W-1:0] window_last = cfg_window[SWEEP_W-1:0] - 1'b1;
  wire               win_start = s_valid & s_trig & ~busy_reg & primed_reg & ~kill;
  wire               sweep_more = s_valid & busy_reg & ~sweep_last_reg & ~kill;
  wire               sweep_launch = win_start | sweep_more;

  always @* begin
    busy_next        = busy_reg;
    sweep_count_next = sweep_count_reg;
    sweep_final_next = sweep_final_reg;
    sweep_first_next = sweep_first_reg;
    sweep_last_next  = sweep_last_reg;
    if (kill) begin
      busy_next        = 1'b0;
      sweep_first_next = 1'b0;
      sweep_last_next  = 1'b0;
    end else if (win_start) begin
      busy_next        = 1'b1;
      sweep_count_next = {SWEEP_W{1'b0}};
      sweep_final_next = window_last;
      sweep_first_next = 1'b1;
      sweep_last_next  = (window_last == {SWEEP_W{1'b0}});
    end else if (sweep_more) begin
      sweep_count_next = sweep_count_reg + 1'b1;
      sweep_first_next = 1'b0;
      sweep_last_next  = (sweep_count_next == sweep_final_reg);
    end else if (win_done_next) begin
      busy_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      sweep_count_reg <= {SWEEP_W{1'b0}};
      sweep_final_reg <= {SWEEP_W{1'b0}};
      sweep_first_reg <= 1'b0;
      sweep_last_reg  <= 1'b0;
      sweep_go_reg    <= 1'b0;
    end else begin
      busy_reg        <= busy_next;
      sweep_count_reg <= sweep_count_next;
      sweep_final_reg <= sweep_final_next;
      sweep_first_reg <= sweep_first_next;
      sweep_last_reg  <= sweep_last_next;
      sweep_go_reg    <= sweep_launch;
    end
  end

  // ---------------------------------------------------------------------------------------
  // History port: write of sample n, read of x0[n - 146], reads of x1[n - 292 + kk] for
  // kk = 0..292, one access a clock. The macro's controls come straight from flops.
  reg  [        1:0] seq_state_reg;
  reg  [        1:0] seq_state_next;
  reg  [  LAG_W-1:0] seq_lag_reg;
  reg  [  LAG_W-1:0] seq_lag_next;
  reg  [HIST_AW-1:0] wptr_reg;
  reg                hist_req_reg;
  reg                hist_req_next;
  reg                hist_we_reg;
  reg                hist_we_next;
  reg  [HIST_AW-1:0] hist_addr_reg;
  reg  [HIST_AW-1:0] hist_addr_next;
  reg  [ HIST_W-1:0] hist_wdata_reg;
  wire [ HIST_W-1:0] hist_rdata;

  always @* begin
    seq_state_next = seq_state_reg;
    seq_lag_next   = seq_lag_reg;
    hist_req_next  = 1'b0;
    hist_we_next   = 1'b0;
    hist_addr_next = hist_addr_reg;
    if (s_valid) begin
      // A strobe always takes the port for its write: every sample enters the history. At
      // the specified sample spacing the previous sweep has long finished.
      seq_state_next = SEQ_WRITE;
      hist_req_next  = 1'b1;
      hist_we_next   = 1'b1;
      hist_addr_next = wptr_reg;
    end else if (kill) begin
      seq_state_next = SEQ_IDLE;
    end else begin
      case (seq_state_reg)
        SEQ_WRITE: begin
          if (sweep_go_reg) begin
            seq_state_next = SEQ_X0;
            hist_req_next  = 1'b1;
            hist_addr_next = hist_addr_reg - X0_BACK;
          end else begin
            seq_state_next = SEQ_IDLE;
          end
        end
        SEQ_X0: begin
          seq_state_next = SEQ_X1;
          seq_lag_next   = {LAG_W{1'b0}};
          hist_req_next  = 1'b1;
          hist_addr_next = hist_addr_reg - X1_FROM_X0;
        end
        SEQ_X1: begin
          if (seq_lag_reg == LAST_LAG) begin
            seq_state_next = SEQ_IDLE;
          end else begin
            seq_lag_next   = seq_lag_reg + 1'b1;
            hist_req_next  = 1'b1;
            hist_addr_next = hist_addr_reg + 1'b1;
          end
        end
        default: seq_state_next = SEQ_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state_reg <= SEQ_IDLE;
      seq_lag_reg   <= {LAG_W{1'b0}};
      wptr_reg      <= {HIST_AW{1'b0}};
      hist_req_reg  <= 1'b0;
      hist_we_reg   <= 1'b0;
      hist_addr_reg <= {HIST_AW{1'b0}};
    end else begin
      seq_state_reg <= seq_state_next;
      seq_lag_reg   <= seq_lag_next;
      if (s_valid) wptr_reg <= wptr_reg + 1'b1;
      hist_req_reg  <= hist_req_next;
      hist_we_reg   <= hist_we_next;
      hist_addr_reg <= hist_addr_next;
    end
  end

  always @(posedge clk) begin
    if (s_valid) hist_wdata_reg <= {s_x1, s_x0};
  end

  generate
    if (NUM_PAIRS == PAIRS_ONE) begin : gen_hist_512x16
      sram_1p_512x16 u_hist (
          .clk  (clk),
          .req  (hist_req_reg),
          .we   (hist_we_reg),
          .addr (hist_addr_reg),
          .wdata(hist_wdata_reg),
          .rdata(hist_rdata)
      );
    end else begin : gen_hist_512x32
      sram_1p_512x32 u_hist (
          .clk  (clk),
          .req  (hist_req_reg),
          .we   (hist_we_reg),
          .addr (hist_addr_reg),
          .wdata(hist_wdata_reg),
          .rdata(hist_rdata)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Multiply-accumulate pipeline, one lag a clock. Stages of lag kk, with their clock counted
  // from the sample strobe (clock 0; history write on 1, x0 read on 2):
  //   A  3 + kk  history read of x1 (port sequence above)
  //   B  4 + kk  history data out; accumulator bank read of kk
  //   C  5 + kk  x1 registered; bank data out       -> product_reg, acc_reg
  //   D  6 + kk  product and accumulator registered -> sum_reg
  //   E  7 + kk  write-back of kk from sum_reg (and to peak in the last sweep)
  // The bank read of kk (B) and the write-back of kk - 3 (E) share a clock; 3 is odd, so
  // they always fall in different banks. Every pair's lane runs these stages on one clock:
  // lane 0 in the registers below, lanes 1 and up in their generate blocks.
  reg x0_load_reg;
  reg signed [SAMPLE_W-1:0] x0_reg;
  reg signed [SAMPLE_W-1:0] x1_reg;
  reg signed [PRODUCT_W-1:0] product_reg;
  reg [ACC_WIDTH-1:0] acc_reg;
  reg [ACC_WIDTH-1:0] sum_reg;

  reg b_valid_reg;
  reg c_valid_reg;
  reg d_valid_reg;
  reg e_valid_reg;
  reg [LAG_W-1:0] b_lag_reg;
  reg [LAG_W-1:0] c_lag_reg;
  reg [LAG_W-1:0] d_lag_reg;
  reg [LAG_W-1:0] e_lag_reg;
  reg pk_valid_reg;
  reg pk_first_reg;
  reg pk_last_reg;

  wire [BANK_DW-1:0] even_rdata;
  wire [BANK_DW-1:0] odd_rdata;
  wire [WORD_W-1:0] even_word;
  wire [WORD_W-1:0] odd_word;
  wire [LANES_W-1:0] bank_rdata;

  // Readback request, index and bank select, one clock apart.
  reg rb_req_reg;
  reg [LAG_W-1:0] rb_index_reg;
  reg rd_bank_reg;
  reg rd_valid_reg;

  // Every lane's stage registers and next values as vectors over the lane index.
  wire [SAMPLE_W*NUM_PAIRS-1:0] x_lanes;
  wire [SAMPLE_W*NUM_PAIRS-1:0] x_next;
  wire [PRODUCT_W*NUM_PAIRS-1:0] product_lanes;
  wire [PRODUCT_W*NUM_PAIRS-1:0] product_next;
  wire [LANES_W-1:0] acc_lanes;
  wire [LANES_W-1:0] acc_next;
  wire [LANES_W-1:0] sum_lanes;
  wire [LANES_W-1:0] sum_next;

  assign bank_rdata = c_lag_reg[0] ? odd_word[LANES_W-1:0] : even_word[LANES_W-1:0];

  wire pk_valid_next = d_valid_reg & sweep_last_reg & ~kill;

  assign win_done_next = e_valid_reg & (e_lag_reg == LAST_LAG) & sweep_last_reg & ~kill;

  always @(posedge clk) begin
    if (!rst_n) begin
      x0_load_reg  <= 1'b0;
      b_valid_reg  <= 1'b0;
      c_valid_reg  <= 1'b0;
      d_valid_reg  <= 1'b0;
      e_valid_reg  <= 1'b0;
      b_lag_reg    <= {LAG_W{1'b0}};
      c_lag_reg    <= {LAG_W{1'b0}};
      d_lag_reg    <= {LAG_W{1'b0}};
      e_lag_reg    <= {LAG_W{1'b0}};
      pk_valid_reg <= 1'b0;
      pk_first_reg <= 1'b0;
      pk_last_reg  <= 1'b0;
      win_done_reg <= 1'b0;
    end else begin
      x0_load_reg  <= (seq_state_reg == SEQ_X0);
      b_valid_reg  <= (seq_state_reg == SEQ_X1) & ~kill;
      c_valid_reg  <= b_valid_reg & ~kill;
      d_valid_reg  <= c_valid_reg & ~kill;
      e_valid_reg  <= d_valid_reg & ~kill;
      b_lag_reg    <= seq_lag_reg;
      c_lag_reg    <= b_lag_reg;
      d_lag_reg    <= c_lag_reg;
      e_lag_reg    <= d_lag_reg;
      pk_valid_reg <= pk_valid_next;
      pk_first_reg <= pk_valid_next & (d_lag_reg == {LAG_W{1'b0}});
      pk_last_reg  <= pk_valid_next & (d_lag_reg == LAST_LAG);
      win_done_reg <= win_done_next;
    end
  end

  // Pure datapath: no reset. Sweep 0 adds to zero instead of the bank word, so nothing uses a
  // word before this window wrote it.
  genvar lane;
  generate
    for (lane = 0; lane < NUM_PAIRS; lane = lane + 1) begin : gen_lane
      wire signed [SAMPLE_W-1:0] x_lane = x_lanes[SAMPLE_W*lane+:SAMPLE_W];
      wire [PRODUCT_W-1:0] product = product_lanes[PRODUCT_W*lane+:PRODUCT_W];
      wire [ACC_WIDTH-1:0] product_ext = {
        {(ACC_WIDTH - PRODUCT_W) {product[PRODUCT_W-1]}}, product
      };

      assign x_next[SAMPLE_W*lane+:SAMPLE_W] = hist_rdata[SAMPLE_W*(lane+1)+:SAMPLE_W];
      assign product_next[PRODUCT_W*lane+:PRODUCT_W] = x0_reg * x_lane;
      assign acc_next[ACC_WIDTH*lane+:ACC_WIDTH] = sweep_first_reg ? {ACC_WIDTH{1'b0}} :
          bank_rdata[ACC_WIDTH*lane+:ACC_WIDTH];
      assign sum_next[ACC_WIDTH*lane+:ACC_WIDTH] = acc_lanes[ACC_WIDTH*lane+:ACC_WIDTH] +
          product_ext;
    end

    for (lane = 1; lane < NUM_PAIRS; lane = lane + 1) begin : gen_extra_lane
      reg [ SAMPLE_W-1:0] x_reg;
      reg [PRODUCT_W-1:0] product_lane_reg;
      reg [ACC_WIDTH-1:0] acc_lane_reg;
      reg [ACC_WIDTH-1:0] sum_lane_reg;

      always @(posedge clk) begin
        x_reg            <= x_next[SAMPLE_W*lane+:SAMPLE_W];
        product_lane_reg <= product_next[PRODUCT_W*lane+:PRODUCT_W];
        acc_lane_reg     <= acc_next[ACC_WIDTH*lane+:ACC_WIDTH];
        sum_lane_reg     <= sum_next[ACC_WIDTH*lane+:ACC_WIDTH];
      end

      assign x_lanes[SAMPLE_W*lane+:SAMPLE_W]         = x_reg;
      assign product_lanes[PRODUCT_W*lane+:PRODUCT_W] = product_lane_reg;
      assign acc_lanes[ACC_WIDTH*lane+:ACC_WIDTH]     = acc_lane_reg;
      assign sum_lanes[ACC_WIDTH*lane+:ACC_WIDTH]     = sum_lane_reg;
    end
  endgenerate

  assign x_lanes[SAMPLE_W-1:0]        = x1_reg;
  assign product_lanes[PRODUCT_W-1:0] = product_reg;
  assign acc_lanes[ACC_WIDTH-1:0]     = acc_reg;
  assign sum_lanes[ACC_WIDTH-1:0]     = sum_reg;

  always @(posedge clk) begin
    if (x0_load_reg) x0_reg <= hist_rdata[SAMPLE_W-1:0];
    x1_reg      <= x_next[SAMPLE_W-1:0];
    product_reg <= product_next[PRODUCT_W-1:0];
    acc_reg     <= acc_next[ACC_WIDTH-1:0];
    sum_reg     <= sum_next[ACC_WIDTH-1:0];
  end

  // ---------------------------------------------------------------------------------------
  // Accumulator banks: lag kk at address kk/2 of the bank kk selects by its parity. Readback
  // is only asked for while no window runs, so it has both ports to itself. With three pairs
  // a bank is two macros side by side on the same request, address and write enable.
  wire               even_rd = b_valid_reg & ~sweep_first_reg & ~b_lag_reg[0];
  wire               odd_rd = b_valid_reg & ~sweep_first_reg & b_lag_reg[0];
  wire               even_wr = e_valid_reg & ~e_lag_reg[0];
  wire               odd_wr = e_valid_reg & e_lag_reg[0];
  // The readback request is registered (rb_req_reg, below) before it reaches the banks, so
  // that no path runs from the APB ports to a macro pin.
  wire               even_rb = rb_req_reg & ~rb_index_reg[0];
  wire               odd_rb = rb_req_reg & rb_index_reg[0];
  wire [BANK_AW-1:0] rd_addr = rb_req_reg ? rb_index_reg[LAG_W-1:1] : b_lag_reg[LAG_W-1:1];
  wire [BANK_AW-1:0] wr_addr = e_lag_reg[LAG_W-1:1];
  wire [ WORD_W-1:0] acc_wdata = {{(WORD_W - LANES_W) {1'b0}}, sum_lanes};
  wire               even_req = even_rd | even_wr | even_rb;
  wire               odd_req = odd_rd | odd_wr | odd_rb;
  wire [BANK_AW-1:0] even_addr = even_wr ? wr_addr : rd_addr;
  wire [BANK_AW-1:0] odd_addr = odd_wr ? wr_addr : rd_addr;

  sram_1p_256x32 u_acc_even (
      .clk  (clk),
      .req  (even_req),
      .we   (even_wr),
      .addr (even_addr),
      .wdata(acc_wdata[BANK_DW-1:0]),
      .rdata(even_rdata)
  );

  sram_1p_256x32 u_acc_odd (
      .clk  (clk),
      .req  (odd_req),
      .we   (odd_wr),
      .addr (odd_addr),
      .wdata(acc_wdata[BANK_DW-1:0]),
      .rdata(odd_rdata)
  );

  generate
    if (NUM_PAIRS == PAIRS_ONE) begin : gen_bank_32
      assign even_word = even_rdata;
      assign odd_word  = odd_rdata;
    end else begin : gen_bank_80
      wire [BANK_HI_DW-1:0] even_hi_rdata;
      wire [BANK_HI_DW-1:0] odd_hi_rdata;

      sram_1p_256x48 u_acc_even_hi (
          .clk  (clk),
          .req  (even_req),
          .we   (even_wr),
          .addr (even_addr),
          .wdata(acc_wdata[WORD_W-1:BANK_DW]),
          .rdata(even_hi_rdata)
      );

      sram_1p_256x48 u_acc_odd_hi (
          .clk  (clk),
          .req  (odd_req),
          .we   (odd_wr),
          .addr (odd_addr),
          .wdata(acc_wdata[WORD_W-1:BANK_DW]),
          .rdata(odd_hi_rdata)
      );

      assign even_word = {even_hi_rdata, even_rdata};
      assign odd_word  = {odd_hi_rdata, odd_rdata};
    end
  endgenerate

  // Readback: the request and index are registered, the bank takes them on the next clock
  // and its word is valid the clock after (rd_valid two clocks after rd_req), straight from
  // the macro through the bank select.
  always @(posedge clk) begin
    if (!rst_n) begin
      rb_req_reg   <= 1'b0;
      rd_valid_reg <= 1'b0;
    end else begin
      rb_req_reg   <= rd_req;
      rd_valid_reg <= rb_req_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_req) rb_index_reg <= rd_index;
    if (rb_req_reg) rd_bank_reg <= rb_index_reg[0];
  end

  wire [LANES_W-1:0] rd_word = rd_bank_reg ? odd_word[LANES_W-1:0] : even_word[LANES_W-1:0];

  // The words' upper bits are written as zero and never used; cfg_window bit 10 only ever
  // says W = 1024, which the 10-bit last-sweep index already covers.
  wire unused_bits = &{
    1'b0, even_word[WORD_W-1:LANES_W], odd_word[WORD_W-1:LANES_W], cfg_window[10]
  };

  // An abort or soft reset also masks the final-sweep stream and win_done on its own clock;
  // peak drops a sweep still in its pipeline on the same pulse, so a stopped window never
  // completes at peak or meas_ctrl, even on its last write-back.
  assign primed       = primed_reg;
  assign busy         = busy_reg;
  assign win_done     = win_done_reg & ~kill;
  assign m_pk_valid   = pk_valid_reg & ~kill;
  assign m_pk_index   = e_lag_reg;
  assign m_pk_value   = sum_lanes;
  assign m_pk_first   = pk_first_reg & ~kill;
  assign m_pk_last    = pk_last_reg & ~kill;
  assign acc_wr_valid = e_valid_reg;
  assign acc_wr_index = e_lag_reg;
  assign rd_valid     = rd_valid_reg;
  assign rd_data      = rd_word;

endmodule
