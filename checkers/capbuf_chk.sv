// Bound checker of capbuf: no write at the record start once triggered (no pointer overrun),
// exactly 2048 - PRETRIG post-trigger writes, no read while capturing, fixed read latency.
module capbuf_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        soft_reset,
    input logic        arm,
    input logic        abort,
    input logic        capturing,
    input logic        rec_done,
    input logic        rec_valid,
    input logic        rd_req,
    input logic        rd_valid,
    input logic        wr_en,
    input logic        wr_trig,
    input logic [10:0] wr_addr,
    input logic        triggered,
    input logic [10:0] start,
    input logic [10:0] pretrig,
    input logic        rd_access
);

  localparam int BUF_DEPTH = 2048;
  localparam int READ_LATENCY = 2;

  // Post-trigger writes of the current record, the trigger sample included.
  logic [11:0] post_writes_reg;
  wire  [11:0] post_writes_expected = 12'(BUF_DEPTH) - {1'b0, pretrig};
  wire         post_write = wr_en && (wr_trig || triggered);

  always_ff @(posedge clk) begin
    if (!rst_n) post_writes_reg <= 12'd0;
    else if (arm || soft_reset || abort) post_writes_reg <= 12'd0;
    else if (post_write) post_writes_reg <= post_writes_reg + 12'd1;
  end

  property p_no_overrun;
    @(posedge clk) disable iff (!rst_n) wr_en && triggered |-> wr_addr != start;
  endproperty
  a_no_overrun :
  assert property (p_no_overrun)
  else $error("capbuf: post-trigger write at the record start (pointer overrun)");

  property p_post_writes_bounded;
    @(posedge clk) disable iff (!rst_n) post_write |-> post_writes_reg < post_writes_expected;
  endproperty
  a_post_writes_bounded :
  assert property (p_post_writes_bounded)
  else $error("capbuf: more than 2048 - PRETRIG post-trigger writes");

  property p_post_writes_exact;
    @(posedge clk) disable iff (!rst_n) rec_done |-> post_writes_reg == post_writes_expected;
  endproperty
  a_post_writes_exact :
  assert property (p_post_writes_exact)
  else
    $error(
        "capbuf: record completed after %0d post-trigger writes, not 2048 - PRETRIG",
        post_writes_reg
    );

  property p_write_only_capturing;
    @(posedge clk) disable iff (!rst_n) wr_en |-> capturing;
  endproperty
  a_write_only_capturing :
  assert property (p_write_only_capturing)
  else $error("capbuf: write while not capturing");

  property p_no_read_while_capturing;
    @(posedge clk) disable iff (!rst_n) rd_req |-> !capturing && !arm;
  endproperty
  a_no_read_while_capturing :
  assert property (p_no_read_while_capturing)
  else $error("capbuf: read request while capturing");

  property p_no_port_conflict;
    @(posedge clk) disable iff (!rst_n) !(wr_en && rd_access);
  endproperty
  a_no_port_conflict :
  assert property (p_no_port_conflict)
  else $error("capbuf: read and write on one clock");

  property p_read_latency;
    @(posedge clk) disable iff (!rst_n) rd_req |-> ##READ_LATENCY rd_valid;
  endproperty
  a_read_latency :
  assert property (p_read_latency)
  else $error("capbuf: rd_valid not %0d clocks after rd_req", READ_LATENCY);

  property p_no_extra_read;
    @(posedge clk) disable iff (!rst_n) rd_valid |-> $past(
        rd_req, READ_LATENCY
    );
  endproperty
  a_no_extra_read :
  assert property (p_no_extra_read)
  else $error("capbuf: rd_valid without a request");

  property p_rec_done_pulse;
    @(posedge clk) disable iff (!rst_n) rec_done |-> (rec_valid || abort || soft_reset) && !capturing ##1 !rec_done;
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

  property p_rec_valid_fall;
    @(posedge clk) disable iff (!rst_n) rec_valid ##1 !rec_valid |-> abort || soft_reset || $past(
        arm
    );
  endproperty
  a_rec_valid_fall :
  assert property (p_rec_valid_fall)
  else $error("capbuf: rec_valid cleared without arm, abort or soft reset");

  // Cover points: a complete record, one with PRETRIG 0 and 2047, a pointer wrap, an abort
  // while capturing, and a readback of a complete record.
  c_record :
  cover property (@(posedge clk) disable iff (!rst_n) rec_done);
  c_record_pretrig_0 :
  cover property (@(posedge clk) disable iff (!rst_n) rec_done && pretrig == 11'd0);
  c_record_pretrig_max :
  cover property (@(posedge clk) disable iff (!rst_n) rec_done && pretrig == 11'd2047);
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && wr_addr == 11'd2047 ##[1:$] wr_en);
  c_abort_capturing :
  cover property (@(posedge clk) disable iff (!rst_n) capturing && abort);
  c_readback :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && rec_valid);

endmodule
