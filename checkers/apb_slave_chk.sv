// APB4 protocol checker for the loran_delay register slave: master handshake rules as
// assumptions made visible, slave response rules as assertions. Bound to apb_regs.
module apb_slave_chk #(
    parameter int WAIT_MAX = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  wire setup_phase = psel && !penable;
  wire access_phase = psel && penable;
  wire access_wait = access_phase && !pready;

  // Master side: a setup phase is always followed by an access phase, and the transfer's
  // address, direction, data and strobes hold while the slave inserts wait states.
  property p_setup_then_access;
    @(posedge clk) disable iff (!rst_n) setup_phase |=> access_phase;
  endproperty
  a_setup_then_access :
  assert property (p_setup_then_access)
  else $error("APB: setup phase not followed by access phase");

  property p_stable_while_waiting;
    @(posedge clk) disable iff (!rst_n) access_wait |=> (psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    ));
  endproperty
  a_stable_while_waiting :
  assert property (p_stable_while_waiting)
  else $error("APB: transfer changed during a wait state");

  property p_enable_needs_select;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty
  a_enable_needs_select :
  assert property (p_enable_needs_select)
  else $error("APB: PENABLE without PSEL");

  // Slave side: the error response is only given with PREADY in the access phase, a
  // transfer waits at most WAIT_MAX cycles, and an error or a write returns PRDATA 0.
  property p_slverr_only_on_completion;
    @(posedge clk) disable iff (!rst_n) pslverr |-> (access_phase && pready);
  endproperty
  a_slverr_only_on_completion :
  assert property (p_slverr_only_on_completion)
  else $error("APB: PSLVERR outside a completing access phase");

  property p_bounded_wait;
    @(posedge clk) disable iff (!rst_n) access_wait [* WAIT_MAX] |=> !access_wait;
  endproperty
  a_bounded_wait :
  assert property (p_bounded_wait)
  else $error("APB: more than %0d wait states", WAIT_MAX);

  property p_error_reads_zero;
    @(posedge clk) disable iff (!rst_n) (access_phase && pready && (pslverr || pwrite)) |->
      (prdata == 32'd0);
  endproperty
  a_error_reads_zero :
  assert property (p_error_reads_zero)
  else $error("APB: PRDATA not 0 on an error or a write");

  // Cover points: a wait state, an error response, a back-to-back transfer (the next setup
  // phase on the clock after a completion).
  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) access_wait);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) access_phase && pready && pslverr);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) (access_phase && pready) ##1 setup_phase);

endmodule
