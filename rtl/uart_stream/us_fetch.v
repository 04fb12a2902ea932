// uart_stream fetch sequencer: reads the four result words, writes the source index to 0 and
// reads the record pairs into the pair FIFO through the APB master, issuing the next
// transfer at each completion while the FIFO has room; stops at the first error or on abort.
// Every transfer of a request uses the source settings copied on the clock it was taken.
`include "uart_stream_defs.vh"

module us_fetch #(
    parameter integer REC_PAIRS  = `US_REC_PAIRS,
    parameter integer PAIR_DEPTH = `US_PAIR_DEPTH
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // soft reset or end of packet: forget the request (an outstanding transfer runs out)
    input  wire                            clear,
    input  wire                            start,
    input  wire                            start_dump,
    input  wire                            stop,
    // source registers, word addresses (their bits 1:0 are 0)
    input  wire [                    31:2] cfg_base,
    input  wire [                    11:2] cfg_off_index,
    input  wire [                    11:2] cfg_off_data,
    input  wire [                    11:2] cfg_off_lag,
    input  wire [                    11:2] cfg_off_peak,
    input  wire [                    11:2] cfg_off_time,
    input  wire [                    11:2] cfg_off_stat,
    input  wire [                    15:0] cfg_timeout,
    input  wire [                     2:0] cfg_pprot,
    // APB master request and completion
    output wire                            req_valid,
    output wire                            req_write,
    output wire [                    31:0] req_addr,
    output wire [                    31:0] req_wdata,
    output wire [                    15:0] req_timeout,
    output wire [                     2:0] req_pprot,
    input  wire                            req_ready,
    input  wire                            done,
    input  wire                            done_error,
    input  wire                            done_timeout,
    input  wire [                    31:0] done_rdata,
    // pair FIFO
    input  wire [$clog2(PAIR_DEPTH+1)-1:0] pair_level,
    output wire                            pair_push,
    output wire [                    15:0] pair_data,
    // results
    output wire [                    31:0] hdr_lag,
    output wire [                    31:0] hdr_peak,
    output wire [                    31:0] hdr_time,
    output wire [                    31:0] hdr_stat,
    output wire                            hdr_ok,
    output wire                            hdr_fail,
    output wire                            fetch_error,
    output wire [                     7:0] fetch_code,
    output wire                            pending
);

  localparam [2:0] OP_LAG = 3'd0;
  localparam [2:0] OP_PEAK = 3'd1;
  localparam [2:0] OP_TIME = 3'd2;
  localparam [2:0] OP_STAT = 3'd3;
  localparam [2:0] OP_INDEX = 3'd4;
  localparam [2:0] OP_DATA = 3'd5;
  localparam integer COUNT_W = $clog2(REC_PAIRS + 1);
  localparam integer LEVEL_W = $clog2(PAIR_DEPTH + 1);
  localparam integer LAST_PAIR_I = REC_PAIRS - 1;
  localparam [COUNT_W-1:0] LAST_PAIR = LAST_PAIR_I[COUNT_W-1:0];
  localparam [LEVEL_W:0] SPACE = PAIR_DEPTH[LEVEL_W:0];
  localparam [31:0] BASE_RESET = `US_SRC_BASE_RESET;
  localparam [31:0] BUF_OFF_RESET = `US_SRC_BUF_OFF_RESET;
  localparam [31:0] RES_OFF0_RESET = `US_SRC_RES_OFF0_RESET;
  localparam [31:0] RES_OFF1_RESET = `US_SRC_RES_OFF1_RESET;
  localparam [31:0] SRC_CFG_RESET = `US_SRC_CFG_RESET;

  reg want_reg;
  reg dump_reg;
  reg [2:0] op_reg;
  reg [COUNT_W-1:0] pairs_reg;
  reg out_reg;
  reg [2:0] out_op_reg;
  reg out_first_reg;
  reg error_reg;
  reg [7:0] code_reg;
  reg hdr_ok_reg;
  reg hdr_fail_reg;
  reg [31:0] lag_reg;
  reg [31:0] peak_reg;
  reg [31:0] time_reg;
  reg [31:0] stat_reg;
  // Request copy of the source registers. The register file refuses their writes only while
  // BUSY reads 1, so a write set up on the clock a request is taken lands one clock after it;
  // the copy keeps that write out of the request.
  reg [29:0] copy_base_reg;
  reg [9:0] copy_off_index_reg;
  reg [9:0] copy_off_data_reg;
  reg [9:0] copy_off_lag_reg;
  reg [9:0] copy_off_peak_reg;
  reg [9:0] copy_off_time_reg;
  reg [9:0] copy_off_stat_reg;
  reg [15:0] copy_timeout_reg;
  reg [2:0] copy_pprot_reg;

  wire ours_done = done & out_reg;
  wire ours_bad = ours_done & (done_error | done_timeout);
  wire ours_good = ours_done & ~done_error & ~done_timeout;
  // Room for the pair in flight and the one requested now.
  wire out_data = out_reg & (out_op_reg == OP_DATA);
  wire [LEVEL_W:0]  committed = {1'b0, pair_level} + {{LEVEL_W{1'b0}}, out_data} +
                                {{LEVEL_W{1'b0}}, 1'b1};
  wire room = (op_reg != OP_DATA) | (committed <= SPACE);
  // An error ends the fetch on its clock: the request queued behind it is not issued.
  wire issue = want_reg & ~stop & ~clear & ~ours_bad & room;
  wire accept = issue & req_ready;
  wire first_pair = (op_reg == OP_DATA) & (pairs_reg == {COUNT_W{1'b0}});
  wire header_op = (out_op_reg != OP_DATA) | out_first_reg;

  reg [9:0] offset;
  always @* begin
    case (op_reg)
      OP_LAG:   offset = copy_off_lag_reg;
      OP_PEAK:  offset = copy_off_peak_reg;
      OP_TIME:  offset = copy_off_time_reg;
      OP_STAT:  offset = copy_off_stat_reg;
      OP_INDEX: offset = copy_off_index_reg;
      default:  offset = copy_off_data_reg;
    endcase
  end
  wire [29:0] word_addr = copy_base_reg + {20'd0, offset};

  // Loaded with the start of every fetching request, before its first transfer is issued.
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_base_reg      <= BASE_RESET[31:2];
      copy_off_index_reg <= BUF_OFF_RESET[11:2];
      copy_off_data_reg  <= BUF_OFF_RESET[27:18];
      copy_off_lag_reg   <= RES_OFF0_RESET[11:2];
      copy_off_peak_reg  <= RES_OFF0_RESET[27:18];
      copy_off_time_reg  <= RES_OFF1_RESET[11:2];
      copy_off_stat_reg  <= RES_OFF1_RESET[27:18];
      copy_timeout_reg   <= SRC_CFG_RESET[15:0];
      copy_pprot_reg     <= SRC_CFG_RESET[18:16];
    end else if (start) begin
      copy_base_reg      <= cfg_base;
      copy_off_index_reg <= cfg_off_index;
      copy_off_data_reg  <= cfg_off_data;
      copy_off_lag_reg   <= cfg_off_lag;
      copy_off_peak_reg  <= cfg_off_peak;
      copy_off_time_reg  <= cfg_off_time;
      copy_off_stat_reg  <= cfg_off_stat;
      copy_timeout_reg   <= cfg_timeout;
      copy_pprot_reg     <= cfg_pprot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      want_reg      <= 1'b0;
      dump_reg      <= 1'b0;
      op_reg        <= OP_LAG;
      pairs_reg     <= {COUNT_W{1'b0}};
      out_reg       <= 1'b0;
      out_op_reg    <= OP_LAG;
      out_first_reg <= 1'b0;
      error_reg     <= 1'b0;
      code_reg      <= `US_CODE_OK;
      hdr_ok_reg    <= 1'b0;
      hdr_fail_reg  <= 1'b0;
    end else begin
      hdr_ok_reg   <= 1'b0;
      hdr_fail_reg <= 1'b0;
      if (start) begin
        want_reg  <= 1'b1;
        dump_reg  <= start_dump;
        op_reg    <= OP_LAG;
        pairs_reg <= {COUNT_W{1'b0}};
        error_reg <= 1'b0;
        code_reg  <= `US_CODE_OK;
      end else begin
        if (accept) begin
          out_op_reg    <= op_reg;
          out_first_reg <= first_pair;
          case (op_reg)
            OP_STAT: begin
              op_reg   <= OP_INDEX;
              want_reg <= dump_reg;
            end
            OP_INDEX: op_reg <= OP_DATA;
            OP_DATA: begin
              pairs_reg <= pairs_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
              if (pairs_reg == LAST_PAIR) begin
                want_reg <= 1'b0;
              end
            end
            default:  op_reg <= op_reg + 3'd1;
          endcase
        end
        if (stop) begin
          want_reg <= 1'b0;
        end
        if (ours_bad) begin
          want_reg     <= 1'b0;
          error_reg    <= 1'b1;
          code_reg     <= done_timeout ? `US_CODE_SRC_TIMEOUT : `US_CODE_SRC_SLVERR;
          hdr_fail_reg <= header_op;
        end
        if (ours_good) begin
          hdr_ok_reg <= (out_op_reg == OP_STAT) ? ~dump_reg : out_first_reg;
        end
      end
      if (accept) begin
        out_reg <= 1'b1;
      end else if (done) begin
        out_reg <= 1'b0;
      end
    end
  end

  // The result words are data: loaded on their read, read by the packer only after hdr_ok.
  always @(posedge clk) begin
    if (ours_good) begin
      case (out_op_reg)
        OP_LAG:  lag_reg <= done_rdata;
        OP_PEAK: peak_reg <= done_rdata;
        OP_TIME: time_reg <= done_rdata;
        OP_STAT: stat_reg <= done_rdata;
        default: ;
      endcase
    end
  end

  assign req_valid   = issue;
  assign req_write   = (op_reg == OP_INDEX);
  assign req_addr    = {word_addr, 2'b00};
  assign req_wdata   = 32'd0;
  assign req_timeout = copy_timeout_reg;
  assign req_pprot   = copy_pprot_reg;
  assign pair_push   = ours_good & (out_op_reg == OP_DATA);
  assign pair_data   = done_rdata[15:0];
  assign hdr_lag     = lag_reg;
  assign hdr_peak    = peak_reg;
  assign hdr_time    = time_reg;
  assign hdr_stat    = stat_reg;
  assign hdr_ok      = hdr_ok_reg;
  assign hdr_fail    = hdr_fail_reg;
  assign fetch_error = error_reg;
  assign fetch_code  = code_reg;
  assign pending     = want_reg | out_reg;

endmodule
