// uart_stream packet sequencer: takes the start requests, orders the packet bytes (sync,
// type, sequence, length, body, CRC), blocks the record pairs with their markers, pads and
// closes a cut dump with its error trailer, and pushes one byte a clock into the TX FIFO.
`include "uart_stream_defs.vh"

module us_pack #(
    parameter integer REC_PAIRS = `US_REC_PAIRS
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    // requests
    input  wire        reg_dump,
    input  wire        reg_result,
    input  wire        reg_abort,
    input  wire        cmd_valid,
    input  wire [ 7:0] cmd_opcode,
    input  wire [ 7:0] cmd_arg,
    input  wire        ev_sync,
    input  wire        cfg_ev_en,
    input  wire        cfg_ev_level,
    // fetch sequencer and master
    input  wire        master_busy,
    output wire        fetch_start,
    output wire        fetch_dump,
    output wire        fetch_stop,
    output wire        fetch_clear,
    input  wire        fetch_pending,
    input  wire        hdr_ok,
    input  wire        hdr_fail,
    input  wire        fetch_error,
    input  wire [ 7:0] fetch_code,
    input  wire [31:0] hdr_lag,
    input  wire [31:0] hdr_peak,
    input  wire [31:0] hdr_time,
    input  wire [31:0] hdr_stat,
    // pair FIFO
    input  wire        pair_empty,
    input  wire [15:0] pair_data,
    output wire        pair_pop,
    // TX FIFO
    input  wire        tx_full,
    output wire        tx_push,
    output wire [ 7:0] tx_data,
    // status
    output wire        busy,
    output wire        start_ignored,
    output wire        pkt_done,
    output wire [ 7:0] next_seq,
    output wire [ 7:0] last_type,
    output wire [ 7:0] last_code
);

  localparam integer NBLOCKS = REC_PAIRS / `US_PAIRS_PER_BLOCK;
  localparam integer BLOCK_W = $clog2(NBLOCKS + 1);
  localparam integer LAST_BLOCK_I = NBLOCKS - 1;
  localparam integer LEN_DUMP_I = `US_HEADER_BYTES + `US_BLOCK_BYTES * NBLOCKS + 2;
  localparam [BLOCK_W-1:0] LAST_BLOCK = LAST_BLOCK_I[BLOCK_W-1:0];
  localparam [15:0] LEN_DUMP = LEN_DUMP_I[15:0];

  // The record length must fill whole blocks and keep LEN within 16 bits.
  generate
    if ((REC_PAIRS < 32) || (REC_PAIRS > 16384) || ((REC_PAIRS % 32) != 0)) begin : g_bad_param
      us_pack_illegal_parameter u_illegal ();
    end
  endgenerate

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FETCH = 3'd1;
  localparam [2:0] ST_PRE = 3'd2;
  localparam [2:0] ST_SEND = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;

  localparam [3:0] F_SYNC0 = 4'd0;
  localparam [3:0] F_SYNC1 = 4'd1;
  localparam [3:0] F_TYPE = 4'd2;
  localparam [3:0] F_SEQ = 4'd3;
  localparam [3:0] F_LEN0 = 4'd4;
  localparam [3:0] F_LEN1 = 4'd5;
  localparam [3:0] F_HDR = 4'd6;
  localparam [3:0] F_TOKEN = 4'd7;
  localparam [3:0] F_ECODE = 4'd8;
  localparam [3:0] F_EOP = 4'd9;
  localparam [3:0] F_MARK = 4'd10;
  localparam [3:0] F_DATA = 4'd11;
  localparam [3:0] F_END = 4'd12;
  localparam [3:0] F_CODE = 4'd13;
  localparam [3:0] F_CRC1 = 4'd14;
  localparam [3:0] F_CRC0 = 4'd15;

  localparam [5:0] HDR_LAST = `US_HEADER_BYTES - 1;
  localparam [5:0] DATA_LAST = 6'd63;

  reg [2:0] state_reg;
  reg [3:0] field_reg;
  reg [5:0] idx_reg;
  reg [BLOCK_W-1:0] block_reg;
  reg pad_reg;
  reg abort_reg;
  reg [7:0] type_reg;
  reg [7:0] code_reg;
  reg [7:0] detail_reg;
  reg dump_req_reg;
  reg [15:0] crc_reg;
  reg [7:0] seq_reg;
  reg [7:0] next_seq_reg;
  reg [7:0] last_type_reg;
  reg [7:0] last_code_reg;
  reg busy_reg;
  reg ev_prev_reg;

  // ---------------------------------------------------------------------------------------
  // Requests: one taken per clock while idle, register before host command before event.
  wire idle = ~busy_reg & ~master_busy;
  wire reg_req = reg_dump | reg_result;
  wire host_abort = cmd_valid & (cmd_opcode == `US_OP_ABORT);
  wire host_req = cmd_valid & ~host_abort;
  wire ev_edge = cfg_ev_en & ~cfg_ev_level & ev_sync & ~ev_prev_reg;
  wire ev_level = cfg_ev_en & cfg_ev_level & ev_sync;
  wire take_reg = idle & ~clear & reg_req;
  wire take_host = idle & ~clear & ~reg_req & host_req;
  wire take_ev = idle & ~clear & ~reg_req & ~host_req & (ev_edge | ev_level);
  wire take = take_reg | take_host | take_ev;
  wire host_dump = (cmd_opcode == `US_OP_DUMP);
  wire host_result = (cmd_opcode == `US_OP_RESULT);
  wire host_ping = (cmd_opcode == `US_OP_PING);
  wire take_fetch = take_reg | take_ev | (take_host & (host_dump | host_result));
  wire take_dump = (take_reg & reg_dump) | take_ev | (take_host & host_dump);
  wire               ignored = (reg_req & ~idle) | (host_req & (~idle | reg_req)) |
                               (ev_edge & (~idle | reg_req | host_req));

  // An abort acts on a request still fetching, on the clock before a first byte, and on a
  // dump being sent; a short packet already started is sent whole.
  wire abort_in = reg_abort | host_abort;
  wire abort_fetch = abort_in & ((state_reg == ST_FETCH) | (state_reg == ST_PRE));
  wire abort_dump = abort_in & (state_reg == ST_SEND) & (type_reg == `US_TYPE_DUMP);

  // ---------------------------------------------------------------------------------------
  // Byte sequencer
  wire sending = (state_reg == ST_SEND);
  wire at_pair = (field_reg == F_DATA) & ~idx_reg[0];
  wire have_pair = ~pair_empty;
  // A cut at a pair boundary: the abort first, then a fetch error once every fetched pair
  // has been sent.
  wire cut_abort = abort_reg;
  wire cut_error = ~abort_reg & pair_empty & fetch_error;
  wire cut = cut_abort | cut_error;
  wire [7:0] cut_code = cut_abort ? `US_CODE_ABORTED : fetch_code;
  wire mark_to_end = sending & (field_reg == F_MARK) & cut;

  reg avail;
  reg [7:0] byte_value;
  reg [31:0] hdr_word;
  reg [15:0] len_value;

  always @* begin
    case (idx_reg[3:2])
      2'd0:    hdr_word = hdr_lag;
      2'd1:    hdr_word = hdr_peak;
      2'd2:    hdr_word = hdr_time;
      default: hdr_word = hdr_stat;
    endcase
    case (type_reg)
      `US_TYPE_DUMP:   len_value = LEN_DUMP;
      `US_TYPE_RESULT: len_value = `US_LEN_RESULT;
      `US_TYPE_PONG:   len_value = `US_LEN_PONG;
      default:         len_value = `US_LEN_ERROR;
    endcase
  end

  always @* begin
    avail = 1'b1;
    case (field_reg)
      F_SYNC0: byte_value = `US_SYNC0;
      F_SYNC1: byte_value = `US_SYNC1;
      F_TYPE:  byte_value = type_reg;
      F_SEQ:   byte_value = seq_reg;
      F_LEN0:  byte_value = len_value[7:0];
      F_LEN1:  byte_value = len_value[15:8];
      F_HDR: begin
        case (idx_reg[1:0])
          2'd0:    byte_value = hdr_word[7:0];
          2'd1:    byte_value = hdr_word[15:8];
          2'd2:    byte_value = hdr_word[23:16];
          default: byte_value = hdr_word[31:24];
        endcase
      end
      F_TOKEN: byte_value = detail_reg;
      F_ECODE: byte_value = code_reg;
      F_EOP:   byte_value = detail_reg;
      F_MARK: begin
        byte_value = `US_MARK_DATA;
        avail      = have_pair & ~cut_abort;
      end
      F_DATA: begin
        if (pad_reg | (at_pair & cut)) begin
          byte_value = 8'd0;
        end else begin
          byte_value = idx_reg[0] ? pair_data[15:8] : pair_data[7:0];
          avail      = have_pair;
        end
      end
      F_END:   byte_value = `US_MARK_END;
      F_CODE:  byte_value = code_reg;
      F_CRC1:  byte_value = crc_reg[15:8];
      default: byte_value = crc_reg[7:0];
    endcase
  end

  wire push = sending & avail & ~tx_full;
  wire        crc_field = (field_reg != F_SYNC0) & (field_reg != F_SYNC1) &
                          (field_reg != F_CRC1) & (field_reg != F_CRC0);
  wire [15:0] crc_next;
  wire last_push = push & (field_reg == F_CRC0);
  wire drained = ~fetch_pending & ~master_busy;
  wire finish_send = (last_push | (state_reg == ST_FINISH)) & drained;
  wire finish_abort = (state_reg == ST_DRAIN) & drained;
  wire finish = ~clear & (finish_send | finish_abort);

  us_crc16 u_crc16 (
      .crc_in (crc_reg),
      .data   (byte_value),
      .crc_out(crc_next)
  );

  // Next field after a push (or after a cut taken at a MARK position without a push).
  reg [3:0] field_after;
  always @* begin
    case (field_reg)
      F_LEN1: begin
        case (type_reg)
          `US_TYPE_PONG:  field_after = F_TOKEN;
          `US_TYPE_ERROR: field_after = F_ECODE;
          default:        field_after = F_HDR;
        endcase
      end
      F_HDR:   field_after = (type_reg == `US_TYPE_DUMP) ? F_MARK : F_CRC1;
      F_TOKEN: field_after = F_CRC1;
      F_EOP:   field_after = F_CRC1;
      F_DATA: begin
        field_after = (pad_reg | (block_reg == LAST_BLOCK)) ? F_END : F_MARK;
      end
      default: field_after = field_reg + 4'd1;
    endcase
  end

  wire field_done = ((field_reg != F_HDR) || (idx_reg == HDR_LAST)) &&
                    ((field_reg != F_DATA) || (idx_reg == DATA_LAST));

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg    <= ST_IDLE;
      field_reg    <= F_SYNC0;
      idx_reg      <= 6'd0;
      block_reg    <= {BLOCK_W{1'b0}};
      pad_reg      <= 1'b0;
      abort_reg    <= 1'b0;
      type_reg     <= `US_TYPE_NONE;
      code_reg     <= `US_CODE_OK;
      detail_reg   <= 8'd0;
      dump_req_reg <= 1'b0;
      crc_reg      <= `US_CRC_INIT;
      seq_reg      <= 8'd0;
      busy_reg     <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (take) begin
            busy_reg     <= 1'b1;
            field_reg    <= F_SYNC0;
            idx_reg      <= 6'd0;
            block_reg    <= {BLOCK_W{1'b0}};
            pad_reg      <= 1'b0;
            abort_reg    <= 1'b0;
            crc_reg      <= `US_CRC_INIT;
            dump_req_reg <= take_dump;
            code_reg     <= `US_CODE_OK;
            if (take_fetch) begin
              state_reg <= ST_FETCH;
              type_reg  <= take_dump ? `US_TYPE_DUMP : `US_TYPE_RESULT;
            end else begin
              state_reg  <= ST_PRE;
              type_reg   <= host_ping ? `US_TYPE_PONG : `US_TYPE_ERROR;
              code_reg   <= host_ping ? `US_CODE_OK : `US_CODE_BAD_OPCODE;
              detail_reg <= host_ping ? cmd_arg : cmd_opcode;
            end
          end
        end
        ST_FETCH: begin
          if (abort_fetch) begin
            state_reg <= ST_DRAIN;
          end else if (hdr_fail) begin
            state_reg  <= ST_SEND;
            type_reg   <= `US_TYPE_ERROR;
            code_reg   <= fetch_code;
            detail_reg <= dump_req_reg ? `US_OP_DUMP : `US_OP_RESULT;
          end else if (hdr_ok) begin
            state_reg <= ST_SEND;
          end
        end
        ST_PRE: begin
          state_reg <= abort_fetch ? ST_DRAIN : ST_SEND;
        end
        ST_SEND: begin
          if (abort_dump) begin
            abort_reg <= 1'b1;
          end
          if (mark_to_end) begin
            field_reg <= F_END;
            code_reg  <= cut_code;
          end else if (push) begin
            if (crc_field) begin
              crc_reg <= crc_next;
            end
            if (field_reg == F_SYNC0) begin
              seq_reg <= next_seq_reg;
            end
            if (at_pair & cut & ~pad_reg) begin
              pad_reg  <= 1'b1;
              code_reg <= cut_code;
            end
            if (field_done) begin
              field_reg <= field_after;
              idx_reg   <= 6'd0;
              if (field_reg == F_DATA) begin
                block_reg <= block_reg + {{(BLOCK_W - 1) {1'b0}}, 1'b1};
              end
            end else begin
              idx_reg <= idx_reg + 6'd1;
            end
            if (last_push) begin
              state_reg <= ST_FINISH;
            end
          end
        end
        default: ;
      endcase
      if (finish) begin
        state_reg <= ST_IDLE;
        busy_reg  <= 1'b0;
      end
    end
  end

  // Sequence number, last packet and event history survive soft reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      next_seq_reg  <= 8'd0;
      last_type_reg <= `US_TYPE_NONE;
      last_code_reg <= `US_CODE_OK;
      ev_prev_reg   <= 1'b0;
    end else begin
      ev_prev_reg <= ev_sync;
      if (push & (field_reg == F_SYNC0) & ~clear) begin
        next_seq_reg <= next_seq_reg + 8'd1;
      end
      if (finish) begin
        last_type_reg <= finish_abort ? `US_TYPE_NONE : type_reg;
        last_code_reg <= finish_abort ? `US_CODE_ABORTED : code_reg;
      end
    end
  end

  // The pair is popped with its x1 byte; padding pops nothing.
  assign pair_pop      = push & (field_reg == F_DATA) & idx_reg[0] & ~pad_reg;
  assign tx_push       = push;
  assign tx_data       = byte_value;
  assign fetch_start   = take_fetch;
  assign fetch_dump    = take_dump;
  assign fetch_stop    = abort_fetch | abort_dump | abort_reg | (state_reg == ST_DRAIN);
  assign fetch_clear   = clear | finish;
  assign busy          = busy_reg | master_busy;
  assign start_ignored = ignored;
  assign pkt_done      = finish;
  assign next_seq      = next_seq_reg;
  assign last_type     = last_type_reg;
  assign last_code     = last_code_reg;

endmodule
