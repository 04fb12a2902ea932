// uart_stream bench cases, included inside tb_uart_stream: a source-register write racing the
// clock a request is taken. A request copies SRC_BASE .. SRC_CFG as they are on its take
// clock; a write set up on that clock sees BUSY 0, is accepted and acts from the next request.

localparam int RACE_CTRL_DUMP = 0;  // CTRL.DUMP write: taken on the clock it completes
localparam int RACE_CTRL_RESULT = 1;
localparam int RACE_HOST = 2;  // host DUMP command: taken on T + 2 (tick T ends CHECK)
localparam int RACE_EDGE = 3;  // ev_record edge: taken on n + 1 (first sampled high at n)
localparam int RACE_LEVEL = 4;  // ev_record level from idle: taken on n + 1
localparam int RACE_LEVEL_IDLE = 5;  // level waiting for BUSY to fall: taken on that clock
localparam int RACE_BASE = 0;
localparam int RACE_BUF_OFF = 1;
localparam int RACE_RES_OFF0 = 2;
localparam int RACE_RES_OFF1 = 3;
localparam int RACE_CFG = 4;
localparam int RACE_PROBE = 5;  // a STATUS read instead of a write: BUSY on that clock

// Every race starts from the old registers; the raced one is written with its new value.
// SRC_CFG old: TIMEOUT 8, PPROT 2; new: TIMEOUT 3, PPROT 5. The new offsets and base map no
// address of the old source.
localparam logic [11:0] RACE_ADDR[5] = '{
    `US_REG_SRC_BASE,
    `US_REG_SRC_BUF_OFF,
    `US_REG_SRC_RES_OFF0,
    `US_REG_SRC_RES_OFF1,
    `US_REG_SRC_CFG
};
localparam logic [31:0] RACE_OLD[5] = '{
    32'h0000_1000,
    32'h0044_0040,
    32'h0028_0024,
    32'h0008_0034,
    32'h0002_0008
};
localparam logic [31:0] RACE_NEW[5] = '{
    32'h0003_0000,
    32'h0144_0140,
    32'h0204_0200,
    32'h0304_0300,
    32'h0005_0003
};
localparam int RACE_OLD_TIMEOUT = 8;
localparam logic [2:0] RACE_OLD_PPROT = 3'd2;
localparam int RACE_NEW_TIMEOUT = 3;
localparam logic [2:0] RACE_NEW_PPROT = 3'd5;
// Host command timing at DIV 256 (a tick every clock, 16 clocks a bit): the pin falls in
// clock e0, is seen from e0 + 2 (index 0); the CHECK start bit is 3 characters later and
// completes at index 16 x 9 + 9; the command is taken two clocks after that tick.
localparam int RACE_HOST_TAKE = 2 + 3 * 160 + 153 + 2;

string race_source_names[6] = '{
    "CTRL.DUMP",
    "CTRL.RESULT",
    "host DUMP",
    "ev_record edge",
    "ev_record level",
    "ev_record level once idle"
};
string race_reg_names[6] = '{
    "SRC_BASE",
    "SRC_BUF_OFF",
    "SRC_RES_OFF0",
    "SRC_RES_OFF1",
    "SRC_CFG",
    "STATUS read"
};

// Source model maps: the first source answers the old registers, the second the registers
// with the raced one at its new value; different words and record in each.
function automatic void race_sources(input int reg_index, input int salt);
  fill_source(salt);
  u_src.base = RACE_OLD[RACE_BASE];
  u_src.off_index = RACE_OLD[RACE_BUF_OFF][11:0];
  u_src.off_data = RACE_OLD[RACE_BUF_OFF][27:16];
  u_src.off_lag = RACE_OLD[RACE_RES_OFF0][11:0];
  u_src.off_peak = RACE_OLD[RACE_RES_OFF0][27:16];
  u_src.off_time = RACE_OLD[RACE_RES_OFF1][11:0];
  u_src.off_stat = RACE_OLD[RACE_RES_OFF1][27:16];
  u_src.alt_base = u_src.base;
  u_src.alt_off_index = u_src.off_index;
  u_src.alt_off_data = u_src.off_data;
  u_src.alt_off_lag = u_src.off_lag;
  u_src.alt_off_peak = u_src.off_peak;
  u_src.alt_off_time = u_src.off_time;
  u_src.alt_off_stat = u_src.off_stat;
  case (reg_index)
    RACE_BASE: u_src.alt_base = RACE_NEW[RACE_BASE];
    RACE_BUF_OFF: begin
      u_src.alt_off_index = RACE_NEW[RACE_BUF_OFF][11:0];
      u_src.alt_off_data  = RACE_NEW[RACE_BUF_OFF][27:16];
    end
    RACE_RES_OFF0: begin
      u_src.alt_off_lag  = RACE_NEW[RACE_RES_OFF0][11:0];
      u_src.alt_off_peak = RACE_NEW[RACE_RES_OFF0][27:16];
    end
    RACE_RES_OFF1: begin
      u_src.alt_off_time = RACE_NEW[RACE_RES_OFF1][11:0];
      u_src.alt_off_stat = RACE_NEW[RACE_RES_OFF1][27:16];
    end
    default:   ;
  endcase
  u_src.alt_on = reg_index < RACE_CFG;
  for (int i = 0; i < 4; i++) u_src.alt_result_words[i] = u_src.result_words[i] ^ 32'hA55A_5AA5;
  for (int i = 0; i < REC_PAIRS; i++)
  u_src.alt_record_words[i] = u_src.record_words[i] ^ 32'h0000_5AA5;
  u_src.index_reg = 0;
  u_src.alt_index_reg = 0;
endfunction

// The old registers, written while idle.
task automatic race_old_registers();
  for (int i = 0; i < 5; i++) reg_write(RACE_ADDR[i], RACE_OLD[i]);
  timeout_cfg = RACE_OLD_TIMEOUT;
  prot_cfg = RACE_OLD_PPROT;
endtask

// Wait states that tell the two SRC_CFG apart: each passes TIMEOUT 8, the first of them
// (transfer 1) times out with TIMEOUT 3.
function automatic void race_cfg_waits(input bit dump);
  u_src.fixed_waits[1] = 5;
  u_src.fixed_waits[2] = 4;
  u_src.fixed_waits[3] = 5;
  if (dump) begin
    u_src.fixed_waits[4] = 5;
    u_src.fixed_waits[6] = 5;
    u_src.fixed_waits[5+REC_PAIRS-1] = 5;
  end
endfunction

// The packet a request gives when it uses the first source and SRC_CFG old or new.
function automatic void race_expected(ref logic [7:0] expected[$], input bit dump,
                                      input bit cfg_new);
  if (cfg_new)
    expected_error(expected, next_seq, `US_CODE_SRC_TIMEOUT, dump ? `US_OP_DUMP : `US_OP_RESULT);
  else if (dump) expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
  else expected_result(expected, next_seq);
endfunction

// The transfers of a request that used the first source and SRC_CFG old or new.
function automatic void race_check_log(input bit dump, input bit cfg_waits, input bit cfg_new,
                                       input string what);
  if (cfg_new) begin
    check(u_src.log_q.size() == 2, $sformatf(
          "%s: %0d source transfers with TIMEOUT 3, expected 2", what, u_src.log_q.size()));
    foreach (u_src.log_q[i])
    check(u_src.log_q[i].prot == RACE_NEW_PPROT, $sformatf(
          "%s: transfer %0d PPROT %0d, expected %0d", what, i, u_src.log_q[i].prot, RACE_NEW_PPROT
          ));
    if (u_src.log_q.size() == 2)
      check(
          !u_src.log_q[0].dropped && u_src.log_q[1].dropped &&
              u_src.log_q[1].waits == RACE_NEW_TIMEOUT + 1,
          $sformatf(
          "%s: transfer 1 dropped %0d after %0d waits, expected after %0d",
          what,
          u_src.log_q[1].dropped,
          u_src.log_q[1].waits,
          RACE_NEW_TIMEOUT + 1
          ));
    return;
  end
  check_fetch_log(dump ? REC_PAIRS : 0, u_src.base, RACE_OLD_PPROT, what);
  foreach (u_src.log_q[i]) begin
    check(u_src.log_q[i].map == 0, $sformatf(
          "%s: transfer %0d to %08h reached source %0d",
          what,
          i,
          u_src.log_q[i].addr,
          u_src.log_q[i].map
          ));
    if (cfg_waits && u_src.fixed_waits.exists(i))
      check(u_src.log_q[i].waits == u_src.fixed_waits[i], $sformatf(
            "%s: transfer %0d took %0d waits, expected %0d",
            what,
            i,
            u_src.log_q[i].waits,
            u_src.fixed_waits[i]
            ));
  end
endfunction

// The racing transfer, set up on clock `at`: the raced register's new value, or a STATUS
// read (RACE_PROBE).
task automatic race_transfer(input int reg_index, input longint at, output bit error,
                             output logic [31:0] rdata);
  if (edge_n > at) fail($sformatf("race transfer asked for clock %0d in clock %0d", at, edge_n));
  while (edge_n < at) tick();
  if (reg_index == RACE_PROBE) apb_transfer(1'b0, `US_REG_STATUS, 32'h0, 4'h0, rdata, error);
  else apb_transfer(1'b1, RACE_ADDR[reg_index], RACE_NEW[reg_index], 4'hF, rdata, error);
endtask

// One race: the request from `source`, the racing transfer on clock take + rel, the packet
// and transfers of the request, then the next request.
bit rr_req = 1'b0;
int rr_source;
int rr_reg;
int rr_rel;

task automatic race_run(input int source, input int reg_index, input int rel);
  rr_source = source;
  rr_reg = reg_index;
  rr_rel = rel;
  rr_req = 1'b1;
  wait (rr_req == 1'b0);
endtask

initial begin
  forever begin
    wait (rr_req == 1'b1);
    race_run_body(rr_source, rr_reg, rr_rel);
    rr_req = 1'b0;
  end
end

task automatic race_run_body(input int source, input int reg_index, input int rel);
  logic [7:0] expected[$];
  logic [7:0] raw[$];
  logic [31:0] rdata;
  logic [31:0] cmd_rdata;
  logic [31:0] modes;
  packet_t packet;
  string what;
  bit dump;
  bit accepted;
  bit applied_before;
  bit race_error;
  bit cmd_error;
  bit exp_busy;
  longint take;
  int fails_before;
  fails_before = fail_count;
  what = $sformatf(
      "%s, %s set up at take %s%0d",
      race_source_names[source],
      race_reg_names[reg_index],
      rel < 0 ? "-" : "+",
      rel < 0 ? -rel : rel
  );
  dump = source != RACE_CTRL_RESULT;
  // Outcome by the rule: refused when BUSY reads 1 in the setup phase; a write completing
  // before the take clock (only a CTRL request's back-to-back predecessor) is in its copy.
  if (source == RACE_LEVEL_IDLE) exp_busy = rel != 0;
  else exp_busy = rel > 0;
  accepted = !exp_busy;
  applied_before = accepted && rel < -1;
  modes = 32'h0000_0100;
  if (source >= RACE_EDGE) modes |= 32'h1 << `US_CTRL_EV_EN;
  if (source >= RACE_LEVEL) modes |= 32'h1 << `US_CTRL_EV_LEVEL;
  set_ctrl_modes(modes);
  race_old_registers();
  race_sources(reg_index, 100 * source + 10 * reg_index + rel + 3);
  clear_sticky();
  u_src.clear_log();
  if (reg_index == RACE_CFG) race_cfg_waits(dump);
  if (applied_before && reg_index < RACE_CFG) u_src.swap_sources();
  race_expected(expected, dump, applied_before && reg_index == RACE_CFG);
  // the request and the racing transfer
  case (source)
    RACE_CTRL_DUMP, RACE_CTRL_RESULT: begin
      // The CTRL write's access phase is the take clock t, so the slave port cannot carry a
      // setup phase there: the nearest are the back-to-back neighbours, t - 3 and t + 1.
      logic [31:0] ctrl_value;
      ctrl_value = modes | (32'h1 << (dump ? `US_CTRL_DUMP : `US_CTRL_RESULT));
      if (rel < 0) race_transfer(reg_index, edge_n, race_error, rdata);
      apb_transfer(1'b1, `US_REG_CTRL, ctrl_value, 4'hF, cmd_rdata, cmd_error);
      check(!cmd_error, $sformatf("%s: CTRL write refused", what));
      if (rel > 0) race_transfer(reg_index, edge_n, race_error, rdata);
    end
    RACE_HOST: begin
      tick();
      take = edge_n + RACE_HOST_TAKE;
      fork
        u_host.send_command(`US_OP_DUMP, 8'($urandom()));
        race_transfer(reg_index, take + rel, race_error, rdata);
      join
    end
    RACE_EDGE, RACE_LEVEL: begin
      tick();
      ev_record = 1'b1;
      take = edge_n + 2;
      race_transfer(reg_index, take + rel, race_error, rdata);
      while (edge_n < take + 3) tick();
      ev_record = 1'b0;
    end
    default: begin
      // A DUMP whose first transfer hangs, dropped by SOFT_RESET while that transfer waits:
      // BUSY reads 0 from the clock after the timeout's last access clock, and the level
      // request that has waited meanwhile is taken on that clock.
      longint setup;
      int guard;
      u_src.hang_at = 0;
      apb_transfer(1'b1, `US_REG_CTRL, modes | (32'h1 << `US_CTRL_DUMP), 4'hF, cmd_rdata,
                   cmd_error);
      check(!cmd_error, $sformatf("%s: CTRL write refused", what));
      guard = 0;
      while (!(m_apb_psel === 1'b1 && m_apb_penable === 1'b0) && guard < 64) begin
        tick();
        guard++;
      end
      check(guard < 64, $sformatf("%s: no master transfer after the DUMP", what));
      setup = edge_n;
      apb_transfer(1'b1, `US_REG_CTRL, modes | (32'h1 << `US_CTRL_SOFT_RESET), 4'hF, cmd_rdata,
                   cmd_error);
      check(!cmd_error, $sformatf("%s: SOFT_RESET write refused", what));
      ev_record = 1'b1;
      take = setup + RACE_OLD_TIMEOUT + 2;
      fork
        race_transfer(reg_index, take + rel, race_error, rdata);
        begin
          // the hung transfer is logged when PSEL has fallen; the level DUMP's own are next
          while (edge_n < take + 1) tick();
          check(
              u_src.log_q.size() == 1 && u_src.log_q[0].dropped &&
                  u_src.log_q[0].waits == RACE_OLD_TIMEOUT + 1,
              $sformatf("%s: the hung transfer is not dropped after TIMEOUT + 1 waits", what));
          u_src.clear_log();
          if (reg_index == RACE_CFG) race_cfg_waits(dump);
        end
      join
      while (edge_n < take + 3) tick();
      ev_record = 1'b0;
    end
  endcase
  // the racing transfer: BUSY on its setup clock decides it
  if (reg_index == RACE_PROBE) begin
    check(!race_error && rdata[`US_STATUS_BUSY] == exp_busy, $sformatf(
          "%s: STATUS %08h (PSLVERR %0d), BUSY expected %0d", what, rdata, race_error, exp_busy));
  end else begin
    check(race_error == exp_busy, $sformatf(
          "%s: PSLVERR %0d, expected %0d", what, race_error, exp_busy));
    reg_check(RACE_ADDR[reg_index], accepted ? RACE_NEW[reg_index] : RACE_OLD[reg_index],
              32'hFFFF_FFFF, $sformatf("(%s)", what));
  end
  // the request's packet and transfers: all from its own copy
  host_packet(packet, raw, 400.0 * char_ns + 4.0e6);
  check(packet.ok, $sformatf("%s: no packet", what));
  compare_packet(raw, expected, what);
  next_seq++;
  wait_idle(60000, what);
  race_check_log(dump, reg_index == RACE_CFG, applied_before && reg_index == RACE_CFG, what);
  if (applied_before && reg_index == RACE_CFG)
    check_pkt_status(`US_TYPE_ERROR, `US_CODE_SRC_TIMEOUT, what);
  else check_pkt_status(dump ? `US_TYPE_DUMP : `US_TYPE_RESULT, `US_CODE_OK, what);
  expect_silence(what);
  // the next request uses the new value
  if (accepted && !applied_before && reg_index != RACE_PROBE) begin
    string next_what;
    next_what = $sformatf("next request after %s", what);
    if (reg_index < RACE_CFG) u_src.swap_sources();
    u_src.clear_log();
    if (reg_index == RACE_CFG) race_cfg_waits(dump);
    race_expected(expected, dump, reg_index == RACE_CFG);
    ctrl_command(dump ? `US_CTRL_DUMP : `US_CTRL_RESULT);
    host_packet(packet, raw, 400.0 * char_ns + 4.0e6);
    check(packet.ok, $sformatf("%s: no packet", next_what));
    compare_packet(raw, expected, next_what);
    next_seq++;
    wait_idle(60000, next_what);
    race_check_log(dump, reg_index == RACE_CFG, reg_index == RACE_CFG, next_what);
    if (reg_index == RACE_CFG) check_pkt_status(`US_TYPE_ERROR, `US_CODE_SRC_TIMEOUT, next_what);
    else check_pkt_status(dump ? `US_TYPE_DUMP : `US_TYPE_RESULT, `US_CODE_OK, next_what);
  end
  u_src.clear_log();
  u_src.alt_on = 1'b0;
  $display("race %s: %0d failures", what, fail_count - fails_before);
endtask

// Every raced register on every clock around the take of each request source of the set.
task automatic case_race(input int first_source, input int last_source);
  set_divisor(256);
  for (int source = first_source; source <= last_source; source++) begin
    int rels[$];
    if (source <= RACE_CTRL_RESULT) rels = '{-3, 1};
    else rels = '{-1, 0, 1};
    foreach (rels[i]) begin
      race_run(source, RACE_PROBE, rels[i]);
      for (int reg_index = RACE_BASE; reg_index <= RACE_CFG; reg_index++)
      race_run(source, reg_index, rels[i]);
    end
  end
  set_ctrl_modes(32'h0000_0100);
  set_source_map(32'h0, 12'h040, 12'h044, 12'h024, 12'h028, 12'h034, 12'h008);
  set_timeout(64);
endtask
