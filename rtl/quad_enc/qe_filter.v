// Digital noise filter of one synchronized encoder input: the output takes a new level only
// after FILTER_LEN consecutive sample ticks at that level (doc/quad_enc.rst, section 4.2).
module qe_filter (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       sample_tick,
    input  wire [7:0] filter_len,
    input  wire       sync_in,
    output wire       filt_out
);

  reg        level_reg;
  reg        level_next;
  reg  [7:0] count_reg;
  reg  [7:0] count_next;

  // K + 1 in nine bits, so that the compare with N holds at K = 255; ">=" rather than "=="
  // keeps the rule safe when FILTER_LEN is lowered while a count is running.
  wire [8:0] count_inc = {1'b0, count_reg} + 9'd1;
  wire       reached = count_inc >= {1'b0, filter_len};

  always @* begin
    level_next = level_reg;
    count_next = count_reg;
    if (sample_tick) begin
      if (sync_in == level_reg) begin
        count_next = 8'd0;
      end else if (reached) begin
        level_next = sync_in;
        count_next = 8'd0;
      end else begin
        count_next = count_inc[7:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= 1'b0;
      count_reg <= 8'd0;
    end else begin
      level_reg <= level_next;
      count_reg <= count_next;
    end
  end

  assign filt_out = level_reg;

endmodule
