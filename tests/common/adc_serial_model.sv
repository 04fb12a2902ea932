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

  // Access times delivered, for the bench's report: the largest, and the frames with a
  // transition delivered more than one sclk period (12.5 MHz) after its launching edge.
  int unsigned sclk_period_ns = 80;
  realtime max_access_time = 0.0;
  int unsigned long_access_frames = 0;
  int unsigned frames_started = 0;
  int unsigned last_long_frame = 0;
  bit long_frame_seen = 1'b0;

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

  // ---- launch ----------------------------------------------------------------------------
  // Each transition waits in its own process for its own access time, so a converter slower
  // than one sclk period still delivers every bit in order, one period apart. An
  // intra-assignment delay would not: Verilator keeps one pending value per statement, and
  // overlapping launches would all deliver the latest.
  function automatic void note_delivery(input realtime launch_time, input int unsigned delay_ns,
                                        input int unsigned frame);
    realtime access_time;
    access_time = $realtime - launch_time;
    if (access_time - delay_ns * 1ns > 1ps || delay_ns * 1ns - access_time > 1ps)
      $display(
          "FAIL %m: a transition launched at %0.3f ns arrived after %0.3f ns, not %0d ns",
          launch_time,
          access_time,
          delay_ns
      );
    if (access_time > max_access_time) max_access_time = access_time;
    if (access_time > sclk_period_ns * 1ns && !(long_frame_seen && last_long_frame == frame)) begin
      long_access_frames++;
      last_long_frame = frame;
      long_frame_seen = 1'b1;
    end
  endfunction

  task automatic launch(input logic value);
    fork
      automatic logic launched_value = value;
      automatic int unsigned delay_ns = tdo_ns;
      automatic realtime launch_time = $realtime;
      automatic int unsigned frame = frames_started;
      begin
        #(delay_ns * 1ns);
        // Non-blocking, as a pin driven from outside: a transition that lands on a clock
        // edge is seen after it, never raced against the edge's sampling.
        sdata <= launched_value;
        note_delivery(launch_time, delay_ns, frame);
      end
    join_none
  endtask

  // ---- frame ------------------------------------------------------------------------------
  // A start on an sclk rising edge (re)starts the frame.
  always @(posedge sclk) begin
    if (start) begin
      frame_bits = frame_for(frame_count);
      frame_count++;
      frames_started++;
      start_seen = 1'b1;
      in_frame   = 1'b1;
      bit_index  = 0;
    end
  end

  // One bit per falling edge after the start, launched after the converter's access time.
  always @(negedge sclk) begin
    if (in_frame && start_seen) begin
      if (bit_index < FRAME_BITS) begin
        launch(frame_bits[FRAME_BITS-1-bit_index]);
        bit_index++;
      end else begin
        in_frame = 1'b0;
        launch(1'b0);
      end
    end
  end

endmodule
