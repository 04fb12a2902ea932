// uart_stream: UART streamer of the capture record and result. An APB4 master fetches the
// result words and the record from the source; the packer frames them with sync, type,
// sequence, length and CRC-16 into the TX FIFO; host commands on RX start or abort packets.
`include "uart_stream_defs.vh"

module uart_stream #(
    parameter integer TX_DEPTH  = `US_TX_DEPTH,
    parameter integer RX_DEPTH  = `US_RX_DEPTH,
    parameter integer REC_PAIRS = `US_REC_PAIRS
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave: the block's registers
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    // APB4 master: the source of the record and result
    output wire        m_apb_psel,
    output wire        m_apb_penable,
    output wire        m_apb_pwrite,
    output wire [31:0] m_apb_paddr,
    output wire [31:0] m_apb_pwdata,
    output wire [ 3:0] m_apb_pstrb,
    output wire [ 2:0] m_apb_pprot,
    input  wire [31:0] m_apb_prdata,
    input  wire        m_apb_pready,
    input  wire        m_apb_pslverr,
    // UART
    output wire        m_uart_txd,
    input  wire        s_uart_rxd,
    input  wire        s_uart_cts_n,
    output wire        m_uart_rts_n,
    // dump request and interrupt
    input  wire        ev_record,
    output wire        irq
);

  localparam integer TX_LEVEL_W = $clog2(TX_DEPTH + 1);
  localparam integer RX_LEVEL_W = $clog2(RX_DEPTH + 1);
  localparam integer PAIR_DEPTH = `US_PAIR_DEPTH;
  localparam integer PAIR_LEVEL_W = $clog2(PAIR_DEPTH + 1);
  localparam integer RX_ENTRY_W = 11;

  // ---------------------------------------------------------------------------------------
  // Synchronizers. The RX line idles high, so it is inverted around the synchronizer (whose
  // flops reset to 0) and reads idle from reset on.
  wire rxd_sync_n;
  wire cts_n_sync;
  wire ev_sync;

  sync_2ff u_sync_rxd (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(~s_uart_rxd),
      .sync_out(rxd_sync_n)
  );

  sync_2ff u_sync_cts (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(s_uart_cts_n),
      .sync_out(cts_n_sync)
  );

  sync_2ff u_sync_ev (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(ev_record),
      .sync_out(ev_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Register file
  wire                         busy;
  wire                         tx_active;
  wire                         tx_empty;
  wire                         tx_full;
  wire [       TX_LEVEL_W-1:0] tx_level;
  wire                         rx_empty;
  wire                         rx_full;
  wire [       RX_LEVEL_W-1:0] rx_level;
  wire [       RX_ENTRY_W-1:0] rx_head;
  wire                         rx_idle;
  wire                         cts_asserted;
  wire [                 15:0] count_good;
  wire [                 15:0] count_bad;
  wire [                  7:0] next_seq;
  wire [                  7:0] last_type;
  wire [                  7:0] last_code;
  wire                         rx_valid;
  wire [                  7:0] rx_data;
  wire                         rx_fe;
  wire                         rx_pe;
  wire                         rx_be;
  wire                         rx_overrun;
  wire                         src_error;
  wire                         src_timeout;
  wire                         start_ignored;
  wire                         pkt_done;
  wire                         cmd_bad;
  wire                         cmd_good;
  wire                         cmd_dump;
  wire                         cmd_result;
  wire                         cmd_abort;
  wire                         soft_reset;
  wire                         rx_flush;
  wire                         count_clear;
  wire                         apb_tx_push;
  wire [                  7:0] apb_tx_data;
  wire                         rx_pop;
  wire                         baud_write;
  wire                         line_write;
  wire                         cfg_cmd_en;
  wire                         cfg_ev_en;
  wire                         cfg_ev_level;
  wire                         cfg_cts_en;
  wire                         cfg_rts_en;
  wire                         cfg_loopback;
  wire [                  1:0] cfg_parity;
  wire                         cfg_stop2;
  wire [`US_BAUD_DIV_BITS-1:0] cfg_div;
  wire [                  7:0] cfg_rts_thr;
  wire [                 31:2] cfg_src_base;
  wire [                 11:2] cfg_off_index;
  wire [                 11:2] cfg_off_data;
  wire [                 11:2] cfg_off_lag;
  wire [                 11:2] cfg_off_peak;
  wire [                 11:2] cfg_off_time;
  wire [                 11:2] cfg_off_stat;
  wire [                 15:0] cfg_timeout;
  wire [                  2:0] cfg_pprot;
  wire [                 15:0] cfg_gap;
  reg                          rts_int_n_reg;
  reg                          rts_pin_reg;

  us_regs #(
      .TX_DEPTH(TX_DEPTH),
      .RX_DEPTH(RX_DEPTH)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .busy            (busy),
      .tx_idle         (tx_empty & ~tx_active),
      .rx_idle         (rx_idle),
      .cts_asserted    (cts_asserted),
      .rts_n           (rts_pin_reg),
      .ev_sync         (ev_sync),
      .tx_level        (tx_level),
      .rx_level        (rx_level),
      .tx_full         (tx_full),
      .rx_empty        (rx_empty),
      .rx_head         (rx_head),
      .count_good      (count_good),
      .count_bad       (count_bad),
      .next_seq        (next_seq),
      .last_type       (last_type),
      .last_code       (last_code),
      .ev_rx_valid     (rx_valid),
      .ev_rx_fe        (rx_fe),
      .ev_rx_pe        (rx_pe),
      .ev_rx_be        (rx_be),
      .ev_overrun      (rx_overrun),
      .ev_src_error    (src_error),
      .ev_src_timeout  (src_timeout),
      .ev_start_ignored(start_ignored),
      .ev_pkt_done     (pkt_done),
      .ev_cmd_bad      (cmd_bad),
      .ev_cmd_good     (cmd_good),
      .cmd_dump        (cmd_dump),
      .cmd_result      (cmd_result),
      .cmd_abort       (cmd_abort),
      .cmd_soft_reset  (soft_reset),
      .cmd_rx_flush    (rx_flush),
      .cmd_count_clear (count_clear),
      .tx_push         (apb_tx_push),
      .tx_push_data    (apb_tx_data),
      .rx_pop          (rx_pop),
      .baud_write      (baud_write),
      .line_write      (line_write),
      .cfg_cmd_en      (cfg_cmd_en),
      .cfg_ev_en       (cfg_ev_en),
      .cfg_ev_level    (cfg_ev_level),
      .cfg_cts_en      (cfg_cts_en),
      .cfg_rts_en      (cfg_rts_en),
      .cfg_loopback    (cfg_loopback),
      .cfg_parity      (cfg_parity),
      .cfg_stop2       (cfg_stop2),
      .cfg_div         (cfg_div),
      .cfg_rts_thr     (cfg_rts_thr),
      .cfg_src_base    (cfg_src_base),
      .cfg_off_index   (cfg_off_index),
      .cfg_off_data    (cfg_off_data),
      .cfg_off_lag     (cfg_off_lag),
      .cfg_off_peak    (cfg_off_peak),
      .cfg_off_time    (cfg_off_time),
      .cfg_off_stat    (cfg_off_stat),
      .cfg_timeout     (cfg_timeout),
      .cfg_pprot       (cfg_pprot),
      .cfg_gap         (cfg_gap),
      .irq             (irq)
  );

  // ---------------------------------------------------------------------------------------
  // Line: baud ticks, transmitter, receiver, flow control, loopback
  wire       tick;
  wire       tx_line;
  wire       tx_pop;
  wire [7:0] tx_head;

  us_baud u_baud (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(soft_reset | baud_write),
      .cfg_div(cfg_div),
      .tick   (tick)
  );

  us_tx u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (soft_reset),
      .tick        (tick),
      .cfg_parity  (cfg_parity),
      .cfg_stop2   (cfg_stop2),
      .cfg_cts_en  (cfg_cts_en),
      .cfg_loopback(cfg_loopback),
      .cts_asserted(cts_asserted),
      .fifo_empty  (tx_empty),
      .fifo_data   (tx_head),
      .fifo_pop    (tx_pop),
      .active      (tx_active),
      .line        (tx_line),
      .m_uart_txd  (m_uart_txd)
  );

  us_rx u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (soft_reset | baud_write | line_write),
      .tick      (tick),
      .line      (cfg_loopback ? tx_line : ~rxd_sync_n),
      .cfg_parity(cfg_parity),
      .rx_valid  (rx_valid),
      .rx_data   (rx_data),
      .rx_fe     (rx_fe),
      .rx_pe     (rx_pe),
      .rx_be     (rx_be),
      .rx_idle   (rx_idle)
  );

  // RTS is deasserted (1) at or above the programmed RX level; the pin idles deasserted in
  // loopback, where the internal RTS drives CTS instead.
  wire rts_next_n = cfg_rts_en & ({{(8 - RX_LEVEL_W) {1'b0}}, rx_level} >= cfg_rts_thr);

  always @(posedge clk) begin
    if (!rst_n) begin
      rts_int_n_reg <= 1'b1;
      rts_pin_reg   <= 1'b1;
    end else begin
      rts_int_n_reg <= rts_next_n;
      rts_pin_reg   <= rts_next_n | cfg_loopback;
    end
  end

  assign cts_asserted = cfg_loopback ? ~rts_int_n_reg : ~cts_n_sync;
  assign m_uart_rts_n = rts_pin_reg;

  // ---------------------------------------------------------------------------------------
  // FIFOs
  wire       pack_push;
  wire [7:0] pack_data;
  wire       rx_push = rx_valid & ~cfg_cmd_en;
  wire       rx_clear = soft_reset | rx_flush;

  assign rx_overrun = rx_push & rx_full & ~rx_pop & ~rx_clear;

  sync_fifo #(
      .WIDTH(8),
      .DEPTH(TX_DEPTH)
  ) u_tx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (soft_reset),
      .push     (pack_push | apb_tx_push),
      .push_data(pack_push ? pack_data : apb_tx_data),
      .pop      (tx_pop),
      .pop_data (tx_head),
      .empty    (tx_empty),
      .full     (tx_full),
      .level    (tx_level)
  );

  sync_fifo #(
      .WIDTH(RX_ENTRY_W),
      .DEPTH(RX_DEPTH)
  ) u_rx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (rx_clear),
      .push     (rx_push),
      .push_data({rx_be, rx_pe, rx_fe, rx_data}),
      .pop      (rx_pop),
      .pop_data (rx_head),
      .empty    (rx_empty),
      .full     (rx_full),
      .level    (rx_level)
  );

  // ---------------------------------------------------------------------------------------
  // Host commands
  wire       cmd_valid;
  wire [7:0] cmd_opcode;
  wire [7:0] cmd_arg;

  us_cmd u_cmd (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (soft_reset),
      .count_clear(count_clear),
      .cfg_cmd_en (cfg_cmd_en),
      .cfg_gap    (cfg_gap),
      .tick       (tick),
      .rx_idle    (rx_idle),
      .rx_valid   (rx_valid),
      .rx_data    (rx_data),
      .rx_error   (rx_fe | rx_pe | rx_be),
      .cmd_valid  (cmd_valid),
      .cmd_opcode (cmd_opcode),
      .cmd_arg    (cmd_arg),
      .cmd_good   (cmd_good),
      .cmd_bad    (cmd_bad),
      .count_good (count_good),
      .count_bad  (count_bad)
  );

  // ---------------------------------------------------------------------------------------
  // Packet engine: packer, fetch sequencer, pair FIFO, APB master
  wire                    master_busy;
  wire                    fetch_start;
  wire                    fetch_dump;
  wire                    fetch_stop;
  wire                    fetch_clear;
  wire                    fetch_pending;
  wire                    hdr_ok;
  wire                    hdr_fail;
  wire                    fetch_error;
  wire [             7:0] fetch_code;
  wire [            31:0] hdr_lag;
  wire [            31:0] hdr_peak;
  wire [            31:0] hdr_time;
  wire [            31:0] hdr_stat;
  wire                    pair_empty;
  // The fetch sequencer reserves room from the level, so the full flag is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    pair_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAIR_LEVEL_W-1:0] pair_level;
  wire [            15:0] pair_head;
  wire                    pair_pop;
  wire                    pair_push;
  wire [            15:0] pair_data;
  wire                    req_valid;
  wire                    req_write;
  wire [            31:0] req_addr;
  wire [            31:0] req_wdata;
  wire [            15:0] req_timeout;
  wire [             2:0] req_pprot;
  wire                    req_ready;
  wire                    done;
  wire [            31:0] done_rdata;

  us_pack #(
      .REC_PAIRS(REC_PAIRS)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (soft_reset),
      .reg_dump     (cmd_dump),
      .reg_result   (cmd_result),
      .reg_abort    (cmd_abort),
      .cmd_valid    (cmd_valid),
      .cmd_opcode   (cmd_opcode),
      .cmd_arg      (cmd_arg),
      .ev_sync      (ev_sync),
      .cfg_ev_en    (cfg_ev_en),
      .cfg_ev_level (cfg_ev_level),
      .master_busy  (master_busy),
      .fetch_start  (fetch_start),
      .fetch_dump   (fetch_dump),
      .fetch_stop   (fetch_stop),
      .fetch_clear  (fetch_clear),
      .fetch_pending(fetch_pending),
      .hdr_ok       (hdr_ok),
      .hdr_fail     (hdr_fail),
      .fetch_error  (fetch_error),
      .fetch_code   (fetch_code),
      .hdr_lag      (hdr_lag),
      .hdr_peak     (hdr_peak),
      .hdr_time     (hdr_time),
      .hdr_stat     (hdr_stat),
      .pair_empty   (pair_empty),
      .pair_data    (pair_head),
      .pair_pop     (pair_pop),
      .tx_full      (tx_full),
      .tx_push      (pack_push),
      .tx_data      (pack_data),
      .busy         (busy),
      .start_ignored(start_ignored),
      .pkt_done     (pkt_done),
      .next_seq     (next_seq),
      .last_type    (last_type),
      .last_code    (last_code)
  );

  us_fetch #(
      .REC_PAIRS (REC_PAIRS),
      .PAIR_DEPTH(PAIR_DEPTH)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (fetch_clear),
      .start        (fetch_start),
      .start_dump   (fetch_dump),
      .stop         (fetch_stop),
      .cfg_base     (cfg_src_base),
      .cfg_off_index(cfg_off_index),
      .cfg_off_data (cfg_off_data),
      .cfg_off_lag  (cfg_off_lag),
      .cfg_off_peak (cfg_off_peak),
      .cfg_off_time (cfg_off_time),
      .cfg_off_stat (cfg_off_stat),
      .cfg_timeout  (cfg_timeout),
      .cfg_pprot    (cfg_pprot),
      .req_valid    (req_valid),
      .req_write    (req_write),
      .req_addr     (req_addr),
      .req_wdata    (req_wdata),
      .req_timeout  (req_timeout),
      .req_pprot    (req_pprot),
      .req_ready    (req_ready),
      .done         (done),
      .done_error   (src_error),
      .done_timeout (src_timeout),
      .done_rdata   (done_rdata),
      .pair_level   (pair_level),
      .pair_push    (pair_push),
      .pair_data    (pair_data),
      .hdr_lag      (hdr_lag),
      .hdr_peak     (hdr_peak),
      .hdr_time     (hdr_time),
      .hdr_stat     (hdr_stat),
      .hdr_ok       (hdr_ok),
      .hdr_fail     (hdr_fail),
      .fetch_error  (fetch_error),
      .fetch_code   (fetch_code),
      .pending      (fetch_pending)
  );

  sync_fifo #(
      .WIDTH(16),
      .DEPTH(PAIR_DEPTH)
  ) u_pair_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (fetch_clear),
      .push     (pair_push),
      .push_data(pair_data),
      .pop      (pair_pop),
      .pop_data (pair_head),
      .empty    (pair_empty),
      .full     (pair_full),
      .level    (pair_level)
  );

  // The master latches the request's copy of SRC_CFG at each transfer's accept.
  us_apb_master u_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_timeout  (req_timeout),
      .cfg_pprot    (req_pprot),
      .req_valid    (req_valid),
      .req_write    (req_write),
      .req_addr     (req_addr),
      .req_wdata    (req_wdata),
      .req_ready    (req_ready),
      .done         (done),
      .done_error   (src_error),
      .done_timeout (src_timeout),
      .done_rdata   (done_rdata),
      .busy         (master_busy),
      .m_apb_psel   (m_apb_psel),
      .m_apb_penable(m_apb_penable),
      .m_apb_pwrite (m_apb_pwrite),
      .m_apb_paddr  (m_apb_paddr),
      .m_apb_pwdata (m_apb_pwdata),
      .m_apb_pstrb  (m_apb_pstrb),
      .m_apb_pprot  (m_apb_pprot),
      .m_apb_prdata (m_apb_prdata),
      .m_apb_pready (m_apb_pready),
      .m_apb_pslverr(m_apb_pslverr)
  );

endmodule
