// Serial 12-bit converter of the gate-level bench, in plain Verilog for Icarus: a start seen on
// an sclk rising edge begins a frame of LEAD_BITS zero bits and 12 code bits, MSB first, each
// launched TDO_NS after an sclk falling edge, as the reference documents' converter does.
`timescale 1ns / 1ps

module gls_adc_model #(
    parameter LEAD_BITS = 4,
    parameter WAVE_MAX  = 131072
) (
    input  wire sclk,
    input  wire start,
    output reg  sdata
);

  localparam FRAME_BITS = LEAD_BITS + 12;
  localparam TDO_NS = 15;
  localparam [11:0] IDLE_CODE = 12'h800;

  // Frames past the end of the loaded waveform send the mid-scale code.
  reg     [          11:0] wave        [0:WAVE_MAX-1];
  reg     [FRAME_BITS-1:0] frame_bits;
  reg                      in_frame;
  integer                  wave_length;
  integer                  frame_count;
  integer                  bit_index;

  // The pin idles low until the first frame, as a powered converter's output does.
  initial begin
    sdata       = 1'b0;
    in_frame    = 1'b0;
    wave_length = 0;
    frame_count = 0;
    bit_index   = 0;
  end

  // Load one code of the waveform; clear_wave restarts the frame count (at reset release).
  task clear_wave;
    begin
      wave_length = 0;
      frame_count = 0;
    end
  endtask

  task load_code;
    input [11:0] code;
    begin
      wave[wave_length] = code;
      wave_length = wave_length + 1;
    end
  endtask

  // A start on an sclk rising edge (re)starts the frame.
  always @(posedge sclk) begin
    if (start === 1'b1) begin
      // Zero-extended: the leading bits are 0.
      frame_bits  = (frame_count < wave_length) ? wave[frame_count] : IDLE_CODE;
      frame_count = frame_count + 1;
      in_frame    = 1'b1;
      bit_index   = 0;
    end
  end

  // One bit per falling edge after the start, launched after the converter's access time.
  always @(negedge sclk) begin
    if (in_frame) begin
      if (bit_index < FRAME_BITS) begin
        sdata <= #(TDO_NS) frame_bits[FRAME_BITS-1-bit_index];
        bit_index = bit_index + 1;
      end else begin
        in_frame = 1'b0;
        sdata <= #(TDO_NS) 1'b0;
      end
    end
  end

endmodule
