// pdm_rx FIR: a 56-word delay line per channel and one multiply-accumulate a clock over all
// channels and taps. A channel's line rotates by one word on each of its 56 MAC clocks, so
// the tap being read is always word 0 and no wide read multiplexer is needed. The 24 x 18
// multiplier is split in two 24 x 9 partial products, each stage one clock.
`include "pdm_rx_defs.vh"

module pdm_rx_fir #(
    parameter integer NCH = 2
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        restart,
    input  wire                        d2,
    // new samples from the combs
    input  wire                        x_valid,
    input  wire [                 1:0] x_ch,
    input  wire                        x_act,
    input  wire [`PD_FIR_IN_WIDTH-1:0] x_data,
    // start of the sweep over all channels
    input  wire                        mac_go,
    // accumulated output of one channel
    output wire                        acc_valid,
    output wire [                 1:0] acc_ch,
    output wire [   `PD_ACC_WIDTH-1:0] acc_out,
    // sweep state, for the checkers
    output wire                        mac_busy
);

  localparam integer XW = `PD_FIR_IN_WIDTH;
  localparam integer CW = `PD_COEF_WIDTH;
  localparam integer PW = `PD_PROD_WIDTH;
  localparam integer AW = `PD_ACC_WIDTH;
  localparam integer DEPTH = `PD_FIR_DEPTH;
  localparam integer LW = DEPTH * XW;
  localparam integer STEP_LAST_I = DEPTH - 1;
  localparam integer CH_LAST_I = NCH - 1;
  localparam [5:0] STEP_LAST = STEP_LAST_I[5:0];
  localparam [1:0] CH_LAST = CH_LAST_I[1:0];
  localparam [5:0] FILL_FULL = DEPTH[5:0];

  // ---------------------------------------------------------------------------------
  // Sweep counters: channel and step; the step's tap is 0 first, then 55 down to 1.
  reg        busy_reg;
  reg  [1:0] ch_reg;
  reg  [5:0] step_reg;

  wire       step_now = mac_go | busy_reg;
  wire [1:0] cur_ch = mac_go ? 2'd0 : ch_reg;
  wire [5:0] cur_step = mac_go ? 6'd0 : step_reg;
  wire [5:0] cur_tap = (cur_step == 6'd0) ? 6'd0 : (FILL_FULL - cur_step);
  wire       ch_done = (cur_step == STEP_LAST);

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      busy_reg <= 1'b0;
      ch_reg   <= 2'd0;
      step_reg <= 6'd0;
    end else if (step_now) begin
      if (ch_done) begin
        step_reg <= 6'd0;
        ch_reg   <= (cur_ch == CH_LAST) ? 2'd0 : cur_ch + 2'd1;
        busy_reg <= (cur_ch != CH_LAST);
      end else begin
        step_reg <= cur_step + 6'd1;
        ch_reg   <= cur_ch;
        busy_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // Delay lines and fill counts. A tap at or beyond the fill count holds a word from before
  // the channel's start and is read as zero.
  wire [4*XW-1:0] head_word;
  wire [ 4*6-1:0] fill_pad;

  genvar ch;
  generate
    for (ch = 0; ch < 4; ch = ch + 1) begin : g_line
      if (ch < NCH) begin : g_used
        reg  [LW-1:0] line_reg;
        reg  [   5:0] fill_reg;
        wire          insert = x_valid & (x_ch == ch);
        wire          rotate = step_now & (cur_ch == ch);

        always @(posedge clk) begin
          if (!rst_n || restart) begin
            fill_reg <= 6'd0;
          end else if (insert) begin
            if (!x_act) begin
              fill_reg <= 6'd0;
            end else if (fill_reg != FILL_FULL) begin
              fill_reg <= fill_reg + 6'd1;
            end
          end
        end

        // The line is filter data: no reset, masked by the fill count until written.
        always @(posedge clk) begin
          if (insert) begin
            line_reg <= {line_reg[LW-XW-1:0], x_data};
          end else if (rotate) begin
            line_reg <= {line_reg[LW-XW-1:0], line_reg[LW-1-:XW]};
          end
        end

        assign head_word[ch*XW+:XW] = line_reg[XW-1:0];
        assign fill_pad[ch*6+:6]    = fill_reg;
      end else begin : g_absent
        assign head_word[ch*XW+:XW] = {XW{1'b0}};
        assign fill_pad[ch*6+:6]    = 6'd0;
      end
    end
  endgenerate

  wire [5:0] cur_fill = fill_pad[cur_ch*6+:6];
  wire [XW-1:0] cur_word = (cur_tap < cur_fill) ? head_word[cur_ch*XW+:XW] : {XW{1'b0}};
  wire [CW-1:0] rom_coef;

  pdm_rx_coef u_coef (
      .d2  (d2),
      .tap (cur_tap),
      .coef(rom_coef)
  );

  // ---------------------------------------------------------------------------------
  // MAC pipeline: operands, partial products, product, accumulator.
  reg                  op_en_reg;
  reg                  op_first_reg;
  reg                  op_last_reg;
  reg         [   1:0] op_ch_reg;
  reg         [XW-1:0] op_data_reg;
  reg         [CW-1:0] op_coef_reg;
  reg                  pp_en_reg;
  reg                  pp_first_reg;
  reg                  pp_last_reg;
  reg         [   1:0] pp_ch_reg;
  reg         [XW+9:0] pp_lo_reg;
  reg         [XW+8:0] pp_hi_reg;
  reg                  pr_en_reg;
  reg                  pr_first_reg;
  reg                  pr_last_reg;
  reg         [   1:0] pr_ch_reg;
  reg         [PW-1:0] prod_reg;
  reg         [AW-1:0] acc_reg;
  reg                  acc_valid_reg;
  reg         [   1:0] acc_ch_reg;

  // data x coef = data x coef[17:9] x 2^9 + data x coef[8:0] (the low part unsigned)
  wire signed [XW+9:0] pp_lo = $signed(op_data_reg) * $signed({1'b0, op_coef_reg[8:0]});
  wire signed [XW+8:0] pp_hi = $signed(op_data_reg) * $signed(op_coef_reg[CW-1:9]);
  wire signed [PW-1:0] pp_hi_ext = {{(PW - XW - 9) {pp_hi_reg[XW+8]}}, pp_hi_reg};
  wire signed [PW-1:0] pp_lo_ext = {{(PW - XW - 10) {pp_lo_reg[XW+9]}}, pp_lo_reg};
  wire signed [PW-1:0] prod = (pp_hi_ext <<< 9) + pp_lo_ext;
  wire signed [AW-1:0] prod_ext = {{(AW - PW) {prod_reg[PW-1]}}, prod_reg};
  wire signed [AW-1:0] acc_base = pr_first_reg ? {AW{1'b0}} : acc_reg;
  wire signed [AW-1:0] acc_in = acc_base + prod_ext;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      op_en_reg     <= 1'b0;
      op_first_reg  <= 1'b0;
      op_last_reg   <= 1'b0;
      op_ch_reg     <= 2'd0;
      op_data_reg   <= {XW{1'b0}};
      op_coef_reg   <= {CW{1'b0}};
      pp_en_reg     <= 1'b0;
      pp_first_reg  <= 1'b0;
      pp_last_reg   <= 1'b0;
      pp_ch_reg     <= 2'd0;
      pp_lo_reg     <= {(XW + 10) {1'b0}};
      pp_hi_reg     <= {(XW + 9) {1'b0}};
      pr_en_reg     <= 1'b0;
      pr_first_reg  <= 1'b0;
      pr_last_reg   <= 1'b0;
      pr_ch_reg     <= 2'd0;
      prod_reg      <= {PW{1'b0}};
      acc_reg       <= {AW{1'b0}};
      acc_valid_reg <= 1'b0;
      acc_ch_reg    <= 2'd0;
    end else begin
      op_en_reg     <= step_now;
      op_first_reg  <= (cur_step == 6'd0);
      op_last_reg   <= ch_done;
      op_ch_reg     <= cur_ch;
      op_data_reg   <= cur_word;
      op_coef_reg   <= rom_coef;
      pp_en_reg     <= op_en_reg;
      pp_first_reg  <= op_first_reg;
      pp_last_reg   <= op_last_reg;
      pp_ch_reg     <= op_ch_reg;
      pp_lo_reg     <= pp_lo;
      pp_hi_reg     <= pp_hi;
      pr_en_reg     <= pp_en_reg;
      pr_first_reg  <= pp_first_reg;
      pr_last_reg   <= pp_last_reg;
      pr_ch_reg     <= pp_ch_reg;
      prod_reg      <= prod;
      acc_valid_reg <= pr_en_reg & pr_last_reg;
      if (pr_en_reg) begin
        acc_reg    <= acc_in;
        acc_ch_reg <= pr_ch_reg;
      end
    end
  end

  assign acc_valid = acc_valid_reg;
  assign acc_ch    = acc_ch_reg;
  assign acc_out   = acc_reg;
  assign mac_busy  = step_now | op_en_reg | pp_en_reg | pr_en_reg;

endmodule
