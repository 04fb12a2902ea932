// Shared APB4 slave front end of the companion blocks: the transfer is decoded by the block's
// register file in the setup phase; PRDATA, PREADY and PSLVERR are flop outputs; a read may
// fetch its word later, with wait states. Conventions of doc/common.rst, section 2.
module apb_reg_if (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    // PPROT is accepted and ignored: every register is open to every access
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    // register file side: the transfer, valid from its setup phase to its completion
    output wire        reg_setup,
    output wire [11:0] reg_addr,
    output wire        reg_write,
    output wire [31:0] reg_wdata,
    output wire [31:0] reg_wmask,
    // the register file's answer, combinational in the setup phase
    input  wire [31:0] reg_rdata,
    input  wire        reg_refuse,
    input  wire        reg_fetch,
    // a fetched read word, one clock pulse, any number of clocks after the setup phase
    input  wire        reg_fetch_valid,
    input  wire [31:0] reg_fetch_data,
    // completion of an accepted transfer: writes and read side effects act on this clock
    output wire        reg_wr_en,
    output wire        reg_rd_en
);

  reg         write_reg;
  reg         accept_reg;
  reg  [31:0] prdata_reg;
  reg         pready_reg;
  reg         pslverr_reg;

  wire        setup_phase = s_apb_psel & ~s_apb_penable;
  wire        setup_read_ok = setup_phase & ~s_apb_pwrite & ~reg_refuse;
  wire        fetch_start = setup_read_ok & reg_fetch;
  // PREADY is low only while a fetch is outstanding, so a low PREADY marks the wait.
  wire        fetch_done = ~pready_reg & reg_fetch_valid;
  wire        access_done = s_apb_psel & s_apb_penable & pready_reg;

  wire        write_next = setup_phase ? s_apb_pwrite : write_reg;
  wire        accept_next = setup_phase ? ~reg_refuse : accept_reg;
  wire        pready_next = fetch_start ? 1'b0 : fetch_done ? 1'b1 : pready_reg;
  wire        pslverr_next = setup_phase & reg_refuse;
  reg  [31:0] prdata_next;

  // PRDATA carries a word only in the access phase of an accepted read; 0 otherwise.
  always @* begin
    if (setup_read_ok & ~reg_fetch) begin
      prdata_next = reg_rdata;
    end else if (fetch_done) begin
      prdata_next = reg_fetch_data;
    end else begin
      prdata_next = 32'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg   <= 1'b0;
      accept_reg  <= 1'b0;
      prdata_reg  <= 32'd0;
      pready_reg  <= 1'b1;
      pslverr_reg <= 1'b0;
    end else begin
      write_reg   <= write_next;
      accept_reg  <= accept_next;
      prdata_reg  <= prdata_next;
      pready_reg  <= pready_next;
      pslverr_reg <= pslverr_next;
    end
  end

  // PADDR, PWRITE, PWDATA and PSTRB hold from the setup phase to completion, so the register
  // file decodes the same transfer at both ends.
  assign reg_setup = setup_phase;
  assign reg_addr = s_apb_paddr;
  assign reg_write = s_apb_pwrite;
  assign reg_wdata = s_apb_pwdata;
  assign reg_wmask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign reg_wr_en = access_done & write_reg & accept_reg;
  assign reg_rd_en = access_done & ~write_reg & accept_reg;

  assign s_apb_prdata = prdata_reg;
  assign s_apb_pready = pready_reg;
  assign s_apb_pslverr = pslverr_reg;

endmodule
