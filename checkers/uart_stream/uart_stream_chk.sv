// Cross-unit invariants of uart_stream: no packet byte lost to a full TX FIFO, one TX FIFO
// writer a clock, no pair FIFO overflow, BUSY covering every master transfer, irq one clock
// behind IRQ_STATUS AND IRQ_ENABLE.
module uart_stream_chk #(
    parameter int NIRQ = 11
) (
    input logic            clk,
    input logic            rst_n,
    input logic            pack_push,
    input logic            apb_tx_push,
    input logic            tx_full,
    input logic            pair_push,
    input logic            pair_pop,
    input logic            pair_full,
    input logic            m_apb_psel,
    input logic            busy,
    input logic [NIRQ-1:0] irq_status,
    input logic [NIRQ-1:0] irq_enable,
    input logic            irq,
    input logic            pkt_done,
    input logic            cut
);

  a_no_packet_loss :
  assert property (@(posedge clk) disable iff (!rst_n) pack_push |-> !tx_full)
  else $error("packet byte pushed into a full TX FIFO");

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(pack_push && apb_tx_push))
  else $error("packer and APB push the TX FIFO on one clock");

  a_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> (!pair_full || pair_pop))
  else $error("pair pushed into a full pair FIFO");

  a_busy_covers_master :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_psel |-> busy)
  else $error("master transfer while BUSY is 0");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (irq == $past(
      |(irq_status & irq_enable)
  )))
  else $error("irq is not the registered OR of IRQ_STATUS and IRQ_ENABLE");

  c_packet :
  cover property (@(posedge clk) disable iff (!rst_n) pkt_done);
  c_cut :
  cover property (@(posedge clk) disable iff (!rst_n) cut);

endmodule
