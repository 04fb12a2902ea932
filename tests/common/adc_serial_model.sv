// Behavioural model of one serial 12-bit microphone converter as the reference documents
// describe it: a start seen on an sclk rising edge begins a frame of LEAD_BITS leading bits
// and 12 code bits, MSB first, each launched tdo_ns after an sclk falling edge.
module adc_serial_model #(
    parameter int LEAD_BITS = 4
) (
    input  logic sclk,
    input  logic start,
    output logic sdata
);

  localparam int FRAME_BITS = LEAD_BITS + 12;

  // Waveform played frame by frame; frames past its end send the mid-scale code.
  logic [11:0] wave[$];
  // Leading-bit patterns forced on chosen frames (bit 0 is the first leading bit sent).
  logic [15:0] lead_override[int];
  int unsigned frame_count = 0;
  int unsigned tdo_ns = 15;
  logic [11:0] idle_code = 12'h800;

  logic in_frame = 1'b0;
  logic start_seen = 1'b0;
  int bit_index = 0;
  logic [FRAME_BITS-1:0] frame_bits;

  initial sdata = 1'b0;

  // Load a waveform and restart the frame count (call at hard reset release).
  function automatic void load(input logic [11:0] codes[$]);
    wave = codes;
    frame_count = 0;
    lead_override.delete();
  endfunction

  function automatic void restart_count();
    frame_count = 0;
  endfunction

  function automatic void force_lead(input int frame, input logic [15:0] pattern);
    lead_override[frame] = pattern;
  endfunction

  function automatic logic [FRAME_BITS-1:0] frame_for(input int unsigned frame);
    logic [11:0] code;
    logic [15:0] lead;
    logic [FRAME_BITS-1:0] bits;
    code = (frame < wave.size()) ? wave[frame] : idle_code;
    lead = lead_override.exists(frame) ? lead_override[frame] : 16'h0000;
    // Sent MSB of the vector first: leading bits (first one sent first), then code[11..0].
    for (int i = 0; i < LEAD_BITS; i++) bits[FRAME_BITS-1-i] = lead[i];
    bits[11:0] = code;
    return bits;
  endfunction

  // A start on an sclk rising edge (re)starts the frame.
  always @(posedge sclk) begin
    if (start) begin
      frame_bits = frame_for(frame_count);
      frame_count++;
      start_seen = 1'b1;
      in_frame   = 1'b1;
      bit_index  = 0;
    end
  end

  // One bit per falling edge after the start, launched after the converter's access time.
  always @(negedge sclk) begin
    if (in_frame && start_seen) begin
      if (bit_index < FRAME_BITS) begin
        automatic logic next_bit = frame_bits[FRAME_BITS-1-bit_index];
        bit_index++;
        sdata <= #(tdo_ns * 1ns) next_bit;
      end else begin
        in_frame = 1'b0;
        sdata <= #(tdo_ns * 1ns) 1'b0;
      end
    end
  end

endmodule
