=====================================================
uart_stream: UART streamer of the record and result
=====================================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

``uart_stream`` sends the capture record and the measurement result of ``loran_delay`` (or
of any APB slave with an index register, an auto-incrementing data register and result
registers) to a host PC over a UART. It builds framed packets in hardware: it fetches the
result registers and the record over its own APB4 master, frames them with sync bytes, type,
sequence number, length and a CRC-16, and streams them through a transmit FIFO onto the
line. A dump starts on a register write, on the ``ev_record`` input (for example
``loran_delay``'s ``irq``) or on a host command received on RX. When no packet runs, software
uses the block as a plain UART: it writes the transmit FIFO and reads the receive FIFO.

It follows the companion-block conventions of ``common.rst``: one 50 MHz clock ``clk``, the
synchronous active-low reset ``rst_n``, the shared APB front end ``apb_reg_if``, the shared
``sync_fifo`` and ``sync_2ff``. ID is ``0x55530100`` ("US", version 1.0).

::

               +------------+   config, status, DATA push/pop, start, abort
   s_apb_* <-->| apb_reg_if |<------------------------------------------------+
   irq     <---| us_regs    |                                                 |
               +------------+                                                 |
                     | start, abort                                           |
                     v                                                        |
   ev_record ->[sync_2ff]-> +-----------+ fetch  +----------+    +---------------+
                            |  us_pack  |------->| us_fetch |<-->| us_apb_master |<--> m_apb_*
              host command  | sequencer |<-------|          |    | PREADY timeout|
             +------------->| CRC-16    | pairs  +----------+    +---------------+
             |              +-----------+  (pair FIFO, 4)
             |                    | bytes
        +--------+          +-----v-----+          +---------+
        | us_cmd |          |  TX FIFO  |--------->|  us_tx  |----------------> m_uart_txd
        | parser |          | sync_fifo |   pop    |         |<-- CTS <-[sync_2ff]-- s_uart_cts_n
        +--------+          +-----------+          +---------+
             ^ CMD_EN=1                                 | line (loopback)   ^ 16x tick
             |              +-----------+          +----v----+        +---------+
             +--------------|  us_rx    |<---------| rx line |        | us_baud |
                  CMD_EN=0  | 16x, 2 of |          +---------+        +---------+
            RX FIFO <-------| 3 majority|<--[~sync_2ff~]-- s_uart_rxd
            sync_fifo       +-----------+
               | level ------> RTS -------------------------------------------> m_uart_rts_n

2. Top level
============

2.1 Ports
---------

================  ===  =====  =============================================================
port              dir  width  meaning
================  ===  =====  =============================================================
clk               in   1      50 MHz clock, also PCLK of both APB ports
rst_n             in   1      synchronous active-low reset (PRESETn)
s_apb_psel        in   1      APB4 slave: the block's registers (section 3)
s_apb_penable     in   1
s_apb_pwrite      in   1
s_apb_paddr       in   12     byte address; only word-aligned addresses are mapped
s_apb_pwdata      in   32
s_apb_pstrb       in   4      byte-lane write strobes, honoured per lane
s_apb_pprot       in   3      accepted and ignored
s_apb_prdata      out  32     flop; 0 on writes and errors
s_apb_pready      out  1      flop; always 1 (every access completes with no wait state)
s_apb_pslverr     out  1      flop; error response with PREADY in the access phase
m_apb_psel        out  1      APB4 master to the source (section 6); flop
m_apb_penable     out  1      flop
m_apb_pwrite      out  1      flop; 1 only for the index write
m_apb_paddr       out  32     flop; SRC_BASE + register offset, always word-aligned
m_apb_pwdata      out  32     flop; 0 (the index written is 0)
m_apb_pstrb       out  4      flop; 0xF on the write, 0x0 on reads
m_apb_pprot       out  3      flop; SRC_CFG.PPROT
m_apb_prdata      in   32     read data of the source
m_apb_pready      in   1      source ready; the timeout of SRC_CFG bounds the wait
m_apb_pslverr     in   1      source error response
m_uart_txd        out  1      serial data out, flop, idles high (held high in loopback)
s_uart_rxd        in   1      serial data in, asynchronous, idles high; through ``sync_2ff``
s_uart_cts_n      in   1      clear to send, active low, asynchronous; through ``sync_2ff``
m_uart_rts_n      out  1      request to send, active low, flop (high during reset)
ev_record         in   1      dump request (level or edge), asynchronous: through ``sync_2ff``
irq               out  1      level interrupt, active high, flop
================  ===  =====  =============================================================

The master address is 32 bits wide so that the block sits on a system interconnect; with
``loran_delay`` alone on the master port, connect ``m_apb_paddr[11:0]`` and leave SRC_BASE
at 0. ``ev_record`` passes ``sync_2ff`` so that it may come from any clock domain; a source
in the ``clk`` domain (``loran_delay``'s ``irq``) works unchanged, two clocks later. An
asynchronous pulse must be high for at least two clock periods to be seen.

2.2 Parameters
--------------

=========  =======  ===================  ==================================================
parameter  default  legal range          meaning
=========  =======  ===================  ==================================================
TX_DEPTH   16       16, 32, 64, 128      transmit FIFO entries (8 bits)
RX_DEPTH   16       16, 32, 64, 128      receive FIFO entries (8 data + 3 error bits)
REC_PAIRS  2048     32..16384, multiple  record pairs fetched by a dump
                    of 32
=========  =======  ===================  ==================================================

Any other value fails at elaboration. The FIFO level fields are 8 bits wide, hence the
upper bound of 128. Defaults and register constants are in
``rtl/uart_stream/uart_stream_defs.vh``.

2.3 Clock, reset and I/O timing
-------------------------------

Clock *n* is the clock cycle after rising edge *n*. A flop loaded at edge *n* shows its new
value in clock *n*; "from clock *n*" means in clock *n* and after. The three asynchronous
inputs pass ``sync_2ff`` (two flops), so a pin level sampled at edge *n* is seen by the logic
in clock *n* + 1. ``s_uart_rxd`` is inverted before and after its synchronizer so that it
reads idle (1) from reset on; ``s_uart_cts_n`` and ``ev_record`` are synchronized as they are
(0 from reset: CTS asserted, no event).

Hard reset puts every control flop in its reset state: FIFOs empty, transmitter idle with
``m_uart_txd`` high, receiver hunting, parser and packet engine idle, master idle,
``m_uart_rts_n`` high, ``irq`` low, registers at their reset values. From the first clock
after reset ``m_uart_rts_n`` follows section 5.4 (low with RTS_EN = 0).

3. Register map
===============

APB4 slave as in ``common.rst`` section 2 (12-bit byte address, PSTRB per lane, PPROT
ignored, PRDATA/PREADY/PSLVERR from flops, no wait state). Access types as in
``registers.rst``; RW* registers are locked (section 3.3). Offsets, fields and reset values
are also in ``rtl/uart_stream/uart_stream_defs.vh``.

3.1 Map
-------

======  ============  ======  ============  ================================================
offset  name          access  reset         notes
======  ============  ======  ============  ================================================
0x000   ID            RO      0x55530100    "US", major 1, minor 0
0x004   CTRL          mixed   0x00000100    commands and modes
0x008   STATUS        RO/W1C  see 3.2       state, line levels, sticky errors
0x00C   IRQ_ENABLE    RW      0x00000000    bits 10:0, per cause
0x010   IRQ_STATUS    W1C     0x00000000    bits 10:0, per cause
0x014   LINE_CFG      RW*     0x00000000    parity, stop bits (8N1)
0x018   BAUD_DIV      RW*     0x00001B20    16 x clocks per bit: 6944 (115200 baud)
0x01C   FIFO_CFG      RW      0x000C0100    TX_THR 0, RX_THR 1, RTS_THR 12
0x020   FIFO_LEVEL    RO      0x00000000    TX and RX FIFO levels
0x024   DATA          FIFO    --            write: push TX FIFO; read: pop RX FIFO
0x028   SRC_BASE      RW*     0x00000000    source base address
0x02C   SRC_BUF_OFF   RW*     0x00440040    index 0x040, data 0x044
0x030   SRC_RES_OFF0  RW*     0x00280024    RESULT_LAG 0x024, PEAK_VALUE 0x028
0x034   SRC_RES_OFF1  RW*     0x00080034    TRIG_TIME 0x034, STATUS 0x008
0x038   SRC_CFG       RW*     0x00000040    PREADY timeout 64 clocks, PPROT 0
0x03C   CMD_CFG       RW      0x00000000    host command gap limit (0: none)
0x040   CMD_COUNT     RO      0x00000000    good and malformed host commands
0x044   PKT_STATUS    RO      0x00000000    next sequence number, last type and code
======  ============  ======  ============  ================================================

Every other offset, 0x048..0xFFC, is unmapped. The SRC reset values are ``loran_delay``'s
offsets (``registers.rst``), so the block dumps ``loran_delay`` out of reset.

3.2 Fields
----------

CTRL (0x004)
~~~~~~~~~~~~

=====  ===========  ======  =====  =====================================================
bit    field        access  reset  meaning
=====  ===========  ======  =====  =====================================================
0      DUMP         SC      0      start a full dump (section 6)
1      RESULT       SC      0      start a result-only packet
2      ABORT        SC      0      abort the running packet (section 6.6)
3      SOFT_RESET   SC      0      datapath to idle (section 7)
4      RX_FLUSH     SC      0      empty the RX FIFO
5      COUNT_CLEAR  SC      0      clear CMD_COUNT
8      CMD_EN       RW      1      received bytes go to the host command parser, not to
                                   the RX FIFO
9      EV_EN        RW      0      ``ev_record`` starts dumps
10     EV_LEVEL     RW      0      0: a rising edge of ``ev_record`` starts a dump;
                                   1: a dump starts whenever ``ev_record`` is high and
                                   no packet runs
11     CTS_EN       RW      0      honour ``s_uart_cts_n``
12     RTS_EN       RW      0      drive ``m_uart_rts_n`` from the RX FIFO level
13     LOOPBACK     RW      0      internal loopback (section 5.5)
=====  ===========  ======  =====  =====================================================

A command bit acts only when lane 0's strobe is set; the RW bits follow their lane's strobe.
When one write sets several of SOFT_RESET, ABORT, DUMP, RESULT, only the first in that order
acts. RX_FLUSH and COUNT_CLEAR act alongside any of them. Commands act on the clock the
write completes (``reg_wr_en``); their effects show from the next clock. CTRL writes are
never refused. A DUMP or RESULT while a packet runs does nothing and sets
STATUS.START_IGNORED.

STATUS (0x008)
~~~~~~~~~~~~~~

=====  ==============  ======  =========================================================
bit    field           access  meaning
=====  ==============  ======  =========================================================
0      BUSY            RO      a packet runs or the master has a transfer outstanding
1      TX_IDLE         RO      TX FIFO empty and no character on the line (reset 1)
2      RX_IDLE         RO      the receiver is not inside a character: it hunts for a
                               start bit or waits for the line high (reset 1)
3      CTS             RO      clear to send: the synchronized ``s_uart_cts_n`` is 0
                               (in loopback: the internal RTS is asserted)
4      RTS             RO      ``m_uart_rts_n`` is 0
5      EV              RO      the synchronized ``ev_record`` level
16     FRAME_ERR       W1C     sticky: a character had a 0 stop bit (not a break)
17     PARITY_ERR      W1C     sticky: a character had a wrong parity bit
18     OVERRUN         W1C     sticky: a character was lost, the RX FIFO was full
19     BREAK           W1C     sticky: a break was received
20     SRC_ERR         W1C     sticky: a master transfer ended with PSLVERR
21     SRC_TIMEOUT     W1C     sticky: a master transfer timed out
22     START_IGNORED   W1C     sticky: a start request came while busy, or lost the
                               arbitration of its clock (section 6.1)
=====  ==============  ======  =========================================================

Read just after reset with the pins idle (``s_uart_cts_n`` low, ``ev_record`` low), STATUS
is 0x0000001E. A write to STATUS is never refused; only the W1C bits react, and an event on
the clock of the clearing write wins.

IRQ_ENABLE (0x00C), IRQ_STATUS (0x010)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ===========  ==================================================================
bit    cause        set on a clock when
=====  ===========  ==================================================================
0      TX_LOW       the TX FIFO level is at most FIFO_CFG.TX_THR (every such clock)
1      RX_HIGH      the RX FIFO level is at least FIFO_CFG.RX_THR (every such clock)
2      FRAME        a character is received with FE (its sticky bit is set)
3      PARITY       a character is received with PE
4      OVERRUN      a received character is lost to a full RX FIFO
5      BREAK        a break is received
6      PKT_DONE     BUSY falls at the end of a packet request (not on soft reset)
7      SRC_ERR      a master transfer ends with PSLVERR
8      SRC_TIMEOUT  a master transfer times out
9      CMD_BAD      a malformed host command is dropped (CMD_COUNT.BAD counts it)
10     CMD_OK       a well-formed host command is received (CMD_COUNT.GOOD counts it)
=====  ===========  ==================================================================

TX_LOW is set from the first clock after reset (the TX FIFO is empty and TX_THR is 0), so
IRQ_STATUS reads 0x00000001 once out of reset. IRQ_STATUS bits are set by their cause
whatever IRQ_ENABLE holds and clear on a write of 1;
a cause on the same clock wins. TX_LOW and RX_HIGH are set on every clock their condition
holds, so they clear only once it is gone. ``irq`` is a flop loaded with
``|(IRQ_STATUS & IRQ_ENABLE)``: a cause on clock *n* reads in IRQ_STATUS from clock *n* + 1
and raises ``irq`` from clock *n* + 2.

LINE_CFG (0x014)
~~~~~~~~~~~~~~~~

=====  ======  =====  ======================================================
bits   field   reset  meaning
=====  ======  =====  ======================================================
1:0    PARITY  0      0 none, 1 even, 2 odd (3 is refused)
2      STOP2   0      0: one stop bit, 1: two stop bits (transmitter)
=====  ======  =====  ======================================================

Characters are always 8 data bits, LSB first. Even parity makes the number of ones in data
and parity bit even; odd makes it odd. The receiver checks the first stop bit only, so it
accepts one or two stop bits in either setting.

BAUD_DIV (0x018)
~~~~~~~~~~~~~~~~

=====  =====  ======  ============================================================
bits   field  reset   meaning
=====  =====  ======  ============================================================
16:4   INT    434     integer part of the bit period in clocks
3:0    FRAC   0       fraction of the bit period in sixteenths of a clock
=====  =====  ======  ============================================================

DIV = BAUD_DIV[16:0] = 16 x f_clk / baud, from 256 to 131071 (a smaller value, or any bit
above bit 16, is refused). See section 5.1.

FIFO_CFG (0x01C)
~~~~~~~~~~~~~~~~

=====  =======  =====  ===========================================================
bits   field    reset  meaning
=====  =======  =====  ===========================================================
7:0    TX_THR   0      TX_LOW while the TX level is <= TX_THR; 0..TX_DEPTH-1
15:8   RX_THR   1      RX_HIGH while the RX level is >= RX_THR; 1..RX_DEPTH
23:16  RTS_THR  12     RTS deasserted while the RX level is >= RTS_THR; 1..RX_DEPTH
=====  =======  =====  ===========================================================

The reset value of RTS_THR is RX_DEPTH - 4 (12 at the default depth). A value out of range
in any field, or any bit set in 31:24, is refused. FIFO_CFG is never locked.

FIFO_LEVEL (0x020)
~~~~~~~~~~~~~~~~~~

Bits 7:0 TX FIFO level (0..TX_DEPTH), bits 15:8 RX FIFO level (0..RX_DEPTH).

DATA (0x024)
~~~~~~~~~~~~

A write with lane 0's strobe set pushes PWDATA[7:0] into the TX FIFO; with lane 0's strobe
clear it completes with no effect. Bits 31:8 are ignored. The write is refused while STATUS.BUSY
is 1 or the TX FIFO is full.

A read pops the head of the RX FIFO and returns:

=====  =====  =========================================================
bits   field  meaning
=====  =====  =========================================================
7:0    DATA   the received data bits (0x00 for a break)
8      FE     the character's stop bit was 0 (never with BE)
9      PE     the character's parity bit was wrong (never with BE)
10     BE     this entry is a break (section 5.2)
=====  =====  =========================================================

A read of an empty RX FIFO is refused. The value is sampled in the setup phase and the pop
happens when the read completes.

SRC_BASE (0x028), SRC_BUF_OFF (0x02C), SRC_RES_OFF0 (0x030), SRC_RES_OFF1 (0x034)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============  =====  ======  ========  ==============================================
register        bits   field   reset     meaning
==============  =====  ======  ========  ==============================================
SRC_BASE        31:0   BASE    0         source base address (bits 1:0 must be 0)
SRC_BUF_OFF     11:0   INDEX   0x040     offset of the index register
SRC_BUF_OFF     27:16  DATA    0x044     offset of the auto-incrementing data register
SRC_RES_OFF0    11:0   LAG     0x024     offset of RESULT_LAG
SRC_RES_OFF0    27:16  PEAK    0x028     offset of PEAK_VALUE
SRC_RES_OFF1    11:0   TIME    0x034     offset of TRIG_TIME
SRC_RES_OFF1    27:16  STAT    0x008     offset of STATUS
==============  =====  ======  ========  ==============================================

Each master address is ``SRC_BASE + offset`` modulo 2^32. A write with an offset whose bits
1:0 are not 0, with a bit set in 15:12 or 31:28, or a SRC_BASE with bits 1:0 not 0, is
refused.

SRC_CFG (0x038)
~~~~~~~~~~~~~~~

=====  =======  =====  ==========================================================
bits   field    reset  meaning
=====  =======  =====  ==========================================================
15:0   TIMEOUT  64     wait states a master transfer may take (1..65535; 0 refused)
18:16  PPROT    0      value driven on ``m_apb_pprot``
=====  =======  =====  ==========================================================

A bit set in 31:19 is refused.

CMD_CFG (0x03C)
~~~~~~~~~~~~~~~

Bits 15:0 GAP: the longest pause allowed inside a host command, in bit periods (16 ticks);
0 means no limit (section 8.3). A bit set in 31:16 is refused. Never locked.

CMD_COUNT (0x040)
~~~~~~~~~~~~~~~~~

Bits 15:0 BAD, malformed commands dropped; bits 31:16 GOOD, well-formed commands received.
Each saturates at 0xFFFF, and both clear on CTRL.COUNT_CLEAR and on hard reset (not on soft
reset). A clear on the clock of an increment wins.

PKT_STATUS (0x044)
~~~~~~~~~~~~~~~~~~

=====  =========  ================================================================
bits   field      meaning
=====  =========  ================================================================
7:0    NEXT_SEQ   sequence number of the next packet sent (0 after hard reset)
15:8   LAST_TYPE  type of the last packet request ended (0: nothing was sent)
23:16  LAST_CODE  code of the last packet request ended (section 6.4)
=====  =========  ================================================================

LAST_TYPE and LAST_CODE load on the clock PKT_DONE is set; soft reset keeps all three.

3.3 Errors (PSLVERR)
--------------------

A refused access has no effect and returns PRDATA 0; every condition is checked on every
access. Locked means: the condition holds at the setup phase of the write.

==========================================================  ================================
condition                                                   effect
==========================================================  ================================
unmapped offset (0x048..0xFFC) or PADDR[1:0] not 0          PSLVERR, no effect, PRDATA 0
write to ID, FIFO_LEVEL, CMD_COUNT or PKT_STATUS            PSLVERR, no effect
write to LINE_CFG or BAUD_DIV while BUSY or not TX_IDLE     PSLVERR, register unchanged
write to SRC_BASE .. SRC_CFG while BUSY                     PSLVERR, register unchanged
a refused value (field tables above)                        PSLVERR, register unchanged
DATA write while BUSY or with the TX FIFO full              PSLVERR, nothing pushed
DATA read with the RX FIFO empty                            PSLVERR, PRDATA 0, nothing popped
==========================================================  ================================

Value checks apply to the 32-bit value after the PSTRB merge. A decision taken in the setup
phase stands for the whole transfer: the packet engine pushes its first byte no earlier
than the second clock of BUSY, so a DATA write accepted just before BUSY rises still lands
in the TX FIFO before the packet. A request copies SRC_BASE .. SRC_CFG as they are on the
clock it is taken (section 6.1) and uses that copy for all its transfers: a write to them set
up on that clock sees BUSY 0, is accepted, and acts from the next request.
An accepted LINE_CFG or BAUD_DIV write restarts the tick
accumulator (BAUD_DIV only) and the receiver (both): a character being received, or
completing on the write's clock, is lost without a flag.

4. Units
========

==============  ==========================================================================
unit            function
==============  ==========================================================================
us_regs         register file behind ``apb_reg_if``: decode, refusals, configuration,
                sticky status, interrupt causes, ``irq``
us_baud         16x tick generator, fractional accumulator
us_tx           transmitter: frames TX FIFO bytes onto the line, CTS at byte boundaries
us_rx           receiver: start detection, majority of three samples, parity, framing, break
us_cmd          host command parser with checksum, gap limit and counters
us_pack         packet sequencer: arbitration, byte order, padding, CRC-16, TX FIFO pushes
us_fetch        fetch sequencer: result words, index write, record pairs into the pair FIFO
us_crc16        CRC-16/CCITT-FALSE update of one byte (combinational)
us_apb_master   APB4 master with the PREADY timeout
sync_fifo x 3   TX FIFO (8 bits), RX FIFO (11 bits), pair FIFO (16 bits, 4 entries)
sync_2ff x 3    ``s_uart_rxd`` (inverted around it), ``s_uart_cts_n``, ``ev_record``
==============  ==========================================================================

5. UART
=======

5.1 Baud rate
-------------

``us_baud`` holds a 17-bit accumulator ``acc`` (reset 0) and a tick flop. On every clock::

    sum  = acc + 256
    if sum >= DIV:  acc <= sum - DIV;  tick <= 1
    else:           acc <= sum;        tick <= 0

so ticks come at 256 / DIV of the clock rate, at most one a clock (DIV >= 256), and 16 ticks
make one bit: the bit period is DIV / 16 clocks on average, each tick within one clock of its
ideal time. Soft reset and an accepted BAUD_DIV write load ``acc`` = 0 and ``tick`` = 0. The
divisor is the bit period in clocks with 4 fraction bits; the 16x tick is derived from it by
the accumulator. (A divisor of the 16x tick with 4 fraction bits would make every bit a whole
number of clocks: 3 Mbaud, 16.67 clocks, could then be no closer than 17 clocks, -1.96 %.)

DIV = round(16 x 50e6 / baud); error = 16 x 50e6 / (DIV x baud) - 1:

==========  ======  ===========  ==============  ==========
baud        DIV     INT, FRAC    actual baud     error
==========  ======  ===========  ==============  ==========
9600        83333   5208, 5      9600.03         +0.0004 %
19200       41667   2604, 3      19199.85        -0.0008 %
38400       20833   1302, 1      38400.61        +0.0016 %
57600       13889   868, 1       57599.54        -0.0008 %
115200      6944    434, 0       115207.37       +0.0064 %
230400      3472    217, 0       230414.75       +0.0064 %
460800      1736    108, 8       460829.49       +0.0064 %
921600      868     54, 4        921658.99       +0.0064 %
1000000     800     50, 0        1000000.00      0
2000000     400     25, 0        2000000.00      0
3000000     267     16, 11       2996254.68      -0.125 %
==========  ======  ===========  ==============  ==========

The range is DIV 256 (3.125 Mbaud) to 131071 (6103.6 baud).

5.2 Receiver
------------

The receive line is the synchronized ``s_uart_rxd`` (or, in loopback, the transmitter's
internal line). ``us_rx`` acts only on tick clocks and samples the line there. Tick indexes
count from the tick that detects the start bit (index 0); bit *b* of a character (*b* = 0
start, 1..8 data LSB first, then parity if enabled, then stop) is sampled at indexes
16b + 7, 16b + 8 and 16b + 9, and its value is the majority of the three samples.

- Hunting: a tick that samples the line low is index 0.
- Start: at index 9, a majority of 1 is a false start (a glitch shorter than half a bit):
  nothing is flagged and hunting resumes from the next tick.
- Completion: at index 16s + 9 of the first stop bit (s = 9 without parity, 10 with), the
  character is complete. The second stop bit is not checked.
- If the stop bit is 1, the entry is {BE 0, PE, FE 0, data} and hunting resumes from the
  next tick.
- If the stop bit is 0 and every bit of the character (start, data, parity if any, stop)
  was 0, the entry is a break: {BE 1, PE 0, FE 0, data 0x00}. Otherwise the entry is
  {BE 0, PE, FE 1, data}. In both cases the receiver then waits for a tick that samples the
  line high before it hunts again, so a long break gives one entry.
- PE is 1 when parity is enabled and the parity bit disagrees with LINE_CFG.PARITY.

Timing: if the completing tick is on clock *T*, the entry goes to the RX FIFO (CMD_EN = 0)
or to the parser (CMD_EN = 1) on clock *T* + 1. FIFO_LEVEL, the sticky bits and IRQ_STATUS
show it from clock *T* + 2. With CMD_EN = 0 and the RX FIFO full on clock *T* + 1 (and no
pop on that clock), the entry is lost and OVERRUN is set; its FE, PE and BE still set their
sticky bits and causes. With CMD_EN = 1 the RX FIFO receives nothing.

5.3 Transmitter
---------------

``us_tx`` acts on tick clocks. Idle, on a tick where the TX FIFO is not empty and CTS allows
(CTS_EN = 0, or CTS asserted), it pops the head byte and the line goes low (start bit) from
the next clock. Each bit then lasts 16 ticks: bit *b* (start, data 0..7 LSB first, parity if
enabled, stop, second stop if STOP2) starts on the clock after the tick of index 16b. On the
tick of index 16N (N = 10, 11 or 12 bits), the character is over: if the FIFO is not empty and
CTS allows, the next start bit begins at once (no idle time between characters); else the
line stays high. CTS is looked at only on those ticks, so a deassertion pauses at the next
byte boundary and never cuts a character. Reset, hard or soft, sets the line high on the next
clock, cutting a character in flight.

5.4 Flow control
----------------

- CTS: the synchronized ``s_uart_cts_n`` (two clocks). With CTS_EN = 1 a character starts
  only on a tick where it reads 0.
- A packet held by CTS waits with BUSY 1: an abort still needs TX FIFO room for the rest of
  its block and the trailer, so it completes once CTS returns; SOFT_RESET drops it at once.
- RTS: ``m_uart_rts_n`` is a flop loaded every clock with ``RTS_EN & (RX level >= RTS_THR)``
  (1 = deasserted); so with RTS_EN = 0 it is low from the first clock after reset.

5.5 Loopback
------------

With LOOPBACK = 1 the receiver takes the transmitter's internal line instead of
``s_uart_rxd``, CTS is the internal RTS flop (the value ``m_uart_rts_n`` would have; CTS
asserted when it is 0, with no synchronizer delay), ``m_uart_txd`` is held high and
``m_uart_rts_n`` is held high. Characters keep their timing; the loop adds no synchronizer
delay (the receiver samples the transmitter's line flop directly). Change LOOPBACK only with
both lines idle and no packet running (TX_IDLE and RX_IDLE 1, BUSY 0); a character on either
line while it changes may be lost or garbled.

6. Packets
==========

6.1 Requests and arbitration
----------------------------

======================  ======================================  ===========================
source                  request                                 BUSY from
======================  ======================================  ===========================
CTRL.DUMP / RESULT      write completing on clock *t*           clock *t* + 1
host command            checksum byte completing on tick *T*    clock *T* + 3
``ev_record`` edge      sampled high at edge *n*, low at *n*-1  clock *n* + 2
``ev_record`` level     sampled high at edge *n*, no packet     clock *n* + 2 (or once idle)
======================  ======================================  ===========================

A request is taken only when BUSY is 0 on its clock. On one clock the order is register,
then host command, then event. A request that is not taken (BUSY is 1, or it lost to a
higher one) does nothing and sets START_IGNORED, except a level-mode event, which simply
waits. An event always asks for a dump; EV_EN = 0 masks both modes.

BUSY is 1 from the clock after the request is taken until the clock after the last byte of
the packet is pushed into the TX FIFO and no master transfer is outstanding;
IRQ_STATUS.PKT_DONE and PKT_STATUS show the ended request from the first clock BUSY reads 0.
The packet's bytes then leave the TX FIFO at line speed; TX_IDLE tells when the line is
done.

Per request:

=============  ==============================================  ==============================
request        fetch                                           packet sent
=============  ==============================================  ==============================
dump           LAG, PEAK, TIME, STAT reads; INDEX write of 0;  DUMP (or ERROR when the fetch
               first DATA read (pair 0); then pairs 1 ..       before the first byte fails)
               REC_PAIRS - 1 while the packet runs
result         LAG, PEAK, TIME, STAT reads                     RESULT (or ERROR)
ping (host)    none                                            PONG
unknown        none                                            ERROR, code BAD_OPCODE
opcode (host)
=============  ==============================================  ==============================

6.2 Packet format
-----------------

=========  =========  ==============================================================
byte       field      value
=========  =========  ==============================================================
0          SYNC0      0xA5
1          SYNC1      0x5A
2          TYPE       0x01 DUMP, 0x02 RESULT, 0x03 PONG, 0x04 ERROR
3          SEQ        sequence number, 0..255, +1 (mod 256) for every packet sent
4          LEN_LO     LEN bits 7:0: number of BODY bytes of a complete packet
5          LEN_HI     LEN bits 15:8
6 ..       BODY       LEN bytes, by type (below)
6 + LEN    CRC_HI     CRC bits 15:8
7 + LEN    CRC_LO     CRC bits 7:0
=========  =========  ==============================================================

The CRC covers TYPE, SEQ, LEN_LO, LEN_HI and every BODY byte actually sent (not the sync
bytes, not itself). It is CRC-16/CCITT-FALSE: polynomial 0x1021 (x^16 + x^12 + x^5 + 1),
initial value 0xFFFF, no input or output reflection, no final XOR; bytes enter MSB first
(check value over the ASCII string ``123456789``: 0x29B1). Multi-byte fields other than the
CRC are little-endian.

BODY by type:

======  ====  ==========================================================================
TYPE    LEN   BODY
======  ====  ==========================================================================
DUMP    4178  HEADER (16), then REC_PAIRS / 32 blocks of 65 bytes, then END, CODE
RESULT  16    HEADER (16)
PONG    1     TOKEN: the ARG byte of the ping command
ERROR   2     CODE, OPCODE: the request's opcode (0x01 dump, 0x02 result, or the
              unknown opcode received)
======  ====  ==========================================================================

LEN of a DUMP is 16 + 65 x REC_PAIRS / 32 + 2 (4178 at the default). HEADER is the four
source words in this order, each 4 bytes little-endian: RESULT_LAG, PEAK_VALUE, TRIG_TIME,
STATUS (bytes 6..21 of the packet), as read at the start of the request.

A block is MARK_DATA (0x44) followed by 32 pairs, 64 bytes: for each pair, bits 7:0 of the
data word read (x0) then bits 15:8 (x1); bits 31:16 are ignored. Pairs go in record order
(record index 0 first), block *k* holding pairs 32k .. 32k + 31. END is 0x45. CODE is the
trailer's status:

====  ===========  =============================================================
code  name         meaning
====  ===========  =============================================================
0x00  OK           every pair sent
0x01  SRC_SLVERR   a master transfer ended with PSLVERR
0x02  SRC_TIMEOUT  a master transfer timed out
0x03  ABORTED      CTRL.ABORT or a host abort
0x04  BAD_OPCODE   a well-formed host command with an unknown opcode (ERROR only)
====  ===========  =============================================================

A complete DUMP is 4186 bytes at the default REC_PAIRS.

6.3 Cut dumps (error trailer)
-----------------------------

Once the first byte of a DUMP is pushed, an error or an abort cuts it at a pair boundary,
pair *p* (0 <= *p* < REC_PAIRS):

- pairs 0 .. *p* - 1 are sent as data;
- if block floor(*p* / 32) has begun (its MARK_DATA is pushed), the rest of it, pairs *p* ..
  32 x floor(*p* / 32) + 31, is sent as 0x00 0x00 (padding), so every MARK_DATA is followed by
  its 64 bytes; this includes an abort that lands right after a MARK_DATA (*p* a multiple of
  32), where the whole block is padding;
- then END, CODE (non-zero), CRC_HI, CRC_LO. No further block is sent.

A host reads a block after every MARK_DATA and the trailer after END, so a cut packet
parses without its length. LEN still reads 4178; the packet is shorter.

For a fetch error (PSLVERR or timeout on the DATA read of pair *p*), the cut is at that *p*.
A block's MARK_DATA is pushed only once its first pair has been fetched, so an error on the
first pair of a block (*p* a multiple of 32) finds the block not begun and gives no padding
block. For an abort, *p* is the
next pair the packer has not yet pushed when it sees the abort (section 6.6); it is
timing-dependent, the format rules above hold. A dump is cut once: when an abort is pending
at the boundary where a fetch error would cut, the cut is the abort's (CODE 0x03); once the
padding of a cut has begun, a later abort changes nothing.

6.4 ERROR packets and codes
---------------------------

When a transfer of the fetch before the first byte (the four result reads, the index write
or pair 0) ends with PSLVERR or a timeout, the remaining transfers are not issued and an
ERROR packet is sent instead of the DUMP or RESULT, with CODE 0x01 or 0x02 and OPCODE 0x01
(dump) or 0x02 (result). A well-formed host command with an unknown opcode, taken while idle,
is answered with an ERROR packet, CODE 0x04, OPCODE the received opcode.

PKT_STATUS.LAST_TYPE and LAST_CODE, loaded when BUSY falls: the TYPE and CODE sent (CODE 0
for RESULT and PONG, the trailer CODE of a DUMP, the CODE of an ERROR), or type 0 and code
0x03 for a request aborted before its first byte.

6.5 Sequence number
-------------------

SEQ is PKT_STATUS.NEXT_SEQ, taken when SYNC0 is pushed; NEXT_SEQ then increments (mod 256).
Every packet sent, of any type, takes one. A request aborted before its first byte sends
nothing and takes none. Hard reset sets NEXT_SEQ to 0; soft reset keeps it.

6.6 Abort
---------

CTRL.ABORT and the host abort act only while BUSY is 1; on an idle engine they do nothing.

- While the request fetches (from the clock BUSY rises to the clock after the one on which
  the last transfer of the fetch before its first byte, the result words and pair 0,
  completes), or on the first clock of BUSY of a PONG or bad-opcode ERROR (which have no
  fetch): no further transfer is issued; the outstanding one runs to its end; nothing is
  sent; PKT_DONE with LAST_TYPE 0, LAST_CODE 0x03.
- In a DUMP whose fetch has ended (its first bytes may still wait for room in the TX FIFO):
  the abort is held until the packer reaches a pair boundary of the payload (a MARK_DATA
  position or an x0 position); there the DUMP is cut as in 6.3 with CODE 0x03. An abort
  during the HEADER cuts at pair 0 (HEADER, END, 0x03, CRC). No further DATA read is issued.
- A RESULT, PONG or ERROR packet past that point is sent whole; the abort is dropped.

6.7 Throughput
--------------

The packer pushes one byte a clock while the TX FIFO has room; the fetch sequencer issues the
next DATA read whenever the pair FIFO (4 pairs) has room, with back-to-back transfers (the
next setup phase on the clock after a completion). A ``loran_delay`` BUF_DATA read takes 3
to 5 clocks for 2 bytes, against 333 clocks for 2 bytes at 3 Mbaud, so with CTS asserted a
DUMP leaves no idle bit time between its characters from SYNC0 to CRC_LO (target of the
block, to be measured by the throughput test, section 10). A full DUMP at 3 Mbaud (DIV 267,
8N1) lasts 4186 x 10 x 267 / 16 = 698 539 clocks, 13.97 ms.

6.8 APB master
--------------

``us_apb_master`` issues one transfer at a time:

- setup phase: PSEL 1, PENABLE 0, with PADDR, PWRITE, PWDATA, PSTRB, PPROT; access phase
  from the next clock: PENABLE 1, everything held, until PREADY is 1 on an access clock
  (completion; PSLVERR is sampled on that clock only);
- the next transfer's setup phase may follow on the clock after a completion; otherwise
  PSEL and PENABLE are 0;
- reads drive PSTRB 0 and PWDATA 0; the index write drives PWDATA 0 and PSTRB 0xF;
- timeout: if PREADY is 0 on TIMEOUT + 1 consecutive access clocks, the master ends the
  transfer on the last of them (PSEL and PENABLE 0 from the next clock) and reports a
  timeout. A slave may thus insert up to TIMEOUT wait states. Dropping PSEL without PREADY is
  outside the APB protocol; it only happens with a source that has already failed.

Outputs are flops. The timeout, PSLVERR and their sticky bits apply to every transfer, also
one running on after a soft reset.

7. Soft reset and flushes
=========================

CTRL.SOFT_RESET acts on the clock its write completes, so from the next clock: TX and RX
FIFOs and the pair FIFO are empty; the transmitter is idle with its line high (a character
in flight is cut); the receiver hunts; the parser waits for SOF (an entry reaching it on
the write's clock is dropped, uncounted); the tick accumulator restarts; the packet engine
drops its packet (no PKT_DONE, PKT_STATUS unchanged). A master transfer in progress runs to
its completion or timeout, and BUSY stays 1 until then; its data is dropped. Registers,
sticky bits, IRQ_STATUS, CMD_COUNT and NEXT_SEQ keep their values.

CTRL.RX_FLUSH empties the RX FIFO from the next clock. The flush wins over a push on the
same clock: that entry is lost, without OVERRUN.

8. Host commands
================

8.1 Frame
---------

========  =======  ============================================================
byte      field    value
========  =======  ============================================================
0         SOF      0x3C
1         OPCODE   0x01 DUMP, 0x02 RESULT, 0x03 ABORT, 0x04 PING
2         ARG      PING: token echoed in the PONG; ignored by the others
3         CHECK    (SOF + OPCODE + ARG + CHECK) mod 256 = 0
========  =======  ============================================================

A frame with a correct CHECK is well formed. With its CHECK byte completing on tick clock
*T* (taken by the parser on *T* + 1, section 5.2), CMD_COUNT.GOOD shows it from clock *T* + 2,
IRQ_STATUS.CMD_OK from *T* + 3, and the command acts on clock *T* + 2: as a request (DUMP,
RESULT, PING, unknown opcode; BUSY from *T* + 3 when taken) or as an abort. A malformed
command likewise shows in CMD_COUNT.BAD from *T* + 2 and in IRQ_STATUS.CMD_BAD from *T* + 3,
*T* being the tick of the byte (or of the gap limit) that ends it.
With CMD_EN = 0 the parser is held waiting for SOF and counts nothing.

8.2 Malformed commands
----------------------

Each of these is dropped and counted once in CMD_COUNT.BAD (and sets CMD_BAD); the parser
then waits for SOF:

- a byte other than 0x3C where SOF is expected (each such byte counts);
- a frame whose CHECK is wrong;
- a received entry with FE, PE or BE, where it falls (it ends any partial frame);
- a pause inside a frame longer than GAP (8.3).

8.3 Gap limit
-------------

After SOF, OPCODE or ARG, the parser counts the ticks on which the receiver is not inside a
character (STATUS.RX_IDLE). The count restarts at 0 on the clock a byte is taken (T + 1,
5.2), whose tick does not count, and whenever the receiver is inside a character. With
GAP > 0, the tick on which the count reaches GAP x 16 drops the frame. A byte taken on that
clock wins. GAP should allow the idle part of a stop
bit and a second stop bit (3 or more); USB serial adapters can pause for about 1 ms between
bytes, hence the reset value 0 (no limit).

9. Reset summary
================

=====================  ==================  ====================  =========================
state                  hard reset          SOFT_RESET            RX_FLUSH / COUNT_CLEAR
=====================  ==================  ====================  =========================
registers, CTRL modes  reset values        kept                  kept
sticky STATUS bits     0                   kept                  kept
IRQ_STATUS, irq        0                   kept                  kept
TX FIFO                empty               empty                 kept
RX FIFO                empty               empty                 empty / kept
pair FIFO, packer      empty, idle         empty, idle           kept
master transfer        idle                completes             kept
transmitter, line      idle, high          idle, high            kept
receiver, parser       hunting, idle       hunting, idle         kept
tick accumulator       0                   0                     kept
CMD_COUNT              0                   kept                  kept / 0
NEXT_SEQ, LAST_*       0                   kept                  kept
=====================  ==================  ====================  =========================

10. Verification plan
=====================

Written from this page, independently of the RTL: a host model in
SystemVerilog (its own UART transmitter and receiver with a baud error knob of +-2 %, CTS
and RTS, a packet decoder with its own CRC-16, a command encoder) and an APB source model
(index and auto-incrementing data registers, result registers, random wait states,
PSLVERR and hang injection). Every bench: fixed seed, random initial state, all checkers
bound, a cycle watchdog.

================  =====================================================================
test              checks
================  =====================================================================
baud/bit timing   the divisors of 5.1: measured bit period against DIV / 16 clocks, tick
                  spacing, every table entry within its stated error
line settings     every parity and stop setting, transmit and receive, against the host
                  model; 9600 to 3 Mbaud
rx errors         framing, parity, overrun, break (one entry, wait for high), glitches
                  shorter than half a bit rejected, +-2 % baud error accepted
fifo              full, empty, levels, TX_LOW and RX_HIGH causes, DATA refusals, RX_FLUSH
flow control      CTS pausing a DUMP at byte boundaries, never mid-character; RTS at
                  RTS_THR; both disabled
apb master        source with random wait states: every pair and header word in order;
                  PSLVERR and timeout before the first byte (ERROR) and mid-packet (cut
                  DUMP, padding, CODE); TIMEOUT boundary (TIMEOUT waits pass, one more fails)
host commands     DUMP, RESULT, PING token, ABORT mid-dump, unknown opcode; bad CHECK,
                  stray bytes, errored bytes, gap limit; CMD_COUNT and saturation
gap limit         CMD_CFG.GAP written while a frame waits after SOF, OPCODE or ARG, clock by
                  clock at DIV 256 (``us_gap_lower``): far below the count reached, at its bit
                  period (reached exactly and 8 ticks past) and one bit period above; the drop
                  on the first tick at or past the limit, CMD_COUNT.BAD from T + 2, CMD_BAD
                  from T + 3, ``irq`` from T + 4, counted once; no limit for 2^20 + 16 ticks
                  then GAP 3; GAP 0xFFFF drops at 0xFFFF0 ticks; a PING answered after each
gap random        random frames, pauses and CMD_CFG writes between frames, between bytes and
                  during characters (``us_gap_random``), every count 2 bit periods clear of
                  its limit; GAP 0 periods, pauses far past a limit written later, GAP 0xFFFF
                  over 5000 bit periods, a limit written 2^16 + 16 ticks into a pause;
                  CMD_COUNT, CMD_BAD, CMD_OK, ``irq`` and every answer against a parser model
                  of section 8
gap held          a gap-limit drop on tick T met by a CTRL write clearing CMD_EN or by
                  SOFT_RESET, the hold starting on each of T - 2 .. T + 3 at DIV 256
                  (``us_gap_held``): nothing counted when held before T or with CMD_EN 0 on
                  T; counted when held from T + 2 (BAD from T + 2, CMD_BAD from T + 3,
                  ``irq`` from T + 4); a soft reset acting on T and a hold from T + 1, which
                  section 8 leaves open: BAD, CMD_BAD and ``irq`` agree; no later drop, then
                  a PING answered
starts            register, event edge and level, host; arbitration and START_IGNORED
source races      a write to each of SRC_BASE .. SRC_CFG set up one clock before, on and
                  after a request's take clock, for a host command, an event edge and
                  an event level (from idle and once idle), against a second source
                  model: the request reads one source with one PPROT and timeout, the
                  write acts from the next request; a register request at its nearest
                  clocks (its own write holds the slave port on the take clock)
registers         reset values, RW, W1C with PSTRB, every PSLVERR rule of 3.3, irq latency
resets            hard reset and soft reset mid-character, mid-packet, during a transfer
one-clock resets  hard reset one clock long (``us_reset1``) mid-character both ways (8E2),
                  mid-DUMP, mid host command, during a source transfer, three drawn clocks
                  each: pins of 2.3 in the clock after the reset edge, RTS low from the next,
                  the reset values of 3, line quiet and master idle, then a DUMP (SEQ 0, reset
                  source map and PPROT), a host PING, CMD_COUNT and characters both ways
first reset       one clock out of the random initial state (``us_reset1_first``,
                  ``+first_reset=1``): the same checks after it
throughput        full DUMP at 3 Mbaud with CTS asserted: no idle bit time between
                  characters of the packet (measured and printed)
system            ``loran_delay`` and ``uart_stream`` together: an impulse pair measured,
                  the record dumped, decoded by the host model and compared with the
                  reference model's record and result
================  =====================================================================

Bound checkers (``checkers/uart_stream/``, concurrent SVA under Verilator):

- APB master rules (``us_apb_master_chk``): a setup phase is followed by an access phase;
  PENABLE only after a setup; address, direction, data, strobes and protection stable until
  completion; PSTRB 0 on reads; PSEL dropped without PREADY only on a timeout after exactly
  TIMEOUT + 1 waiting access clocks; address word-aligned.
- APB slave rules: ``apb_slave_chk`` (shared, bound to ``apb_reg_if``).
- FIFO invariants: ``sync_fifo_chk`` (shared, bound to every ``sync_fifo``).
- One byte on the line at a time (``us_tx_chk``): a TX FIFO pop only on a tick with the
  transmitter idle or at the end of a character; each character lasts exactly 16 N ticks;
  the line carries the frame latched at the pop and is high when idle.
- Cross-unit invariants (``uart_stream_chk``): no packet byte pushed into a full TX FIFO
  (no byte lost); never two TX FIFO writers on one clock; the pair FIFO never overflows;
  BUSY covers every master transfer; ``irq`` one clock behind IRQ_STATUS AND IRQ_ENABLE.
- One request, one source (``us_src_copy_chk``): every master transfer's address, PPROT
  and timeout come from the source registers as they were on its request's take clock; an
  accepted source-register write saw BUSY 0 in its setup phase; a write whose setup phase
  falls on a reset edge is not applied, by the slave or by the checker's copy.
- Host command parser (``us_cmd_chk``): a frame model kept from the parser's inputs (SOF,
  OPCODE, ARG, CHECK with a zero byte sum; stray bytes, errored entries and a wrong CHECK
  dropped; the gap count of 8.3, which drops a frame once it reaches GAP x 16, also after
  GAP is lowered below it; nothing counted while the parser is held) gives every good and
  bad pulse on its clock (the clock after the take, two clocks after the gap tick) and each
  command's opcode and ARG; CMD_COUNT's fields step by one with each pulse, hold at 0xFFFF
  and read 0 after COUNT_CLEAR (which wins over an increment on its clock) and after a reset
  edge.
- Receiver (``us_rx_chk``): an entry is a one-clock pulse on the clock after a tick; a break
  entry has data 0 and neither FE nor PE. ``us_rx_model_chk`` runs a model of the rules of
  5.2 beside the receiver and compares every entry, flag and the idle state.

Formal proofs (``formal/uart_stream/``, SymbiYosys, k-induction, each property also in the
bound checkers as concurrent SVA):

- ``us_apb_master``, the APB master handshake: setup then access, controls stable until
  completion or timeout, PSTRB 0 and PWDATA 0 on reads, timeout after exactly TIMEOUT + 1
  waiting clocks, one completion per request, completion and error reports matching the bus.
- ``us_tx``, one byte on the line at a time: a pop only on a tick, idle or at the end of a
  character; each character exactly 16 ticks a bit; the line carrying the frame latched at
  the pop (start, data LSB first, parity, stop bits); the line and pin high while idle.
- ``us_rx``, the receiver rules of 5.2 against a model (start at the first low tick, the
  majority of ticks 7, 8 and 9 of each bit, false start, first stop bit only, parity,
  framing, break as one entry, wait for high), every entry and flag clock by clock, with
  LINE_CFG changing only together with a restart.

The FIFO pointer proof of ``sync_fifo`` is ``formal/sync_fifo.sby``.

11. Figures
===========

=================================================  ==========================================
figure                                             value, measured by
=================================================  ==========================================
idle bit time between DUMP characters at 3 Mbaud   none: largest start-to-start excess over
                                                   one character 0.125 clocks (0.007 bit
                                                   times) over the 4185 gaps of a full DUMP
                                                   (``make run-us_throughput``)
bit period and baud error per divisor              to be measured by ``make run-us_baud``
cell area after synthesis (default parameters)     121 465 um2, 6943 cells of which 1242
                                                   flops (``make synth BLOCK=uart_stream``)
worst setup slack, slow corner, 20 ns clock, at    +9.43 ns on the ``s_uart_cts_n`` and
the floorplan stage (ideal clock, no wires)        ``ev_record`` synchronizer inputs (10 ns
                                                   input delay) (floorplan stage of the flow,
                                                   ``make floorplan BLOCK=uart_stream``)
slack after placement and routing                  to be measured by ``make pnr BLOCK=uart_stream``
proof times                                        under 5 s each (``make formal-us_apb_master``,
                                                   ``make formal-us_tx``, ``make formal-us_rx``)
=================================================  ==========================================
