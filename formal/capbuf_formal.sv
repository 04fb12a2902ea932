// Formal harness of capbuf: a write-pointer model written from the specification predicts
// every macro write; once the trigger sample is written, no write reaches the record start
// again, exactly 2048 - PRETRIG pairs are written from the trigger sample on, then the
// writes stop and the record is complete. Memory contents are left free (macro stubs).
`include "loran_delay_defs.vh"

module capbuf_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        soft_reset,
    input wire        arm,
    input wire        abort,
    input wire [10:0] cfg_pretrig,
    input wire        s_valid,
    input wire [ 7:0] s_x0,
    input wire [ 7:0] s_x1,
    input wire        s_trig,
    input wire        rd_req,
    input wire [10:0] rd_index
);

  localparam integer DEPTH = `LD_BUF_DEPTH;

  wire       capturing;
  wire       rec_done;
  wire       rec_valid;
  wire       rd_valid;
  wire [7:0] rd_x0;
  wire [7:0] rd_x1;

  capbuf dut (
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

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (!rst_n);

  // Environment (specification): PRETRIG is stable from ARM until the capture ends, and
  // meas_ctrl arms only from IDLE, where nothing is being captured.
  reg [10:0] pretrig_prev_reg;
  reg        pretrig_held_reg;
  always @(posedge clk) begin
    pretrig_prev_reg <= cfg_pretrig;
    pretrig_held_reg <= rst_n && (arm || capturing);
  end
  always @* begin
    if (pretrig_held_reg) assume (cfg_pretrig == pretrig_prev_reg);
    if (arm) assume (!capturing);
  end

  // Macro accesses, seen at the two wrappers (address bit 10 selects the macro).
  wire        wr_lo = dut.u_ram_lo.req && dut.u_ram_lo.we;
  wire        wr_hi = dut.u_ram_hi.req && dut.u_ram_hi.we;
  wire        rd_lo = dut.u_ram_lo.req && !dut.u_ram_lo.we;
  wire        rd_hi = dut.u_ram_hi.req && !dut.u_ram_hi.we;
  wire        mem_wr = wr_lo || wr_hi;
  wire        mem_rd = rd_lo || rd_hi;
  wire [10:0] wr_addr = {wr_hi, wr_hi ? dut.u_ram_hi.addr : dut.u_ram_lo.addr};
  wire [10:0] rd_addr = {rd_hi, rd_hi ? dut.u_ram_hi.addr : dut.u_ram_lo.addr};

  // ---------------------------------------------------------------------------------------
  // Capture model: from ARM each tagged sample is written at a wrapping pointer; the first
  // trigger-tagged write is T, the record start is its address minus PRETRIG, and the
  // capture ends after 2048 - PRETRIG writes from T on. ABORT and soft reset stop it.
  reg         capt_reg;
  reg  [10:0] ptr_reg;
  reg         trig_seen_reg;
  reg  [10:0] start_reg;
  reg  [10:0] pretrig_reg;
  reg  [11:0] post_reg;
  reg         done_reg;
  reg         valid_reg;
  reg  [11:0] since_arm_reg;
  reg         trig_late_reg;
  reg         rd_pend_reg;
  reg  [10:0] rd_expect_reg;

  wire        stop = soft_reset || abort;
  wire        wr_model = s_valid && capt_reg && !stop;
  wire        trig_now = wr_model && s_trig && !trig_seen_reg;
  wire        post_wr = wr_model && (trig_now || trig_seen_reg);
  wire [11:0] post_target = DEPTH - (trig_now ? cfg_pretrig : pretrig_reg);
  wire        last_wr = post_wr && (post_reg + 1'b1 == post_target);

  always @(posedge clk) begin
    if (!rst_n) begin
      capt_reg      <= 1'b0;
      ptr_reg       <= 11'd0;
      trig_seen_reg <= 1'b0;
      start_reg     <= 11'd0;
      pretrig_reg   <= 11'd0;
      post_reg      <= 12'd0;
      done_reg      <= 1'b0;
      valid_reg     <= 1'b0;
      since_arm_reg <= 12'd0;
      trig_late_reg <= 1'b0;
      rd_pend_reg   <= 1'b0;
    end else begin
      done_reg    <= last_wr;
      rd_pend_reg <= rd_req;
      if (stop) begin
        capt_reg  <= 1'b0;
        valid_reg <= 1'b0;
      end else if (arm) begin
        capt_reg      <= 1'b1;
        ptr_reg       <= 11'd0;
        trig_seen_reg <= 1'b0;
        post_reg      <= 12'd0;
        valid_reg     <= 1'b0;
        since_arm_reg <= 12'd0;
      end else if (wr_model) begin
        ptr_reg <= ptr_reg + 1'b1;
        if (since_arm_reg != DEPTH) since_arm_reg <= since_arm_reg + 1'b1;
        if (trig_now) begin
          trig_seen_reg <= 1'b1;
          start_reg     <= ptr_reg - cfg_pretrig;
          pretrig_reg   <= cfg_pretrig;
          trig_late_reg <= (since_arm_reg >= cfg_pretrig);
        end
        if (post_wr) post_reg <= post_reg + 1'b1;
        if (last_wr) begin
          capt_reg  <= 1'b0;
          valid_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) if (rd_req) rd_expect_reg <= start_reg + rd_index;

  always @* begin
    if (!init_reg) begin
      // Writes exactly when the specification writes, at the model's pointer.
      a_write_when : assert (mem_wr == wr_model);
      a_write_addr : assert (!mem_wr || wr_addr == ptr_reg);
      a_one_macro : assert (!(dut.u_ram_lo.req && dut.u_ram_hi.req));
      // No pointer overrun: after the trigger sample, never a write at the record start.
      a_no_overrun : assert (!(mem_wr && trig_seen_reg) || wr_addr != start_reg);
      // Exactly 2048 - PRETRIG writes from the trigger sample on, then the capture stops.
      a_post_bound : assert (!post_wr || post_reg < post_target);
      a_capturing : assert (capturing == capt_reg);
      // A record-complete event is masked by an abort or soft reset on its clock.
      a_rec_done : assert (rec_done == (done_reg && !stop));
      a_rec_valid : assert (rec_valid == (valid_reg && !stop));
      a_done_count : assert (!done_reg || post_reg == DEPTH - pretrig_reg);
      // With the trigger enabled only after PRETRIG writes since ARM (as meas_ctrl does), all
      // 2048 pairs of a complete record were written in this measurement.
      a_record_own : assert (!(done_reg && trig_late_reg) || since_arm_reg == DEPTH);
      // Readback: index i reads address start + i, the clock after the request.
      a_read_addr : assert (!(rd_pend_reg && !mem_wr) || (mem_rd && rd_addr == rd_expect_reg));
      // Lemmas for induction: the RTL's capture state is the model's.
      l_ptr : assert (dut.wr_ptr_reg == ptr_reg);
      l_triggered : assert (dut.triggered_reg == trig_seen_reg);
      l_start : assert (dut.start_reg == start_reg);
      l_pretrig : assert (!capt_reg || dut.pretrig_reg == cfg_pretrig);
      l_pretrig_t : assert (!trig_seen_reg || pretrig_reg == dut.pretrig_reg);
      l_post :
      assert (trig_seen_reg ?
              (post_reg[10:0] == ptr_reg - start_reg - pretrig_reg) &&
              (post_reg <= DEPTH - pretrig_reg) && (post_reg != 12'd0) :
              (post_reg == 12'd0));
      l_post_open : assert (!(capt_reg && trig_seen_reg) || post_reg < DEPTH - pretrig_reg);
      l_late :
      assert (!(trig_seen_reg && trig_late_reg) || since_arm_reg == DEPTH ||
              since_arm_reg >= pretrig_reg + post_reg);
      l_since :
      assert (since_arm_reg == DEPTH || (since_arm_reg < DEPTH && since_arm_reg[10:0] == ptr_reg));
    end
  end

endmodule
