// APB4 master rules of the uart_stream source port: setup then access, controls held until
// completion, PSEL dropped without PREADY only after exactly TIMEOUT + 1 waiting access
// clocks, strobes by direction, aligned addresses, one completion per request.
module us_apb_master_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic        pslverr,
    input logic [15:0] timeout,
    input logic        req_valid,
    input logic        req_ready,
    input logic        busy,
    input logic        done,
    input logic        done_error,
    input logic        done_timeout
);

  wire         setup_phase = psel && !penable;
  wire         access_phase = psel && penable;
  wire         access_wait = access_phase && !pready;

  // Waiting access clocks of the current transfer, counted here independently.
  logic [16:0] waits_reg;
  logic        outstanding_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waits_reg       <= '0;
      outstanding_reg <= 1'b0;
    end else begin
      waits_reg <= access_wait ? waits_reg + 17'd1 : '0;
      if (req_valid && req_ready) outstanding_reg <= 1'b1;
      else if (done) outstanding_reg <= 1'b0;
    end
  end

  wire expiring = access_wait && (waits_reg == {1'b0, timeout});

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> access_phase)
  else $error("APB master: setup phase not followed by an access phase");

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("APB master: PENABLE without PSEL");

  a_hold_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (access_wait && !expiring) |=>
      (access_phase && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  )))
  else $error("APB master: transfer changed or dropped while waiting");

  a_end_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) (access_phase && pready) |=> !penable)
  else $error("APB master: PENABLE held after a completion");

  a_timeout_exact :
  assert property (@(posedge clk) disable iff (!rst_n) expiring |=> !penable)
  else $error("APB master: no timeout after %0d waiting clocks", timeout + 1);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase |-> (waits_reg <= {1'b0, timeout}))
  else $error("APB master: more than TIMEOUT wait states");

  a_read_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !pwrite) |->
      (pstrb == 4'h0 && pwdata == 32'd0))
  else $error("APB master: read with strobes or data");

  a_write_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && pwrite) |-> (pstrb == 4'hF))
  else $error("APB master: write without all strobes");

  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> (paddr[1:0] == 2'd0))
  else $error("APB master: unaligned address");

  a_select_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) psel == outstanding_reg)
  else $error("APB master: PSEL does not match the outstanding request");

  a_done_matches :
  assert property (@(posedge clk) disable iff (!rst_n) done == ((access_phase && pready) || expiring))
  else $error("APB master: completion report does not match the bus");

  a_error_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_error == (access_phase && pready && pslverr)) && (done_timeout == expiring))
  else $error("APB master: error or timeout report does not match the bus");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy == psel)
  else $error("APB master: busy does not match PSEL");

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready == (!psel || done))
  else $error("APB master: a request taken while a transfer runs on");

  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) access_wait);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) expiring);
  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) access_phase && pready && pslverr);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) (access_phase && pready) ##1 setup_phase);

endmodule
