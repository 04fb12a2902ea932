// pdm_rx frame sequencer: from the frame edge, the start of the multiply-accumulate sweep,
// the load of the output set and m_valid, LAT = 56 NCH + 14 clocks after the frame edge on
// frames that produce a sample set.
`include "pdm_rx_defs.vh"

module pdm_rx_seq #(
    parameter integer NCH = 2
) (
    input  wire clk,
    input  wire rst_n,
    input  wire restart,
    input  wire frame,
    input  wire frame_compute,
    output wire mac_go,
    output wire set_load,
    output wire m_valid
);

  localparam integer LAT = `PD_LAT_PER_CH * NCH + `PD_LAT_BASE;
  // the first channel's sample enters its delay line 7 clocks after the frame edge
  localparam integer MAC_START = 7;
  localparam integer MAC_PREV_I = MAC_START - 1;
  localparam [7:0] MAC_PREV = MAC_PREV_I[7:0];
  // the set is loaded on the clock before m_valid, so m_ch changes on the edge m_valid rises
  localparam integer LOAD_PREV_I = LAT - 2;
  localparam [7:0] LOAD_PREV = LOAD_PREV_I[7:0];

  reg       busy_reg;
  reg [7:0] count_reg;
  reg       mac_go_reg;
  reg       load_reg;
  reg       valid_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      busy_reg   <= 1'b0;
      count_reg  <= 8'd0;
      mac_go_reg <= 1'b0;
      load_reg   <= 1'b0;
      valid_reg  <= 1'b0;
    end else begin
      mac_go_reg <= busy_reg & (count_reg == MAC_PREV);
      load_reg   <= busy_reg & (count_reg == LOAD_PREV);
      valid_reg  <= load_reg;
      if (frame) begin
        // count_reg is the clock index q after the frame edge
        busy_reg  <= frame_compute;
        count_reg <= 8'd1;
      end else if (busy_reg) begin
        count_reg <= count_reg + 8'd1;
        if (count_reg == LOAD_PREV) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  assign mac_go   = mac_go_reg;
  assign set_load = load_reg;
  assign m_valid  = valid_reg;

endmodule
