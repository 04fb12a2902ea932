// One-port 1024-word SRAM of width DATA_WIDTH (capture record half): the 1024x16 wrapper for
// two channels, the 1024x32 wrapper for four, so that the record keeps one instance per half.
// A read's data appears on rdata in the cycle after the request and holds until the next read.
module sram_1p_1024xw #(
    parameter integer DATA_WIDTH = 16
) (
    input  wire                  clk,
    input  wire                  req,
    input  wire                  we,
    input  wire [           9:0] addr,
    input  wire [DATA_WIDTH-1:0] wdata,
    output wire [DATA_WIDTH-1:0] rdata
);

  // Only the kit's two shapes exist behind this wrapper; any other width fails the build.
  localparam integer WIDTH_TWO_CHANNELS = 16;
  localparam integer WIDTH_FOUR_CHANNELS = 32;

  generate
    if (DATA_WIDTH == WIDTH_TWO_CHANNELS) begin : gen_1024x16
      sram_1p_1024x16 u_ram (
          .clk  (clk),
          .req  (req),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else if (DATA_WIDTH == WIDTH_FOUR_CHANNELS) begin : gen_1024x32
      sram_1p_1024x32 u_ram (
          .clk  (clk),
          .req  (req),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : gen_bad_data_width
      sram_1p_1024xw_illegal_data_width u_illegal_data_width ();
    end
  endgenerate

endmodule
