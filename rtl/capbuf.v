// Capture record of NUM_CHANNELS channels: BUF_DEPTH instants {x1, x0} (x1 holds channels 1
// and up) in two 1024-word SRAM halves (address bit 10 selects the half), written at a
// wrapping pointer from ARM until 2048 - PRETRIG instants from the trigger sample on are in,
// then read back by record index. Readback: rd_valid and the word follow rd_req by 2 clocks.
`include "loran_delay_defs.vh"

module capbuf #(
    parameter integer BUF_DEPTH    = `LD_BUF_DEPTH,
    parameter integer NUM_CHANNELS = 2
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          soft_reset,
    input  wire                          arm,
    // The port name is the specification's; Verilator only renames it in its C++ model.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                          abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire [                  10:0] cfg_pretrig,
    input  wire                          s_valid,
    input  wire [                   7:0] s_x0,
    input  wire [8*(NUM_CHANNELS-1)-1:0] s_x1,
    input  wire                          s_trig,
    output wire                          capturing,
    output wire                          rec_done,
    output wire                          rec_valid,
    input  wire                          rd_req,
    input  wire [                  10:0] rd_index,
    output wire                          rd_valid,
    output wire [                   7:0] rd_x0,
    output wire [8*(NUM_CHANNELS-1)-1:0] rd_x1
);

  // The address split over two 1024-word macros is built for exactly 2048 instants, and the
  // halves exist 16 bits wide (two channels) and 32 bits wide (four).
  localparam integer CHANNELS_TWO = 2;
  localparam integer CHANNELS_FOUR = 4;

  generate
    if (BUF_DEPTH != `LD_BUF_DEPTH) begin : gen_bad_buf_depth
      capbuf_illegal_buf_depth u_illegal_buf_depth ();
    end
    if (NUM_CHANNELS != CHANNELS_TWO && NUM_CHANNELS != CHANNELS_FOUR) begin : gen_bad_channels
      capbuf_illegal_num_channels u_illegal_num_channels ();
    end
  endgenerate

  localparam integer ADDR_WIDTH = 11;
  localparam integer MACRO_ADDR_WIDTH = 10;
  localparam integer SAMPLE_W = `LD_SAMPLE_BITS;
  localparam integer REC_W = SAMPLE_W * NUM_CHANNELS;

  // Capture control
  reg                   capturing_reg;
  reg                   capturing_next;
  reg                   triggered_reg;
  reg                   triggered_next;
  reg  [ADDR_WIDTH-1:0] wr_ptr_reg;
  reg  [ADDR_WIDTH-1:0] wr_ptr_next;
  reg  [ADDR_WIDTH-1:0] start_reg;
  reg  [ADDR_WIDTH-1:0] start_next;
  reg  [ADDR_WIDTH-1:0] pretrig_reg;
  reg  [ADDR_WIDTH-1:0] pretrig_next;
  reg                   rec_done_reg;
  reg                   rec_done_next;
  reg                   rec_valid_reg;
  reg                   rec_valid_next;

  // Readback pipeline: the request and its macro address are registered (stage 1), the
  // macro is read from flops on the next clock, and its output is valid in the one after.
  reg                   rd_pend_reg;
  reg  [ADDR_WIDTH-1:0] rd_addr_reg;
  reg                   rd_valid_reg;
  reg                   rd_bank_reg;

  // ---------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------
  wire                  stop = soft_reset | abort;
  wire                  wr_en = s_valid & capturing_reg & ~stop;
  wire [ADDR_WIDTH-1:0] wr_addr = wr_ptr_reg;
  wire [ADDR_WIDTH-1:0] wr_addr_inc = wr_ptr_reg + 1'b1;
  wire                  wr_trig = wr_en & s_trig & ~triggered_reg;
  // The record starts PRETRIG pairs before the trigger sample, modulo the depth.
  wire [ADDR_WIDTH-1:0] trig_start = wr_addr - pretrig_reg;
  wire [ADDR_WIDTH-1:0] record_start = wr_trig ? trig_start : start_reg;
  // 2048 - PRETRIG pairs from the trigger on end just before the record start.
  wire                  wr_last = wr_en & (wr_trig | triggered_reg) & (wr_addr_inc == record_start);

  always @* begin
    capturing_next = capturing_reg;
    triggered_next = triggered_reg;
    wr_ptr_next    = wr_ptr_reg;
    start_next     = start_reg;
    pretrig_next   = pretrig_reg;
    rec_done_next  = 1'b0;
    rec_valid_next = rec_valid_reg;
    if (stop) begin
      capturing_next = 1'b0;
      rec_valid_next = 1'b0;
    end else if (arm) begin
      capturing_next = 1'b1;
      triggered_next = 1'b0;
      wr_ptr_next    = {ADDR_WIDTH{1'b0}};
      pretrig_next   = cfg_pretrig;
      rec_valid_next = 1'b0;
    end else if (wr_en) begin
      wr_ptr_next = wr_addr_inc;
      if (wr_trig) begin
        triggered_next = 1'b1;
        start_next     = trig_start;
      end
      if (wr_last) begin
        capturing_next = 1'b0;
        rec_done_next  = 1'b1;
        rec_valid_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      capturing_reg <= 1'b0;
      triggered_reg <= 1'b0;
      wr_ptr_reg    <= {ADDR_WIDTH{1'b0}};
      start_reg     <= {ADDR_WIDTH{1'b0}};
      pretrig_reg   <= {ADDR_WIDTH{1'b0}};
      rec_done_reg  <= 1'b0;
      rec_valid_reg <= 1'b0;
    end else begin
      capturing_reg <= capturing_next;
      triggered_reg <= triggered_next;
      wr_ptr_reg    <= wr_ptr_next;
      start_reg     <= start_next;
      pretrig_reg   <= pretrig_next;
      rec_done_reg  <= rec_done_next;
      rec_valid_reg <= rec_valid_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------
  // Reads come only while not capturing, so they never meet a write; should one arrive
  // anyway, the write keeps the port and the read's data is not defined.
  wire rd_access = rd_pend_reg & ~wr_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pend_reg  <= 1'b0;
      rd_valid_reg <= 1'b0;
    end else begin
      rd_pend_reg  <= rd_req;
      rd_valid_reg <= rd_pend_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_req) rd_addr_reg <= start_reg + rd_index;
    if (rd_pend_reg) rd_bank_reg <= rd_addr_reg[ADDR_WIDTH-1];
  end

  // ---------------------------------------------------------------------------------------
  // Macros: bit 10 of the address selects the half, each half sees only its own accesses
  // ---------------------------------------------------------------------------------------
  wire [ADDR_WIDTH-1:0] mem_addr = wr_en ? wr_addr : rd_addr_reg;
  wire                  mem_access = wr_en | rd_access;
  wire                  mem_req_lo = mem_access & ~mem_addr[ADDR_WIDTH-1];
  wire                  mem_req_hi = mem_access & mem_addr[ADDR_WIDTH-1];
  wire [     REC_W-1:0] mem_wdata = {s_x1, s_x0};
  wire [     REC_W-1:0] rdata_lo;
  wire [     REC_W-1:0] rdata_hi;

  sram_1p_1024xw #(
      .DATA_WIDTH(REC_W)
  ) u_ram_lo (
      .clk  (clk),
      .req  (mem_req_lo),
      .we   (wr_en),
      .addr (mem_addr[MACRO_ADDR_WIDTH-1:0]),
      .wdata(mem_wdata),
      .rdata(rdata_lo)
  );

  sram_1p_1024xw #(
      .DATA_WIDTH(REC_W)
  ) u_ram_hi (
      .clk  (clk),
      .req  (mem_req_hi),
      .we   (wr_en),
      .addr (mem_addr[MACRO_ADDR_WIDTH-1:0]),
      .wdata(mem_wdata),
      .rdata(rdata_hi)
  );

  wire [REC_W-1:0] rd_word = rd_bank_reg ? rdata_hi : rdata_lo;

  assign capturing = capturing_reg;
  // Likewise no record-complete event for a record the same pulse discards.
  assign rec_done  = rec_done_reg & ~stop;
  // The record is gone from the clock of the abort or soft-reset pulse, the clock on which
  // meas_ctrl already reports IDLE, so a record-ready status never flickers after an abort.
  assign rec_valid = rec_valid_reg & ~stop;
  assign rd_valid  = rd_valid_reg;
  assign rd_x0     = rd_word[7:0];
  assign rd_x1     = rd_word[REC_W-1:SAMPLE_W];

endmodule
