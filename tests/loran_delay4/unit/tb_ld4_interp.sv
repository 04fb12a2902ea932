// Unit bench for ld4_interp: runs of three pairs from a case file of the reference model,
// every output checked on every clock against the schedule of the specification (busy 1..67,
// ready 66, done 68 clocks after the load, results only on done), with abort, soft and hard
// reset on chosen clocks of a run and junk on the peak inputs between loads.
`include "loran_delay4_defs.vh"

module tb_ld4_interp;

  parameter int NS_PER_SAMPLE = `L4_NS_PER_SAMPLE;

  localparam int NumPairs = `L4_NUM_PAIRS;
  localparam int LagBits = `L4_LAG_WIDTH;
  localparam int AccBits = `L4_ACC_WIDTH;
  localparam int DeltaBits = `L4_DELTA_WIDTH;
  localparam int FracLagBits = `L4_FRAC_LAG_WIDTH;
  localparam int NsBits = `L4_NS_WIDTH;
  localparam int ReadyClock = `L4_READY_CLOCK;
  localparam int PublishClock = `L4_PUBLISH_CLOCK;
  localparam int DoneClock = `L4_INTERP_CLOCKS;
  localparam int ResetClocks = 5;
  localparam int TailClocks = 80;
  localparam int MaxFailLines = 30;
  localparam int CaseFields = 4 + 5 * NumPairs + 9 * NumPairs;

  typedef struct {
    int lag;
    int value;
    int prev;
    int next;
    int delta;
    int frac;
    int ns;
    int oor;
    int flat;
  } result_t;

  typedef struct {
    int span;
    int abort_clock;
    int soft_reset_clock;
    int hard_reset_clock;
    int k[NumPairs];
    int a[NumPairs];
    int b[NumPairs];
    int c[NumPairs];
    int oor[NumPairs];
    result_t result[NumPairs];
  } run_t;

  // ---------------------------------------------------------------------------------------
  // DUT
  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            soft_reset = 1'b0;
  logic                            abort = 1'b0;
  logic                            s_pk_done = 1'b0;
  logic [    LagBits*NumPairs-1:0] s_pk_lag = '0;
  logic [    AccBits*NumPairs-1:0] s_pk_value = '0;
  logic [    AccBits*NumPairs-1:0] s_pk_prev = '0;
  logic [    AccBits*NumPairs-1:0] s_pk_next = '0;
  logic [            NumPairs-1:0] s_pk_oor = '0;
  wire                             busy;
  wire                             ready;
  wire                             done;
  wire  [    LagBits*NumPairs-1:0] result_lag;
  wire  [    AccBits*NumPairs-1:0] result_value;
  wire  [    AccBits*NumPairs-1:0] result_prev;
  wire  [    AccBits*NumPairs-1:0] result_next;
  wire  [            NumPairs-1:0] result_oor;
  wire  [            NumPairs-1:0] result_flat;
  wire  [  DeltaBits*NumPairs-1:0] result_delta;
  wire  [FracLagBits*NumPairs-1:0] result_frac_lag;
  wire  [     NsBits*NumPairs-1:0] result_ns;

  always #10 clk = ~clk;

  ld4_interp #(
      .NS_PER_SAMPLE(NS_PER_SAMPLE)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_reset     (soft_reset),
      .abort          (abort),
      .s_pk_done      (s_pk_done),
      .s_pk_lag       (s_pk_lag),
      .s_pk_value     (s_pk_value),
      .s_pk_prev      (s_pk_prev),
      .s_pk_next      (s_pk_next),
      .s_pk_oor       (s_pk_oor),
      .busy           (busy),
      .ready          (ready),
      .done           (done),
      .result_lag     (result_lag),
      .result_value   (result_value),
      .result_prev    (result_prev),
      .result_next    (result_next),
      .result_oor     (result_oor),
      .result_flat    (result_flat),
      .result_delta   (result_delta),
      .result_frac_lag(result_frac_lag),
      .result_ns      (result_ns)
  );

  // ---------------------------------------------------------------------------------------
  // Bench state: the expected result registers and the run in flight
  string case_name;
  string case_file;
  run_t runs[$];
  int unsigned cycle = 0;
  int fail_count = 0;
  bit model_active = 1'b0;  // a run is loaded and not dropped or published
  int model_clock = 0;  // clock of the current cycle, counted from the load
  bit done_due = 1'b0;  // published at the end of the previous clock
  result_t staged[NumPairs];
  result_t held[NumPairs];
  int load_cycle = 0;
  int runs_loaded = 0;
  int runs_published = 0;
  int runs_dropped = 0;
  int ready_count = 0;
  int done_count = 0;
  int ready_min = 0;
  int ready_max = 0;
  int done_min = 0;
  int done_max = 0;
  int oor_count = 0;
  int flat_count = 0;
  int half_count = 0;

  task automatic fail(input string msg);
    fail_count++;
    if (fail_count <= MaxFailLines) $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  function automatic result_t zero_result();
    result_t result;
    result = '{default: 0};
    return result;
  endfunction

  function automatic result_t observed(input int pair);
    result_t result;
    result.lag   = int'($signed(result_lag[pair*LagBits+:LagBits]));
    result.value = int'($signed(result_value[pair*AccBits+:AccBits]));
    result.prev  = int'($signed(result_prev[pair*AccBits+:AccBits]));
    result.next  = int'($signed(result_next[pair*AccBits+:AccBits]));
    result.delta = int'($signed(result_delta[pair*DeltaBits+:DeltaBits]));
    result.frac  = int'($signed(result_frac_lag[pair*FracLagBits+:FracLagBits]));
    result.ns    = int'($signed(result_ns[pair*NsBits+:NsBits]));
    result.oor   = int'(result_oor[pair]);
    result.flat  = int'(result_flat[pair]);
    return result;
  endfunction

  function automatic string result_text(input result_t result);
    return $sformatf(
        "lag %0d value %0d prev %0d next %0d delta %0d frac %0d ns %0d oor %0d flat %0d",
        result.lag,
        result.value,
        result.prev,
        result.next,
        result.delta,
        result.frac,
        result.ns,
        result.oor,
        result.flat
    );
  endfunction

  // ---------------------------------------------------------------------------------------
  // Case file: a line of CaseFields integers per run; lines starting with '/' are comments.
  task automatic read_cases(input string path);
    int handle;
    int fields[CaseFields];
    int count;
    string line;
    run_t run;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL cannot open the case file %s", path);
      $finish;
    end
    while ($fgets(
        line, handle
    ) != 0) begin
      int pos;
      if (line.len() == 0 || line[0] == "/" || line[0] == "\n") continue;
      pos   = 0;
      count = 0;
      while (count < CaseFields) begin
        int start;
        while (pos < line.len() && (line[pos] == " " || line[pos] == "\n")) pos++;
        if (pos >= line.len()) break;
        start = pos;
        while (pos < line.len() && line[pos] != " " && line[pos] != "\n") pos++;
        fields[count] = line.substr(start, pos - 1).atoi();
        count++;
      end
      if (count != CaseFields) begin
        $display("FAIL case file line %0d has %0d fields, expected %0d", runs.size() + 1, count,
                 CaseFields);
        $finish;
      end
      run.span             = fields[0];
      run.abort_clock      = fields[1];
      run.soft_reset_clock = fields[2];
      run.hard_reset_clock = fields[3];
      for (int pair = 0; pair < NumPairs; pair++) begin
        int base;
        base = 4 + 5 * pair;
        run.k[pair] = fields[base];
        run.a[pair] = fields[base+1];
        run.b[pair] = fields[base+2];
        run.c[pair] = fields[base+3];
        run.oor[pair] = fields[base+4];
        base = 4 + 5 * NumPairs + 9 * pair;
        run.result[pair].lag = fields[base];
        run.result[pair].value = fields[base+1];
        run.result[pair].prev = fields[base+2];
        run.result[pair].next = fields[base+3];
        run.result[pair].delta = fields[base+4];
        run.result[pair].frac = fields[base+5];
        run.result[pair].ns = fields[base+6];
        run.result[pair].oor = fields[base+7];
        run.result[pair].flat = fields[base+8];
      end
      runs.push_back(run);
    end
    $fclose(handle);
    if (runs.size() == 0) begin
      $display("FAIL the case file %s holds no run", path);
      $finish;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // One clock: drive the inputs at the falling edge, check every output against the model,
  // then advance the model by what the rising edge will do.
  task automatic drive_load(input run_t run);
    for (int pair = 0; pair < NumPairs; pair++) begin
      s_pk_lag[pair*LagBits+:LagBits]   = LagBits'(run.k[pair]);
      s_pk_value[pair*AccBits+:AccBits] = AccBits'(run.b[pair]);
      s_pk_prev[pair*AccBits+:AccBits]  = AccBits'(run.a[pair]);
      s_pk_next[pair*AccBits+:AccBits]  = AccBits'(run.c[pair]);
      s_pk_oor[pair]                    = run.oor[pair][0];
    end
  endtask

  task automatic drive_junk();
    for (int pair = 0; pair < NumPairs; pair++) begin
      s_pk_lag[pair*LagBits+:LagBits]   = LagBits'($urandom);
      s_pk_value[pair*AccBits+:AccBits] = AccBits'($urandom);
      s_pk_prev[pair*AccBits+:AccBits]  = AccBits'($urandom);
      s_pk_next[pair*AccBits+:AccBits]  = AccBits'($urandom);
      s_pk_oor[pair]                    = 1'($urandom);
    end
  endtask

  task automatic check_outputs(input bit hard_reset_now);
    bit expect_ready;
    bit expect_done;
    bit expect_busy;
    // ready is masked on the clock of an abort or soft reset; done is not: the publish of the
    // clock before stands (a soft reset then clears the results on the next clock).
    expect_ready = model_active && model_clock == ReadyClock && !abort && !soft_reset;
    expect_done  = done_due;
    expect_busy  = model_active && model_clock >= 1;
    if (!hard_reset_now) begin
      if (ready !== expect_ready)
        fail($sformatf(
             "ready %b, expected %b (run clock %0d, abort %b, soft reset %b)",
             ready,
             expect_ready,
             model_clock,
             abort,
             soft_reset
             ));
      if (done !== expect_done)
        fail($sformatf(
             "done %b, expected %b (abort %b, soft reset %b)", done, expect_done, abort, soft_reset
             ));
      if (busy !== expect_busy)
        fail($sformatf(
             "busy %b, expected %b (run clock %0d, active %b)",
             busy,
             expect_busy,
             model_clock,
             model_active
             ));
    end
    if (ready === 1'b1) begin
      int latency;
      latency = int'(cycle) - load_cycle;
      if (ready_count == 0 || latency < ready_min) ready_min = latency;
      if (latency > ready_max) ready_max = latency;
      ready_count++;
    end
    if (done === 1'b1) begin
      int latency;
      latency = int'(cycle) - load_cycle;
      if (done_count == 0 || latency < done_min) done_min = latency;
      if (latency > done_max) done_max = latency;
      done_count++;
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      result_t seen;
      seen = observed(pair);
      if (seen != held[pair])
        fail($sformatf(
             "pair %0d: %s, expected %s", pair + 1, result_text(seen), result_text(held[pair])));
    end
  endtask

  task automatic advance_model(input bit load_now, input bit hard_reset_now, input run_t run);
    if (hard_reset_now || soft_reset) begin
      for (int pair = 0; pair < NumPairs; pair++) held[pair] = zero_result();
      done_due = 1'b0;
      if (model_active) runs_dropped++;
      model_active = 1'b0;
    end else if (abort) begin
      done_due = 1'b0;
      if (model_active) runs_dropped++;
      model_active = 1'b0;
    end else begin
      done_due = 1'b0;
      if (model_active && model_clock == PublishClock) begin
        held         = staged;
        done_due     = 1'b1;
        model_active = 1'b0;
        runs_published++;
      end
      if (load_now) begin
        if (model_active) fail("case file loads a run while one is in flight");
        model_active = 1'b1;
        model_clock  = 0;
        staged       = run.result;
        load_cycle   = int'(cycle);
        runs_loaded++;
        for (int pair = 0; pair < NumPairs; pair++) begin
          oor_count += run.result[pair].oor;
          flat_count += run.result[pair].flat;
          if (run.result[pair].delta == 32768 || run.result[pair].delta == -32768) half_count++;
        end
      end
    end
    if (model_active) model_clock++;
  endtask

  task automatic clock_step(input bit load_now, input bit abort_now, input bit soft_reset_now,
                            input bit hard_reset_now, input run_t run);
    @(negedge clk);
    rst_n      = !hard_reset_now;
    abort      = abort_now;
    soft_reset = soft_reset_now;
    s_pk_done  = load_now;
    if (load_now) drive_load(run);
    else drive_junk();
    #1;
    check_outputs(hard_reset_now);
    advance_model(load_now, hard_reset_now, run);
  endtask

  always @(posedge clk) cycle++;

  initial begin : main
    run_t quiet;
    quiet = '{default: 0};
    if (!$value$plusargs("case=%s", case_name)) case_name = "directed";
    if (!$value$plusargs("cases=%s", case_file)) case_file = "interp_cases.txt";
    read_cases(case_file);
    for (int pair = 0; pair < NumPairs; pair++) held[pair] = zero_result();
    repeat (ResetClocks) clock_step(1'b0, 1'b0, 1'b0, 1'b1, quiet);
    foreach (runs[index]) begin
      for (int clock = 0; clock < runs[index].span; clock++)
      clock_step(clock == 0, clock == runs[index].abort_clock,
                 clock == runs[index].soft_reset_clock, clock == runs[index].hard_reset_clock,
                 runs[index]);
    end
    repeat (TailClocks) clock_step(1'b0, 1'b0, 1'b0, 1'b0, quiet);
    if (runs_loaded != runs.size() - count_refused())
      fail($sformatf("%0d runs loaded of %0d", runs_loaded, runs.size() - count_refused()));
    if (runs_published + runs_dropped != runs_loaded)
      fail($sformatf(
           "%0d published and %0d dropped of %0d loaded runs",
           runs_published,
           runs_dropped,
           runs_loaded
           ));
    if (ready_count == 0 || done_count == 0) fail("no ready or no done seen");
    $display("MEASURE ld4_interp ready after the load: min %0d max %0d clocks over %0d runs (%0d)",
             ready_min, ready_max, ready_count, ReadyClock);
    $display("MEASURE ld4_interp done after the load: min %0d max %0d clocks over %0d runs (%0d)",
             done_min, done_max, done_count, DoneClock);
    $display(
        "ld4_interp %s: %0d runs, %0d loaded, %0d published, %0d cut; OOR %0d FLAT %0d half %0d",
        case_name, runs.size(), runs_loaded, runs_published, runs_dropped, oor_count, flat_count,
        half_count);
    if (fail_count == 0) $display("PASS ld4_interp %s", case_name);
    else $display("FAIL ld4_interp %s: %0d mismatches", case_name, fail_count);
    $finish;
  end

  // A run whose load clock carries an abort, soft or hard reset is not loaded.
  function automatic int count_refused();
    int count;
    count = 0;
    foreach (runs[index])
    if (runs[index].abort_clock == 0 || runs[index].soft_reset_clock == 0 ||
          runs[index].hard_reset_clock == 0)
      count++;
    return count;
  endfunction

  initial begin : watchdog
    int watchdog_cycles;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4_000_000;
    repeat (watchdog_cycles) @(posedge clk);
    $display("FAIL watchdog: %0d clocks without the end of case %s", watchdog_cycles, case_name);
    $finish;
  end

endmodule
