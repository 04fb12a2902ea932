// Unit bench for capbuf: a model of the record (a0 at address 0, start fixed at the trigger,
// 2048 - PRETRIG post-trigger instants of NUM_CHANNELS samples) checked by reading every
// record index back, with PRETRIG 0, 2047 and random, early and late triggers, abort, soft
// reset and re-arm, and ABORT or soft-reset pulses on the clock of a sample and after the last.
`timescale 1ns / 1ps
`include "loran_delay_defs.vh"

module tb_capbuf #(
    parameter int NUM_CHANNELS = 2
);

  localparam int WORD = 8 * NUM_CHANNELS;  // one instant: {x(N-1), .., x1, x0}
  localparam int X1_BITS = WORD - 8;

  localparam int CLK_PERIOD = 20;
  localparam int DEPTH = `LD_BUF_DEPTH;
  localparam int GAP_MIN = 400;
  localparam int GAP_SPREAD = 8;
  localparam int READ_LATENCY_MAX = 3;
  localparam int WATCHDOG_CYCLES = 40_000_000;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               soft_reset;
  logic               arm;
  logic               abort;
  logic [       10:0] cfg_pretrig;
  logic               s_valid;
  logic [        7:0] s_x0;
  logic [X1_BITS-1:0] s_x1;
  logic               s_trig;
  wire                capturing;
  wire                rec_done;
  wire                rec_valid;
  logic               rd_req;
  logic [       10:0] rd_index;
  wire                rd_valid;
  wire  [        7:0] rd_x0;
  wire  [X1_BITS-1:0] rd_x1;

  always #(CLK_PERIOD / 2) clk = ~clk;

  capbuf #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .soft_reset (soft_reset),
      .arm        (arm),
      .abort      (abort),
      .cfg_pretrig(cfg_pretrig),
      .s_valid    (s_valid),
      .s_x0       (s_x0),
      .s_x1       (s_x1),
      .s_trig     (s_trig),
      .capturing  (capturing),
      .rec_done   (rec_done),
      .rec_valid  (rec_valid),
      .rd_req     (rd_req),
      .rd_index   (rd_index),
      .rd_valid   (rd_valid),
      .rd_x0      (rd_x0),
      .rd_x1      (rd_x1)
  );

  // ---------------------------------------------------------------------------------------
  // Record model: every pair written since ARM in order, the write count of the trigger
  // sample, and the post-trigger count. Record index i is written pair kT - PRETRIG + i.
  logic [WORD-1:0] written_q[$];
  int written_count = 0;
  bit model_capturing;
  bit model_rec_valid;
  bit model_triggered;
  int model_trig_k;
  int model_post_count;
  int model_pretrig;
  int trig_at_k;  // write count at which the bench tags the trigger, -1 none
  int expected_done;  // rec_done pulses expected in the current sample interval
  int seen_done;  // rec_done pulses seen in the current sample interval
  int error_count = 0;
  longint cycle = 0;
  int records_checked = 0;
  int read_latency_seen[READ_LATENCY_MAX+1];

  // Control requests carried out by the stream driver in the middle of a gap.
  typedef enum int {
    OP_NONE,
    OP_ARM,
    OP_ABORT,
    OP_SOFT_RESET
  } op_t;
  op_t pending_op = OP_NONE;
  bit stream_run = 1'b0;

  // A control pulse tied to a sample instead: on the clock `sync_delay` from the clock of the
  // sample that would be pair sync_k after ARM (0: the same clock).
  op_t sync_op = OP_NONE;
  int sync_k = 0;
  int sync_delay = 0;
  bit sync_done_seen = 1'b0;  // that sample completed the record before the pulse

  // What every SRAM address holds: the last pair the model wrote there, where known.
  logic [WORD-1:0] mem_model[DEPTH];
  bit mem_known[DEPTH];
  int model_start = 0;  // record start address, fixed on the trigger sample

  // Pulse monitor: nothing of a discarded record may show from the clock of its pulse on.
  bit discarded = 1'b0;
  int pulse_done_masked = 0;

  function automatic void fail(input string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    error_count++;
  endfunction

  // Waits count rising edges and 1 ns; one timed wait after the first edge keeps long gaps
  // cheap in simulation.
  task automatic tick(input int count);
    if (count > 0) begin
      @(posedge clk);
      #((count - 1) * CLK_PERIOD + 1);
    end
  endtask

  // Settled outputs against the model, checked just before each sample enters.
  task automatic check_flags(input string where);
    if (capturing !== model_capturing || rec_valid !== model_rec_valid)
      fail($sformatf(
           "%s: capturing %b rec_valid %b, model %b %b",
           where,
           capturing,
           rec_valid,
           model_capturing,
           model_rec_valid
           ));
    // -1: the record was discarded on the clock after its last write; one rec_done before
    // the pulse or none.
    if (expected_done >= 0 ? seen_done != expected_done : seen_done > 1)
      fail($sformatf("%s: %0d rec_done pulses, model %0d", where, seen_done, expected_done));
  endtask

  task automatic do_op(input op_t op);
    case (op)
      OP_ARM: begin
        arm = 1'b1;
        tick(1);
        arm = 1'b0;
        written_q.delete();
        written_count   = 0;
        model_capturing = 1'b1;
        model_rec_valid = 1'b0;
        model_triggered = 1'b0;
        model_pretrig   = int'(cfg_pretrig);
      end
      OP_ABORT: begin
        abort = 1'b1;
        tick(1);
        abort = 1'b0;
        model_capturing = 1'b0;
        model_rec_valid = 1'b0;
      end
      OP_SOFT_RESET: begin
        soft_reset = 1'b1;
        tick(1);
        soft_reset = 1'b0;
        model_capturing = 1'b0;
        model_rec_valid = 1'b0;
      end
      default: ;
    endcase
  endtask

  // The tagged stream: one sample every GAP_MIN clocks or more, never stalled, running while
  // the record is read back. Control pulses land in the middle of a gap.
  task automatic stream_driver();
    bit sync_now;
    forever begin
      if (!stream_run) begin
        wait (stream_run);
        tick(1);
      end
      check_flags("before a sample");
      expected_done = 0;
      seen_done = 0;
      sync_now = sync_op != OP_NONE && model_capturing && written_q.size() == sync_k;
      s_valid = 1'b1;
      s_x0 = 8'($urandom);
      s_x1 = X1_BITS'($urandom);
      s_trig = model_capturing && !model_triggered && (written_q.size() == trig_at_k);
      if (sync_now && sync_delay == 0) begin
        // Not written: make the pair differ from what its address holds, so a write shows.
        {s_x1, s_x0} = ~mem_model[written_q.size()%DEPTH];
        if (!mem_known[written_q.size()%DEPTH])
          fail("pulse on the clock of a sample whose address holds nothing known");
        if (sync_op == OP_ABORT) abort = 1'b1;
        else soft_reset = 1'b1;
        model_capturing = 1'b0;
        model_rec_valid = 1'b0;
      end
      if (model_capturing) begin
        mem_model[written_q.size()%DEPTH] = {s_x1, s_x0};
        mem_known[written_q.size()%DEPTH] = 1'b1;
        written_q.push_back({s_x1, s_x0});
        written_count++;
        if (s_trig) begin
          model_triggered = 1'b1;
          model_trig_k = written_q.size() - 1;
          model_start = (model_trig_k - model_pretrig + DEPTH) % DEPTH;
          model_post_count = 0;
        end
        if (model_triggered) begin
          model_post_count++;
          if (model_post_count == DEPTH - model_pretrig) begin
            model_capturing = 1'b0;
            model_rec_valid = 1'b1;
            expected_done   = 1;
          end
        end
      end
      tick(1);
      s_valid = 1'b0;
      s_trig = 1'b0;
      s_x0 = 8'($urandom);
      s_x1 = X1_BITS'($urandom);
      abort = 1'b0;
      soft_reset = 1'b0;
      if (sync_now && sync_delay > 0) begin
        // Written; a record this sample completed is discarded by the pulse, and its
        // rec_done either came before the pulse's clock or is masked on it.
        tick(sync_delay - 1);
        sync_done_seen = seen_done != 0;
        if (sync_op == OP_ABORT) abort = 1'b1;
        else soft_reset = 1'b1;
        tick(1);
        abort = 1'b0;
        soft_reset = 1'b0;
        if (expected_done == 1) expected_done = -1;
        model_capturing = 1'b0;
        model_rec_valid = 1'b0;
      end
      if (sync_now) sync_op = OP_NONE;
      tick(GAP_MIN / 2);
      if (pending_op != OP_NONE) begin
        do_op(pending_op);
        pending_op = OP_NONE;
      end
      tick(GAP_MIN / 2 - 1 - (sync_now ? sync_delay : 0) + int'($urandom_range(0, GAP_SPREAD)));
    end
  endtask

  task automatic request(input op_t op);
    pending_op = op;
    wait (pending_op == OP_NONE);
    tick(1);
  endtask

  // Waits until the model has taken the given number of pairs since ARM.
  task automatic wait_written(input int count);
    wait (written_count >= count);
    tick(1);
  endtask

  task automatic wait_record();
    wait (!model_capturing);
    // Several more samples pass before the readback: none may be written.
    tick(GAP_MIN * 6);
  endtask

  // One readback: request on one clock, data with rd_valid 1 to 3 clocks later.
  task automatic read_index(input int index, output logic [WORD-1:0] data);
    int latency;
    rd_req   = 1'b1;
    rd_index = 11'(index);
    tick(1);
    rd_req   = 1'b0;
    rd_index = 11'($urandom);
    latency  = 1;
    @(negedge clk);
    while (rd_valid !== 1'b1 && latency <= READ_LATENCY_MAX + 1) begin
      @(negedge clk);
      latency++;
    end
    if (rd_valid !== 1'b1) begin
      fail($sformatf("no rd_valid within %0d clocks of rd_req (index %0d)", READ_LATENCY_MAX, index
           ));
      data = 'x;
    end else begin
      if (latency > READ_LATENCY_MAX)
        fail($sformatf("rd_valid %0d clocks after rd_req (index %0d)", latency, index));
      else read_latency_seen[latency]++;
      data = {rd_x1, rd_x0};
    end
    @(posedge clk);
    #1;
  endtask

  // Reads all 2048 indices and compares each with the pair the model says it holds.
  task automatic check_record(input string name);
    int errors_before;
    errors_before = error_count;
    if (!model_rec_valid) fail($sformatf("%s: model has no record to check", name));
    if (capturing !== 1'b0 || rec_valid !== 1'b1)
      fail($sformatf("%s: capturing %b rec_valid %b before readback", name, capturing, rec_valid));
    for (int i = 0; i < DEPTH; i++) begin
      logic [WORD-1:0] got;
      logic [WORD-1:0] want;
      read_index(i, got);
      want = written_q[model_trig_k-model_pretrig+i];
      if (got !== want && error_count < errors_before + 10)
        fail($sformatf(
             "%s: PRETRIG %0d trigger at pair %0d, index %0d read %h, model %h",
             name,
             model_pretrig,
             model_trig_k,
             i,
             got,
             want
             ));
      else if (got !== want) error_count++;
    end
    // A few more in random order: the index alone selects the pair.
    for (int j = 0; j < 64; j++) begin
      int i;
      logic [WORD-1:0] got;
      i = $urandom_range(0, DEPTH - 1);
      read_index(i, got);
      if (got !== written_q[model_trig_k-model_pretrig+i])
        fail($sformatf("%s: random-order read of index %0d gave %h", name, i, got));
    end
    records_checked++;
  endtask

  // Reads every index twice with samples arriving in between: nothing may be written while
  // not capturing.
  task automatic check_no_writes(input string name);
    logic [WORD-1:0] snapshot[DEPTH];
    for (int i = 0; i < DEPTH; i++) read_index(i, snapshot[i]);
    tick(GAP_MIN * 6);
    for (int i = 0; i < DEPTH; i++) begin
      logic [WORD-1:0] got;
      read_index(i, got);
      if (got !== snapshot[i]) begin
        fail($sformatf(
             "%s: index %0d changed from %h to %h while not capturing", name, i, snapshot[i], got));
        break;
      end
    end
  endtask

  // One measurement: PRETRIG, then ARM, trigger on pair trig_k after ARM, record read back.
  task automatic record_case(input string name, input int pretrig, input int trig_k);
    cfg_pretrig = 11'(pretrig);
    trig_at_k   = trig_k;
    request(OP_ARM);
    // ARM clears any earlier record and starts the capture.
    tick(8);
    if (rec_valid !== 1'b0 || capturing !== 1'b1)
      fail($sformatf("%s: after ARM rec_valid %b capturing %b", name, rec_valid, capturing));
    wait_record();
    check_record(name);
  endtask

  // Reads every record index and compares it with what the model says the address holds,
  // wherever that is known: writes after the pulse, or a write of the sample on its clock,
  // would show.
  task automatic check_memory(input string name);
    int bad;
    int compared;
    bad = 0;
    compared = 0;
    if (capturing !== 1'b0 || rec_valid !== 1'b0)
      fail($sformatf("%s: capturing %b rec_valid %b", name, capturing, rec_valid));
    for (int i = 0; i < DEPTH; i++) begin
      logic [WORD-1:0] got;
      int addr;
      addr = (model_start + i) % DEPTH;
      read_index(i, got);
      if (mem_known[addr]) begin
        compared++;
        if (got !== mem_model[addr]) begin
          bad++;
          if (bad <= 8)
            fail(
                $sformatf(
                "%s: index %0d (address %0d) read %h, model %h", name, i, addr, got, mem_model[addr]
                ));
        end
      end
    end
    if (bad > 8) fail($sformatf("%s: %0d addresses differ from the model", name, bad));
    if (compared < DEPTH / 2) fail($sformatf("%s: only %0d addresses known", name, compared));
  endtask

  // ARM, trigger on pair trig_k, and a pulse on the clock `delay` from the clock of pair k.
  task automatic pulse_case(input string name, input op_t op, input int pretrig, input int trig_k,
                            input int k, input int delay);
    cfg_pretrig = 11'(pretrig);
    trig_at_k   = trig_k;
    request(OP_ARM);
    sync_k = k;
    sync_delay = delay;
    sync_done_seen = 1'b0;
    sync_op = op;
    wait (sync_op == OP_NONE);
    tick(GAP_MIN * 2);
    check_flags(name);
    check_memory(name);
    // Nothing is written afterwards either.
    tick(GAP_MIN * 4);
    check_memory(name);
    if (op == OP_ABORT)
      pulse_done_masked += (k == trig_k + DEPTH - 1 - pretrig && delay > 0 && !sync_done_seen);
    $display("capbuf_unit: %s: record completed before the pulse: %0d", name, sync_done_seen);
  endtask

  // ---------------------------------------------------------------------------------------
  // A read is pending from its request to its rd_valid.
  bit read_pending = 1'b0;
  always @(posedge clk) begin
    if (rd_req) read_pending <= 1'b1;
    else if (rd_valid) read_pending <= 1'b0;
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (abort || soft_reset)) begin
      if (rec_done !== 1'b0) fail("rec_done on the clock of an ABORT or soft-reset pulse");
      if (rec_valid !== 1'b0) fail("rec_valid on the clock of an ABORT or soft-reset pulse");
      discarded <= 1'b1;
    end else if (rst_n && arm) discarded <= 1'b0;
    else if (rst_n && discarded && rec_done !== 1'b0)
      fail("rec_done after an ABORT or soft reset, before the next ARM");
    if (rst_n && rec_done === 1'b1) seen_done++;
    if (rst_n && rd_valid === 1'b1 && !read_pending) fail("rd_valid with no read pending");
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: bench did not finish in %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  initial begin
    int pretrig;
    rst_n = 1'b0;
    soft_reset = 1'b0;
    arm = 1'b0;
    abort = 1'b0;
    cfg_pretrig = 11'd256;
    s_valid = 1'b0;
    s_x0 = 8'h00;
    s_x1 = '0;
    s_trig = 1'b0;
    rd_req = 1'b0;
    rd_index = 11'd0;
    model_capturing = 1'b0;
    model_rec_valid = 1'b0;
    model_triggered = 1'b0;
    model_pretrig = 256;
    trig_at_k = -1;
    expected_done = 0;
    seen_done = 0;
    foreach (read_latency_seen[i]) read_latency_seen[i] = 0;
    foreach (mem_known[i]) mem_known[i] = 1'b0;
    tick(6);
    rst_n = 1'b1;
    tick(4);
    if (capturing !== 1'b0 || rec_valid !== 1'b0 || rec_done !== 1'b0)
      fail($sformatf(
           "after reset: capturing %b rec_valid %b rec_done %b", capturing, rec_valid, rec_done));
    fork
      stream_driver();
    join_none
    stream_run = 1'b1;
    tick(GAP_MIN * 3);

    // Earliest triggers: T is pair PRETRIG after ARM, so the record starts at address 0.
    record_case("default PRETRIG, earliest trigger", 256, 256);
    record_case("PRETRIG 0, trigger on a0", 0, 0);
    record_case("PRETRIG 2047, earliest trigger", 2047, 2047);
    // Late triggers: the write pointer has wrapped several times.
    record_case("PRETRIG 2047, late trigger", 2047, 2047 + 2 * DEPTH + 517);
    pretrig = $urandom_range(1, 2046);
    record_case("random PRETRIG, late trigger", pretrig, pretrig + DEPTH + $urandom_range(
                0, DEPTH / 2));
    pretrig = $urandom_range(1, 2046);
    record_case("random PRETRIG, earliest trigger", pretrig, pretrig);
    // Soft reset and abort while idle clear a complete record.
    request(OP_SOFT_RESET);
    tick(GAP_MIN * 2);
    if (rec_valid !== 1'b0) fail("soft reset while idle left rec_valid high");
    pretrig = $urandom_range(1, 2046);
    record_case("random PRETRIG, trigger inside the first lap", pretrig, $urandom_range(
                pretrig, DEPTH - 1));
    request(OP_ABORT);
    tick(GAP_MIN * 2);
    if (rec_valid !== 1'b0) fail("abort while idle left rec_valid high");

    // Abort and soft reset before and after the trigger: no record, no rec_done, writes stop.
    cfg_pretrig = 11'd512;
    trig_at_k   = 520;
    request(OP_ARM);
    wait_written(150);
    request(OP_ABORT);
    tick(GAP_MIN * 2);
    if (rec_valid !== 1'b0 || capturing !== 1'b0)
      fail($sformatf("abort before trigger: rec_valid %b capturing %b", rec_valid, capturing));
    check_no_writes("after abort before the trigger");

    trig_at_k = 520;
    request(OP_ARM);
    wait_written(520 + 400);
    request(OP_ABORT);
    tick(GAP_MIN * 2);
    if (rec_valid !== 1'b0 || capturing !== 1'b0)
      fail($sformatf("abort after trigger: rec_valid %b capturing %b", rec_valid, capturing));
    check_no_writes("after abort in the post-trigger part");

    trig_at_k = 520;
    request(OP_ARM);
    wait_written(100);
    request(OP_SOFT_RESET);
    tick(GAP_MIN * 2);
    if (rec_valid !== 1'b0 || capturing !== 1'b0)
      fail($sformatf("soft reset before trigger: rec_valid %b capturing %b", rec_valid, capturing));

    trig_at_k = 520;
    request(OP_ARM);
    wait_written(520 + 900);
    request(OP_SOFT_RESET);
    tick(GAP_MIN * 2);
    if (rec_valid !== 1'b0 || capturing !== 1'b0)
      fail($sformatf("soft reset after trigger: rec_valid %b capturing %b", rec_valid, capturing));
    check_no_writes("after soft reset in the post-trigger part");

    // Pulses on the clock of a sample: that sample is not written, nor any after it. On
    // the last pair of the record, the record never completes; on a clock after it, the
    // pair is written and the record discarded, and a rec_done on the pulse's clock masked.
    pulse_case("ABORT on the clock of pair 700", OP_ABORT, 100, 100, 700, 0);
    pulse_case("ABORT on the clock after pair 701", OP_ABORT, 100, 100, 701, 1);
    pulse_case("soft reset on the clock of pair 1500", OP_SOFT_RESET, 300, 400, 1500, 0);
    pretrig = 1200;
    for (int delay = 0; delay <= 3; delay++) begin
      pulse_case($sformatf("ABORT %0d clocks from the clock of the last pair", delay), OP_ABORT,
                 pretrig, pretrig, DEPTH - 1, delay);
    end
    for (int delay = 0; delay <= 1; delay++) begin
      pulse_case($sformatf("soft reset %0d clocks from the clock of the last pair", delay),
                 OP_SOFT_RESET, pretrig, pretrig, DEPTH - 1, delay);
    end
    // One of the ABORTs after the last write must land on the clock of its rec_done (none
    // came before it), or the masking is not exercised.
    if (pulse_done_masked == 0) fail("cover: no rec_done masked by an ABORT on its clock");

    // Still working after a soft reset in mid-capture.
    record_case("PRETRIG 3 after soft reset", 3, 3 + 5);

    stream_run = 1'b0;
    tick(GAP_MIN + GAP_SPREAD + 4);
    $display("capbuf_unit: %0d records checked; read latency 1/2/3 clocks: %0d/%0d/%0d",
             records_checked, read_latency_seen[1], read_latency_seen[2], read_latency_seen[3]);
    if (records_checked != 8) fail($sformatf("only %0d records checked", records_checked));
    if (error_count == 0) $display("PASS capbuf_unit");
    else $display("FAIL capbuf_unit: %0d errors", error_count);
    $finish;
  end

endmodule
