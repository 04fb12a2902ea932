// APB4 source model for the uart_stream master port, written from the specification: an
// index register, an auto-incrementing data register and four result registers at a
// configurable base and offsets, optionally a second such source at another map, random or
// fixed wait states, PSLVERR and no-answer injection on a chosen transfer, a log of every
// transfer and its own protocol checks.
module us_src_model #(
    parameter int RECORD_MAX = 16384
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr
);

  typedef struct {
    logic [31:0] addr;
    bit          write;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [2:0]  prot;
    int          map;         // source that decodes the address: 0, 1 (alt), -1 none
    int          waits;       // access clocks with PREADY low
    bit          error;       // completed with PSLVERR
    bit          dropped;     // PSEL fell without PREADY (master timeout)
    longint      setup_edge;
  } xfer_t;

  // Address map (bytes, full 32-bit addresses)
  logic [31:0] base = 32'h0;
  logic [11:0] off_index = 12'h040;
  logic [11:0] off_data = 12'h044;
  logic [11:0] off_lag = 12'h024;
  logic [11:0] off_peak = 12'h028;
  logic [11:0] off_time = 12'h034;
  logic [11:0] off_stat = 12'h008;

  logic [31:0] result_words[4];  // LAG, PEAK, TIME, STAT
  logic [31:0] record_words[RECORD_MAX];
  int record_length = 2048;
  int index_reg = 0;

  // The second source (alt_on): its own map, words, record and index register. An address
  // both maps decode belongs to the first.
  bit alt_on = 1'b0;
  logic [31:0] alt_base = 32'h0;
  logic [11:0] alt_off_index = 12'h040;
  logic [11:0] alt_off_data = 12'h044;
  logic [11:0] alt_off_lag = 12'h024;
  logic [11:0] alt_off_peak = 12'h028;
  logic [11:0] alt_off_time = 12'h034;
  logic [11:0] alt_off_stat = 12'h008;
  logic [31:0] alt_result_words[4];
  logic [31:0] alt_record_words[RECORD_MAX];
  int alt_index_reg = 0;

  // Wait states: each transfer draws from wait_min..wait_max; a transfer numbered
  // error_at answers PSLVERR, one numbered hang_at never answers; the override list gives
  // fixed waits per transfer number.
  int wait_min = 0;
  int wait_max = 0;
  int error_at = -1;
  int hang_at = -1;
  int fixed_waits[int];

  xfer_t log_q[$];
  int xfer_count = 0;
  int protocol_errors = 0;
  longint edge_count = 0;
  int outstanding = 0;  // 1 from setup to completion or drop

  // in-flight transfer
  bit in_access = 1'b0;
  xfer_t current;
  int wait_target = 0;
  bit current_hang = 1'b0;
  bit current_error = 1'b0;

  function automatic void protocol_error(input string message);
    protocol_errors++;
    $display("FAIL source model: %s (edge %0d)", message, edge_count);
  endfunction

  function automatic void reset_map();
    base = 32'h0;
    off_index = 12'h040;
    off_data = 12'h044;
    off_lag = 12'h024;
    off_peak = 12'h028;
    off_time = 12'h034;
    off_stat = 12'h008;
  endfunction

  function automatic void clear_log();
    log_q.delete();
    xfer_count = 0;
    fixed_waits.delete();
    error_at = -1;
    hang_at  = -1;
  endfunction

  // The two sources trade places: the first's map, words, record and index become the
  // second's and the other way round.
  function automatic void swap_sources();
    logic [31:0] word;
    logic [11:0] offset;
    int number;
    word = base;
    base = alt_base;
    alt_base = word;
    offset = off_index;
    off_index = alt_off_index;
    alt_off_index = offset;
    offset = off_data;
    off_data = alt_off_data;
    alt_off_data = offset;
    offset = off_lag;
    off_lag = alt_off_lag;
    alt_off_lag = offset;
    offset = off_peak;
    off_peak = alt_off_peak;
    alt_off_peak = offset;
    offset = off_time;
    off_time = alt_off_time;
    alt_off_time = offset;
    offset = off_stat;
    off_stat = alt_off_stat;
    alt_off_stat = offset;
    for (int i = 0; i < 4; i++) begin
      word = result_words[i];
      result_words[i] = alt_result_words[i];
      alt_result_words[i] = word;
    end
    for (int i = 0; i < RECORD_MAX; i++) begin
      word = record_words[i];
      record_words[i] = alt_record_words[i];
      alt_record_words[i] = word;
    end
    number = index_reg;
    index_reg = alt_index_reg;
    alt_index_reg = number;
  endfunction

  // Source that decodes an address of the given direction: 0, 1 (the second), -1 none.
  function automatic int map_of(input logic [31:0] addr, input bit write);
    if (write) begin
      if (addr == base + 32'(off_index)) return 0;
      if (alt_on && addr == alt_base + 32'(alt_off_index)) return 1;
    end else begin
      if (addr == base + 32'(off_lag) || addr == base + 32'(off_peak) ||
          addr == base + 32'(off_time) || addr == base + 32'(off_stat) ||
          addr == base + 32'(off_data))
        return 0;
      if (alt_on && (addr == alt_base + 32'(alt_off_lag) || addr == alt_base + 32'(alt_off_peak) ||
                     addr == alt_base + 32'(alt_off_time) || addr == alt_base + 32'(alt_off_stat) ||
                     addr == alt_base + 32'(alt_off_data)))
        return 1;
    end
    return -1;
  endfunction

  // Read value of an address; unknown addresses answer PSLVERR and count as a protocol error.
  function automatic bit read_value(input logic [31:0] addr, output logic [31:0] value);
    value = 32'h0;
    if (addr == base + 32'(off_lag)) value = result_words[0];
    else if (addr == base + 32'(off_peak)) value = result_words[1];
    else if (addr == base + 32'(off_time)) value = result_words[2];
    else if (addr == base + 32'(off_stat)) value = result_words[3];
    else if (addr == base + 32'(off_data)) value = record_words[index_reg%record_length];
    else if (!alt_on) return 1'b0;
    else if (addr == alt_base + 32'(alt_off_lag)) value = alt_result_words[0];
    else if (addr == alt_base + 32'(alt_off_peak)) value = alt_result_words[1];
    else if (addr == alt_base + 32'(alt_off_time)) value = alt_result_words[2];
    else if (addr == alt_base + 32'(alt_off_stat)) value = alt_result_words[3];
    else if (addr == alt_base + 32'(alt_off_data))
      value = alt_record_words[alt_index_reg%record_length];
    else return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    prdata  = 32'h0;
    pready  = 1'b0;
    pslverr = 1'b0;
  end

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (!rst_n) begin
      in_access <= 1'b0;
      pready <= 1'b0;
      pslverr <= 1'b0;
      prdata <= 32'h0;
      outstanding <= 0;
    end else if (!in_access) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= 32'h0;
      if (penable) protocol_error("PENABLE without a setup phase");
      if (psel) begin
        xfer_t transfer;
        int number;
        number = xfer_count;
        transfer.addr = paddr;
        transfer.write = pwrite;
        transfer.wdata = pwdata;
        transfer.strb = pstrb;
        transfer.prot = pprot;
        transfer.map = map_of(paddr, pwrite);
        transfer.waits = 0;
        transfer.error = 1'b0;
        transfer.dropped = 1'b0;
        transfer.setup_edge = edge_count;
        current <= transfer;
        xfer_count <= xfer_count + 1;
        in_access <= 1'b1;
        outstanding <= 1;
        wait_target = fixed_waits.exists(number) ? fixed_waits[number] :
            (wait_max > wait_min ? wait_min + int'($urandom_range(wait_max - wait_min)) : wait_min);
        current_hang  <= (number == hang_at);
        current_error <= (number == error_at);
        if (wait_target == 0 && number != hang_at) begin
          logic [31:0] value;
          pready  <= 1'b1;
          pslverr <= (number == error_at);
          if (!pwrite && !read_value(paddr, value) && number != error_at)
            protocol_error($sformatf("read of unmapped source address %08h", paddr));
          prdata <= pwrite ? 32'h0 : value;
        end
      end
    end else begin
      // access phase of the current transfer
      if (!psel) begin
        // PSEL fell without a completion: the master's timeout
        xfer_t transfer;
        transfer = current;
        transfer.dropped = 1'b1;
        log_q.push_back(transfer);
        in_access <= 1'b0;
        outstanding <= 0;
        pready <= 1'b0;
        pslverr <= 1'b0;
        prdata <= 32'h0;
        if (penable) protocol_error("PENABLE without PSEL");
      end else begin
        if (!penable) protocol_error("no access phase after the setup phase");
        if (paddr !== current.addr || pwrite !== current.write || pwdata !== current.wdata ||
            pstrb !== current.strb || pprot !== current.prot)
          protocol_error("transfer controls changed before completion");
        if (pready) begin
          // completion on this clock
          xfer_t transfer;
          transfer = current;
          transfer.error = pslverr;
          log_q.push_back(transfer);
          in_access <= 1'b0;
          outstanding <= 0;
          pready <= 1'b0;
          pslverr <= 1'b0;
          prdata <= 32'h0;
          if (!transfer.error) begin
            if (transfer.write && transfer.addr == base + 32'(off_index))
              index_reg = int'(transfer.wdata);
            else if (!transfer.write && transfer.addr == base + 32'(off_data)) index_reg++;
            else if (alt_on && transfer.write && transfer.addr == alt_base + 32'(alt_off_index))
              alt_index_reg = int'(transfer.wdata);
            else if (alt_on && !transfer.write && transfer.addr == alt_base + 32'(alt_off_data))
              alt_index_reg++;
          end
        end else begin
          current.waits <= current.waits + 1;
          if (!current_hang && current.waits + 1 >= wait_target) begin
            logic [31:0] value;
            pready  <= 1'b1;
            pslverr <= current_error;
            if (!current.write && !read_value(current.addr, value) && !current_error)
              protocol_error($sformatf("read of unmapped source address %08h", current.addr));
            prdata <= current.write ? 32'h0 : value;
          end
        end
      end
    end
  end

endmodule
