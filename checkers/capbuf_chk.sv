// Bound checker of capbuf against a record model from the ports: every tagged sample of an
// open record written at the modelled pointer, none at the record start once triggered (no
// pointer overrun), exactly 2048 - PRETRIG writes from the trigger on, reads at start + index.
module capbuf_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        soft_reset,
    input logic        arm,
    input logic        abort,
    input logic [10:0] cfg_pretrig,
    input logic        s_valid,
    input logic        s_trig,
    input logic        capturing,
    input logic        rec_done,
    input logic        rec_valid,
    input logic        rd_req,
    input logic [10:0] rd_index,
    input logic        rd_valid,
    // internal: the write strobe and address, the read's RAM access and its address
    input logic        wr_en,
    input logic [10:0] wr_addr,
    input logic        rd_access,
    input logic [10:0] rd_addr
);

  localparam int BUF_DEPTH = 2048;
  localparam int READ_LATENCY = 2;

  // Record model: opened by arm, closed by abort, soft reset or the last post-trigger write.
  wire         stop = abort || soft_reset;
  logic        open_reg;
  logic        trig_seen_reg;
  logic [10:0] ptr_reg;
  logic [10:0] start_reg;
  logic [10:0] pretrig_reg;
  logic [11:0] post_writes_reg;
  wire         write_expected = s_valid && open_reg && !stop;
  wire         trig_write = write_expected && s_trig && !trig_seen_reg;
  wire         post_write = write_expected && (s_trig || trig_seen_reg);
  wire  [11:0] post_writes_expected = 12'(BUF_DEPTH) - {1'b0, pretrig_reg};
  wire         last_write = post_write && (post_writes_reg + 12'd1 == post_writes_expected);
  wire  [10:0] record_start = trig_write ? ptr_reg - pretrig_reg : start_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg        <= 1'b0;
      trig_seen_reg   <= 1'b0;
      ptr_reg         <= 11'd0;
      start_reg       <= 11'd0;
      pretrig_reg     <= 11'd0;
      post_writes_reg <= 12'd0;
    end else if (stop) begin
      open_reg <= 1'b0;
    end else if (arm) begin
      open_reg        <= 1'b1;
      trig_seen_reg   <= 1'b0;
      ptr_reg         <= 11'd0;
      pretrig_reg     <= cfg_pretrig;
      post_writes_reg <= 12'd0;
    end else if (write_expected) begin
      ptr_reg <= ptr_reg + 11'd1;
      if (trig_write) begin
        trig_seen_reg <= 1'b1;
        start_reg     <= record_start;
      end
      if (post_write) post_writes_reg <= post_writes_reg + 12'd1;
      if (last_write) open_reg <= 1'b0;
    end
  end

  // Edges with rst_n high since the last reset edge, saturating at RESET_REACH: $past(x, N)
  // reads a clock after that reset edge only while this is at least N. A property that looks
  // back past its own first clock requires it in its consequent, so that an event the reset
  // should have cleared fails instead of matching a sample from before the reset.
  localparam int RESET_REACH = READ_LATENCY;
  int clocks_since_reset_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) clocks_since_reset_reg <= 0;
    else if (clocks_since_reset_reg < RESET_REACH)
      clocks_since_reset_reg <= clocks_since_reset_reg + 1;
  end

  // Writes: exactly the tagged samples of an open record, each at the next pointer, none at
  // the record start once the trigger sample is in, and the record closes on the last one.
  property p_write_when_open;
    @(posedge clk) disable iff (!rst_n) wr_en == write_expected;
  endproperty
  a_write_when_open :
  assert property (p_write_when_open)
  else $error("capbuf: write %0d, the record model expects %0d", wr_en, write_expected);

  property p_write_address;
    @(posedge clk) disable iff (!rst_n) wr_en |-> wr_addr == ptr_reg;
  endproperty
  a_write_address :
  assert property (p_write_address)
  else $error("capbuf: write at %0d, expected pointer %0d", wr_addr, ptr_reg);

  property p_no_overrun;
    @(posedge clk) disable iff (!rst_n) (wr_en && trig_seen_reg) |-> wr_addr != start_reg;
  endproperty
  a_no_overrun :
  assert property (p_no_overrun)
  else $error("capbuf: post-trigger write at the record start (pointer overrun)");

  property p_capturing_is_open;
    @(posedge clk) disable iff (!rst_n) capturing == open_reg;
  endproperty
  a_capturing_is_open :
  assert property (p_capturing_is_open)
  else $error("capbuf: capturing %0d, the record model is open %0d", capturing, open_reg);

  property p_done_on_last_write;
    @(posedge clk) disable iff (!rst_n) last_write |=> rec_done || stop;
  endproperty
  a_done_on_last_write :
  assert property (p_done_on_last_write)
  else $error("capbuf: no rec_done after the last of 2048 - PRETRIG post-trigger writes");

  property p_done_only_after_last;
    @(posedge clk) disable iff (!rst_n) rec_done |-> $past(
        last_write
    ) && clocks_since_reset_reg >= 1;
  endproperty
  a_done_only_after_last :
  assert property (p_done_only_after_last)
  else
    $error("capbuf: rec_done after %0d post-trigger writes, not 2048 - PRETRIG", post_writes_reg);

  // Reads: only while not capturing, answered after READ_LATENCY clocks from a RAM access of
  // its own at record start + index.
  property p_no_read_while_capturing;
    @(posedge clk) disable iff (!rst_n) rd_req |-> !capturing && !arm;
  endproperty
  a_no_read_while_capturing :
  assert property (p_no_read_while_capturing)
  else $error("capbuf: read request while capturing");

  property p_read_address;
    @(posedge clk) disable iff (!rst_n) rd_req |=> rd_addr == $past(
        start_reg + rd_index
    );
  endproperty
  a_read_address :
  assert property (p_read_address)
  else $error("capbuf: record index read at address %0d, not start + index", rd_addr);

  property p_read_has_access;
    @(posedge clk) disable iff (!rst_n) rd_valid |-> $past(
        rd_access
    ) && clocks_since_reset_reg >= 1;
  endproperty
  a_read_has_access :
  assert property (p_read_has_access)
  else $error("capbuf: read answered although a write took its RAM access");

  property p_read_latency;
    @(posedge clk) disable iff (!rst_n) rd_req |-> ##READ_LATENCY rd_valid;
  endproperty
  a_read_latency :
  assert property (p_read_latency)
  else $error("capbuf: rd_valid not %0d clocks after rd_req", READ_LATENCY);

  property p_no_extra_read;
    @(posedge clk) disable iff (!rst_n) rd_valid |-> $past(
        rd_req, READ_LATENCY
    ) && clocks_since_reset_reg >= READ_LATENCY;
  endproperty
  a_no_extra_read :
  assert property (p_no_extra_read)
  else $error("capbuf: rd_valid without a request");

  // Record status: rec_done a one-clock pulse with the record valid, rec_valid set only by
  // it and cleared only by arm, abort or soft reset.
  property p_rec_done_pulse;
    @(posedge clk) disable iff (!rst_n)
      rec_done |-> (rec_valid || abort || soft_reset) && !capturing ##1 !rec_done;
  endproperty
  a_rec_done_pulse :
  assert property (p_rec_done_pulse)
  else $error("capbuf: rec_done not a one-clock pulse with the record valid");

  property p_rec_valid_rise;
    @(posedge clk) disable iff (!rst_n) !rec_valid ##1 rec_valid |-> rec_done;
  endproperty
  a_rec_valid_rise :
  assert property (p_rec_valid_rise)
  else $error("capbuf: rec_valid set without rec_done");

  logic arm_prev_reg;
  always_ff @(posedge clk) arm_prev_reg <= arm;
  // A disjunction after a multi-clock antecedent is not evaluated by the simulator, so each
  // such consequent is a named signal.
  wire rec_valid_clear = abort || soft_reset || arm_prev_reg;

  property p_rec_valid_fall;
    @(posedge clk) disable iff (!rst_n) rec_valid ##1 !rec_valid |-> rec_valid_clear;
  endproperty
  a_rec_valid_fall :
  assert property (p_rec_valid_fall)
  else $error("capbuf: rec_valid cleared without arm, abort or soft reset");

  // Cover points: a complete record, one with PRETRIG 0 and 2047, a pointer wrap, an abort
  // while capturing, and a readback of a complete record.
  c_record :
  cover property (@(posedge clk) disable iff (!rst_n) rec_done);
  c_record_pretrig_0 :
  cover property (@(posedge clk) disable iff (!rst_n) rec_done && pretrig_reg == 11'd0);
  c_record_pretrig_max :
  cover property (@(posedge clk) disable iff (!rst_n) rec_done && pretrig_reg == 11'd2047);
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && wr_addr == 11'd2047 ##[1:$] wr_en);
  c_abort_capturing :
  cover property (@(posedge clk) disable iff (!rst_n) capturing && abort);
  c_readback :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && rec_valid);

endmodule
