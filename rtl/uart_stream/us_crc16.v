// uart_stream CRC-16/CCITT-FALSE update by one byte: polynomial 0x1021, MSB first, no
// reflection; the caller starts from 0xFFFF and applies no final XOR.
`include "uart_stream_defs.vh"

module us_crc16 (
    input  wire [15:0] crc_in,
    input  wire [ 7:0] data,
    output wire [15:0] crc_out
);

  localparam [15:0] POLY = `US_CRC_POLY;

  reg [15:0] crc;
  integer i;

  // Eight serial steps unrolled: a shallow XOR network, well inside one clock.
  always @* begin
    crc = crc_in ^ {data, 8'd0};
    for (i = 0; i < 8; i = i + 1) begin
      crc = crc[15] ? ({crc[14:0], 1'b0} ^ POLY) : {crc[14:0], 1'b0};
    end
  end

  assign crc_out = crc;

endmodule
