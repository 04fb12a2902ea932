// uart_stream bench cases, included inside tb_uart_stream: one task per case.

  localparam int KIND_DUMP = 0;
  localparam int KIND_RESULT = 1;
  localparam int KIND_PING = 2;
  localparam int KIND_UNKNOWN = 3;
  localparam int VIA_REG = 0;
  localparam int VIA_HOST = 1;
  localparam int VIA_EVENT = 2;
  localparam int INJECT_NONE = 0;
  localparam int INJECT_SLVERR = 1;
  localparam int INJECT_HANG = 2;

  logic [31:0] ctrl_modes = 32'h0000_0100;  // RW bits of CTRL as the bench last wrote them
  int          timeout_cfg = 64;
  logic [ 2:0] prot_cfg = 3'd0;
  int          cut_pairs[$] = '{1, 4, 31, 32, 33, REC_PAIRS - 1};

  task automatic set_ctrl_modes(input logic [31:0] modes);
    ctrl_modes = modes & 32'h0000_3F00;
    reg_write(`US_REG_CTRL, ctrl_modes);
  endtask

  task automatic ctrl_command(input int bit_index);
    reg_write(`US_REG_CTRL, ctrl_modes | (32'h1 << bit_index));
  endtask

  task automatic clear_sticky();
    reg_write(`US_REG_STATUS, 32'hFFFF_FFFF);
    reg_write(`US_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic set_timeout(input int value, input logic [2:0] prot = 3'd0);
    timeout_cfg = value;
    prot_cfg = prot;
    reg_write(`US_REG_SRC_CFG, {13'h0, prot, 16'(value)});
  endtask

  // Line quiet for a while: flush what the host received (after a cut packet).
  task automatic host_drain(input int quiet_chars = 4);
    int seen;
    forever begin
      seen = u_host.rx_count;
      #(quiet_chars * char_ns);
      if (u_host.rx_count == seen) break;
    end
    u_host.flush();
  endtask

  // Nothing more comes from the block: the line stays quiet.
  task automatic expect_silence(input string what, input int quiet_chars = 6);
    #(quiet_chars * char_ns);
    check(u_host.rx_queue.size() == 0, $sformatf("%s: %0d unexpected bytes from the block", what,
                                                 u_host.rx_queue.size()));
    host_drain();
  endtask

  // One request with an optional fault on source transfer `at`, checked byte for byte.
  bit         rac_req = 1'b0;
  int         rac_kind;
  int         rac_via;
  int         rac_inject;
  int         rac_at;
  logic [7:0] rac_arg;
  string      rac_what;

  task automatic run_and_check(input int kind, input int via, input int inject, input int at,
                               input logic [7:0] arg, input string what);
    rac_kind = kind;
    rac_via = via;
    rac_inject = inject;
    rac_at = at;
    rac_arg = arg;
    rac_what = what;
    rac_req = 1'b1;
    wait (rac_req == 1'b0);
  endtask

  initial begin
    forever begin
      wait (rac_req == 1'b1);
      run_and_check_body(rac_kind, rac_via, rac_inject, rac_at, rac_arg, rac_what);
      rac_req = 1'b0;
    end
  end

  task automatic run_and_check_body(input int kind, input int via, input int inject,
                                    input int at, input logic [7:0] arg, input string what);
    logic [7:0] expected[$];
    logic [7:0] raw[$];
    logic [7:0] exp_type;
    logic [7:0] exp_code;
    logic [7:0] code;
    logic [31:0] status;
    logic [31:0] irq_status;
    packet_t packet;
    int exp_xfers;
    code = (inject == INJECT_HANG) ? `US_CODE_SRC_TIMEOUT : `US_CODE_SRC_SLVERR;
    u_src.clear_log();
    if (inject == INJECT_SLVERR) u_src.error_at = at;
    if (inject == INJECT_HANG) u_src.hang_at = at;
    clear_sticky();
    // the expected packet
    case (kind)
      KIND_DUMP: begin
        if (inject != INJECT_NONE && at <= 5) begin
          expected_error(expected, next_seq, code, `US_OP_DUMP);
          exp_type = `US_TYPE_ERROR;
          exp_code = code;
          exp_xfers = at + 1;
        end else if (inject != INJECT_NONE) begin
          expected_dump(expected, next_seq, at - 5, code);
          exp_type = `US_TYPE_DUMP;
          exp_code = code;
          exp_xfers = at + 1;
        end else begin
          expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
          exp_type = `US_TYPE_DUMP;
          exp_code = `US_CODE_OK;
          exp_xfers = 5 + REC_PAIRS;
        end
      end
      KIND_RESULT: begin
        if (inject != INJECT_NONE && at <= 3) begin
          expected_error(expected, next_seq, code, `US_OP_RESULT);
          exp_type = `US_TYPE_ERROR;
          exp_code = code;
          exp_xfers = at + 1;
        end else begin
          expected_result(expected, next_seq);
          exp_type = `US_TYPE_RESULT;
          exp_code = `US_CODE_OK;
          exp_xfers = 4;
        end
      end
      KIND_PING: begin
        expected_pong(expected, next_seq, arg);
        exp_type = `US_TYPE_PONG;
        exp_code = `US_CODE_OK;
        exp_xfers = 0;
      end
      default: begin
        expected_error(expected, next_seq, `US_CODE_BAD_OPCODE, arg);
        exp_type = `US_TYPE_ERROR;
        exp_code = `US_CODE_BAD_OPCODE;
        exp_xfers = 0;
      end
    endcase
    // the request
    case (via)
      VIA_REG: ctrl_command(kind == KIND_DUMP ? `US_CTRL_DUMP : `US_CTRL_RESULT);
      VIA_HOST:
      u_host.send_command(
          kind == KIND_DUMP ? `US_OP_DUMP : kind == KIND_RESULT ? `US_OP_RESULT :
          kind == KIND_PING ? `US_OP_PING : arg, arg);
      default: begin
        ev_record = 1'b1;
        clocks(3);
        ev_record = 1'b0;
      end
    endcase
    host_packet(packet, raw, 400.0 * char_ns + 4.0e6);
    check(packet.ok, $sformatf("%s: no packet", what));
    compare_packet(raw, expected, what);
    next_seq++;
    wait_idle(40000 + 40 * timeout_cfg, what);
    check_pkt_status(exp_type, exp_code, what);
    check(u_src.log_q.size() == exp_xfers, $sformatf(
          "%s: %0d source transfers, expected %0d", what, u_src.log_q.size(), exp_xfers));
    if (inject == INJECT_NONE && kind <= KIND_RESULT)
      check_fetch_log(kind == KIND_DUMP ? REC_PAIRS : 0, u_src.base, prot_cfg, what);
    if (inject == INJECT_HANG && u_src.log_q.size() == exp_xfers) begin
      check(u_src.log_q[at].dropped && u_src.log_q[at].waits == timeout_cfg + 1, $sformatf(
            "%s: timed-out transfer dropped %0d after %0d waits (TIMEOUT %0d)", what,
            u_src.log_q[at].dropped, u_src.log_q[at].waits, timeout_cfg));
    end
    read_status(status);
    check(status[`US_STATUS_SRC_ERR] == (inject == INJECT_SLVERR && exp_xfers == at + 1 &&
                                          kind <= KIND_RESULT),
          $sformatf("%s: STATUS.SRC_ERR %0d", what, status[`US_STATUS_SRC_ERR]));
    check(status[`US_STATUS_SRC_TIMEOUT] == (inject == INJECT_HANG && exp_xfers == at + 1 &&
                                              kind <= KIND_RESULT),
          $sformatf("%s: STATUS.SRC_TIMEOUT %0d", what, status[`US_STATUS_SRC_TIMEOUT]));
    reg_check(`US_REG_IRQ_STATUS, 32'h1 << `US_IRQ_PKT_DONE, 32'h1 << `US_IRQ_PKT_DONE, what);
    u_src.clear_log();
  endtask

  // ---- registers ----------------------------------------------------------------------------
  logic [31:0] model_regs[logic [11:0]];

  function automatic logic [31:0] fifo_cfg_reset();
    return {8'h0, 8'(RX_DEPTH - 4), 8'h01, 8'h00};
  endfunction

  function automatic void model_reset();
    model_regs.delete();
    model_regs[`US_REG_ID] = `US_ID_VALUE;
    model_regs[`US_REG_CTRL] = 32'h0000_0100;
    model_regs[`US_REG_IRQ_ENABLE] = 32'h0;
    model_regs[`US_REG_LINE_CFG] = 32'h0;
    model_regs[`US_REG_BAUD_DIV] = 32'h0000_1B20;
    model_regs[`US_REG_FIFO_CFG] = fifo_cfg_reset();
    model_regs[`US_REG_SRC_BASE] = 32'h0;
    model_regs[`US_REG_SRC_BUF_OFF] = 32'h0044_0040;
    model_regs[`US_REG_SRC_RES_OFF0] = 32'h0028_0024;
    model_regs[`US_REG_SRC_RES_OFF1] = 32'h0008_0034;
    model_regs[`US_REG_SRC_CFG] = 32'h0000_0040;
    model_regs[`US_REG_CMD_CFG] = 32'h0;
  endfunction

  function automatic logic [31:0] read_mask(input logic [11:0] addr);
    case (addr)
      `US_REG_CTRL: return 32'h0000_3F00;
      `US_REG_IRQ_ENABLE: return 32'h0000_07FF;
      `US_REG_LINE_CFG: return 32'h0000_0007;
      `US_REG_BAUD_DIV: return 32'h0001_FFFF;
      `US_REG_FIFO_CFG: return 32'h00FF_FFFF;
      `US_REG_SRC_BASE: return 32'hFFFF_FFFF;
      `US_REG_SRC_BUF_OFF, `US_REG_SRC_RES_OFF0, `US_REG_SRC_RES_OFF1: return 32'h0FFF_0FFF;
      `US_REG_SRC_CFG: return 32'h0007_FFFF;
      `US_REG_CMD_CFG: return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Value check of a merged write (the field tables); 1 = refused.
  function automatic bit value_refused(input logic [11:0] addr, input logic [31:0] value);
    case (addr)
      `US_REG_LINE_CFG: return value[1:0] == 2'd3;
      `US_REG_BAUD_DIV: return value[31:17] != 0 || value[16:0] < 17'd256;
      `US_REG_FIFO_CFG:
      return value[31:24] != 0 || value[7:0] > TX_DEPTH - 1 || value[15:8] < 1 ||
          value[15:8] > RX_DEPTH || value[23:16] < 1 || value[23:16] > RX_DEPTH;
      `US_REG_SRC_BASE: return value[1:0] != 0;
      `US_REG_SRC_BUF_OFF, `US_REG_SRC_RES_OFF0, `US_REG_SRC_RES_OFF1:
      return value[1:0] != 0 || value[17:16] != 0 || value[15:12] != 0 || value[31:28] != 0;
      `US_REG_SRC_CFG: return value[15:0] == 0 || value[31:19] != 0;
      `US_REG_CMD_CFG: return value[31:16] != 0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // A random value that is legal about half of the time.
  function automatic logic [31:0] random_value(input logic [11:0] addr);
    logic [31:0] value;
    value = $urandom();
    if ($urandom_range(1) == 0) begin
      case (addr)
        `US_REG_LINE_CFG: value = 32'($urandom_range(2)) | (32'($urandom_range(1)) << 2);
        `US_REG_BAUD_DIV: value = 32'($urandom_range(131071, 256));
        `US_REG_FIFO_CFG:
        value = {8'h0, 8'($urandom_range(RX_DEPTH, 1)), 8'($urandom_range(RX_DEPTH, 1)),
                 8'($urandom_range(TX_DEPTH - 1))};
        `US_REG_SRC_BASE: value = value & 32'hFFFF_FFFC;
        `US_REG_SRC_BUF_OFF, `US_REG_SRC_RES_OFF0, `US_REG_SRC_RES_OFF1:
        value = value & 32'h0FFC_0FFC;
        `US_REG_SRC_CFG: value = (value & 32'h0007_FFFF) | 32'h1;
        `US_REG_CMD_CFG: value = value & 32'h0000_FFFF;
        `US_REG_CTRL: value = value & 32'h0000_3F3C;
        default: ;
      endcase
    end else begin
      case (addr)
        `US_REG_BAUD_DIV: value = 32'($urandom_range(1)) ? 32'($urandom_range(255)) : value;
        `US_REG_FIFO_CFG:
        value = {8'h0, 8'($urandom_range(RX_DEPTH + 1)), 8'($urandom_range(RX_DEPTH + 1)),
                 8'($urandom_range(TX_DEPTH))};
        `US_REG_SRC_CFG: value = 32'($urandom_range(1)) ? (value & 32'h0007_0000) : value;
        `US_REG_CTRL: value = value & 32'hFFFF_FF3C;
        default: ;
      endcase
    end
    return value;
  endfunction

  task automatic check_reset_values(input string what);
    reg_check(`US_REG_ID, `US_ID_VALUE, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_CTRL, 32'h0000_0100, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_STATUS, 32'h0000_001E, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_IRQ_STATUS, 32'h1, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_LINE_CFG, 32'h0, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_BAUD_DIV, 32'h0000_1B20, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_FIFO_CFG, fifo_cfg_reset(), 32'hFFFF_FFFF, what);
    reg_check(`US_REG_FIFO_LEVEL, 32'h0, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_SRC_BASE, 32'h0, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_SRC_BUF_OFF, 32'h0044_0040, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_SRC_RES_OFF0, 32'h0028_0024, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_SRC_RES_OFF1, 32'h0008_0034, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_SRC_CFG, 32'h0000_0040, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_CMD_CFG, 32'h0, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_CMD_COUNT, 32'h0, 32'hFFFF_FFFF, what);
    reg_check(`US_REG_PKT_STATUS, 32'h0, 32'hFFFF_FFFF, what);
  endtask

  task automatic case_regs();
    logic [11:0] rw_regs[$];
    logic [11:0] all_regs[$];
    logic [31:0] data;
    logic [31:0] status;
    bit error;
    rw_regs = '{`US_REG_CTRL, `US_REG_IRQ_ENABLE, `US_REG_LINE_CFG, `US_REG_BAUD_DIV,
                `US_REG_FIFO_CFG, `US_REG_SRC_BASE, `US_REG_SRC_BUF_OFF, `US_REG_SRC_RES_OFF0,
                `US_REG_SRC_RES_OFF1, `US_REG_SRC_CFG, `US_REG_CMD_CFG};
    for (int offset = 0; offset < 'h48; offset += 4) all_regs.push_back(12'(offset));
    model_reset();
    check_reset_values("after reset");
    // DATA read of an empty RX FIFO
    reg_read(`US_REG_DATA, data, error);
    check(error && data == 32'h0, "DATA read of an empty RX FIFO not refused");
    // unmapped and unaligned offsets, reads and writes
    for (int i = 0; i < 60; i++) begin
      logic [11:0] addr;
      if (i == 0) addr = 12'h048;
      else if (i == 1) addr = 12'hFFC;
      else if (i < 30) addr = 12'($urandom_range('hFFC, 'h48)) & 12'hFFC;
      else addr = all_regs[$urandom_range(all_regs.size() - 1)] | 12'($urandom_range(3, 1));
      reg_read(addr, data, error);
      check(error && data == 32'h0, $sformatf("read of %03h not refused", addr));
      reg_write(addr, $urandom(), 4'hF, 1'b1);
    end
    // read-only registers refuse writes
    foreach (all_regs[i]) begin
      if (all_regs[i] inside {`US_REG_ID, `US_REG_FIFO_LEVEL, `US_REG_CMD_COUNT,
                              `US_REG_PKT_STATUS})
        reg_write(all_regs[i], 32'hFFFF_FFFF, 4'($urandom_range(15, 1)), 1'b1);
    end
    check_reset_values("after refused writes");
    // random writes with random strobes against the model
    for (int i = 0; i < 500; i++) begin
      logic [11:0] addr;
      logic [31:0] value;
      logic [31:0] merged;
      logic [ 3:0] strb;
      bit refused;
      addr = rw_regs[$urandom_range(rw_regs.size() - 1)];
      value = random_value(addr);
      strb = ($urandom_range(3) == 0) ? 4'($urandom_range(15)) : 4'hF;
      merged = (model_regs[addr] & ~strobe_mask(strb)) | (value & strobe_mask(strb));
      refused = value_refused(addr, merged);
      reg_write(addr, value, strb, refused);
      if (!refused) begin
        if (addr == `US_REG_CTRL) model_regs[addr] = merged & 32'h0000_3F00;
        else model_regs[addr] = merged & read_mask(addr);
      end
      reg_check(addr, model_regs[addr], 32'hFFFF_FFFF, $sformatf("after write %0d", i));
      if (i % 100 == 99)
        foreach (rw_regs[r]) reg_check(rw_regs[r], model_regs[rw_regs[r]], 32'hFFFF_FFFF,
                                       "sweep");
    end
    hard_reset(3);
    check_reset_values("after second reset");
    model_reset();
    ctrl_modes = 32'h0000_0100;
    set_divisor(256);

    // locks while a packet runs: the source does not answer its first transfer
    set_timeout(3000);
    u_src.clear_log();
    u_src.hang_at = 0;
    ctrl_command(`US_CTRL_DUMP);
    read_status(status);
    check(status[`US_STATUS_BUSY], "BUSY not 1 on the clock after the DUMP write");
    reg_write(`US_REG_LINE_CFG, 32'h1, 4'hF, 1'b1);
    reg_write(`US_REG_BAUD_DIV, 32'h300, 4'hF, 1'b1);
    reg_write(`US_REG_SRC_BASE, 32'h100, 4'hF, 1'b1);
    reg_write(`US_REG_SRC_BUF_OFF, 32'h0010_0020, 4'hF, 1'b1);
    reg_write(`US_REG_SRC_RES_OFF0, 32'h0010_0020, 4'hF, 1'b1);
    reg_write(`US_REG_SRC_RES_OFF1, 32'h0010_0020, 4'hF, 1'b1);
    reg_write(`US_REG_SRC_CFG, 32'h10, 4'hF, 1'b1);
    reg_write(`US_REG_DATA, 32'h41, 4'hF, 1'b1);
    reg_write(`US_REG_FIFO_CFG, 32'h000C_0200, 4'hF, 1'b0);
    reg_write(`US_REG_CMD_CFG, 32'h5, 4'hF, 1'b0);
    reg_write(`US_REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0);
    reg_write(`US_REG_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    ctrl_command(`US_CTRL_RESULT);
    read_status(status);
    check(status[`US_STATUS_START_IGNORED], "RESULT while BUSY did not set START_IGNORED");
    // W1C honours the strobe of its lane
    reg_write(`US_REG_STATUS, 32'h0040_0000, 4'hB, 1'b0);
    read_status(status);
    check(status[`US_STATUS_START_IGNORED], "W1C with lane 2 clear cleared START_IGNORED");
    reg_write(`US_REG_STATUS, 32'h0040_0000, 4'h4, 1'b0);
    read_status(status);
    check(!status[`US_STATUS_START_IGNORED], "W1C of START_IGNORED");
    reg_check(`US_REG_SRC_BASE, 32'h0, 32'hFFFF_FFFF, "locked");
    reg_check(`US_REG_SRC_CFG, 32'd3000, 32'hFFFF_FFFF, "locked");
    reg_check(`US_REG_BAUD_DIV, 32'd256, 32'hFFFF_FFFF, "locked");
    reg_check(`US_REG_LINE_CFG, 32'h0, 32'hFFFF_FFFF, "locked");
    reg_check(`US_REG_FIFO_CFG, 32'h000C_0200, 32'hFFFF_FFFF, "never locked");
    reg_check(`US_REG_FIFO_LEVEL, 32'h0, 32'hFFFF_FFFF, "no DATA push while BUSY");
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      expected_error(expected, next_seq, `US_CODE_SRC_TIMEOUT, `US_OP_DUMP);
      host_packet(packet, raw, 3200 * 20.0 + 100.0 * char_ns);
      compare_packet(raw, expected, "ERROR after a timeout");
      next_seq++;
      wait_idle(5000, "timeout");
      check_pkt_status(`US_TYPE_ERROR, `US_CODE_SRC_TIMEOUT, "timeout");
      read_status(status);
      check(status[`US_STATUS_SRC_TIMEOUT] && !status[`US_STATUS_SRC_ERR],
            $sformatf("STATUS after a timeout %08h", status));
      reg_check(`US_REG_IRQ_STATUS, 32'h0000_0141, 32'h0000_07FD, "after a timeout");
    end
    reg_write(`US_REG_FIFO_CFG, fifo_cfg_reset());
    reg_write(`US_REG_CMD_CFG, 32'h0);
    // LINE_CFG and BAUD_DIV are locked while a character waits or is on the line
    set_ctrl_modes(32'h0000_0100 | (32'h1 << `US_CTRL_CTS_EN));
    s_uart_cts_n = 1'b1;
    clocks(4);
    for (int i = 0; i < 3; i++) reg_write(`US_REG_DATA, 32'h30 + i);
    reg_check(`US_REG_FIFO_LEVEL, 32'h3, 32'hFFFF_FFFF, "three bytes held by CTS");
    read_status(status);
    check(!status[`US_STATUS_TX_IDLE] && !status[`US_STATUS_CTS],
          $sformatf("STATUS with bytes held by CTS %08h", status));
    reg_write(`US_REG_LINE_CFG, 32'h1, 4'hF, 1'b1);
    reg_write(`US_REG_BAUD_DIV, 32'h300, 4'hF, 1'b1);
    // irq latency: IRQ_ENABLE write on clock t raises irq from t + 2; a cause on clock n
    // raises it from n + 2, the FIFO_CFG write acting from t + 1
    reg_write(`US_REG_IRQ_STATUS, 32'h1);
    reg_check(`US_REG_IRQ_STATUS, 32'h0, 32'h1, "TX_LOW cleared with level 3 > TX_THR 0");
    reg_write(`US_REG_IRQ_ENABLE, 32'h1);
    clocks(3);
    check(irq === 1'b0, "irq with no cause");
    irq_rise_edge = -1;
    reg_write(`US_REG_FIFO_CFG, fifo_cfg_reset() | 32'h3);
    clocks(4);
    check(irq_rise_edge == cpu_done_edge + 3, $sformatf(
          "irq rose %0d edges after the FIFO_CFG write, expected 3", irq_rise_edge -
          cpu_done_edge));
    reg_write(`US_REG_IRQ_STATUS, 32'h1);
    reg_check(`US_REG_IRQ_STATUS, 32'h1, 32'h1, "TX_LOW set while its condition holds");
    reg_write(`US_REG_IRQ_ENABLE, 32'h0);
    clocks(2);
    check(irq === 1'b0, "irq with IRQ_ENABLE 0");
    irq_rise_edge = -1;
    reg_write(`US_REG_IRQ_ENABLE, 32'h1);
    clocks(4);
    check(irq_rise_edge == cpu_done_edge + 2, $sformatf(
          "irq rose %0d edges after the IRQ_ENABLE write, expected 2", irq_rise_edge -
          cpu_done_edge));
    reg_write(`US_REG_IRQ_ENABLE, 32'h0);
    s_uart_cts_n = 1'b0;
    for (int i = 0; i < 3; i++) begin
      logic [7:0] byte_value;
      bit ok;
      host_byte(byte_value, ok, 4 * char_ns + 10000.0);
      check(ok && byte_value == 8'(8'h30 + i), $sformatf("held byte %0d: %02h", i, byte_value));
    end
    wait_idle(2000, "held bytes");
    reg_write(`US_REG_LINE_CFG, 32'h1, 4'hF, 1'b0);
    reg_write(`US_REG_LINE_CFG, 32'h3, 4'hF, 1'b1);
    reg_check(`US_REG_LINE_CFG, 32'h1);
    // DATA write with lane 0's strobe clear: no effect, not refused
    reg_write(`US_REG_DATA, 32'h55, 4'hE, 1'b0);
    clocks(2);
    reg_check(`US_REG_FIFO_LEVEL, 32'h0, 32'hFFFF_FFFF, "DATA write without lane 0");
    // a command bit acts only with lane 0's strobe
    reg_write(`US_REG_CTRL, ctrl_modes | 32'h1, 4'h2, 1'b0);
    read_status(status);
    check(!status[`US_STATUS_BUSY], "DUMP acted with lane 0's strobe clear");
  endtask

  // ---- baud rates and bit timing ------------------------------------------------------------
  task automatic case_baud();
    int  bauds[11] = '{9600, 19200, 38400, 57600, 115200, 230400, 460800, 921600, 1000000,
                       2000000, 3000000};
    int  divs[11] = '{83333, 41667, 20833, 13889, 6944, 3472, 1736, 868, 800, 400, 267};
    real errors_pct[11] = '{0.0004, -0.0008, 0.0016, -0.0008, 0.0064, 0.0064, 0.0064, 0.0064,
                            0.0, 0.0, -0.125};
    for (int row = 0; row < 11; row++) begin
      int  chars;
      int  spacing_bad;
      real bit_clocks;
      real measured;
      real error_pct;
      int  bits;
      // the table's divisor and error from its formula
      check(divs[row] == int'($floor(16.0 * 50.0e6 / bauds[row] + 0.5)), $sformatf(
            "table divisor %0d for %0d baud", divs[row], bauds[row]));
      error_pct = (16.0 * 50.0e6 / (divs[row] * 1.0 * bauds[row]) - 1.0) * 100.0;
      check(error_pct - errors_pct[row] < 0.0006 && errors_pct[row] - error_pct < 0.0006,
            $sformatf("table error %f%% for %0d baud, formula %f%%", errors_pct[row],
                      bauds[row], error_pct));
      set_divisor(divs[row]);
      reg_check(`US_REG_BAUD_DIV, divs[row]);
      bit_clocks = divs[row] / 16.0;
      chars = (divs[row] > 20000) ? 3 : 8;
      line_edges.delete();
      line_edges_on = 1'b1;
      for (int i = 0; i < chars; i++) reg_write(`US_REG_DATA, 32'h55);
      for (int i = 0; i < chars; i++) begin
        logic [7:0] data;
        bit ok;
        host_byte(data, ok, 3.0 * char_ns + 10000.0);
        check(ok && data == 8'h55, $sformatf("%0d baud: byte %0d is %02h", bauds[row], i, data));
      end
      wait_idle(20 * divs[row], "baud");
      line_edges_on = 1'b0;
      // 0x55 at 8N1 toggles the line on every bit boundary: 10 edges a character
      check(line_edges.size() == 10 * chars, $sformatf(
            "%0d baud: %0d line edges for %0d back-to-back characters", bauds[row],
            line_edges.size(), chars));
      spacing_bad = 0;
      foreach (line_edges[i]) begin
        real offset;
        offset = real'(line_edges[i] - line_edges[0]);
        bits = int'($floor(offset / bit_clocks + 0.5));
        if (offset - bits * bit_clocks > 1.0 || bits * bit_clocks - offset > 1.0) spacing_bad++;
      end
      check(spacing_bad == 0, $sformatf("%0d baud: %0d edges off their ideal time by over a clock",
                                        bauds[row], spacing_bad));
      if (line_edges.size() > 1) begin
        bits = int'($floor(real'(line_edges[$] - line_edges[0]) / bit_clocks + 0.5));
        measured = real'(line_edges[$] - line_edges[0]) / bits;
        error_pct = (50.0e6 / measured / bauds[row] - 1.0) * 100.0;
        $display("MEASURE us_baud %0d baud: DIV %0d, bit period %.4f clocks (DIV/16 %.4f) over %0d bits, error %.4f %%",
                 bauds[row], divs[row], measured, bit_clocks, bits, error_pct);
        check(measured - bit_clocks <= 2.0 / bits && bit_clocks - measured <= 2.0 / bits,
              $sformatf("%0d baud: bit period %f clocks, DIV/16 %f", bauds[row], measured,
                        bit_clocks));
        if (bauds[row] inside {115200, 921600, 3000000})
          check(error_pct < 1.0 && error_pct > -1.0, $sformatf(
                "%0d baud: error %f %% not under 1 %%", bauds[row], error_pct));
      end
    end
    // the range ends
    reg_write(`US_REG_BAUD_DIV, 32'd255, 4'hF, 1'b1);
    reg_write(`US_REG_BAUD_DIV, 32'd131072, 4'hF, 1'b1);
    reg_write(`US_REG_BAUD_DIV, 32'd131071, 4'hF, 1'b0);
    reg_write(`US_REG_BAUD_DIV, 32'd256, 4'hF, 1'b0);
    u_host.set_divisor(256, 0.0, 0.0);
    divisor = 256;
    char_ns = 12.0 * 256 * CLOCK_NS / 16.0;
    line_edges.delete();
    line_edges_on = 1'b1;
    for (int i = 0; i < 8; i++) reg_write(`US_REG_DATA, 32'h55);
    host_drain();
    wait_idle(5000, "DIV 256");
    line_edges_on = 1'b0;
    check(line_edges.size() == 80, $sformatf("DIV 256: %0d edges", line_edges.size()));
    if (line_edges.size() == 80)
      $display("MEASURE us_baud 3125000 baud: DIV 256, bit period %.4f clocks (DIV/16 16.0000) over 79 bits",
               real'(line_edges[79] - line_edges[0]) / 79.0);
    check(line_edges.size() == 80 && line_edges[79] - line_edges[0] == 79 * 16,
          "DIV 256: bit period not 16 clocks");
  endtask

  // ---- line settings: every parity and stop setting, both directions ------------------------
  task automatic rx_expect(input logic [10:0] expected, input string what);
    logic [31:0] data;
    bit error;
    reg_read(`US_REG_DATA, data, error);
    check(!error, $sformatf("%s: DATA read refused", what));
    check(data == {21'h0, expected}, $sformatf("%s: DATA %08h, expected %03h", what, data,
                                               expected));
  endtask

  task automatic wait_rx_level(input int level, input int max_clocks, input string what);
    logic [31:0] data;
    bit error;
    int spent;
    spent = 0;
    forever begin
      reg_read(`US_REG_FIFO_LEVEL, data, error);
      if (int'(data[15:8]) >= level) break;
      clocks(10);
      spent += 12;
      if (spent > max_clocks) begin
        fail($sformatf("%s: RX level %0d, expected %0d", what, data[15:8], level));
        break;
      end
    end
  endtask

  task automatic line_config(input int divisor_value, input int parity, input int stop2,
                             input int chars, input string what);
    logic [7:0] sent[$];
    int bits;
    bits = 10 + (parity != 0) + stop2;
    mon_char_bits = bits;
    reg_write(`US_REG_LINE_CFG, 32'(parity) | (32'(stop2) << 2));
    set_divisor(divisor_value);
    u_host.parity = parity;
    u_host.tx_stop_bits = 1 + stop2;
    // transmit: the host checks parity and stop; start-to-start spacing is 16 N ticks
    start_edges.delete();
    start_edges_on = 1'b1;
    for (int i = 0; i < chars; i++) begin
      sent.push_back(8'($urandom()));
      reg_write(`US_REG_DATA, 32'(sent[i]));
    end
    for (int i = 0; i < chars; i++) begin
      logic [7:0] data;
      bit ok;
      host_byte(data, ok, 4.0 * char_ns + 10000.0);
      check(ok && data == sent[i], $sformatf("%s TX byte %0d: %02h, sent %02h", what, i, data,
                                             sent[i]));
    end
    wait_idle(40 * divisor_value, what);
    start_edges_on = 1'b0;
    check(start_edges.size() == chars, $sformatf("%s: %0d start bits for %0d characters", what,
                                                 start_edges.size(), chars));
    for (int i = 1; i < start_edges.size(); i++) begin
      real spacing;
      spacing = real'(start_edges[i] - start_edges[i-1]);
      check(spacing - bits * divisor_value / 16.0 <= 1.0 && bits * divisor_value / 16.0 -
            spacing <= 1.0, $sformatf("%s: character spacing %0.1f clocks, expected %0.2f", what,
                                     spacing, bits * divisor_value / 16.0));
    end
    // receive: good characters, one with a wrong parity bit, one with the other stop count
    sent.delete();
    for (int i = 0; i < chars; i++) begin
      sent.push_back(8'($urandom()));
      u_host.tx_stop_bits = 1 + ((i % 2) ^ stop2);
      u_host.send_char(sent[i]);
    end
    u_host.tx_stop_bits = 1 + stop2;
    wait_rx_level(chars, 60 * divisor_value, what);
    for (int i = 0; i < chars; i++)
      rx_expect({3'b000, sent[i]}, $sformatf("%s RX byte %0d", what, i));
    if (parity != 0) begin
      u_host.send_char(8'hA7, 1'b1);
      wait_rx_level(1, 60 * divisor_value, what);
      rx_expect({3'b010, 8'hA7}, $sformatf("%s wrong parity", what));
    end
  endtask

  task automatic case_line();
    set_ctrl_modes(32'h0);  // CMD_EN 0: received characters go to the RX FIFO
    for (int parity = 0; parity < 3; parity++)
      for (int stop2 = 0; stop2 < 2; stop2++) begin
        line_config(256, parity, stop2, 6, $sformatf("DIV 256 P%0d S%0d", parity, stop2));
        line_config(867 + parity * 100 + stop2, parity, stop2, 4,
                    $sformatf("DIV %0d P%0d S%0d", 867 + parity * 100 + stop2, parity, stop2));
      end
    line_config(267, 1, 0, 6, "3 Mbaud 8E1");
    line_config(6944, 2, 1, 3, "115200 8O2");
    line_config(83333, 2, 1, 2, "9600 8O2");
    mon_char_bits = 10;
    reg_check(`US_REG_STATUS, 32'h0002_0000, 32'h007F_0000, "sticky after line settings");
  endtask

  // ---- receive errors ------------------------------------------------------------------------
  task automatic case_rx_errors();
    logic [31:0] status;
    set_ctrl_modes(32'h0);
    set_divisor(868);
    clear_sticky();
    // framing
    u_host.send_char(8'h5C, 1'b0, 1'b1);
    u_host.send_char(8'h33);
    wait_rx_level(2, 40000, "framing");
    rx_expect({3'b001, 8'h5C}, "framing error entry");
    rx_expect({3'b000, 8'h33}, "character after a framing error");
    reg_check(`US_REG_STATUS, 32'h0001_0000, 32'h007F_0000, "FRAME_ERR");
    reg_check(`US_REG_IRQ_STATUS, 32'h1 << `US_IRQ_FRAME, 32'h3C, "FRAME cause");
    clear_sticky();
    // 0x00 with a 0 stop bit and no parity: every bit 0, a break
    u_host.send_char(8'h00, 1'b0, 1'b1);
    wait_rx_level(1, 40000, "zero character");
    rx_expect({3'b100, 8'h00}, "all-zero character is a break");
    reg_check(`US_REG_STATUS, 32'h0008_0000, 32'h007F_0000, "BREAK, no FRAME_ERR");
    reg_check(`US_REG_IRQ_STATUS, 32'h1 << `US_IRQ_BREAK, 32'h3C, "BREAK cause");
    clear_sticky();
    // a long break: one entry, then the receiver waits for the line high
    u_host.send_break(40.0);
    u_host.send_char(8'hC3);
    wait_rx_level(2, 80000, "long break");
    reg_check(`US_REG_FIFO_LEVEL, 32'h0000_0200, 32'h0000_FF00, "one entry for a long break");
    rx_expect({3'b100, 8'h00}, "break entry");
    rx_expect({3'b000, 8'hC3}, "character after a break");
    reg_check(`US_REG_STATUS, 32'h0008_0000, 32'h007F_0000, "BREAK");
    clear_sticky();
    // parity: even and odd, wrong bit; a zero character with odd parity is a framing error
    reg_write(`US_REG_LINE_CFG, 32'h1);
    u_host.parity = 1;
    u_host.send_char(8'h81, 1'b1);
    u_host.send_char(8'h81);
    u_host.send_char(8'h00, 1'b0, 1'b1);
    wait_rx_level(3, 60000, "even parity");
    rx_expect({3'b010, 8'h81}, "even parity error");
    rx_expect({3'b000, 8'h81}, "even parity good");
    rx_expect({3'b100, 8'h00}, "break with even parity");
    reg_check(`US_REG_STATUS, 32'h000A_0000, 32'h007F_0000, "PARITY_ERR and BREAK");
    reg_check(`US_REG_IRQ_STATUS, (32'h1 << `US_IRQ_PARITY) | (32'h1 << `US_IRQ_BREAK), 32'h3C,
              "PARITY cause");
    clear_sticky();
    reg_write(`US_REG_LINE_CFG, 32'h2);
    u_host.parity = 2;
    u_host.send_char(8'h00, 1'b0, 1'b1);
    u_host.send_char(8'h7E, 1'b1, 1'b1);
    wait_rx_level(2, 60000, "odd parity");
    rx_expect({3'b001, 8'h00}, "zero data, odd parity bit 1, stop 0: framing");
    rx_expect({3'b011, 8'h7E}, "parity and framing errors together");
    reg_check(`US_REG_STATUS, 32'h0003_0000, 32'h007F_0000, "FRAME_ERR and PARITY_ERR");
    clear_sticky();
    reg_write(`US_REG_LINE_CFG, 32'h0);
    u_host.parity = 0;
    // glitches shorter than half a bit are false starts; a longer one is a character
    rxd_force_low = 1'b1;
    #(0.30 * divisor * 20.0 / 16.0);
    rxd_force_low = 1'b0;
    #(3.0 * divisor * 20.0 / 16.0);
    read_status(status);
    check(status[`US_STATUS_RX_IDLE], "RX_IDLE after a 0.3-bit glitch");
    rxd_force_low = 1'b1;
    #(0.45 * divisor * 20.0 / 16.0);
    rxd_force_low = 1'b0;
    #(12.0 * divisor * 20.0 / 16.0);
    reg_check(`US_REG_FIFO_LEVEL, 32'h0, 32'h0000_FF00, "glitches give no entry");
    reg_check(`US_REG_STATUS, 32'h0000_0004, 32'h007F_0004, "glitches flag nothing");
    rxd_force_low = 1'b1;
    #(0.75 * divisor * 20.0 / 16.0);
    rxd_force_low = 1'b0;
    #(12.0 * divisor * 20.0 / 16.0);
    wait_rx_level(1, 2000, "0.75-bit pulse");
    rx_expect({3'b000, 8'hFF}, "a 0.75-bit low pulse is a start bit");
    // RX_IDLE is 0 inside a character
    fork
      u_host.send_char(8'h0F);
      begin
        #(4.0 * divisor * 20.0 / 16.0);
        read_status(status);
        check(!status[`US_STATUS_RX_IDLE], "RX_IDLE inside a character");
      end
    join
    wait_rx_level(1, 40000, "RX_IDLE character");
    rx_expect({3'b000, 8'h0F}, "RX_IDLE character");
    // baud error of +-2 % on the host side, both directions
    for (int sign = -1; sign <= 1; sign += 2) begin
      logic [7:0] sent[4];
      u_host.set_divisor(divisor, 0.02 * sign, 0.02 * sign);
      for (int i = 0; i < 4; i++) begin
        sent[i] = 8'($urandom());
        u_host.send_char(sent[i]);
      end
      wait_rx_level(4, 80000, "baud error");
      for (int i = 0; i < 4; i++)
        rx_expect({3'b000, sent[i]}, $sformatf("host baud error %0d %% byte %0d", 2 * sign, i));
      for (int i = 0; i < 4; i++) reg_write(`US_REG_DATA, 32'(sent[i]));
      for (int i = 0; i < 4; i++) begin
        logic [7:0] data;
        bit ok;
        host_byte(data, ok, 4.0 * char_ns + 10000.0);
        check(ok && data == sent[i], $sformatf("host receiver at %0d %%: %02h, sent %02h",
                                               2 * sign, data, sent[i]));
      end
    end
    u_host.set_divisor(divisor, 0.0, 0.0);
    reg_check(`US_REG_STATUS, 32'h0, 32'h007F_0000, "no error with +-2 % baud error");
    // overrun: RX_DEPTH + 2 characters with no read
    clear_sticky();
    begin
      logic [7:0] sent[$];
      for (int i = 0; i < RX_DEPTH + 2; i++) begin
        sent.push_back(8'(i * 7 + 1));
        u_host.send_char(sent[i]);
      end
      clocks(40);
      reg_check(`US_REG_FIFO_LEVEL, 32'(RX_DEPTH) << 8, 32'h0000_FF00, "full RX FIFO");
      reg_check(`US_REG_STATUS, 32'h0004_0000, 32'h007F_0000, "OVERRUN");
      reg_check(`US_REG_IRQ_STATUS, (32'h1 << `US_IRQ_OVERRUN) | (32'h1 << `US_IRQ_RX_HIGH),
                32'h3E, "OVERRUN cause");
      for (int i = 0; i < RX_DEPTH; i++) rx_expect({3'b000, sent[i]}, "entry kept at overrun");
    end
    // overrun of an errored character: its FE still sets its sticky bit
    clear_sticky();
    for (int i = 0; i < RX_DEPTH; i++) u_host.send_char(8'h11);
    u_host.send_char(8'h22, 1'b0, 1'b1);
    clocks(40);
    reg_check(`US_REG_STATUS, 32'h0005_0000, 32'h007F_0000, "OVERRUN of an errored character");
    ctrl_command(`US_CTRL_RX_FLUSH);
    reg_check(`US_REG_FIFO_LEVEL, 32'h0, 32'h0000_FF00, "RX_FLUSH");
  endtask

  // ---- FIFOs, thresholds, RTS, loopback -------------------------------------------------------
  task automatic case_fifo();
    logic [31:0] data;
    logic [31:0] status;
    bit error;
    set_divisor(256);
    // TX FIFO held by CTS: levels, TX_LOW, full refusal
    set_ctrl_modes(32'h1 << `US_CTRL_CTS_EN);
    s_uart_cts_n = 1'b1;
    clocks(4);
    reg_write(`US_REG_FIFO_CFG, fifo_cfg_reset() | 32'(TX_DEPTH / 2));
    line_edges.delete();
    line_edges_on = 1'b1;
    for (int i = 0; i < TX_DEPTH; i++) begin
      reg_write(`US_REG_DATA, 32'hA0 + i);
      reg_check(`US_REG_FIFO_LEVEL, 32'(i + 1), 32'h0000_00FF, "TX level");
      reg_write(`US_REG_IRQ_STATUS, 32'h1);
      reg_check(`US_REG_IRQ_STATUS, 32'((i + 1) <= TX_DEPTH / 2), 32'h1, $sformatf(
                "TX_LOW at level %0d, TX_THR %0d", i + 1, TX_DEPTH / 2));
    end
    reg_write(`US_REG_DATA, 32'h77, 4'hF, 1'b1);
    reg_check(`US_REG_FIFO_LEVEL, 32'(TX_DEPTH), 32'h0000_00FF, "TX full");
    clocks(200);
    check(line_edges.size() == 0 && m_uart_txd === 1'b1, "line active with CTS deasserted");
    line_edges_on = 1'b0;
    s_uart_cts_n = 1'b0;
    for (int i = 0; i < TX_DEPTH; i++) begin
      logic [7:0] byte_value;
      bit ok;
      host_byte(byte_value, ok, 4.0 * char_ns + 10000.0);
      check(ok && byte_value == 8'(8'hA0 + i), $sformatf("TX FIFO byte %0d: %02h", i,
                                                          byte_value));
    end
    wait_idle(4000, "TX FIFO");
    reg_write(`US_REG_FIFO_CFG, fifo_cfg_reset());
    // CTS disabled: a deasserted CTS does not hold the line
    set_ctrl_modes(32'h0);
    s_uart_cts_n = 1'b1;
    reg_write(`US_REG_DATA, 32'h3E);
    begin
      logic [7:0] byte_value;
      bit ok;
      host_byte(byte_value, ok, 4.0 * char_ns + 10000.0);
      check(ok && byte_value == 8'h3E, "CTS_EN 0 with CTS deasserted");
    end
    read_status(status);
    check(!status[`US_STATUS_CTS], "STATUS.CTS with s_uart_cts_n high");
    s_uart_cts_n = 1'b0;
    // RX FIFO: RX_HIGH at RX_THR, RTS at RTS_THR, flush
    reg_write(`US_REG_FIFO_CFG, {8'h0, 8'd4, 8'd3, 8'd0});
    set_ctrl_modes(32'h1 << `US_CTRL_RTS_EN);
    clear_sticky();
    for (int i = 0; i < 5; i++) begin
      u_host.send_char(8'h60 + i);
      clocks(8);
      reg_check(`US_REG_FIFO_LEVEL, 32'(i + 1) << 8, 32'h0000_FF00, "RX level");
      reg_write(`US_REG_IRQ_STATUS, 32'h2);
      reg_check(`US_REG_IRQ_STATUS, 32'((i + 1) >= 3) << 1, 32'h2, $sformatf(
                "RX_HIGH at level %0d", i + 1));
      check(m_uart_rts_n === ((i + 1) >= 4), $sformatf("m_uart_rts_n %b at RX level %0d",
                                                       m_uart_rts_n, i + 1));
      read_status(status);
      check(status[`US_STATUS_RTS] == ((i + 1) < 4), "STATUS.RTS");
    end
    set_ctrl_modes(32'h0);
    clocks(2);
    check(m_uart_rts_n === 1'b0, "RTS with RTS_EN 0 at level 5");
    set_ctrl_modes(32'h1 << `US_CTRL_RTS_EN);
    clocks(2);
    check(m_uart_rts_n === 1'b1, "RTS with RTS_EN 1 at level 5");
    rx_expect({3'b000, 8'h60}, "RX FIFO head");
    clocks(2);
    check(m_uart_rts_n === 1'b1, "RTS at level 4 = RTS_THR");
    rx_expect({3'b000, 8'h61}, "RX FIFO second");
    clocks(2);
    check(m_uart_rts_n === 1'b0, "RTS asserted again below RTS_THR");
    ctrl_command(`US_CTRL_RX_FLUSH);
    reg_check(`US_REG_FIFO_LEVEL, 32'h0, 32'h0000_FF00, "RX_FLUSH");
    reg_read(`US_REG_DATA, data, error);
    check(error && data == 32'h0, "DATA read after RX_FLUSH not refused");
    clocks(2);
    check(m_uart_rts_n === 1'b0, "RTS after RX_FLUSH");
    // RX FIFO filled to its depth, read back in order
    reg_write(`US_REG_FIFO_CFG, {8'h0, 8'(RX_DEPTH), 8'(RX_DEPTH), 8'd0});
    for (int i = 0; i < RX_DEPTH; i++) u_host.send_char(8'(i ^ 8'h5A));
    clocks(40);
    reg_check(`US_REG_FIFO_LEVEL, 32'(RX_DEPTH) << 8, 32'h0000_FF00, "RX full");
    check(m_uart_rts_n === 1'b1, "RTS at RTS_THR = RX_DEPTH");
    for (int i = 0; i < RX_DEPTH; i++) rx_expect({3'b000, 8'(i ^ 8'h5A)}, "RX FIFO order");
    reg_check(`US_REG_STATUS, 32'h0, 32'h007F_0000, "no overrun at exactly RX_DEPTH");
    reg_write(`US_REG_FIFO_CFG, fifo_cfg_reset());
    // loopback: the receiver takes the internal line; pins held high
    set_ctrl_modes(32'h1 << `US_CTRL_LOOPBACK);
    line_edges.delete();
    line_edges_on = 1'b1;
    for (int i = 0; i < 5; i++) reg_write(`US_REG_DATA, 32'hC0 + i);
    clocks(5 * 170 + 100);
    line_edges_on = 1'b0;
    check(line_edges.size() == 0, "m_uart_txd moved in loopback");
    check(m_uart_rts_n === 1'b1, "m_uart_rts_n not held high in loopback");
    reg_check(`US_REG_FIFO_LEVEL, 32'h0000_0500, 32'h0000_FFFF, "loopback entries");
    for (int i = 0; i < 5; i++) rx_expect({3'b000, 8'(8'hC0 + i)}, "loopback data");
    // loopback flow control: CTS is the internal RTS, so the transmitter pauses at RTS_THR
    reg_write(`US_REG_FIFO_CFG, {8'h0, 8'd2, 8'd1, 8'd0});
    set_ctrl_modes((32'h1 << `US_CTRL_LOOPBACK) | (32'h1 << `US_CTRL_CTS_EN) |
                   (32'h1 << `US_CTRL_RTS_EN));
    for (int i = 0; i < 5; i++) reg_write(`US_REG_DATA, 32'h90 + i);
    clocks(5 * 170 + 200);
    reg_check(`US_REG_FIFO_LEVEL, 32'h0000_0203, 32'h0000_FFFF, "loopback paused at RTS_THR 2");
    read_status(status);
    check(!status[`US_STATUS_CTS] && !status[`US_STATUS_RTS], $sformatf(
          "loopback STATUS.CTS/RTS with RTS deasserted: %08h", status));
    check(m_uart_rts_n === 1'b1, "m_uart_rts_n in loopback");
    rx_expect({3'b000, 8'h90}, "loopback paused 0");
    rx_expect({3'b000, 8'h91}, "loopback paused 1");
    clocks(2 * 170 + 200);
    reg_check(`US_REG_FIFO_LEVEL, 32'h0000_0201, 32'h0000_FFFF, "loopback resumed");
    rx_expect({3'b000, 8'h92}, "loopback 2");
    rx_expect({3'b000, 8'h93}, "loopback 3");
    clocks(170 + 200);
    rx_expect({3'b000, 8'h94}, "loopback 4");
    set_ctrl_modes(32'h0000_0100);
    reg_write(`US_REG_FIFO_CFG, fifo_cfg_reset());
    clocks(4);
    check(m_uart_rts_n === 1'b0, "RTS after loopback");
  endtask

  // ---- flow control mid-packet ------------------------------------------------------------------
  task automatic case_flow();
    bit toggling;
    int pauses;
    set_divisor(256);
    fill_source(3);
    u_src.wait_min = 0;
    u_src.wait_max = 3;
    set_ctrl_modes(32'h0000_0100 | (32'h1 << `US_CTRL_CTS_EN));
    cts_rule_on = 1'b1;
    cts_rule_checks = 0;
    pauses = 0;
    for (int round = 0; round < 3; round++) begin
      toggling = 1'b1;
      fork
        begin
          run_and_check(round == 1 ? KIND_RESULT : KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h0,
                        $sformatf("packet under CTS toggling, round %0d", round));
          toggling = 1'b0;
        end
        begin
          while (toggling) begin
            // pin changes 2 to 17 ns after an edge, never on one
            repeat ($urandom_range(3000, 20)) @(posedge clk);
            #(2 + $urandom_range(15));
            s_uart_cts_n = 1'b1;
            pauses++;
            repeat ($urandom_range(2000, 10)) @(posedge clk);
            #(2 + $urandom_range(15));
            s_uart_cts_n = 1'b0;
          end
        end
      join
      clocks(10);
    end
    cts_rule_on = 1'b0;
    check(cts_rule_checks > 100 && pauses > 5, $sformatf(
          "flow control: %0d starts checked, %0d pauses", cts_rule_checks, pauses));
    u_src.wait_max = 0;
  endtask


  // ---- APB master: wait states, base and offsets, faults --------------------------------------
  task automatic set_source_map(input logic [31:0] base, input logic [11:0] index_off,
                                input logic [11:0] data_off, input logic [11:0] lag_off,
                                input logic [11:0] peak_off, input logic [11:0] time_off,
                                input logic [11:0] stat_off);
    reg_write(`US_REG_SRC_BASE, base);
    reg_write(`US_REG_SRC_BUF_OFF, {4'h0, data_off, 4'h0, index_off});
    reg_write(`US_REG_SRC_RES_OFF0, {4'h0, peak_off, 4'h0, lag_off});
    reg_write(`US_REG_SRC_RES_OFF1, {4'h0, stat_off, 4'h0, time_off});
    u_src.base = base;
    u_src.off_index = index_off;
    u_src.off_data = data_off;
    u_src.off_lag = lag_off;
    u_src.off_peak = peak_off;
    u_src.off_time = time_off;
    u_src.off_stat = stat_off;
  endtask

  task automatic case_master();
    set_divisor(256);
    fill_source(1);
    // reset map, no wait state
    run_and_check(KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h0, "DUMP, no wait state");
    run_and_check(KIND_RESULT, VIA_REG, INJECT_NONE, 0, 8'h0, "RESULT, no wait state");
    // another base and offsets, PPROT, random wait states up to TIMEOUT
    set_source_map(32'h8000_1000, 12'h100, 12'h104, 12'hFFC, 12'h000, 12'h010, 12'h7F0);
    set_timeout(12, 3'd5);
    u_src.wait_min = 0;
    u_src.wait_max = 12;
    fill_source(2);
    run_and_check(KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h0, "DUMP, random waits, PPROT 5");
    run_and_check(KIND_RESULT, VIA_REG, INJECT_NONE, 0, 8'h0, "RESULT, random waits");
    // TIMEOUT wait states on every transfer still pass
    u_src.wait_min = 12;
    u_src.wait_max = 12;
    run_and_check(KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h0, "DUMP, TIMEOUT waits");
    // addresses wrap modulo 2^32
    set_source_map(32'hFFFF_FF00, 12'h200, 12'h204, 12'h100, 12'h104, 12'h108, 12'h10C);
    u_src.wait_min = 0;
    u_src.wait_max = 1;
    set_timeout(1);
    run_and_check(KIND_RESULT, VIA_REG, INJECT_NONE, 0, 8'h0, "RESULT, wrapped addresses");
    run_and_check(KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h0, "DUMP, TIMEOUT 1");
    set_source_map(32'h0, 12'h040, 12'h044, 12'h024, 12'h028, 12'h034, 12'h008);
    set_timeout(64);
    u_src.wait_max = 0;
  endtask

  task automatic case_errors();
    set_divisor(256);
    fill_source(5);
    set_timeout(6);
    u_src.wait_min = 0;
    u_src.wait_max = 4;
    // before the first byte: each transfer of the fetch
    for (int at = 0; at <= 5; at++)
      run_and_check(KIND_DUMP, VIA_REG, INJECT_SLVERR, at, 8'h0, $sformatf(
                    "DUMP, PSLVERR on transfer %0d", at));
    for (int at = 0; at <= 3; at++)
      run_and_check(KIND_RESULT, VIA_REG, INJECT_SLVERR, at, 8'h0, $sformatf(
                    "RESULT, PSLVERR on transfer %0d", at));
    for (int at = 0; at <= 5; at += 5)
      run_and_check(KIND_DUMP, VIA_REG, INJECT_HANG, at, 8'h0, $sformatf(
                    "DUMP, timeout on transfer %0d", at));
    run_and_check(KIND_RESULT, VIA_REG, INJECT_HANG, 2, 8'h0, "RESULT, timeout on transfer 2");
    // mid-packet: the cut pair and the padding
    foreach (cut_pairs[i])
      run_and_check(KIND_DUMP, VIA_REG, INJECT_SLVERR, 5 + cut_pairs[i], 8'h0, $sformatf(
                    "DUMP, PSLVERR on pair %0d", cut_pairs[i]));
    run_and_check(KIND_DUMP, VIA_REG, INJECT_HANG, 5 + 40, 8'h0, "DUMP, timeout on pair 40");
    run_and_check(KIND_DUMP, VIA_REG, INJECT_HANG, 5 + REC_PAIRS - 1, 8'h0,
                  "DUMP, timeout on the last pair");
    // the TIMEOUT boundary: TIMEOUT waits pass, one more fails
    u_src.wait_max = 0;
    u_src.clear_log();
    u_src.fixed_waits[12] = 6;
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
      ctrl_command(`US_CTRL_DUMP);
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "TIMEOUT waits on pair 7");
      next_seq++;
      wait_idle(20000, "TIMEOUT boundary");
      check(u_src.log_q.size() > 12 && u_src.log_q[12].waits == 6 && !u_src.log_q[12].dropped,
            "transfer with TIMEOUT waits");
    end
    u_src.clear_log();
    u_src.fixed_waits[12] = 7;
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      expected_dump(expected, next_seq, 7, `US_CODE_SRC_TIMEOUT);
      ctrl_command(`US_CTRL_DUMP);
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "TIMEOUT + 1 waits on pair 7");
      next_seq++;
      wait_idle(20000, "TIMEOUT + 1");
      check(u_src.log_q.size() == 13 && u_src.log_q[12].dropped &&
            u_src.log_q[12].waits == 7, "transfer with TIMEOUT + 1 waits not dropped after 7");
      check_pkt_status(`US_TYPE_DUMP, `US_CODE_SRC_TIMEOUT, "TIMEOUT + 1");
    end
    u_src.clear_log();
    set_timeout(64);
  endtask


  // ---- aborts ------------------------------------------------------------------------------
  // Abort a DUMP after `delay` clocks; check the cut packet, or nothing before the first byte.
  bit    ad_req = 1'b0;
  int    ad_delay;
  bit    ad_by_host;
  string ad_what;
  int    ad_first_waits;

  task automatic abort_dump(input int delay, input bit by_host, input string what,
                            input int first_waits = -1);
    ad_delay = delay;
    ad_by_host = by_host;
    ad_what = what;
    ad_first_waits = first_waits;
    ad_req = 1'b1;
    wait (ad_req == 1'b0);
  endtask

  initial begin
    forever begin
      wait (ad_req == 1'b1);
      abort_dump_body(ad_delay, ad_by_host, ad_what, ad_first_waits);
      ad_req = 1'b0;
    end
  end

  task automatic abort_dump_body(input int delay, input bit by_host, input string what,
                                 input int first_waits);
    logic [7:0] expected[$];
    logic [7:0] raw[$];
    logic [31:0] pkt_status;
    packet_t packet;
    bit error;
    u_src.clear_log();
    if (first_waits >= 0) u_src.fixed_waits[0] = first_waits;
    clear_sticky();
    ctrl_command(`US_CTRL_DUMP);
    if (by_host) begin
      #(delay * CLOCK_NS);
      u_host.send_command(`US_OP_ABORT, 8'($urandom()));
    end else begin
      clocks(delay);
      ctrl_command(`US_CTRL_ABORT);
    end
    wait_not_busy(400000, what);
    reg_read(`US_REG_PKT_STATUS, pkt_status, error);
    if (pkt_status[15:8] == 8'h00) begin
      // aborted in the fetch: nothing sent, no sequence number taken
      check(pkt_status == {8'h0, 8'h03, 8'h00, next_seq}, $sformatf(
            "%s: PKT_STATUS %08h after an abort in the fetch", what, pkt_status));
      // no transfer after the one outstanding at the abort: with a slow first transfer that
      // is the first one; otherwise at most the six of the fetch
      check(first_waits >= 0 ? u_src.log_q.size() == 1 : u_src.log_q.size() <= 6, $sformatf(
            "%s: %0d transfers after an abort in the fetch", what, u_src.log_q.size()));
      expect_silence(what);
    end else begin
      host_packet(packet, raw, 100.0 * char_ns);
      check(packet.ok && packet.ptype == `US_TYPE_DUMP && packet.code == `US_CODE_ABORTED,
            $sformatf("%s: type %0d code %0d", what, packet.ptype, packet.code));
      if (packet.ok) begin
        int cut;
        cut = find_cut(raw, packet.blocks);
        // a last block of padding only: the abort came right after its MARK_DATA
        expected_dump(expected, next_seq, cut, `US_CODE_ABORTED,
                      packet.blocks > 0 && cut == 32 * (packet.blocks - 1));
        compare_packet(raw, expected, $sformatf("%s (cut at pair %0d)", what, cut));
        // no DATA read after the cut beyond the pair FIFO and the outstanding transfer
        check(u_src.log_q.size() <= 5 + cut + 4 + 2, $sformatf(
              "%s: %0d transfers for a cut at pair %0d", what, u_src.log_q.size(), cut));
      end
      next_seq++;
      check(pkt_status == {8'h0, 8'h03, 8'h01, next_seq}, $sformatf(
            "%s: PKT_STATUS %08h", what, pkt_status));
    end
    wait_idle(400000, what);
    reg_check(`US_REG_IRQ_STATUS, 32'h1 << `US_IRQ_PKT_DONE, 32'h1 << `US_IRQ_PKT_DONE, what);
  endtask

  // ---- host commands ------------------------------------------------------------------------
  task automatic case_cmd();
    logic [15:0] good;
    logic [15:0] bad;
    set_divisor(256);
    fill_source(7);
    good = 0;
    bad  = 0;
    run_and_check(KIND_PING, VIA_HOST, INJECT_NONE, 0, 8'hA5, "PING A5");
    good++;
    run_and_check(KIND_PING, VIA_HOST, INJECT_NONE, 0, 8'h3C, "PING 3C");
    good++;
    run_and_check(KIND_DUMP, VIA_HOST, INJECT_NONE, 0, 8'h00, "host DUMP");
    good++;
    run_and_check(KIND_RESULT, VIA_HOST, INJECT_NONE, 0, 8'h77, "host RESULT");
    good++;
    run_and_check(KIND_UNKNOWN, VIA_HOST, INJECT_NONE, 0, 8'h07, "unknown opcode 07");
    good++;
    run_and_check(KIND_UNKNOWN, VIA_HOST, INJECT_NONE, 0, 8'h00, "unknown opcode 00");
    good++;
    run_and_check(KIND_DUMP, VIA_HOST, INJECT_SLVERR, 2, 8'h00, "host DUMP, PSLVERR");
    good++;
    reg_check(`US_REG_CMD_COUNT, {good, bad}, 32'hFFFF_FFFF, "after good commands");
    reg_check(`US_REG_IRQ_STATUS, 32'h1 << `US_IRQ_CMD_OK, 32'h3 << `US_IRQ_CMD_BAD, "CMD_OK");
    // host abort on an idle engine: counted, nothing sent
    clear_sticky();
    u_host.send_command(`US_OP_ABORT, 8'h00);
    good++;
    expect_silence("abort on an idle engine");
    check_pkt_status(`US_TYPE_ERROR, `US_CODE_SRC_SLVERR, "abort on an idle engine");
    // malformed: bad CHECK, stray bytes, errored bytes, gap
    clear_sticky();
    u_host.send_command(`US_OP_PING, 8'h11, 8'h01);
    bad++;
    clocks(40);
    reg_check(`US_REG_CMD_COUNT, {good, bad}, 32'hFFFF_FFFF, "bad CHECK");
    reg_check(`US_REG_IRQ_STATUS, 32'h1 << `US_IRQ_CMD_BAD, 32'h3 << `US_IRQ_CMD_BAD, "CMD_BAD");
    u_host.send_char(8'h01);
    u_host.send_char(8'hC3);
    u_host.send_char(8'hFF);
    bad += 3;
    clocks(40);
    reg_check(`US_REG_CMD_COUNT, {good, bad}, 32'hFFFF_FFFF, "stray bytes");
    u_host.send_char(8'h3C);
    u_host.send_char(8'h04, 1'b0, 1'b1);  // framing error inside a frame
    bad++;
    run_and_check(KIND_PING, VIA_HOST, INJECT_NONE, 0, 8'h42, "PING after a framing error");
    good++;
    u_host.send_char(8'h3C);
    u_host.send_char(8'h04);
    u_host.send_break(20.0);
    bad++;
    run_and_check(KIND_PING, VIA_HOST, INJECT_NONE, 0, 8'h43, "PING after a break");
    good++;
    reg_write(`US_REG_LINE_CFG, 32'h1);
    u_host.parity = 1;
    u_host.send_char(8'h3C);
    u_host.send_char(8'h04);
    u_host.send_char(8'h44, 1'b1);  // parity error on ARG
    bad++;
    run_and_check(KIND_PING, VIA_HOST, INJECT_NONE, 0, 8'h44, "PING after a parity error");
    good++;
    reg_write(`US_REG_LINE_CFG, 32'h0);
    u_host.parity = 0;
    reg_check(`US_REG_CMD_COUNT, {good, bad}, 32'hFFFF_FFFF, "errored bytes");
    // gap limit: 3 bit periods; a 1-bit pause passes, a 6-bit pause drops the frame
    reg_write(`US_REG_CMD_CFG, 32'd3);
    u_host.send_char(8'h3C);
    u_host.idle(1.0);
    u_host.send_char(8'h04);
    u_host.idle(1.0);
    u_host.send_char(8'h01);
    u_host.idle(1.0);
    u_host.send_char(u_host.cmd_check(8'h04, 8'h01));
    good++;
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      expected_pong(expected, next_seq, 8'h01);
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "PING with 1-bit pauses under GAP 3");
      next_seq++;
      wait_idle(10000, "gap");
    end
    u_host.send_char(8'h3C);
    u_host.idle(6.0);
    u_host.send_char(8'h04);
    u_host.send_char(8'h02);
    u_host.send_char(u_host.cmd_check(8'h04, 8'h02));
    bad += 4;  // the frame, then three stray bytes
    clocks(40);
    reg_check(`US_REG_CMD_COUNT, {good, bad}, 32'hFFFF_FFFF, "gap limit");
    expect_silence("dropped frame");
    reg_write(`US_REG_CMD_CFG, 32'd0);
    // host abort in the fetch: the first transfer waits 2000 clocks
    set_timeout(3000);
    abort_dump(0, 1'b1, "host ABORT in the fetch", 2000);
    good++;
    set_timeout(64);
    // host abort mid-dump
    for (int i = 0; i < 3; i++) begin
      abort_dump(300 + i * 3000, 1'b1, $sformatf("host ABORT %0d", i));
      good++;
    end
    reg_check(`US_REG_CMD_COUNT, {good, bad}, 32'hFFFF_FFFF, "after host aborts");
    // a host request while busy is ignored
    clear_sticky();
    u_src.clear_log();
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      logic [31:0] status;
      packet_t packet;
      expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
      ctrl_command(`US_CTRL_DUMP);
      u_host.send_command(`US_OP_PING, 8'h99);
      good++;
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "DUMP with a PING while busy");
      next_seq++;
      wait_idle(20000, "PING while busy");
      read_status(status);
      check(status[`US_STATUS_START_IGNORED], "PING while busy: START_IGNORED");
      expect_silence("PING while busy");
    end
    // CMD_EN 0: frames go to the RX FIFO, nothing is counted
    set_ctrl_modes(32'h0);
    u_host.send_command(`US_OP_PING, 8'h12);
    clocks(40);
    reg_check(`US_REG_FIFO_LEVEL, 32'h0000_0400, 32'h0000_FF00, "command bytes with CMD_EN 0");
    reg_check(`US_REG_CMD_COUNT, {good, bad}, 32'hFFFF_FFFF, "CMD_EN 0");
    expect_silence("PING with CMD_EN 0");
    ctrl_command(`US_CTRL_RX_FLUSH);
    set_ctrl_modes(32'h0000_0100);
    ctrl_command(`US_CTRL_COUNT_CLEAR);
    reg_check(`US_REG_CMD_COUNT, 32'h0, 32'hFFFF_FFFF, "COUNT_CLEAR");
  endtask

  // CMD_COUNT.BAD saturates at 0xFFFF
  task automatic case_cmd_saturate();
    set_divisor(256);
    u_host.set_divisor(256, 0.0, 0.0);
    for (int i = 0; i < 65536 + 4; i++) u_host.send_char(8'h55);
    clocks(40);
    reg_check(`US_REG_CMD_COUNT, 32'h0000_FFFF, 32'hFFFF_FFFF, "BAD saturated");
    run_and_check(KIND_PING, VIA_HOST, INJECT_NONE, 0, 8'h01, "PING after saturation");
    reg_check(`US_REG_CMD_COUNT, 32'h0001_FFFF, 32'hFFFF_FFFF, "GOOD counts on");
  endtask

  // ---- starts and arbitration ----------------------------------------------------------------
  task automatic case_starts();
    logic [31:0] status;
    set_divisor(256);
    fill_source(9);
    // EV_EN 0 masks the event
    ev_record = 1'b1;
    clocks(6);
    read_status(status);
    check(status[`US_STATUS_EV] && !status[`US_STATUS_BUSY], "EV_EN 0: STATUS.EV, no start");
    ev_record = 1'b0;
    clocks(4);
    // edge mode
    set_ctrl_modes(32'h0000_0100 | (32'h1 << `US_CTRL_EV_EN));
    run_and_check(KIND_DUMP, VIA_EVENT, INJECT_NONE, 0, 8'h0, "event edge DUMP");
    // an edge while busy: ignored, START_IGNORED
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      clear_sticky();
      u_src.clear_log();
      expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
      ev_record = 1'b1;
      clocks(40);
      ev_record = 1'b0;
      clocks(40);
      ev_record = 1'b1;  // second edge while busy; the level stays high after
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "event DUMP with a second edge");
      next_seq++;
      wait_idle(20000, "second edge");
      read_status(status);
      check(status[`US_STATUS_START_IGNORED], "edge while busy: START_IGNORED");
      clocks(400);
      read_status(status);
      check(!status[`US_STATUS_BUSY], "edge mode started on a held level");
      check(u_host.rx_queue.size() == 0, "edge mode: a second packet");
      ev_record = 1'b0;
    end
    // level mode: back-to-back dumps while high, no START_IGNORED
    set_ctrl_modes(32'h0000_0100 | (32'h1 << `US_CTRL_EV_EN) | (32'h1 << `US_CTRL_EV_LEVEL));
    clear_sticky();
    u_src.clear_log();
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      int packets;
      ev_record = 1'b1;
      packets = 0;
      for (int i = 0; i < 3; i++) begin
        expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
        host_packet(packet, raw, 100.0 * char_ns);
        if (i == 1) ev_record = 1'b0;
        if (!packet.ok) break;
        compare_packet(raw, expected, $sformatf("level-mode DUMP %0d", i));
        next_seq++;
        packets++;
      end
      check(packets >= 2, $sformatf("level mode gave %0d packets", packets));
      host_drain(8);
      wait_idle(20000, "level mode");
      read_status(status);
      check(!status[`US_STATUS_START_IGNORED], "level mode set START_IGNORED");
    end
    // register against event on one clock: the register wins, the event is ignored.
    // The event request falls on clock n + 1 for a level first sampled high at edge n.
    set_ctrl_modes(32'h0000_0100 | (32'h1 << `US_CTRL_EV_EN));
    for (int offset = -2; offset <= 1; offset++) begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      logic [31:0] rdata;
      bit error;
      int lead;
      clear_sticky();
      u_src.clear_log();
      // the RESULT write completes on clock t (setup t - 1); the event request is on t + offset
      lead = 1 - offset;  // clocks between raising the pin and the start of the setup phase
      if (lead > 0) begin
        ev_record = 1'b1;
        clocks(lead);
        apb_transfer(1'b1, `US_REG_CTRL, ctrl_modes | 32'h2, 4'hF, rdata, error);
      end else begin
        fork
          apb_transfer(1'b1, `US_REG_CTRL, ctrl_modes | 32'h2, 4'hF, rdata, error);
          begin
            clocks(-lead);
            ev_record = 1'b1;
          end
        join
      end
      clocks(4);
      ev_record = 1'b0;
      if (offset < 0) expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
      else expected_result(expected, next_seq);
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, $sformatf("register RESULT against event at %0d", offset));
      next_seq++;
      wait_idle(20000, "arbitration");
      expect_silence($sformatf("arbitration at %0d", offset), 12);
      read_status(status);
      check(status[`US_STATUS_START_IGNORED], $sformatf(
            "arbitration at %0d: START_IGNORED not set", offset));
    end
    // a DATA write accepted on the request clock lands before the packet
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      logic [7:0] first;
      bit ok;
      packet_t packet;
      u_src.clear_log();
      ev_record = 1'b1;  // sampled at edge n: request on clock n + 1, the DATA setup phase
      tick();
      tick();
      reg_write(`US_REG_DATA, 32'h6B, 4'hF, 1'b0);
      clocks(4);
      ev_record = 1'b0;
      host_byte(first, ok, 20.0 * char_ns);
      check(ok && first == 8'h6B, $sformatf("byte before the packet %02h", first));
      expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "DUMP after a DATA write on its request clock");
      next_seq++;
      wait_idle(20000, "DATA before packet");
    end
    set_ctrl_modes(32'h0000_0100);
    // register aborts: in the fetch (slow source), mid-dump, during a RESULT
    abort_dump(10, 1'b0, "ABORT in the fetch", 50);
    for (int i = 0; i < 4; i++) abort_dump(200 + 1700 * i, 1'b0, $sformatf("ABORT %0d", i));
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      u_src.clear_log();
      expected_result(expected, next_seq);
      ctrl_command(`US_CTRL_RESULT);
      clocks(40);
      ctrl_command(`US_CTRL_ABORT);
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "RESULT is sent whole after an ABORT");
      next_seq++;
      wait_idle(20000, "RESULT abort");
      check_pkt_status(`US_TYPE_RESULT, `US_CODE_OK, "RESULT abort");
    end
    // several command bits in one write: only the first of SOFT_RESET, ABORT, DUMP, RESULT
    // acts; RX_FLUSH and COUNT_CLEAR act alongside
    begin
      logic [7:0] expected[$];
      logic [7:0] raw[$];
      packet_t packet;
      u_src.clear_log();
      expected_dump(expected, next_seq, REC_PAIRS, `US_CODE_OK);
      reg_write(`US_REG_CTRL, ctrl_modes | 32'h3);
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "DUMP and RESULT in one write: the DUMP");
      next_seq++;
      wait_idle(20000, "DUMP and RESULT");
      expect_silence("DUMP and RESULT in one write");
      reg_write(`US_REG_CTRL, ctrl_modes | 32'h5);  // ABORT wins over DUMP on an idle engine
      expect_silence("ABORT and DUMP in one write");
      reg_write(`US_REG_CTRL, ctrl_modes | 32'hA);  // SOFT_RESET wins over RESULT
      expect_silence("SOFT_RESET and RESULT in one write");
      check_pkt_status(`US_TYPE_DUMP, `US_CODE_OK, "after ignored commands");
      set_ctrl_modes(32'h0);
      u_host.send_char(8'h21);
      clocks(40);
      reg_check(`US_REG_FIFO_LEVEL, 32'h0000_0100, 32'h0000_FF00, "one entry before RX_FLUSH");
      u_src.clear_log();
      expected_result(expected, next_seq);
      reg_write(`US_REG_CTRL, 32'h12);  // RX_FLUSH with RESULT
      reg_check(`US_REG_FIFO_LEVEL, 32'h0, 32'h0000_FF00, "RX_FLUSH alongside RESULT");
      host_packet(packet, raw, 100.0 * char_ns);
      compare_packet(raw, expected, "RESULT with RX_FLUSH in one write");
      next_seq++;
      wait_idle(20000, "RESULT and RX_FLUSH");
      set_ctrl_modes(32'h0000_0100);
    end
    // ABORT on an idle engine does nothing
    reg_write(`US_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    ctrl_command(`US_CTRL_ABORT);
    clocks(20);
    reg_check(`US_REG_IRQ_STATUS, 32'h0, 32'h1 << `US_IRQ_PKT_DONE, "ABORT on an idle engine");
    check_pkt_status(`US_TYPE_RESULT, `US_CODE_OK, "ABORT on an idle engine");
  endtask

  // ---- resets in operation ---------------------------------------------------------------------
  task automatic case_resets();
    logic [31:0] status;
    set_divisor(868);
    fill_source(11);
    // hard reset mid-character on both lines
    set_ctrl_modes(32'h0);
    fork
      reg_write(`US_REG_DATA, 32'h00);
      u_host.send_char(8'h00);
    join_none
    #(4.5 * 868 * CLOCK_NS / 16.0);
    check(m_uart_txd === 1'b0, "line low inside a 0x00 character");
    rst_n = 1'b0;
    clocks(3);
    rst_n = 1'b1;
    clocks(2);
    check(m_uart_txd === 1'b1, "line high after a hard reset mid-character");
    model_reset();
    ctrl_modes = 32'h0000_0100;
    next_seq = 0;
    check_reset_values("hard reset mid-character");
    #(12.0 * 868 * CLOCK_NS / 16.0);
    host_drain();
    set_ctrl_modes(32'h0);
    ctrl_command(`US_CTRL_RX_FLUSH);
    set_divisor(868);
    u_host.send_char(8'h96);
    wait_rx_level(1, 40000, "after reset");
    rx_expect({3'b000, 8'h96}, "character after a hard reset");
    set_ctrl_modes(32'h0000_0100);
    // hard reset mid-packet with a transfer outstanding
    set_divisor(256);
    u_src.wait_min = 3;
    u_src.wait_max = 9;
    ctrl_command(`US_CTRL_DUMP);
    clocks(3000);
    wait (m_apb_psel === 1'b1);
    #1;
    rst_n = 1'b0;
    clocks(2);
    rst_n = 1'b1;
    clocks(2);
    model_reset();
    ctrl_modes = 32'h0000_0100;
    next_seq = 0;
    check_reset_values("hard reset mid-packet");
    set_divisor(256);
    host_drain();
    u_src.wait_max = 3;
    run_and_check(KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h0, "DUMP after a hard reset");
    // soft reset mid-character: line high from the next clock, registers kept
    reg_write(`US_REG_IRQ_ENABLE, 32'h40);
    reg_write(`US_REG_FIFO_CFG, 32'h000A_0503);
    set_divisor(868);
    reg_write(`US_REG_DATA, 32'h00);
    reg_write(`US_REG_DATA, 32'h01);
    #(5.0 * 868 * CLOCK_NS / 16.0);
    check(m_uart_txd === 1'b0, "line low before the soft reset");
    ctrl_command(`US_CTRL_SOFT_RESET);
    #(CLOCK_NS / 2);
    check(m_uart_txd === 1'b1, "line high on the clock after SOFT_RESET");
    reg_check(`US_REG_FIFO_LEVEL, 32'h0, 32'hFFFF_FFFF, "FIFOs after SOFT_RESET");
    reg_check(`US_REG_BAUD_DIV, 32'd868, 32'hFFFF_FFFF, "BAUD_DIV kept");
    reg_check(`US_REG_FIFO_CFG, 32'h000A_0503, 32'hFFFF_FFFF, "FIFO_CFG kept");
    reg_check(`US_REG_IRQ_ENABLE, 32'h40, 32'hFFFF_FFFF, "IRQ_ENABLE kept");
    reg_check(`US_REG_CTRL, 32'h0000_0100, 32'hFFFF_FFFF, "CTRL kept");
    host_drain();
    reg_write(`US_REG_FIFO_CFG, fifo_cfg_reset());
    reg_write(`US_REG_IRQ_ENABLE, 32'h0);
    // soft reset mid-packet: no PKT_DONE, PKT_STATUS kept, BUSY until the transfer ends
    set_divisor(256);
    for (int i = 0; i < 3; i++) begin
      logic [31:0] pkt_before;
      bit error;
      bit busy_after;
      reg_read(`US_REG_PKT_STATUS, pkt_before, error);
      clear_sticky();
      u_src.clear_log();
      u_src.wait_min = 20;
      u_src.wait_max = 30;
      set_timeout(64);
      ctrl_command(`US_CTRL_DUMP);
      clocks(500 + 2000 * i);
      wait (m_apb_psel === 1'b1 && m_apb_penable === 1'b1);
      #1;
      ctrl_command(`US_CTRL_SOFT_RESET);
      read_status(status);
      busy_after = status[`US_STATUS_BUSY];
      check(busy_after || u_src.outstanding == 0, "BUSY fell with a transfer outstanding");
      wait_not_busy(2000, "soft reset");
      check(u_src.outstanding == 0, "BUSY fell before the transfer completed");
      reg_check(`US_REG_IRQ_STATUS, 32'h0, 32'h1 << `US_IRQ_PKT_DONE, "no PKT_DONE on soft reset");
      // the cut packet took a sequence number if its SYNC0 was pushed
      host_drain();
      begin
        logic [31:0] pkt_after;
        reg_read(`US_REG_PKT_STATUS, pkt_after, error);
        check(pkt_after[31:8] == pkt_before[31:8], "PKT_STATUS type and code changed by soft reset");
        next_seq = pkt_after[7:0];
        check(pkt_after[7:0] == 8'(pkt_before[7:0] + 1), $sformatf(
              "NEXT_SEQ %0d after a cut packet that started at %0d", pkt_after[7:0],
              pkt_before[7:0]));
      end
      u_src.wait_min = 0;
      u_src.wait_max = 2;
      run_and_check(KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h0, "DUMP after a soft reset");
    end
    // soft reset during a hung transfer: BUSY until the timeout, SRC_TIMEOUT sticky, no packet
    clear_sticky();
    u_src.clear_log();
    set_timeout(400);
    u_src.hang_at = 2;
    ctrl_command(`US_CTRL_DUMP);
    clocks(30);
    ctrl_command(`US_CTRL_SOFT_RESET);
    clocks(100);
    read_status(status);
    check(status[`US_STATUS_BUSY], "BUSY during a hung transfer after soft reset");
    wait_not_busy(1000, "hung transfer");
    read_status(status);
    check(status[`US_STATUS_SRC_TIMEOUT], "SRC_TIMEOUT of a transfer after soft reset");
    reg_check(`US_REG_IRQ_STATUS, 32'h1 << `US_IRQ_SRC_TIMEOUT,
              (32'h1 << `US_IRQ_SRC_TIMEOUT) | (32'h1 << `US_IRQ_PKT_DONE), "hung transfer");
    check(u_src.log_q.size() == 3 && u_src.log_q[2].dropped, "transfers around a soft reset");
    expect_silence("hung transfer after soft reset");
    set_timeout(64);
    u_src.clear_log();
    run_and_check(KIND_RESULT, VIA_REG, INJECT_NONE, 0, 8'h0, "RESULT after the hung transfer");
  endtask

  // ---- throughput at 3 Mbaud ------------------------------------------------------------------
  task automatic case_throughput();
    real    char_clocks;
    real    max_gap;
    real    total_gap;
    longint first_start;
    fill_source(13);
    set_divisor(267);
    set_ctrl_modes(32'h0000_0100 | (32'h1 << `US_CTRL_CTS_EN));
    u_src.wait_min = 0;
    u_src.wait_max = 3;
    start_edges.delete();
    start_edges_on = 1'b1;
    run_and_check(KIND_DUMP, VIA_REG, INJECT_NONE, 0, 8'h0, "full DUMP at 3 Mbaud");
    start_edges_on = 1'b0;
    char_clocks = 10.0 * 267 / 16.0;
    check(start_edges.size() == DUMP_BYTES, $sformatf("%0d characters for a %0d-byte DUMP",
                                                      start_edges.size(), DUMP_BYTES));
    max_gap = 0.0;
    for (int i = 1; i < start_edges.size(); i++) begin
      real gap;
      gap = real'(start_edges[i] - start_edges[i-1]) - char_clocks;
      if (gap > max_gap) max_gap = gap;
    end
    if (start_edges.size() > 1) begin
      total_gap = real'(start_edges[$] - start_edges[0]) - (start_edges.size() - 1) * char_clocks;
      $display("MEASURE us_throughput DUMP %0d bytes at 3 Mbaud (DIV 267, 8N1): largest start-to-start excess %.3f clocks (%.3f bit times), total idle %.3f bit times over %0d gaps; SYNC0 to CRC_LO start %0d clocks",
               start_edges.size(), max_gap, max_gap / (267 / 16.0), total_gap / (267 / 16.0),
               start_edges.size() - 1, start_edges[$] - start_edges[0]);
      check(max_gap <= 1.0 && total_gap < 267 / 16.0, $sformatf(
            "idle time between DUMP characters: largest %.3f clocks, total %.3f", max_gap,
            total_gap));
    end
    u_src.wait_max = 0;
  endtask

  // ---- constrained random -------------------------------------------------------------------
  task automatic case_random(input int iterations);
    int divisors[4] = '{256, 267, 400, 512};
    set_ctrl_modes(32'h0000_0100 | (32'h1 << `US_CTRL_CTS_EN));
    for (int iteration = 0; iteration < iterations; iteration++) begin
      int kind;
      int via;
      int inject;
      int at;
      int pick;
      if (iteration % 8 == 0) begin
        set_divisor(divisors[$urandom_range(3)]);
        fill_source(iteration);
        set_timeout($urandom_range(12, 1));
      end
      u_src.wait_min = 0;
      u_src.wait_max = $urandom_range(timeout_cfg);
      kind = $urandom_range(3);
      via = (kind >= KIND_PING) ? VIA_HOST : $urandom_range(1);
      pick = $urandom_range(9);
      inject = (kind <= KIND_RESULT && pick >= 6) ? (pick >= 8 ? INJECT_HANG : INJECT_SLVERR) :
          INJECT_NONE;
      at = (kind == KIND_DUMP) ? $urandom_range(5 + REC_PAIRS - 1) : $urandom_range(3);
      if (kind == KIND_DUMP && pick == 5) begin
        // an abort well before the last push, so that it always cuts the DUMP
        abort_dump($urandom_range(DUMP_BYTES * 10 * divisor / 16 / 2), $urandom_range(1),
                   $sformatf("random abort %0d", iteration));
        continue;
      end
      run_and_check(kind, via, inject, at, 8'(kind == KIND_UNKNOWN ? 5 + $urandom_range(250) :
                                               $urandom()),
                    $sformatf("random %0d: kind %0d via %0d inject %0d at %0d", iteration, kind,
                              via, inject, at));
    end
  endtask

  // ---- source-register writes racing a request's take clock ---------------------------------
  `include "tb_us_race_cases.svh"

  // ---- one-clock hard resets, in operation and out of the random initial state -------------
  `include "tb_us_reset1_cases.svh"

  // ---- host command gap limit: lower, equal and higher limits while a frame waits ----------
  `include "tb_us_gap_cases.svh"

  // ---- dispatcher: each case in its own process, so that each compiles as its own function
  string case_names[23] = '{"regs", "baud", "line", "rx_errors", "fifo", "flow", "master",
                            "errors", "cmd", "cmd_saturate", "starts", "resets", "throughput",
                            "random", "race_ctrl", "race_host", "race_edge", "race_level",
                            "reset1", "reset1_first", "gap_lower", "gap_random", "gap_held"};
  int    case_req = -1;
  bit    case_done = 1'b0;
  int    random_iterations = 40;

  `define US_CASE_PROCESS(ID, BODY) \
  initial begin \
    wait (case_req == ID); \
    BODY; \
    case_done = 1'b1; \
  end

  `US_CASE_PROCESS(0, case_regs())
  `US_CASE_PROCESS(1, case_baud())
  `US_CASE_PROCESS(2, case_line())
  `US_CASE_PROCESS(3, case_rx_errors())
  `US_CASE_PROCESS(4, case_fifo())
  `US_CASE_PROCESS(5, case_flow())
  `US_CASE_PROCESS(6, case_master())
  `US_CASE_PROCESS(7, case_errors())
  `US_CASE_PROCESS(8, case_cmd())
  `US_CASE_PROCESS(9, case_cmd_saturate())
  `US_CASE_PROCESS(10, case_starts())
  `US_CASE_PROCESS(11, case_resets())
  `US_CASE_PROCESS(12, case_throughput())
  `US_CASE_PROCESS(13, case_random(random_iterations))
  `US_CASE_PROCESS(14, case_race(RACE_CTRL_DUMP, RACE_CTRL_RESULT))
  `US_CASE_PROCESS(15, case_race(RACE_HOST, RACE_HOST))
  `US_CASE_PROCESS(16, case_race(RACE_EDGE, RACE_EDGE))
  `US_CASE_PROCESS(17, case_race(RACE_LEVEL, RACE_LEVEL_IDLE))
  `US_CASE_PROCESS(18, case_reset1())
  `US_CASE_PROCESS(19, case_reset1_first())
  `US_CASE_PROCESS(20, case_gap_lower())
  `US_CASE_PROCESS(21, case_gap_random())
  `US_CASE_PROCESS(22, case_gap_held())

  task automatic run_case(input string name);
    int id;
    id = -1;
    foreach (case_names[i]) if (case_names[i] == name) id = i;
    if (id < 0) begin
      fail($sformatf("unknown case %s", name));
      return;
    end
    if (name == "random") begin
      if (!$value$plusargs("iterations=%d", random_iterations)) random_iterations = 40;
      watchdog_edges = 64'd200_000 * random_iterations + 64'd1_000_000;
    end
    case_req = id;
    wait (case_done == 1'b1);
  endtask
