==============================================
quad_enc: 4X quadrature encoder counter
==============================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

``quad_enc`` counts the A/B quadrature signals of up to eight incremental encoders (three by
default) of the microphone positioning stage. Per axis it filters A, B and the index Z,
decodes every edge of A and B (4X), keeps a 32-bit signed position with an optional modulo
range, captures and checks the index, compares the position against two values, measures
speed and the time between edges, and flags a stalled axis. A pin or a register write
takes a coherent snapshot of every axis with a timestamp. Software sees it through a
32-bit APB4 slave (``doc/common.rst``, ID ``"QE"``, 0x51450100).

It follows the reader of *Lector de Señales en Cuadratura AquadB con Interfaz Serial
Utilizando FPGA* (Icasio Hernández), section III: the Filter module (a change accepted after
three stable samples of the clock; one setting of the filter here), the State Map module
(4X decoding, CW sequence A=1 B=0, A=1 B=1, A=0 B=1, A=0 B=0 counting up), the Counter
module (32-bit up/down counter, per-axis reset) and the Buffer module (a 32-bit latch of the
position; here the snapshot). Its three axes and 50 MHz clock are this block's defaults.
Where the document stops (index, compare, speed, modulo, error counting, interrupts), the
block offers what the HCTL-20xx family of counter chips and its microcontroller successors
(quadrature encoder peripherals with index qualification, position compare and unit timer)
give their users; those choices are marked *(design choice)* below.

One clock ``clk`` (50 MHz, the APB PCLK) and one synchronous active-low reset ``rst_n``
(PRESETn, synchronized outside the block).

::

              per axis n (NUM_AXES copies)
   enc_a[n] --> sync_2ff --> +-----------+ af,bf  +-----------+ step,up  +-------------+
   enc_b[n] --> sync_2ff --> | qe_filter |------->| qe_decode |--------->| qe_position |--> POS,
   enc_z[n] --> sync_2ff --> |  x3 (N)   |---zf-->| 4X, error |--+       | modulo, idx |    INDEX_*
                             +-----------+        +-----------+  |       +-------------+
                                   ^ sample_tick        ^        |  step   |  pos, stepped
                                   |                    |        +-------->+-------------+
                                   |                    |        |         | qe_compare  |--> cmp_out[n]
                                   |                    |        |         | CMP0, CMP1  |
                                   |                    |        |         +-------------+
                                   |                    |        +-------->+-------------+
                                   |                    |                  | qe_rate     |--> SPEED,
                                   |                    |    speed_tick -->| speed, edge |    EDGE_PERIOD,
                                   |                    |                  | time, stall |    STALL
                                   |                    |                  +-------------+
   latch_in --> sync_2ff --> +-------------+ sample_tick, speed_tick, snap, timestamp
                             | qe_timebase |---------------------------------------------> all axes
                             +-------------+
   s_apb_* <--> apb_reg_if <--> qe_regs (configuration, IRQ status, read mux) --> irq

2. Parameters
=============

==========  =======  ======  =================================================================
parameter   default  range   meaning
==========  =======  ======  =================================================================
NUM_AXES    3        1 to 8  encoder axes; any other value fails at elaboration
==========  =======  ======  =================================================================

The register map has room for eight axes (section 5); an axis slot at or above NUM_AXES is
unmapped.

3. Ports
========

=================  ===  ========  ===========================================================
port               dir  width     meaning
=================  ===  ========  ===========================================================
clk                in   1         50 MHz clock, also the APB PCLK
rst_n              in   1         synchronous active-low reset (PRESETn)
s_apb_psel         in   1         APB4 select
s_apb_penable      in   1         APB4 enable (access phase)
s_apb_pwrite       in   1         1 write, 0 read
s_apb_paddr        in   12        byte address
s_apb_pwdata       in   32        write data
s_apb_pstrb        in   4         byte-lane write strobes
s_apb_pprot        in   3         accepted and ignored
s_apb_prdata       out  32        read data; 0 on writes and on errors
s_apb_pready       out  1         always high: every access completes with no wait state
s_apb_pslverr      out  1         error response, with PREADY in the access phase
enc_a              in   NUM_AXES  encoder channel A per axis, asynchronous to clk
enc_b              in   NUM_AXES  encoder channel B per axis, asynchronous to clk
enc_z              in   NUM_AXES  encoder index Z per axis, active high, asynchronous
latch_in           in   1         snapshot request for all axes, rising edge, asynchronous
cmp_out            out  NUM_AXES  one-clock pulse per compare match of the axis, registered
irq                out  1         level interrupt, active high, registered
=================  ===  ========  ===========================================================

Every asynchronous input (``enc_a``, ``enc_b``, ``enc_z``, ``latch_in``) passes its own
``sync_2ff`` (two flops reset to 0) before any logic sees it.

4. Function and timing
======================

Clock numbering used in this section: *cycle c* is the clock period that starts at rising
edge c; a register "loaded at edge c+1" reads its new value in cycle c+1. Cycle 0 is the
period after the last edge at which ``rst_n`` was sampled low (every register holds its
reset value in cycle 0). An APB read returns the register value of its setup-phase cycle.
A register write takes effect at the edge that ends its access-phase cycle (``reg_wr_en``,
cycle w): written values are in force from cycle w+1.

A pin that changes before edge k (meeting setup) is seen by the logic from cycle k+1: the
synchronizer's two flops. An edge near a clock edge may resolve one clock later
(metastability): every figure for asynchronous pins below allows one clock of uncertainty.

4.1 Time bases (``qe_timebase``)
--------------------------------

One counter each, shared by all axes, so every axis samples and latches on the same clock.

- **Sample tick.** A down-counter loaded with PRESCALE; ``sample_tick`` is high in each
  cycle where it reads 0, and it reloads PRESCALE at that edge. The sample period is
  P = PRESCALE + 1 clocks (1 to 65536). The counter holds PRESCALE's reset value 0 in cycle
  0, so ticks come in every cycle from cycle 0 on. A PRESCALE write in cycle w loads the
  counter with the new value at edge w+1: the next ticks are in cycles w+1+PRESCALE,
  w+1+PRESCALE+P, ... (a tick in cycle w itself still happens).
- **Speed tick.** The same scheme with SPEED_PERIOD: a tick every T = SPEED_PERIOD + 1
  clocks (1 to 2^32), the first in cycle SPEED_PERIOD after reset (cycle 49 999 at the reset
  value, so T = 1 ms), and in cycle w+1+SPEED_PERIOD after a write in cycle w.
- **Timestamp.** A free-running 32-bit counter, TIMESTAMP = c mod 2^32 in cycle c.
- **Latch input.** ``latch_in`` after ``sync_2ff``; a rising edge is a cycle in which the
  synchronized level is 1 and was 0 in the cycle before. The level reads in STATUS.LATCH.

4.2 Noise filter (``qe_filter``, one each for A, B and Z of an axis)
----------------------------------------------------------------------

Each filter holds its output level F (reset 0) and an 8-bit count K (reset 0). In every
cycle with ``sample_tick`` it takes the synchronized input S and, with N = FILTER_LEN of the
axis (1 to 255):

========================  ===================================
condition (tick cycle)    action at the next edge
========================  ===================================
S = F                     K <- 0
S /= F and K + 1 >= N     F <- S, K <- 0
S /= F and K + 1 < N      K <- K + 1
========================  ===================================

Cycles without a tick change nothing. So F takes a new level after N consecutive samples at
that level, and only then (``>=`` keeps the rule safe when N is lowered while K is high).
F of a tick cycle t is the new level from cycle t+1. The reference document's filter is
N = 3 with PRESCALE = 0, the reset setting.

Pulse widths, for a pulse of W clocks on the synchronized input (a level different from F
that lasts W consecutive cycles), P = PRESCALE + 1:

=====================================  =======================================================
pulse                                  rule
=====================================  =======================================================
always passed (shortest sure pass)     W >= N * P
always rejected (longest sure reject)  W <= (N - 1) * P
in between                             passed if and only if the pulse holds N sample ticks;
                                       with P = 1 there is no band: passed iff W >= N
=====================================  =======================================================

At the pins (asynchronous, one clock of synchronizer uncertainty, clock period 20 ns) a
pulse of T ns is always passed for T >= (N*P + 1) * 20 ns and always rejected for
T <= ((N - 1)*P - 1) * 20 ns (nothing is surely rejected for N = 1). Examples:

=====  ========  ==========================  ==========================
N      PRESCALE  sure pass (sync / pin)      sure reject (sync / pin)
=====  ========  ==========================  ==========================
1      0         1 clk / 40 ns               none / none
3      0         3 clk / 80 ns               2 clk / 20 ns
3      9         30 clk / 620 ns             20 clk / 380 ns
255    0         255 clk / 5.12 us           254 clk / 5.06 us
255    65535     16 711 680 clk / 334.2 ms   16 646 144 clk / 332.9 ms
=====  ========  ==========================  ==========================

Pin-to-filter latency: a level change at the synchronized input in cycle k+1 (pin before
edge k) that holds is taken by F at the N-th tick cycle t_N >= k+1; t_N - (k+1) lies
between (N-1)*P and N*P - 1. F reads the new level from cycle t_N + 1.

4.3 4X decoder and illegal transitions (``qe_decode``)
------------------------------------------------------

The decoder compares the filtered levels of cycle c, {A, B} = {F_A, F_B}, with those of cycle
c-1 (a register that follows them in every cycle, whatever ENABLE holds, so enabling an
axis never sees a stale transition). Since F changes only the cycle after a tick, the
decoder sees at most one change per sample. With AX_CTRL.SWAP = 0:

=====================  ========================  ===========================
previous {A,B}         present {A,B}             result in cycle c
=====================  ========================  ===========================
00, 10, 11, 01         10, 11, 01, 00            count up (+1)
10, 11, 01, 00         00, 10, 11, 01            count down (-1)
any                    the same                  nothing
00 / 11 / 10 / 01      11 / 00 / 01 / 10         illegal: no count
=====================  ========================  ===========================

The up sequence 00, 10, 11, 01 is the reference document's CW sequence (A leads B).
SWAP = 1 exchanges up and down (an encoder mounted the other way round); it does not change
which quadrant the index qualification sees. A count in cycle c is a *step* of that cycle,
with a direction, up (+1) or down (-1).

When AX_CTRL.ENABLE = 0 there are no steps, no illegal transitions and no index events.

An illegal transition (A and B both changed, in one sample) in an enabled axis gives no
step, sets AX_IRQ_STATUS.ILLEGAL (the sticky error bit) and increments ERR_COUNT (16 bits,
saturating at 0xFFFF), both loaded at edge c+1. AX_CMD.ERR_CLEAR in cycle w sets ERR_COUNT
to 0 at edge w+1 (an illegal transition of cycle w is not counted). The direction and the
position stay as they were; the next legal change counts from the new state.

**Count rate.** The filter needs N samples per level and the two channels must change in
different samples, so edges (of A or B) spaced at least N*P clocks apart at the synchronized
inputs are all counted, and with asynchronous pins (one clock of uncertainty) edges at least
(N*P + 1) clocks apart. For the shortest filter (N = 1, PRESCALE = 0): one count per clock,
50 M counts/s, for inputs synchronous to ``clk``; 2 clocks (40 ns) per edge, 25 M counts/s
(A and B at 6.25 MHz) guaranteed from asynchronous pins. Measured by ``make run-qe_rate``
(section 7.4): the position equals the model's with no illegal transition.

**Pin-to-position latency.** For a legal edge on A or B whose synchronized level changes in
cycle k+1 and is taken by F at tick cycle t_N (section 4.2), the step is in cycle t_N + 1
and POS reads the new value from cycle t_N + 2. With N = 1, PRESCALE = 0: pin before edge k,
POS new in cycle k+3.

4.4 Position counter (``qe_position``)
--------------------------------------

POS is a 32-bit register, read as two's complement. In each cycle, the first matching row
decides POS at the next edge:

====================================================  ==========================================
condition in cycle c                                  POS at edge c+1
====================================================  ==========================================
AX_CMD.CLEAR written (cycle c = w)                    0
AX_CMD.LOAD written (and not CLEAR)                   PRESET (value in force in cycle c)
index event with reset enabled (section 4.5)          0
step                                                  POS_STEP
otherwise                                             POS
====================================================  ==========================================

The commands act whatever ENABLE holds. A command or index reset in the cycle of a step
replaces that step's count (the step still counts for SPEED, EDGE_PERIOD, DIR, the index
distance and the stall timer; no compare match and no wrap flag come from it). POS_STEP,
the position after the step:

====================  ===================================  ============================================
mode (AX_CTRL)        up                                   down
====================  ===================================  ============================================
linear (MODULO = 0)   POS + 1 mod 2^32;                    POS - 1 mod 2^32;
                      OVF if POS = 0x7FFFFFFF              UNF if POS = 0x80000000
modulo (MODULO = 1)   0 and OVF if POS >= TOP (unsigned);  TOP and UNF if POS = 0 or POS > TOP
                      else POS + 1                         (unsigned); else POS - 1
====================  ===================================  ============================================

TOP = CPR - 1, with CPR the counts per revolution (1 to 2^31) in force in cycle c. In modulo
mode POS runs 0, 1, ..., CPR-1, 0, ... upwards and the reverse downwards; a POS outside
0..TOP (after a LOAD or a mode change) goes to 0 on an up step and to TOP on a down step,
as a wrap. OVF and UNF (AX_IRQ_STATUS, *design choice* for the modulo wraps, which serve as
revolution ticks) are set at edge c+1 when the row "step" applies.

4.5 Index (``qe_position``)
---------------------------

The qualified index is ``Q = F_Z and (QUAL_EN = 0 or {F_A, F_B} = QUAD)`` with the unswapped
filtered levels. An *index event* is a cycle c of an enabled axis where Q = 1 and Q was 0 in
cycle c-1 (the previous Q is tracked in every cycle). With qualification, an encoder whose Z
pulse covers the quadrant gives its event on entering the quadrant from either side, at the
same position in both directions. At an index event, loaded at edge c+1:

- INDEX_POS <- POS_STEP if cycle c has a step, else POS (the position including that
  cycle's count, before any reset or command);
- INDEX_DELTA <- D + s, where D is the sum of the steps (+1 up, -1 down, wrapping modulo
  2^32) since the previous index event and s is the step of cycle c (+1, -1 or 0); D is
  then 0. While ENABLE = 0, D is held at 0 and no index event counts as a previous one;
- AX_STATUS.IDX_SEEN <- 1 and AX_IRQ_STATUS.INDEX <- 1 (an event wins over a W1C clear on
  the same edge);
- POS <- 0 when IDX_MODE = 2 (every index), or when IDX_MODE = 1 and IDX_SEEN was 0 in
  cycle c (first index only; clearing IDX_SEEN re-arms it). IDX_MODE = 0: capture only.

**Index check.** When IDX_CHECK = 1 in cycle c+1 and the event of cycle c had a previous
index event since the axis was enabled, AX_IRQ_STATUS.IDX_ERR is set at edge c+2 if
INDEX_DELTA (as read in cycle c+1) is none of 0, CPR and -CPR (mod 2^32), with the CPR in
force in cycle c+1. 0 is accepted: crossing the same index again after a reversal.

4.6 Compare (``qe_compare``)
----------------------------

Two registers CMP0 and CMP1 per axis. Because POS moves by one count, a crossing of a value
is the count step that lands on it, from either direction (a modulo wrap step included). A
*match* of CMPx is a cycle c+1 where:

- cycle c had a step that set POS (the row "step" of section 4.4), and
- POS (in cycle c+1) equals CMPx (the value in force in cycle c+1), and
- AX_CTRL.CMPx_EN = 1 in cycle c+1.

A LOAD, CLEAR or index reset that lands on the value is not a crossing. A dwell on the value
gives one match; leaving and coming back gives another. At a match of cycle c+1,
AX_IRQ_STATUS.CMPx is set at edge c+2 and ``cmp_out[n]`` is high for the one cycle c+2
(``cmp_out[n]`` is the registered OR of the two compares' matches, so a match of both on one
clock gives one pulse; matches of the two compares on consecutive cycles give two consecutive
high cycles). Two matches of one compare are at least two cycles apart (a count never lands
on the value it left), so each crossing gives exactly one pulse; the exceptions are modulo
mode with CPR = 1, where POS is always 0 and every step is a wrap onto 0 (a match per step),
and a CMPx rewritten between the two steps. Step to pulse: 2 clocks; pin to ``cmp_out``
with N = 1, PRESCALE = 0: pin before edge k, pulse in cycle k+4.

4.7 Speed, edge time and stall (``qe_rate``)
--------------------------------------------

- **SPEED.** A signed accumulator sums the steps (+1, -1) of every cycle; it saturates at
  0x7FFFFFFF and 0x80000000. In a speed-tick cycle t, SPEED <- accumulator + step of cycle t
  (saturated), and the accumulator restarts from 0 at edge t+1. So SPEED read in cycle t+1
  is the signed count of the steps in cycles t' + 1 .. t, t' the previous tick (the first
  period after reset: cycles 0 .. t). Counts per second = SPEED * 50e6 / T. The global
  IRQ_STATUS.SPEED is set at edge t+1. SPEED resets to 0.
- **EDGE_PERIOD.** A 32-bit timer E counts the clocks since the last step: E <- 1 at the
  edge after a step cycle, else E <- E + 1, saturating at 0xFFFFFFFF; reset value
  0xFFFFFFFF. At a step in cycle c, EDGE_PERIOD <- E (its value in cycle c) at edge c+1: the
  number of clocks between the last two steps, 0xFFFFFFFF when that is 2^32 - 1 or more or
  when the step is the first since reset. Speed at low rates = 50e6 / EDGE_PERIOD counts/s.
  Reset 0xFFFFFFFF.
- **STALL.** At each edge, STALL <- (ENABLE = 1 and STALL_TIMEOUT /= 0 and
  E >= STALL_TIMEOUT and no step in the cycle). With the last step in cycle c0, STALL reads 1
  from cycle c0 + STALL_TIMEOUT + 1, and 0 again from the cycle after the next step.
  AX_IRQ_STATUS.STALL is set at the edge where STALL goes from 0 to 1. An axis with no
  step since reset stalls as soon as it is enabled with a timeout (E starts saturated).
- **DIR.** AX_STATUS.DIR is the direction of the last step (1 up), reset 0.

The steps counted here are the decoder's, whatever the position row of section 4.4 chose.

4.8 Snapshot
------------

A snapshot happens in a cycle s with a CTRL.SNAPSHOT write (s = w) or a rising edge of the
synchronized ``latch_in`` while CTRL.LATCH_EN = 1 (both in one cycle: one snapshot). At edge
s+1, for every axis: SNAP_POS <- POS, SNAP_SPEED <- SPEED, SNAP_PERIOD <- EDGE_PERIOD (their
values in cycle s); globally SNAP_TIME <- TIMESTAMP (= s mod 2^32), SNAP_COUNT <-
SNAP_COUNT + 1 (wrapping) and IRQ_STATUS.SNAP <- 1. Software reads the set at leisure and
SNAP_COUNT tells whether a new one came in between. Pin to snapshot: ``latch_in`` rising
before edge k gives s = k+1 (the Buffer module's latch of the reference document, here
on request).

4.9 Interrupts
--------------

Per axis, AX_IRQ_STATUS holds eight sticky causes (section 5.3), each set at the edge named
above whatever AX_IRQ_ENABLE holds, cleared by writing 1 (a cause on the same edge wins).
The global IRQ_STATUS has, in bits 7:0, one read-only summary bit per axis:
``|(AX_IRQ_STATUS & AX_IRQ_ENABLE)`` of that axis, in the same cycle; and two sticky global
causes, SNAP and SPEED (W1C; a cause on the same edge wins). ``irq`` is a flop: irq in
cycle c+1 = ``|(IRQ_STATUS & IRQ_ENABLE)`` in cycle c. So ``irq`` rises one cycle after the
cause reads 1 in its status register, two cycles after the event cycle (three for IDX_ERR
and the compares, counted from the step).

4.10 Reset and enable
---------------------

``rst_n`` low at an edge loads every register with its reset value (section 5): filters at
level 0 with count 0, decoder history 00, POS 0, all captures 0 except EDGE_PERIOD,
SNAP_PERIOD and the edge timer at 0xFFFFFFFF, all status and IRQ bits 0, ``cmp_out`` and
``irq`` 0, time base counters at their register values. There is no soft reset:
AX_CTRL.ENABLE = 0 stops an axis's counting and events (filters, decoder history and the
edge timer run on), and the CLEAR, LOAD and ERR_CLEAR commands set its counters. After reset
the synchronizers read 0 for two clocks and a filter needs N*P more clocks to follow a pin
held at 1; an axis is enabled after that time so that its first transition is a real one
(ENABLE resets to 0).

4.11 Error cases
----------------

=======================================  ==================================================
case                                     behaviour
=======================================  ==================================================
A and B change in one filtered sample    no count; ILLEGAL, ERR_COUNT (section 4.3)
edges faster than section 4.3's rate     counts lost or illegal transitions; never more
                                         than one count per sample
glitch shorter than the filter           ignored (section 4.2)
count past 0x7FFFFFFF / 0x80000000       wraps; OVF / UNF
index distance not 0 or +-CPR            IDX_ERR when IDX_CHECK (section 4.5)
no step within STALL_TIMEOUT             STALL level and cause
refused APB access                       PSLVERR, no effect (section 5.4)
=======================================  ==================================================

5. Register map
===============

APB4 at PCLK = clk, 12-bit byte address, 32-bit registers, no wait state (PREADY always
high). Access types as in ``doc/common.rst``: RW, RO, W1C, SC. Unlisted bits read 0 and are
ignored on write. PSTRB is honoured per byte lane: a write merges PWDATA into the lanes
whose strobe is set and the value checks apply to the merged value; an SC or W1C bit acts
only when its lane's strobe is set. PPROT is ignored; reads ignore PSTRB. Offsets, fields
and reset values are also in ``rtl/quad_enc/quad_enc_defs.vh``.

5.1 Global registers
--------------------

======  ============  ======  ==========  ======================================================
offset  name          access  reset       fields
======  ============  ======  ==========  ======================================================
0x000   ID            RO      0x51450100  "QE", major 1, minor 0
0x004   CTRL          mixed   0x00000000  0 SNAPSHOT (SC); 8 LATCH_EN (RW)
0x008   STATUS        RO      see text    0 LATCH (synchronized latch_in); 11:8 NUM_AXES
0x00C   IRQ_ENABLE    RW      0x00000000  7:0 AXIS (bit n axis n); 16 SNAP; 17 SPEED
0x010   IRQ_STATUS    mixed   0x00000000  7:0 AXIS (RO summary); 16 SNAP (W1C); 17 SPEED (W1C)
0x014   PRESCALE      RW      0x00000000  15:0 sample period - 1, in clocks
0x018   SPEED_PERIOD  RW      0x0000C34F  31:0 speed time base - 1, in clocks (49 999: 1 ms)
0x01C   TIMESTAMP     RO      0           31:0 free-running clock count
0x020   SNAP_TIME     RO      0           31:0 TIMESTAMP of the last snapshot
0x024   SNAP_COUNT    RO      0           31:0 snapshots since reset, wrapping
======  ============  ======  ==========  ======================================================

STATUS reads NUM_AXES in bits 11:8 and the latch level in bit 0 (reset value
``NUM_AXES << 8``). IRQ_ENABLE.AXIS and IRQ_STATUS.AXIS bits at or above NUM_AXES read 0
and ignore writes. Offsets 0x028..0x0FC are unmapped.

5.2 Axis registers
------------------

Axis n (0 to NUM_AXES-1) has its block at 0x100 + 0x80 * n (stride 0x80: axis 0 at 0x100,
axis 1 at 0x180, axis 2 at 0x200, ..., axis 7 at 0x480). Offsets below are within the
block; the offsets 0x4C..0x7C of a block, and every block of an axis at or above NUM_AXES
up to 0xFFC, are unmapped.

======  ==============  ======  ==========  =================================================
offset  name            access  reset       fields
======  ==============  ======  ==========  =================================================
0x00    AX_CTRL         RW*     0x00030000  modes, see below
0x04    AX_CMD          SC      0           0 CLEAR; 1 LOAD; 2 ERR_CLEAR
0x08    AX_STATUS       mixed   0           levels, IDX_SEEN, see below
0x0C    AX_IRQ_ENABLE   RW      0           7:0, per cause (section 5.3)
0x10    AX_IRQ_STATUS   W1C     0           7:0, per cause (section 5.3)
0x14    POS             RO      0           31:0 position, signed
0x18    PRESET          RW      0           31:0 value loaded by AX_CMD.LOAD
0x1C    CPR             RW*     0x00001000  31:0 counts per revolution, 1 to 2^31
0x20    CMP0            RW      0           31:0 compare value 0
0x24    CMP1            RW      0           31:0 compare value 1
0x28    INDEX_POS       RO      0           31:0 position at the last index event
0x2C    INDEX_DELTA     RO      0           31:0 signed steps between the last two index
                                            events
0x30    SPEED           RO      0           31:0 signed steps in the last speed period
0x34    EDGE_PERIOD     RO      0xFFFFFFFF  31:0 clocks between the last two steps
0x38    STALL_TIMEOUT   RW      0           31:0 clocks; 0 disables the stall flag
0x3C    ERR_COUNT       RO      0           15:0 illegal transitions, saturating
0x40    SNAP_POS        RO      0           31:0 POS at the last snapshot
0x44    SNAP_SPEED      RO      0           31:0 SPEED at the last snapshot
0x48    SNAP_PERIOD     RO      0xFFFFFFFF  31:0 EDGE_PERIOD at the last snapshot
======  ==============  ======  ==========  =================================================

RW*: the write is refused when the merged value breaks the rule of section 5.4.

AX_CTRL fields:

=====  ==========  =====  ==========================================================
bits   field       reset  meaning
=====  ==========  =====  ==========================================================
0      ENABLE      0      count, flag errors and take index events
1      SWAP        0      exchange up and down (section 4.3)
2      MODULO      0      0 linear, 1 modulo CPR (section 4.4)
5:4    IDX_MODE    0      0 capture only, 1 reset POS on the first index (IDX_SEEN
                          = 0), 2 reset POS on every index; 3 is refused
6      IDX_CHECK   0      flag IDX_ERR on a wrong index distance (section 4.5)
7      QUAL_EN     0      qualify Z with the quadrant QUAD
9:8    QUAD        0      quadrant {A, B} in which Z counts: bit 9 A, bit 8 B
12     CMP0_EN     0      compare 0 matches
13     CMP1_EN     0      compare 1 matches
23:16  FILTER_LEN  3      N, samples a new level must hold, 1 to 255; 0 is refused
=====  ==========  =====  ==========================================================

AX_CMD: CLEAR (POS <- 0), LOAD (POS <- PRESET; CLEAR wins when both are written),
ERR_CLEAR (ERR_COUNT <- 0), all at the edge after the write's completion cycle; reads 0.

AX_STATUS fields:

=====  ========  ======  =====================================================
bit    field     access  meaning
=====  ========  ======  =====================================================
0      A         RO      filtered A (F_A), before SWAP
1      B         RO      filtered B
2      Z         RO      filtered Z
3      DIR       RO      direction of the last step, 1 up
4      STALL     RO      the stall level (section 4.7)
8      IDX_SEEN  W1C     an index event came since it was last cleared
=====  ========  ======  =====================================================

5.3 Interrupt causes of an axis
-------------------------------

=====  =========  ============================================================
bit    cause      set at
=====  =========  ============================================================
0      OVF        edge c+1 of an up step that wraps (section 4.4)
1      UNF        edge c+1 of a down step that wraps
2      ILLEGAL    edge c+1 of an illegal transition (section 4.3)
3      INDEX      edge c+1 of an index event (section 4.5)
4      IDX_ERR    edge c+2 of an index event failing the check (section 4.5)
5      CMP0       edge c+2 of a match of CMP0 in cycle c+1 (section 4.6)
6      CMP1       edge c+2 of a match of CMP1
7      STALL      the edge where STALL rises (section 4.7)
=====  =========  ============================================================

5.4 PSLVERR rules
-----------------

A refused transfer has no effect and returns PRDATA 0. The decision is taken in the setup
phase; no register that a rule reads changes between setup and completion except through
the transfer itself.

=============================================  ===============================================
access                                         refused when
=============================================  ===============================================
any                                            the address is unaligned (PADDR[1:0] /= 0)
                                               or unmapped (sections 5.1, 5.2)
write to ID, STATUS, TIMESTAMP, SNAP_TIME,     always (read-only)
SNAP_COUNT, POS, INDEX_POS, INDEX_DELTA,
SPEED, EDGE_PERIOD, ERR_COUNT, SNAP_POS,
SNAP_SPEED, SNAP_PERIOD
write to AX_CTRL                               merged FILTER_LEN = 0 or merged IDX_MODE = 3
write to CPR                                   merged value 0 or above 0x80000000
=============================================  ===============================================

Reads of mapped addresses, and writes to CTRL, IRQ_ENABLE, IRQ_STATUS, PRESCALE,
SPEED_PERIOD, AX_CMD, AX_STATUS, AX_IRQ_ENABLE, AX_IRQ_STATUS, PRESET, CMP0, CMP1 and
STALL_TIMEOUT, are never refused.

6. Units
========

===============  ============================================================================
module           role
===============  ============================================================================
quad_enc         top: APB front end, register file, time base, NUM_AXES axes
qe_regs          register file: configuration, IRQ status, refusal rules, read mux, irq flop
qe_timebase      sample and speed ticks, timestamp, latch_in synchronizer, snapshot strobe,
                 SNAP_TIME and SNAP_COUNT
qe_axis          one axis: three synchronizers and filters, decoder, position, compare, rate,
                 the axis snapshot registers
qe_filter        the noise filter of one input (section 4.2)
qe_decode        4X decode, illegal transitions, ERR_COUNT (section 4.3)
qe_position      POS, modulo, commands, index capture, reset and check (4.4, 4.5)
qe_compare       two compares and the cmp_out flop (section 4.6)
qe_rate          SPEED, EDGE_PERIOD, STALL, DIR (section 4.7)
apb_reg_if       shared APB4 front end (``doc/common.rst``)
sync_2ff         shared synchronizer
===============  ============================================================================

Every stage is one register deep: the longest path is the 32-bit modulo step (an
increment or decrement and an unsigned compare in parallel, then a 3-way select) and the
read mux of up to 162 words (10 global, 19 per axis) decoded from PADDR.

7. Verification plan
====================

The bench and the reference model are written from this page. The model counts from the
ideal motion (a position in quarter cycles of the encoder), not from the design's filtered
signals, and converts it to pin waveforms itself.

7.1 Tests (``tests/quad_enc``)
------------------------------

- Motion profiles per axis: constant speed both ways, acceleration, reversal, dwell; POS,
  DIR, SPEED and EDGE_PERIOD against the model at every read.
- Filter: glitches of W = (N-1)*P and N*P clocks, and between, for several N and PRESCALE,
  and contact bounce; passed/rejected as section 4.2 says.
- Count rate: edges every N*P clocks (synchronous drive) and every N*P + 1 clocks for the
  shortest filter; no lost count, no ILLEGAL.
- Illegal jumps: ILLEGAL, ERR_COUNT, saturation at 0xFFFF (or its read of the counter by a
  long run outside the CI budget), no count.
- Linear wraps with OVF/UNF after a LOAD near the limits; modulo with several CPR, both
  directions, out-of-range LOAD.
- Wrap flags count by count (``qe_wrap_edges``): single counts both ways from loads at and
  beside 0x7FFFFFFF, 0x80000000 and 0, walks of single counts across both linear limits,
  and modulo counts from TOP - 1, TOP, TOP + 1, 0, 1 and 0xFFFFFFFF for CPR 1, 2, 5 and
  2^31, on the first and the last axis; after every count POS and AX_IRQ_STATUS read
  exactly and ``irq`` watched clock by clock with OVF and UNF enabled. Then, on the same
  axes, counts whose step falls in the very cycle of an AX_CMD CLEAR, an AX_CMD LOAD or an
  index reset (IDX_MODE every index), from linear 0x7FFFFFFF up, 0x80000000 down, modulo TOP
  up and 0 down and from the start beside each: POS from the command or the reset, no OVF
  or UNF, INDEX for the index reset, DIR of the step; the model's events show that step and
  command fell in one cycle, and a count that misses fails.
- Random traffic near the limits (``qe_random_edges``, ``+edge_values=1``): PRESET, CMP0
  and CMP1 drawn mostly within 30 counts of 0x7FFFFFFF, 0x80000000 and 0xFFFFFFFF, CPR now
  and then 2^31 - 1 or 2^31, extra LOADs, OVF/UNF mostly enabled and IRQ_ENABLE mostly
  every axis without SNAP and SPEED; the run fails with fewer than 20 model wraps of each
  kind (linear OVF, linear UNF, modulo OVF, modulo UNF, modulo at TOP >= 2^31 - 2).
- Index: pulses of several widths and quadrants, qualified and not; the three IDX_MODE
  settings with IDX_SEEN re-arm; index check with right and wrong CPR and a reversal.
- Compare: crossings both ways, dwell on the value, both compares on one value, LOAD onto
  the value (no pulse); ``cmp_out`` pulses counted one per crossing.
- Stall: timeout reached and cleared by an edge, timeout 0.
- Snapshot: by register and by ``latch_in``, coherent with the model's state on the
  snapshot cycle, SNAP_COUNT.
- Registers: reset values, every PSLVERR rule, PSTRB merging, W1C and SC behaviour, irq
  timing; random register traffic and random motion on fixed seeds with reset in
  operation, every checker bound.
- One-clock reset (``qe_reset1``): ``rst_n`` low at one edge while every axis counts (drawn
  clocks), on each edge k .. k+3 of a ``latch_in`` snapshot and k .. k+7 of a count onto
  CMP0, with causes and ``irq`` pending and counts away from 0: ``irq`` and ``cmp_out`` 0 in
  cycle 0, TIMESTAMP 1 in cycle 1, every register at its section 5 reset value, then motion,
  index, compares and a snapshot against the model and the ideal counter.
- First reset one clock long out of the random initial state (``qe_reset1_first``,
  ``+first_reset=1``): the same checks.

7.2 Checkers (``checkers/quad_enc``)
------------------------------------

=================  ==========================================================================
checker            properties
=================  ==========================================================================
qe_axis_chk        a filtered level changes only the cycle after a sample tick; a step is one
                   changed channel of the filtered sample and an illegal transition two; a
                   step follows a tick and never comes with an illegal transition; POS is
                   held, moves to POS_STEP, or is set by CLEAR, LOAD or an index reset; TOP
                   is CPR - 1 and the negated CPR -CPR in every cycle; the OVF and UNF events
                   exactly in the cycle of a step that sets POS and wraps (section 4.4,
                   linear and modulo), never otherwise; a match only the cycle after a
                   crossing step onto the enabled value, and every such step gives one; no
                   two matches of one compare on consecutive cycles (except section 4.6's
                   cases); ``cmp_out`` the registered OR
qe_filter_chk      the output changes only the cycle after a tick, to the level sampled on
                   it, after FILTER_LEN samples; nothing changes without a tick; the count
                   stays below FILTER_LEN and restarts on a sample at the output level
qe_regs_chk        ``reg_refuse`` equals the rules of section 5.4 in every cycle; ``irq`` the
                   registered OR of the enabled causes; SNAP and SPEED set by their events
qe_top_chk         PREADY always high
apb_slave_chk      shared: APB4 handshake, PSLVERR only on completion, PRDATA 0 on errors
                   and writes (bound to ``apb_reg_if``)
=================  ==========================================================================

Each formal property below has its concurrent twin in these checkers (``a_*`` names match
where the property is the same). A comparison with an earlier cycle counts only when
``rst_n`` was high in that cycle, so a reset of one clock is not taken for a change.

7.3 Formal proofs (``formal/quad_enc``, SymbiYosys, k-induction)
----------------------------------------------------------------

=============  ==============================================================================
proof          property
=============  ==============================================================================
qe_count       on one axis with free pins, ticks, configuration and commands: a filtered
               level changes only after a tick; a step is one changed channel of a filtered
               sample, an illegal transition two, never both; POS is held, moves by one
               count (POS_STEP), or is set by CLEAR, LOAD or an index reset; POS never
               changes on an illegal transition otherwise; the OVF and UNF events exactly
               with a step that sets POS and wraps (section 4.4), never otherwise, with the
               index reset taken from the index event and IDX_MODE as section 4.5 gives it
qe_cmp         one match (and one ``cmp_out`` pulse) per crossing: a match exactly when the
               previous cycle's step landed on the enabled compare value, never on two
               consecutive cycles for one unchanged compare (CPR = 1 in modulo mode
               excepted), ``cmp_out`` the registered OR
qe_apb         the whole block at NUM_AXES = 2 under the APB4 master rules: PREADY always
               high, PSLVERR exactly on the rules of section 5.4 and only in an access
               phase, PRDATA 0 on writes, errors and outside the access phase
=============  ==============================================================================

Results: ``make formal-qe_count``, ``make formal-qe_cmp``, ``make formal-qe_apb``, each
proven by k-induction in a few seconds.

7.4 Figures to measure
----------------------

=======================================  ===================================================
figure                                   measured by, result
=======================================  ===================================================
highest count rate without loss, N = 1   ``make run-qe_rate``: edges every clock
                                         (synchronous drive) 50 M counts/s, every 2 clocks
                                         25 M counts/s, 45 000 edges each, none lost, no
                                         illegal transition (target: section 4.3)
filter pass/reject widths                ``make run-qe_filter``: shortest sure pass N*P and
                                         longest sure reject (N-1)*P clocks for nine
                                         settings over every sample phase, and no pin pulse
                                         against the pin figures for three settings;
                                         N = 255, PRESCALE = 65535 by ``make qe-long``
cells and area, NUM_AXES = 3             ``make synth BLOCK=quad_enc``: 17 032 cells,
                                         2 246 flops, 0.249 mm2
worst setup slack, slow corner, 20 ns    floorplan stage of the flow after
                                         ``make synth BLOCK=quad_enc``, ideal clock, no
                                         wires: +9.43 ns (an ``enc_*`` pin to its
                                         synchronizer, 10 ns input delay); worst
                                         register-to-register path 3.3 ns (+16.25 ns)
setup and hold after routing             to be measured by ``make pnr BLOCK=quad_enc``
=======================================  ===================================================
