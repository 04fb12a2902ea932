=========================================================================
loran_delay4: four-channel delay meter with sub-sample peak interpolation
=========================================================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

``loran_delay4`` is the four-microphone variant of ``loran_delay``. It drives four serial
12-bit ADCs from one sclk and one start line, triggers on an impulse on any channel, records
all four channels around the trigger and correlates channels 1, 2 and 3 against channel 0
in real time, over lags -146..+146 with the definition, window and 26-bit accumulators of
``loran_delay``. For each of the three pairs (0,1), (0,2) and (0,3) it reports the integer
peak with its neighbours and the peak refined below one sample by a parabola through
R[k-1], R[k] and R[k+1], as a fixed-point lag and as a delay in nanoseconds, over a 32-bit
APB4 slave. It is its own top, usable alone, and follows ``common.rst``.

Everything that is the same as in ``loran_delay`` is ``loran_delay``'s unit, reused through
a channel-count or pair-count parameter (section 3); ``spec.rst`` and ``registers.rst``
remain the reference for the rules this page only extends. New here: the interpolator
``ld4_interp`` (one sequential divider shared by the three pairs), the register file
``ld4_regs`` on the shared ``apb_reg_if``, and the top.

::

   m_adc_sdata[3:0]
        |
        v
   +------------+ sample   +--------+ tagged   +----------+
   |  adc_if    |--------->|  trig  |--------->|  capbuf  |  2 x 1024x32 record
   |  4 x       | stream   |  4 ch  | stream   +----------+
   |  sync_2ff  | x0..x3   +--------+    |     +----------+
   +------------+            ^   |       +---->|   corr   |  512x32 history
     |        |              |   +-> trig_out  |  3 MAC   |  2 banks of
   sclk     start            |                 |  lanes   |  256x32 + 256x48
                             | enable          +----------+
   +-----------+  arm/abort  |                   | final sweep: one lag word,
   | meas_ctrl |-------------+                   | three lanes, one lag a clock
   |           |<-- primed, rec_done             v
   |           |<-- win_done = ld4_interp    +------+ +------+ +------+
   +-----------+    ready                    | peak | | peak | | peak |
         ^                                   | 0,1  | | 0,2  | | 0,3  |
         | commands                          +------+ +------+ +------+
         |                                       | done, k, R[k-1], R[k], R[k+1]
         |                                       v
         |                              +---------------------------+
         |                              | ld4_interp: per pair      |
         |                              | prep, restoring divider   |
         |                              | (shared), round, ns scale |
         |                              +---------------------------+
         |                                       | ready, done, results
   s_apb_* <-> +------------+-----------+        |
   irq     <-- | apb_reg_if |  ld4_regs |<-------+
               +------------+-----------+<-------> readback (capbuf, corr)

Pair p (p = 1, 2, 3) is channel p against channel 0. Its values travel in lane p - 1 of the
correlator's lag word and of every packed result bus.

2. Top level
============

2.1 Ports
---------

=================  ===  =====  ===========================================================
port               dir  width  meaning
=================  ===  =====  ===========================================================
clk                in   1      50 MHz clock, also the APB PCLK
rst_n              in   1      synchronous active-low reset (PRESETn)
s_apb_psel         in   1      APB4 select
s_apb_penable      in   1      APB4 enable (access phase)
s_apb_pwrite       in   1      1 write, 0 read
s_apb_paddr        in   12     byte address; only word-aligned addresses are mapped
s_apb_pwdata       in   32     write data
s_apb_pstrb        in   4      byte-lane write strobes, honoured per lane
s_apb_pprot        in   3      accepted and ignored
s_apb_prdata       out  32     read data; 0 on writes and on errors
s_apb_pready       out  1      low only during readback wait states
s_apb_pslverr      out  1      error response, valid with PREADY in the access phase
m_adc_sclk         out  1      converter clock, 12.5 MHz, shared by the four converters,
                               registered
m_adc_start        out  1      start line shared by the four converters, registered: they
                               start together
m_adc_sdata        in   4      serial data, bit c from converter c, asynchronous to clk
irq                out  1      level interrupt, active high, registered
trig_out           out  1      one-clock registered pulse on the trigger sample
=================  ===  =====  ===========================================================

sclk and the start line are data outputs of flops, never clocks. Every sdata bit passes its
own ``sync_2ff``. The frame format, the sampling phase and the timebase are those of
``spec.rst`` section 3, unchanged.

2.2 Parameters
--------------

=============  =======  ==================  ================================================
parameter      default  legal range         meaning
=============  =======  ==================  ================================================
SAMPLE_DIV     1136     multiple of 4,      clocks per sample period; also sets
                        768 .. 3276         NS_PER_SAMPLE
LEAD_BITS      4        0 .. 16             leading zero bits before the 12 data bits
NUM_CHANNELS   4        fixed 4             converters (localparam of the top)
NUM_PAIRS      3        fixed 3             correlation pairs, channel 0 against 1, 2, 3
MAX_LAG        146      fixed 146           lags -146..+146 (RAM plan)
WINDOW_MAX     1024     fixed 1024          largest WINDOW; accumulators 26 bits
BUF_DEPTH      2048     fixed 2048          record depth in instants (four samples each)
FRAC_BITS      16       fixed 16            fraction bits of the interpolated lag
NS_PER_SAMPLE  22720    20 x SAMPLE_DIV     nanoseconds per sample period at the 20 ns
                                            clock (derived, not set)
=============  =======  ==================  ================================================

The top checks SAMPLE_DIV against the upper bound, which keeps NS_PER_SAMPLE within the
16-bit scale factor of the nanosecond multiply (section 6.5); ``adc_if`` checks the rest as
in ``loran_delay``. Every check is a ``generate`` branch that instantiates an undefined
module on an illegal value. Defaults, widths and register constants are in
``rtl/loran_delay4/loran_delay4_defs.vh``.

3. Reuse plan
=============

3.1 Units
---------

=====================  ======================  ==================================================
unit                   use in loran_delay4     why
=====================  ======================  ==================================================
``sync_2ff``           unchanged, 4            the only synchronizer; one per sdata bit, inside
                       instances               ``adc_if``
``adc_if``             new parameter           same timebase, frame and error rules; only the
                       NUM_CHANNELS = 4        number of deserializers grows
``trig``               new parameter           same baseline, detector and firing rules per
                       NUM_CHANNELS = 4        channel; the mask and enables grow to 4 bits
``capbuf``             new parameter           same pointer, pretrigger and readback logic; the
                       NUM_CHANNELS = 4        word grows to 32 bits
``corr``               new parameter           same sequencer, history port, bank parity split
                       NUM_PAIRS = 3           and pipeline; the datapath gets three lanes
``peak``               unchanged, 3            one running argmax per pair on its lane of the
                       instances               final-sweep stream; the three see the same
                                               valid, index, first and last
``meas_ctrl``          unchanged               channel-independent; its ``win_done`` input is
                                               ``ld4_interp``'s ``ready`` (section 7)
``apb_regs``           replaced by             its map is built into its decode (one compare
                       ``ld4_regs``            per register, 2-channel fields); the variant adds
                                               26 registers, 4-bit fields and a three-pair CORR
                                               index. A second map behind generate branches
                                               would rewrite a released unit; the companion
                                               blocks' way, a register file on ``apb_reg_if``,
                                               leaves it untouched
``apb_reg_if``         unchanged               the shared APB front end (``common.rst``)
``sram_1p_256x32``     unchanged               accumulator banks, bits 31:0 of the lag word
``sram_1p_512x16``     not used                history is 32 bits wide here
``sram_1p_1024x16``    not used                record is 32 bits wide here
new wrappers           ``sram_1p_512x32``,     one per new macro shape, same ports and ties as
                       ``sram_1p_256x48``,     the existing wrappers (section 5.4)
                       ``sram_1p_1024x32``
``sram_1p_1024xw``     new                     selects the 1024-word record half by width
                                               (16 or 32) so that ``capbuf`` keeps its macro
                                               instance names (section 3.2)
``ld4_interp``         new                     parabolic interpolation, divider, ns conversion
``ld4_regs``           new                     the register map of section 8
``loran_delay4``       new                     top: wiring and parameter checks
=====================  ======================  ==================================================

3.2 Rules for the changed units
-------------------------------

At their default parameters, ``adc_if``, ``trig``, ``capbuf`` and ``corr`` are
``loran_delay``'s units bit for bit: same ports, same widths, same flops, same cycle
behaviour, so ``loran_delay.v``, its tests, checkers, binds and proofs need no change.
Concretely:

- **Ports keep their names.** A port that carries channel 1 (``*_x1``, ``base1``,
  ``m_adc1_sdata``) carries channels 1 .. NUM_CHANNELS-1, packed: channel c in the c-th
  8-bit lane counting from channel 1 (``x1`` bits 7:0 channel 1, 15:8 channel 2, 23:16
  channel 3; ``base1`` 16 bits per channel; ``m_adc1_sdata`` bit c-1 for channel c). Per-
  channel masks (``*_err``, ``cfg_ch_en``, ``m_first``, ``active``) grow to NUM_CHANNELS
  bits, bit c for channel c. ``corr``'s ``s_x1`` is 8 x NUM_PAIRS bits in the same order;
  ``m_pk_value`` and ``rd_data`` are 26 x NUM_PAIRS bits, lane p-1 for pair p.
- **Names reached by the released checkers, binds and proofs stay**, as flops, nets or
  instances at the unit's top scope, with the same meaning: ``adc_if`` ``phase_reg``,
  ``take_bit``, ``start_reg``, ``cut_reg``, ``lead_err0_reg``, ``lead_err1_reg``,
  ``u_sync_sdata0``, ``u_sync_sdata1``; ``trig`` ``st1_allow_reg``, ``fired_reg``;
  ``capbuf`` ``wr_en``, ``wr_addr``, ``wr_ptr_reg``, ``pretrig_reg``, ``triggered_reg``,
  ``rd_access``, ``rd_addr_reg``, ``u_ram_lo``, ``u_ram_hi`` (with ports ``req``, ``we``,
  ``addr``); ``corr`` its sequencer, priming, sweep and valid-pipeline flops, the bank
  controls ``even_rd`` .. ``odd_rb``, ``hist_req_reg``, ``hist_we_reg``, ``acc_reg``,
  ``product_reg``, ``acc_wdata``, ``u_acc_even``, ``u_acc_odd``. Channel-1 names hold
  channel 1; channels 2 and up get their own storage in ``generate`` blocks, and the
  per-channel logic is written once over a channel index.
- **The control is not touched.** The parameters change datapath widths and add lanes and
  macros; no state machine, counter, phase decode or enable changes. The timing of every
  port is the one in ``spec.rst`` for every parameter value.
- **At the defaults the logic is the released one**: each unit is proved equivalent to
  its released version (Yosys ``equiv_induct``) with the same flops; synthesis restructures
  some gates (``make synth``: 6759 cells against 6722), and two macro paths move: the
  record halves' macros sit one level down in ``sram_1p_1024xw``
  (``u_ram_lo.gen_1024x16.u_ram``) and the history macro in a generate branch of ``corr``
  (``gen_hist_512x16.u_hist``). No flow setting, checker or proof names those paths.
- **Illegal values fail at elaboration**: NUM_CHANNELS other than 2 or 4, NUM_PAIRS other
  than 1 or 3 (the RAM plans exist for those only), as MAX_LAG does today.

3.3 New parameters
------------------

==========  ============  =======  ============  ================================================
unit        parameter     default  loran_delay4  what it changes
==========  ============  =======  ============  ================================================
adc_if      NUM_CHANNELS  2        4             deserializers, lead-bit checks and repeat
                                                 registers per channel; ``m_adc1_sdata``,
                                                 ``sample_x1`` and ``sample_err`` widths. One
                                                 start flop drives ``m_adc0_start`` and
                                                 ``m_adc1_start`` as today; the top uses
                                                 ``m_adc0_start``
trig        NUM_CHANNELS  2        4             baselines, detectors and rise per channel;
                                                 ``first`` and CH_EN 4 bits; stream widths.
                                                 TRIG_LATENCY stays 2
capbuf      NUM_CHANNELS  2        4             record word 8 x NUM_CHANNELS bits: halves
                                                 1024x16 (2) or 1024x32 (4) behind
                                                 ``sram_1p_1024xw``; ``s_x1``, ``rd_x1``
                                                 widths. Pointers, start, readback latency
                                                 (2 clocks) unchanged
corr        NUM_PAIRS     1        3             history word 8 x (NUM_PAIRS + 1) bits
                                                 (512x16 or 512x32 macro); NUM_PAIRS
                                                 multipliers, adders and accumulator lanes;
                                                 lag word 32 bits (1) or 80 bits (3, a
                                                 256x48 per bank beside ``u_acc_even`` /
                                                 ``u_acc_odd``); ``s_x1``, ``m_pk_value``,
                                                 ``rd_data`` widths
==========  ============  =======  ============  ================================================

3.4 Mutants of the released units
---------------------------------

The mutation table keeps its 30 rows. A row whose line moves in ``adc_if.v``, ``trig.v``,
``capbuf.v`` or ``corr.v`` is re-pointed to the line that now holds the same logic, with new
text that plants the same fault at the default parameters: where a channel-1 line became a
line over a channel index (rows on ``bad0``/``bad1``, ``dev1``, ``base1``, ``m_x1``,
``rd_x1``), the new text applies the fault to channel 1 only. The table says which rows
were re-pointed. ``peak.v``, ``meas_ctrl.v``, ``apb_regs.v`` and ``sync_2ff.v`` do not change.

4. Sample stream and sweep
==========================

4.1 Stream
----------

``adc_if`` produces one strobe every SAMPLE_DIV clocks with four signed samples x0..x3
(``spec.rst`` 3.3 conversion, per channel) and a 4-bit ``err`` (bit c: channel c's frame was
bad and its previous value is repeated). A bad frame (a nonzero leading bit on that channel,
or a frame cut by soft reset, which spoils all four) sets that channel's sticky error bit.
``trig`` forwards the stream exactly 2 clocks later with the trigger tag and the 4-bit
first-channel mask; ``capbuf``, ``corr``, ``meas_ctrl`` and ``ld4_regs`` see this tagged
stream on the same clock. Nothing stalls it.

The trigger rules are ``spec.rst`` section 5 for each channel c = 0..3, with
``first[c] = rise[c] & CH_EN[c]``; the trigger fires on a sample when any enabled channel
rises (or a software trigger is pending), once per arm.

4.2 One sample period
---------------------

Clock 0 is the clock on which the tagged strobe is high at ``corr`` (phase 72 at the
default LEAD_BITS).

=============  ========  ==============================================================
phase          clock     activity
=============  ========  ==============================================================
0..3                     start line high
4..67                    frame: 16 bits launched every 4 clocks, four converters at once
70             -2        ``sample_valid`` (``adc_if``)
72             0         tagged stream valid; ``trig_out`` on a trigger sample
73             1         history write of {x3, x2, x1, x0}; ``capbuf`` write
74             2         history read of x0[n-146]
75..367        3+kk      history read of {x3, x2, x1}[n-292+kk], kk = 0..292
79..371        7+kk      write-back of lag kk, all three lanes in one word
372            300       ``win_done`` (last sweep)
374            302       the three ``peak`` ``done`` pulses, on the same clock
375..441       303..369  ``ld4_interp``: three pairs through the divider
440            368       ``ld4_interp`` ``ready`` to ``meas_ctrl``: the measurement ends
442            370       ``ld4_interp`` ``done``: every result published together
rest                     idle; APB readback when allowed
=============  ========  ==============================================================

The row for the interpolation applies to the period of the last sweep only.

4.3 Correlation
---------------

With T the trigger sample, W the WINDOW register (1..1024) and pair p = 1, 2, 3:

::

   R_p[k] = sum over m = T-146 .. T-146+W-1 of x0[m] * x_p[m+k],     k = -146 .. +146
          = np.correlate(x_p[T-292 : T+W], x0[T-146 : T-146+W], 'valid')[k + 146]

A positive k means channel p hears the sound k samples after channel 0. kk = k + 146.
Everything of ``spec.rst`` 7.2 and 7.3 holds per pair: priming after 292 samples, sweep j
in the period of sample T+j, sweep 0 writes without reading, the last sweep streams to
``peak``, abort and soft reset stop the window, a stray WINDOW runs ((W-1) mod 1024) + 1
sweeps, 26-bit lanes that cannot overflow.

4.4 Three lanes in lockstep
---------------------------

The history word holds the four samples of one instant. The sweep reads it once per lag and
feeds three multiply-accumulate lanes: lane p-1 multiplies the x0 register by x_p of the
word. The pipeline of ``spec.rst`` 7.3 is unchanged, stage by stage:

::

   clock   3+kk     4+kk               5+kk                   6+kk             7+kk
   port    hist rd  hist data out;     x1,x2,x3 registered;   3 products and   write-back of
           of kk    bank read of kk    bank word out ->       3 lane sums      the 80-bit
                                       3 product regs,        registered       word of kk
                                       3 acc regs

Lag word (80 bits, at address kk/2 of the bank of kk's parity): bits 25:0 lane 0 (pair 1),
51:26 lane 1 (pair 2), 77:52 lane 2 (pair 3), 79:78 written 0. Bits 31:0 live in the
bank's 256x32 macro (``u_acc_even`` / ``u_acc_odd``), bits 79:32 in its 256x48 macro; both
macros of a bank always see the same request, address and write enable. The read of lag kk
and the write-back of kk-3 share a clock and fall in different banks, as in ``loran_delay``.

4.5 Targets
-----------

- From clock 0 to the write-back of kk = 0: under 16 clocks, for all three pairs at once
  (the design gives 7).
- The 293 write-backs of a sweep fall on 293 consecutive clocks; each lag word, and so each
  pair's lag, is written exactly once per sample while a window runs.
- All results published together at most 80 clocks after the last write-back of the last
  sweep (the design gives exactly 71: section 6.6).

These are measured at the top as in ``loran_delay`` (section 12.4).

5. RAM plan
===========

5.1 Shapes in the kit
---------------------

IHP SG13G2 one-port (1P) and two-port (2P) SRAM macros. Width x height from each macro's
LEF ``SIZE``, area the product; clock to data out (rising, slow corner 1.08 V, 125 C) from
its datasheet. Every 1P macro but the 8192x32 has a bit mask and a BIST port.

=================================  ===============  ========  =========
macro                              LEF SIZE (um)    area um2  clk to Q
=================================  ===============  ========  =========
RM_IHPSG13_1P_64x64_c2_bm_bist     784.48 x 64.36   50489     5.22 ns
RM_IHPSG13_1P_256x8_c3_bm_bist     236.80 x 74.10   17547     5.03 ns
RM_IHPSG13_1P_256x16_c2_bm_bist    236.80 x 118.78  28127     5.06 ns
RM_IHPSG13_1P_256x32_c2_bm_bist    416.64 x 118.78  49488     5.19 ns
RM_IHPSG13_1P_256x48_c2_bm_bist    596.48 x 118.78  70850     5.32 ns
RM_IHPSG13_1P_256x64_c2_bm_bist    784.48 x 118.78  93181     5.22 ns
RM_IHPSG13_1P_512x8_c3_bm_bist     236.80 x 110.38  26138     5.02 ns
RM_IHPSG13_1P_512x16_c2_bm_bist    236.80 x 191.34  45309     6.31 ns
RM_IHPSG13_1P_512x32_c2_bm_bist    416.64 x 191.34  79720     6.45 ns
RM_IHPSG13_1P_512x64_c2_bm_bist    784.48 x 191.34  150102    6.48 ns
RM_IHPSG13_1P_1024x8_c2_bm_bist    146.88 x 336.46  49419     7.12 ns
RM_IHPSG13_1P_1024x16_c2_bm_bist   236.80 x 336.46  79674     7.19 ns
RM_IHPSG13_1P_1024x32_c2_bm_bist   416.64 x 336.46  140183    7.32 ns
RM_IHPSG13_1P_1024x64_c2_bm_bist   784.48 x 336.46  263946    7.35 ns
RM_IHPSG13_1P_2048x64_c2_bm_bist   784.48 x 626.70  491634    9.05 ns
RM_IHPSG13_1P_4096x8_c3_bm_bist    236.80 x 618.30  146413    8.86 ns
RM_IHPSG13_1P_4096x16_c3_bm_bist   416.64 x 618.30  257609    8.95 ns
RM_IHPSG13_1P_8192x32_c4           1520.16 x 618.3  939915    9.43 ns
RM_IHPSG13_2P_64x22_c2             526.03 x 74.87   39384     no sheet
RM_IHPSG13_2P_64x32_c2             702.83 x 74.87   52621     5.28 ns
RM_IHPSG13_2P_256x8_c2_bm_bist     278.51 x 136.97  38148     5.05 ns
RM_IHPSG13_2P_256x16_c2_bm_bist    419.95 x 136.97  57521     5.14 ns
RM_IHPSG13_2P_256x32_c2_bm_bist    702.83 x 136.97  96267     5.32 ns
RM_IHPSG13_2P_512x8_c2_bm_bist     261.17 x 219.77  57397     6.32 ns
RM_IHPSG13_2P_512x16_c2_bm_bist    402.61 x 219.77  88482     6.42 ns
RM_IHPSG13_2P_512x32_c2_bm_bist    685.49 x 219.77  150650    6.62 ns
RM_IHPSG13_2P_1024x16_c2_bm_bist   402.61 x 385.37  155154    7.28 ns
RM_IHPSG13_2P_1024x32_c2_bm_bist   685.49 x 385.37  264167    7.48 ns
=================================  ===============  ========  =========

5.2 Plan
--------

==================  ===========  ==================================  ======  ==========
RAM                 shape used   macro (one port, bit mask unused)   count   area um2
==================  ===========  ==================================  ======  ==========
history             512 x 32     RM_IHPSG13_1P_512x32_c2_bm_bist     1       79720
accumulators, even  147 of 256   RM_IHPSG13_1P_256x32_c2_bm_bist     1       49488
lags, bits 31:0     x 32
accumulators, even  147 of 256   RM_IHPSG13_1P_256x48_c2_bm_bist     1       70850
lags, bits 79:32    x 48
accumulators, odd   146 of 256   RM_IHPSG13_1P_256x32_c2_bm_bist     1       49488
lags, bits 31:0     x 32
accumulators, odd   146 of 256   RM_IHPSG13_1P_256x48_c2_bm_bist     1       70850
lags, bits 79:32    x 48
record, low half    1024 x 32    RM_IHPSG13_1P_1024x32_c2_bm_bist    1       140183
record, high half   1024 x 32    RM_IHPSG13_1P_1024x32_c2_bm_bist    1       140183
total                                                                7       600762
==================  ===========  ==================================  ======  ==========

``loran_delay``'s five macros take 303634 um2. The slowest clock-to-output here, 7.32 ns
(record), is read only by the readback path, which registers it before use; the lag word's
5.32 ns feeds a 26-bit register select, as in ``loran_delay``.

5.3 Choices
-----------

- **Accumulators.** A lag word of the three pairs is 78 bits; no macro is that wide, so a
  bank needs two macros at the least. Per bank: 256x32 + 256x48 (80 bits) 120338 um2;
  256x64 + 256x16 (80 bits) 121308; 256x64 + 256x32 (one lane per macro boundary)
  142669; one 256x32 per pair, three a bank, 148465. The first is the smallest, has the
  fewest macros, and keeps ``loran_delay``'s 256x32 bank (``u_acc_even`` / ``u_acc_odd``,
  which its proof reaches by name) as bits 31:0 of the word. Two-port macros would remove
  the parity split but cost more (three 2P 512x32 for 293 x 78 bits: 451950 um2).
- **History.** One 512x32 (79720) against two 512x16 (90619). The sweep reads x0 once and
  {x3, x2, x1} once per lag from the same word, so one port suffices as in ``loran_delay``.
- **Record.** Two 1024x32 (280365): ``capbuf`` keeps its structure, address bit 10 selects
  the half, and only its word width grows. A 4096x16 holding an instant in two words
  (257609) or a 1024x64 holding two instants a word with bit-mask writes (263946) are
  smaller by 8 % and 6 %, but each changes ``capbuf`` beyond a width (two writes a sample
  and two reads a readback, or lane-masked writes and a read select). Four 1024x16
  (318695) or one 2048x64 (491634) are larger.

5.4 Wrappers and models
-----------------------

``sram_1p_512x32``, ``sram_1p_256x48`` and ``sram_1p_1024x32`` (``rtl/``, shared) follow the
existing wrappers: ports ``clk``, ``req``, ``we``, ``addr``, ``wdata``, ``rdata``; A_DLY tied
to 1, bit mask all ones, BIST off; read data in the cycle after the request, held until the
next read. ``sram_1p_1024xw`` (parameter DATA_WIDTH, 16 or 32, anything else fails at
elaboration) has the same ports and instantiates ``sram_1p_1024x16`` or
``sram_1p_1024x32``; ``capbuf`` instantiates it as ``u_ram_lo`` and ``u_ram_hi``. ``corr``
picks its history wrapper (512x16 or 512x32) in a generate branch and adds each bank's 256x48
(``gen_bank_80.u_acc_even_hi``, ``gen_bank_80.u_acc_odd_hi``) at three pairs only. Simulation
uses the project's behavioural models in ``tests/models`` (one per new macro, on the shared
``sram_1p_model``): one-cycle read, contents unknown at start, assertions on unused
accesses. The flow lists the new macros' LEF, Liberty and GDS files and their blackboxes.

6. Interpolation (``ld4_interp``)
=================================

6.1 Inputs
----------

The three ``peak`` instances see one final-sweep stream (``corr``'s ``m_pk_valid``,
``m_pk_index``, ``m_pk_first``, ``m_pk_last``) and each its 26-bit lane of ``m_pk_value``,
so their ``done`` pulses fall on the same clock. On that clock ``ld4_interp`` loads, per
pair, the integer lag k (-146..+146), a = R[k-1], b = R[k], c = R[k+1] (``peak`` gives 0 for
a neighbour outside the range) and ``oor`` (k = +-146). The integer results are ``peak``'s,
with its tie rules (``spec.rst`` section 8): ties to the smaller \|k\|, -k before +k.

6.2 Arithmetic, bit for bit
---------------------------

All values are integers; ``>>`` on a non-negative integer is a floor division by a power of
two. F = FRAC_BITS = 16.

::

   u    = b - a                     27-bit signed; 0 .. 2^25 for an in-range peak
   v    = b - c                     27-bit signed; 0 .. 2^25
   flat = (u + v <= 0)              curvature a - 2b + c = -(u + v) is zero or positive
   N    = |u - v|                   26-bit unsigned, <= 2^25
   D    = 2 (u + v)                 28-bit unsigned, <= 2^27
   Q1   = floor(N * 2^(F+1) / D)    17 bits, 0 .. 2^16 (restoring divider, 6.4)
   mag  = (Q1 + 1) >> 1             0 .. 2^15
   d    = 0              if oor or flat
          -mag           if u < v
          +mag           otherwise
   L    = k * 2^F + d               interpolated lag, signed, units of 2^-16 sample
   ns   = -((|L| * NS_PER_SAMPLE + 2^15) >> 16)   if L < 0
          +((|L| * NS_PER_SAMPLE + 2^15) >> 16)   otherwise

This is d = (R[k-1] - R[k+1]) / (2 (R[k-1] - 2 R[k] + R[k+1])) written with u and v:
d = (u - v) / (2 (u + v)). A larger left neighbour (a > c, so u < v) gives
a negative d, towards k - 1.

The widths hold whenever the quotient is used; for OOR and FLAT the intermediate values
may leave them (a neighbour reported as 0, a zero divisor), and d is 0 regardless.

**Rounding.** d is the exact quotient rounded to the nearest multiple of 2^-16, ties away
from zero: ``mag = floor(|d_exact| * 2^16 + 1/2)``, and the divider's one extra quotient
bit with ``(Q1 + 1) >> 1`` computes exactly that. The nanosecond value is the exact
product L x NS_PER_SAMPLE / 2^16 rounded to the nearest integer, ties away from zero. Both
roundings work on the magnitude and then apply the sign, so exchanging the two channels of
a pair (u and v swap) negates d exactly.

**Bound.** For an in-range peak R[k] is the largest value of the sweep, so u >= 0 and
v >= 0, and \|u - v\| <= u + v: \|d\| <= 1/2, with 1/2 reached exactly when a neighbour
equals the peak (then k + d is the midpoint of the two equal lags). So \|d\| <= 2^15 in
units of 2^-16 and the rounding cannot pass 1/2. The checker asserts u >= 0 and v >= 0 at
the load of an in-range peak.

6.3 Degenerate cases
--------------------

========================================  ======  =====  =====  ============================
case                                      d       OOR    FLAT   L and ns
========================================  ======  =====  =====  ============================
peak at k = -146 or +146                  0       1      0      k x 2^16, k x NS_PER_SAMPLE
in range, a - 2b + c >= 0 (u + v <= 0:    0       0      1      k x 2^16, k x NS_PER_SAMPLE
a = b = c; silence gives R = 0
everywhere and k = 0)
in range, u = v (symmetric peak)          0       0      0      k x 2^16, k x NS_PER_SAMPLE
in range, u = 0 (a = b)                   -1/2    0      0      lag k - 1/2
in range, v = 0 (c = b)                   +1/2    0      0      lag k + 1/2
========================================  ======  =====  =====  ============================

OOR takes precedence: at the ends a neighbour is reported as 0 and the curvature has no
meaning, so FLAT is 0 there. OOR and FLAT are never both 1, and d is 0 whenever either is.
The divider runs its full count in every case; its quotient is discarded for OOR and FLAT
(so a zero divisor never reaches a result).

6.4 Divider
-----------

One restoring divider, one quotient bit a clock, shared by the three pairs in turn after the
final sweep. Remainder and divisor 28 bits, trial difference 29 bits signed.

::

   load:        rem = N, q = 0                      (N < D whenever the result is used)
   17 clocks:   t = 2 rem - D
                if t >= 0:  rem = t,     q = 2 q + 1
                else:       rem = 2 rem, q = 2 q
   after 17:    q = Q1 = floor(N * 2^17 / D)

DIV_CLOCKS = F + 1 = 17 clocks from the load to the last quotient bit, for every pair and
every input. The datapath of one iteration is one 29-bit subtract and a 28-bit select.

6.5 Nanoseconds
---------------

One sample period is SAMPLE_DIV clocks of 20 ns: NS_PER_SAMPLE = 20 x SAMPLE_DIV = 22720 ns
at the default. \|L\| < 2^24 (at most 146 x 2^16 + 2^15 = 9601024) and NS_PER_SAMPLE <
2^16, so \|L\| x NS_PER_SAMPLE is a 24 x 16 unsigned product of at most 40 bits; adding
2^15 and dropping 16 bits leaves at most 24 bits; with the sign, ns is 25 bits, sign-
extended to 32 in the register. At the default the multiplier is a constant with five bits
set (22720 = 2^14 + 2^12 + 2^11 + 2^7 + 2^6) and the result equals
``(|L| x 355 + 512) >> 10``. The largest value is 146 x 22720 = 3317120 ns (3.3 ms).

6.6 Schedule and publishing
---------------------------

Clock 0 is the clock of the ``peak`` ``done`` pulses; pair p takes the slot that starts at
clock s = 1 + 22 (p - 1):

==============  ===========  ============================================================
clock           step         registered at the end of the clock
==============  ===========  ============================================================
0               load         k, a, b, c, oor of the three pairs
s               prep 1       u, v
s+1             prep 2       N, D, sign (u < v), flat, oor; divider load
s+2 .. s+18     divide       one quotient bit a clock, 17 clocks
s+19            round        d, L, sign of L, and \|L\| formed beside L as
                             \|k\| x 2^16 +- \|d\|; the pair's d, L, OOR and FLAT staged
s+20            scale        \|L\| x NS_PER_SAMPLE
s+21            ns           ns, staged
66              ``ready``    one-clock pulse (the third slot's last clock): the run
                             publishes in 2 clocks unless an abort or soft reset comes
67              publish      the three pairs' staged results and their integer results
                             (k, a, b, c) into the result registers
68              ``done``     one-clock pulse; every result new from this clock on
==============  ===========  ============================================================

The slots are 1..22, 23..44 and 45..66. ``done`` comes INTERP_CLOCKS = 68 clocks after
the ``peak`` ``done`` and 71 clocks after the last write-back (clock 302 + 68 = 370 in the
period table of 4.2, against 299). The integer results are republished with the
interpolated ones, so every result register of a pair changes on the same clock.

``ready`` leads ``done`` by 2 clocks as ``corr``'s ``win_done`` leads ``peak``'s ``done`` in
``loran_delay``: ``meas_ctrl`` counts the window from the clock after ``ready`` and ends the
measurement on the publish clock (with the record complete), and an ABORT that ``meas_ctrl``
takes on the clock of ``ready`` or earlier reaches ``ld4_interp`` as an ``abort`` pulse by
clock 67 and stops the publish. One taken on the clock after ``ready`` comes too late to stop
it: the result registers take the set, but STATUS shows RESULT_VALID 0 and the set counts for
nothing (8.5). So the race between ABORT and the end of a measurement resolves exactly as in
``loran_delay``: either the measurement ends with its results, or it is aborted and no
result of it is shown valid.

6.7 Abort, soft reset, overlap
------------------------------

An ``abort`` pulse on any clock from the load to clock 67 (the publish) drops the run: no
``ready`` after it, no publish, no ``done``, and the results published before stay. A
``soft_reset`` pulse drops the run and clears every result to 0 (it wins over a publish on
the same clock). As ``corr`` does with ``win_done``, ``ready`` is masked on the clock of an
``abort`` or ``soft_reset`` pulse. ``done`` is not: the run published on clock 67, so an
``abort`` on clock 68 changes nothing, and a ``soft_reset`` on clock 68 clears the new
results on the next clock (a consumer of ``done`` gives the soft reset priority). A
``peak`` ``done`` with an ``abort`` or ``soft_reset`` on its clock is not loaded. A new
``peak`` ``done`` cannot come while a run is in progress (the next final sweep is at least
one window, and so one sample period, later); the checker asserts it, and the unit ignores
such a pulse.

==========  ==========================================================================
pulse on    effect of an ``abort`` or ``soft_reset`` on the run loaded on clock 0
clock
==========  ==========================================================================
0           not loaded
1 .. 65     dropped: no ``ready``, no publish, no ``done``
66          dropped; ``ready`` masked on this clock
67          dropped: no publish, no ``done``
68          none: ``done`` high, results new (a soft reset clears them on clock 69)
==========  ==========================================================================

6.8 Worked examples
-------------------

NS_PER_SAMPLE = 22720. Register values in hexadecimal are the 32-bit words.

======  ======  ======  ======  ====  ====  =====  ======  ========  ==========  ========
k       a       b       c       N     D     Q1     d       L         ns          flags
======  ======  ======  ======  ====  ====  =====  ======  ========  ==========  ========
12      9000    10000   7000    2000  8000  32768  -16384  770048    266960
-40     500     500     100     400   800   65536  -32768  -2654208  -920160
3       100     500     500     400   800   65536  32768   229376    79520
5       1       3       0       1     10    13107  -6554   321126    111328
7       -20     100     -20     0     480   0      0       458752    159040
0       34463   100000  34465   2     2^18  1      1       1         0
0       0       0       0       0     0     n/a    0       0         0           FLAT
146     5000    8000    0       n/a   n/a   n/a    0       9568256   3317120     OOR
======  ======  ======  ======  ====  ====  =====  ======  ========  ==========  ========

Row 4: the exact d is -0.1, -6553.6 units, rounded to -6554; ns exact 111327.8. Row 6:
the exact d is +0.5 unit, a tie, rounded away from zero to +1. A nanosecond tie: L = 512
gives 177.5, rounded to 178; L = -512 gives -178. Words: d = -16384 is 0xFFFFC000, L =
-2654208 is 0xFFD78000, ns = -920160 is 0xFFF1F5A0.

6.9 Ports
---------

=================  ===  =====  ===========================================================
port               dir  width  meaning
=================  ===  =====  ===========================================================
clk, rst_n         in   1
soft_reset         in   1      pulse from ``meas_ctrl``: drop the run, results to 0
abort              in   1      pulse from ``meas_ctrl``: drop the run, results kept
s_pk_done          in   1      the ``peak`` instances' ``done`` (one clock, all three)
s_pk_lag           in   27     three 9-bit signed lags, pair p in bits 9p-1 : 9p-9
s_pk_value         in   78     three 26-bit R[k], lane p-1 for pair p
s_pk_prev          in   78     three R[k-1]
s_pk_next          in   78     three R[k+1]
s_pk_oor           in   3      bit p-1: pair p's peak at +-146
busy               out  1      high on clocks 1 .. 67 of a run (after the load up to the
                               publish); low from the clock after an abort or soft reset
ready              out  1      one-clock pulse 2 clocks before ``done`` (clock 66), to
                               ``meas_ctrl``'s ``win_done``
done               out  1      one-clock pulse: results updated (clock 68)
result_lag         out  27     published k per pair
result_value       out  78     published R[k], R[k-1], R[k+1] per pair
result_prev        out  78
result_next        out  78
result_oor         out  3
result_flat        out  3
result_delta       out  51     d per pair, 17-bit signed, units of 2^-16 sample
result_frac_lag    out  75     L per pair, 25-bit signed, units of 2^-16 sample
result_ns          out  75     ns per pair, 25-bit signed
=================  ===  =====  ===========================================================

Parameter NS_PER_SAMPLE (22720; 1..65535, anything else fails at elaboration). Results
change only on the clock of ``done`` (or of a soft reset) and hold until the next.

7. Measurement control
======================

``meas_ctrl`` is ``spec.rst`` section 9 unchanged. The top feeds its ``win_done`` input with
``ld4_interp``'s ``ready``, not with ``corr``'s ``win_done``, so that a measurement ends, and
RESULT_VALID rises, only when the interpolation of the three pairs has finished (the
results publish 2 clocks after ``ready``, and RESULT_VALID rises on that clock, the clock of
``done``, together with them, as it rises with ``peak``'s results in ``loran_delay``).
ACQUIRE lasts until ``ready`` (counted from the clock after it) and ``capbuf``'s
``rec_done`` have both come, so with the record complete the measurement ends on the publish
clock, with RESULT_VALID; an ABORT up to ``ready`` drops the interpolation with the window
(6.6), one on the clock after it leaves the publish without RESULT_VALID (8.5), and the register rules that depend on
"armed" cover the interpolation too. ``corr``'s ``win_done`` goes to the checkers only. The
``abort`` and ``soft_reset`` pulses go to ``trig``, ``capbuf``, ``corr``, the three ``peak``
and ``ld4_interp``; ``soft_reset`` also to ``adc_if``.

8. Registers (``ld4_regs``)
===========================

APB4 at PCLK = clk, 12-bit byte address, 32-bit registers on word-aligned offsets,
``loran_delay``'s conventions (``registers.rst`` and ``common.rst`` section 2): PSTRB per
byte lane with value checks on the merged value, PPROT ignored, PRDATA, PREADY and PSLVERR
from flops, no wait state for registers, BUF_DATA and CORR_DATA reads with 1 to
``L4_READ_WAIT_MAX`` = 3 wait states. Offsets of ``loran_delay`` keep their meaning; a field
of ``loran_delay`` keeps its bit position.

8.1 Map
-------

======  ============  ======  ============  ==================================================
offset  name          access  reset         notes
======  ============  ======  ============  ==================================================
0x000   ID            RO      0x4C340100    "L4", major 1, minor 0
0x004   CTRL          mixed   0x00000F00    commands and modes; CH_EN bits 11:8
0x008   STATUS        RO/W1C  0x00000000    state, flags, sticky errors
0x00C   IRQ_ENABLE    RW      0x00000000    bits 3:0, per cause
0x010   IRQ_STATUS    W1C     0x00000000    bits 3:0, per cause
0x014   THRESH        RW*     0x00040820    LEVEL 32, HYST 8, SHIFT 4 (all four channels)
0x018   HOLDOFF       RW*     0x00000000    bits 15:0, samples after ARM
0x01C   PRETRIG       RW*     0x00000100    bits 10:0, 256
0x020   WINDOW        RW*     0x00000400    bits 10:0, 1024
0x024   RESULT_LAG    RO      0             pair 1 integer lag (same word as P1_LAG)
0x028   PEAK_VALUE    RO      0             pair 1 R[k] (same word as P1_VALUE)
0x02C   PEAK_PREV     RO      0             pair 1 R[k-1] (same word as P1_PREV)
0x030   PEAK_NEXT     RO      0             pair 1 R[k+1] (same word as P1_NEXT)
0x034   TRIG_TIME     RO      0             sample number n of the trigger sample
0x038   SAMPLE_COUNT  RO      0             tagged samples since hard reset, wraps at 2^32
0x03C   LIVE          RO      0             x0, x1 and baselines 0, 1
0x040   BUF_INDEX     RW      0x00000000    bits 10:0, record index of the next BUF_DATA
0x044   BUF_DATA      RO      --            instant at BUF_INDEX, four samples; index += 1
0x048   CORR_INDEX    RW      0x00000000    bits 9:0, 0..878: 293 (p - 1) + kk
0x04C   CORR_DATA     RO      --            R_p[kk - 146] at CORR_INDEX; index += 1
0x050   LIVE_HI       RO      0             x2, x3 and baselines 2, 3
0x054   CONFIG        RO      0x041058C0    NS_PER_SAMPLE, FRAC_BITS, channel count
0x080   P1_LAG        RO      0             pair 1 block: see 8.3 (0x080 .. 0x09C)
0x0A0   P2_LAG        RO      0             pair 2 block (0x0A0 .. 0x0BC)
0x0C0   P3_LAG        RO      0             pair 3 block (0x0C0 .. 0x0DC)
======  ============  ======  ============  ==================================================

RW* registers are locked while armed. Every other offset (0x058..0x07C, 0x0E0..0xFFC) is
unmapped. CONFIG's reset value is the one at the default SAMPLE_DIV.

8.2 Fields
----------

**CTRL (0x004).** Bit 0 ARM, 1 ABORT, 2 SOFT_RESET, 3 SW_TRIG (SC, as ``loran_delay``),
4 AUTO_REARM (RW), 11:8 CH_EN (RW, reset 1111, bit 8 + c for channel c). Of several command
bits in one write only the first of SOFT_RESET, ABORT, ARM, SW_TRIG acts. Never refused.

**STATUS (0x008).**

=====  ===============  ======  =====================================================
bit    field            access  meaning
=====  ===============  ======  =====================================================
1:0    STATE            RO      IDLE 0, ARMED 1, WAIT_TRIG 2, ACQUIRE 3
2      ARMED            RO      STATE is not IDLE
3      TRIGGERED        RO      the trigger fired since the last accepted ARM
5:4    FIRST_CH[1:0]    RO      channels 0 and 1 of the first-channel mask
6      RESULT_VALID     RO      a result set is held (set 2 clocks after an
                                ``ld4_interp`` ``ready`` in ACQUIRE, on the
                                publish clock, with the results, section 7;
                                cleared by the ARM command, ABORT and soft reset;
                                kept by auto re-arm)
7      OUT_OF_RANGE     RO      RESULT_VALID and any pair's peak at +-146 in the
                                held set (the flags and RESULT_VALID change
                                together, on the publish clock)
8      RECORD_READY     RO      a complete record exists and nothing is armed
9      PRIMED           RO      the correlator history is primed
15:12  FIRST_CH         RO      the whole 4-bit first-channel mask (bits 12, 13 are
                                bits 4, 5 again)
16     ADC0_ERR         W1C     sticky: a channel 0 frame was bad
17     ADC1_ERR         W1C     sticky: a channel 1 frame was bad
18     RESULT_OVERRUN   W1C     sticky: a result set replaced an unread one (8.5)
19     ADC2_ERR         W1C     sticky: a channel 2 frame was bad
20     ADC3_ERR         W1C     sticky: a channel 3 frame was bad
=====  ===============  ======  =====================================================

STATUS follows ``registers.rst`` section 3 on the clock after an ARM or SOFT_RESET write,
and an ABORT write likewise: from the clock after an ABORT that meets a running
measurement completes, STATUS reads STATE = IDLE, ARMED, RESULT_VALID, OUT_OF_RANGE and
RECORD_READY 0 (TRIGGERED, FIRST_CH and PRIMED are kept), one clock before ``meas_ctrl``
reports it, so that no poll after any command sees the measurement before it. A write to
STATUS is never refused; only the W1C bits react, and an event on the clock of the clearing
write wins.

**IRQ_ENABLE, IRQ_STATUS (0x00C, 0x010).** Bit 0 TRIG (trigger fires), 1 RESULT
(``ld4_interp`` ``done`` that STATUS shows valid, 8.5), 2 RECORD (record complete),
3 ADC_ERR (a tagged sample with ``err`` on any channel). Sticky, write 1 to clear (a cause on the same clock wins);
``irq`` is a registered ``|(IRQ_STATUS & IRQ_ENABLE)``.

**THRESH, HOLDOFF, PRETRIG, WINDOW.** As ``registers.rst``; THRESH applies to all four
channels.

**LIVE (0x03C), LIVE_HI (0x050).** LIVE: bits 7:0 x0, 15:8 x1 of the latest tagged sample,
23:16 and 31:24 the integer parts of baselines 0 and 1. LIVE_HI: the same for x2, x3 and
baselines 2 and 3. In both, the samples show a tagged sample from the clock after its
strobe, the baselines from the strobe's clock (``spec.rst`` section 5.2).

**BUF_DATA (0x044).** Bits 7:0 x0, 15:8 x1, 23:16 x2, 31:24 x3 of the instant at record
index BUF_INDEX (index PRETRIG is the trigger sample); BUF_INDEX then advances, 2047
wrapping to 0.

**CORR_INDEX, CORR_DATA (0x048, 0x04C).** CORR_INDEX i = 293 (p - 1) + kk runs over the
three pairs' 293 values each: 0..292 pair 1 (``loran_delay``'s meaning), 293..585 pair 2,
586..878 pair 3. CORR_DATA returns R_p[kk - 146] sign-extended; CORR_INDEX then advances,
878 wrapping to 0, so 879 reads in a row return the three correlations in order.

**CONFIG (0x054).** Bits 15:0 NS_PER_SAMPLE, 23:16 FRAC_BITS (16), 27:24 the channel count
(4). Lets software scale without knowing the build.

8.3 Pair blocks
---------------

Pair p's block starts at 0x080 + 0x20 (p - 1). All RO, reset 0, written together on the
publish clock (6.6), cleared by soft reset, kept by ARM (RESULT_VALID tells whether they
belong to the last measurement).

======  ==========  ============================================================
offset  name        value
======  ==========  ============================================================
+0x00   Pp_LAG      integer lag k, 9-bit signed, sign-extended
+0x04   Pp_VALUE    R[k], 26-bit signed, sign-extended
+0x08   Pp_PREV     R[k-1], 0 at k = -146
+0x0C   Pp_NEXT     R[k+1], 0 at k = +146
+0x10   Pp_FRAC     interpolated lag L = k x 2^16 + d: signed, units of 2^-16
                    sample (Q16.16 two's complement; bits 24:0 significant)
+0x14   Pp_NS       delay in nanoseconds, signed, rounded (6.5)
+0x18   Pp_DELTA    d, 17-bit signed, units of 2^-16 sample, -32768..+32768
+0x1C   Pp_FLAGS    bit 0 OUT_OF_RANGE, bit 1 FLAT (6.3); other bits 0
======  ==========  ============================================================

8.4 Errors (PSLVERR)
--------------------

The rules of ``registers.rst`` section 3 apply unchanged, with these registers:

=========================================================  =====================================
condition                                                  effect
=========================================================  =====================================
unmapped offset or PADDR[1:0] not 0                        PSLVERR, no effect, PRDATA 0
write to ID, RESULT_LAG .. LIVE, BUF_DATA, CORR_DATA,      PSLVERR, no effect
LIVE_HI, CONFIG or any pair-block register
write to THRESH, HOLDOFF, PRETRIG or WINDOW while armed    PSLVERR, register unchanged
WINDOW of 0 or above 1024; PRETRIG of 2048 or more         PSLVERR, register unchanged
THRESH with LEVEL 0 or HYST >= LEVEL                       PSLVERR, register unchanged
BUF_INDEX of 2048 or more; CORR_INDEX of 879 or more       PSLVERR, register unchanged
BUF_DATA read while armed or with no complete record       PSLVERR, PRDATA 0, index unchanged
CORR_DATA read while armed or with no valid result         PSLVERR, PRDATA 0, index unchanged
=========================================================  =====================================

"Armed" counts from the clock after an ARM write completes and ends on the clock after an
ABORT write that meets a running measurement, or a SOFT_RESET write, completes; BUF_DATA
and CORR_DATA reads are refused from the clock after either of those writes completes.
Refused accesses have no wait state.

8.5 Result overrun
------------------

A result set is new when ``ld4_interp`` publishes it and STATUS shows RESULT_VALID on that
clock; it is then unread until a read of RESULT_LAG or of any Pp_LAG completes, or a soft
reset. A publish while the previous set is
unread sets STATUS.RESULT_OVERRUN. A read that completes on the publish clock returned the
old set, counts as its read, and leaves the new one unread (``registers.rst`` section 4).
A soft reset on the publish clock wins: the new set is cleared at once, is not unread,
sets no overrun and raises no RESULT interrupt. So does a publish met by an ABORT or ARM
taken after ``ready`` (STATUS shows RESULT_VALID 0 on its clock): the result registers take
the set, but it counts for nothing. The soft reset clears the unread state with
its pulse at ``ld4_interp`` (``spec.rst`` section 9); a set published before that pulse is
judged against the previous one.

8.6 Typical use
---------------

::

   write THRESH, HOLDOFF, PRETRIG, WINDOW, CTRL.CH_EN   (while idle)
   write IRQ_ENABLE = RESULT | RECORD
   write CTRL.ARM
   wait for irq (or poll STATUS.RESULT_VALID and STATUS.RECORD_READY)
   read, for p = 1..3, the block at 0x080 + 0x20 (p - 1): LAG, FRAC, NS, FLAGS, ...
   write CORR_INDEX = 0; read CORR_DATA 879 times        (optional)
   write BUF_INDEX = 0; read BUF_DATA 2048 times         (optional)
   write IRQ_STATUS = 0xF

9. Reset behaviour
==================

``spec.rst`` section 11 holds for every channel and pair, with these rows added:

=====================================  ===================  ===================
what                                   hard reset           soft reset
=====================================  ===================  ===================
interpolation run                      none                 dropped
published results, all pairs (LAG ..   0                    0
FLAGS, RESULT_LAG .. PEAK_NEXT)
STATUS FIRST_CH (4 bits)               0                    0
ADC0..ADC3_ERR, RESULT_OVERRUN         0                    kept
LIVE, LIVE_HI                          0                    kept
CORR_INDEX (0..878)                    0                    kept
=====================================  ===================  ===================

The SRAM macros have no reset; nothing reads a word before it was written (history after
priming, accumulators after sweep 0, record inside a complete record).

10. Errors
==========

=======================================  ==================================================
condition                                effect
=======================================  ==================================================
ADC frame with a nonzero leading bit     that channel repeats its previous sample; its
                                         sticky ADCc_ERR; ADC_ERR interrupt cause
frame cut by soft reset                  all four channels repeat; all four sticky bits
peak at +-146 on a pair                  that pair: d = 0, OUT_OF_RANGE; lag, value,
                                         neighbours still reported; STATUS.OUT_OF_RANGE
zero or positive curvature on a pair     that pair: d = 0, FLAT
accumulator overflow                     impossible by sizing (26-bit lanes); asserted
divider misuse (D = 0)                   only for FLAT, whose quotient is discarded
APB refusals                             section 8.4
=======================================  ==================================================

11. Units and files
===================

=========================================  ==============================================
file                                       contents
=========================================  ==============================================
``rtl/loran_delay4/loran_delay4.v``        top: instances, SAMPLE_DIV upper-bound check
``rtl/loran_delay4/ld4_interp.v``          section 6
``rtl/loran_delay4/ld4_regs.v``            section 8, on ``apb_reg_if``
``rtl/loran_delay4/loran_delay4_defs.vh``  parameter defaults, widths, schedule, offsets,
                                           fields, reset values
``rtl/loran_delay4/loran_delay4.f``        file list: the shared and reused units by their
                                           ``rtl/`` path, then the block's own
``rtl/sram_1p_512x32.v``,                  new shared wrappers (5.4)
``rtl/sram_1p_256x48.v``,
``rtl/sram_1p_1024x32.v``,
``rtl/sram_1p_1024xw.v``
``rtl/adc_if.v``, ``trig.v``,              ``loran_delay``'s units with the new
``capbuf.v``, ``corr.v``                   parameters (section 3)
=========================================  ==============================================

The block's checkers, tests, proofs and flow settings follow ``common.rst`` section 5
(``checkers/loran_delay4/``, ``tests/loran_delay4/``, ``tests/cases/loran_delay4/``,
``formal/loran_delay4/``, ``flow/loran_delay4/``).

12. Verification plan
=====================

Every test is self-checking, on a fixed seed, from random initial state, with every
checker bound and a cycle watchdog that prints FAIL. Expected values come from a NumPy
reference model written from this page (sections 4, 6, 8) and ``spec.rst``, independently
of the RTL; none come from the RTL. Each test runs under about 60 s, the
block's tests together under about 3 minutes; longer runs are separate make targets.
``loran_delay``'s tests, proofs and mutants run unchanged and keep passing.

12.1 Tests
----------

=====================  ======================================================================
test                   checks
=====================  ======================================================================
ld4_adc_if             ``adc_if`` at NUM_CHANNELS = 4: four serial-ADC models, random codes,
                       bad leading bits per channel, soft reset in the frame, period 1136
                       and strobe phase
ld4_trig               ``trig`` at 4: baselines and detectors bit for bit per channel,
                       4-bit mask (crossings on several channels on one sample), CH_EN per
                       channel, software trigger, once per arm, latency 2
ld4_capbuf             ``capbuf`` at 4: record of four channels against the model, random
                       PRETRIG and trigger times, wrap, readback, abort and soft reset
ld4_corr_random,       ``corr`` at NUM_PAIRS = 3: the three correlations bit for bit, random
ld4_corr_corners       W, several windows; W = 1 and 1024; all inputs -128 on every channel
                       (R = +2^24 on every lane); lanes with different data; abort,
                       soft reset; latency and consecutive write-backs measured
ld4_interp_directed    ``ld4_interp`` against the model: every row of 6.3 and 6.8; ties of
                       both roundings; u = 0, v = 0; the largest D (a = c = -2^24,
                       b = 2^24) and N (a = -2^24, b = c = 2^24); k = -146, +146, -145,
                       +145; pairs with different cases in one run; abort and soft reset
                       on every clock of a run; the exact schedule (``ready`` 66 and
                       ``done`` 68 clocks after the load)
ld4_interp_random      random (k, a, b, c) with b >= a, b >= c on fixed seeds, many equal
                       values, against the model bit for bit
ld4_regs_unit          reset values, RW and W1C with PSTRB, every rule of 8.4, STATUS
                       fields and aliases, CORR_INDEX over three pairs and its wrap, wait
                       states within 3, interrupts, result overrun through each LAG alias,
                       a soft reset on, before and after a publish (RESULT interrupt, overrun)
ld4_top_impulse        impulses with known integer delays of both signs on the three pairs
                       at once (different delays per pair): T, 3 x 293 values over APB,
                       lags, neighbours, interpolated lags, ns and record against the model;
                       first write-back latency, 293 consecutive write-backs and publish
                       latency measured at the top
ld4_top_frac           impulses with fractional delays made by band-limited interpolation
                       in NumPy: interpolated lag and ns bit for bit against the model;
                       error L / 2^16 - delay (in samples, the delay given to channel p
                       against channel 0) printed as a figure, RMS and worst
ld4_top_corners        delays of exactly -146 and +146 (OOR on that pair only), all
                       channels clipped at full scale, silence by software trigger (FLAT),
                       a tone captured by software trigger with an FFT bin check
ld4_top_resets         hard and soft reset in mid-frame, re-arm; start period exactly 1136
                       clocks with zero jitter; a measurement after each
ld4_top_aborts         ABORT on each clock around the trigger sample, the last sweep and
                       the interpolation run: no result, no RESULT interrupt, earlier
                       results kept, readback refused; a right measurement after each group
ld4_top_stats          fixed seeds, noisy impulses with random fractional delays on all
                       three pairs: integer lag equal to the model's in at least 95 % of
                       the pairs (misses printed), correlation values bit for bit on every
                       case, interpolated lag bit for bit on every case; RMS and worst
                       error against the true delay printed. Built at SAMPLE_DIV = 768, like
                       ``loran_delay``'s top_stats
ld4_top_regs           every PSLVERR rule of 8.4 through the top; the ID and CONFIG words
ld4_top_unlock         a locked-register write back to back with ARM (refused), with an
                       ABORT that meets a measurement and with SOFT_RESET (accepted), clock
                       by clock from reset, read back
ld4_top_status_poll    STATUS polled back to back from an even and an odd clock across four
                       publishes alternating lag +146 and lag 0: no word shows RESULT_VALID
                       with an earlier set's OUT_OF_RANGE; RESULT_LAG read right after the
                       first RESULT_VALID word is the new one
ld4_top_end_poll       records that complete before the window (PRETRIG 2041, WINDOW 8),
                       STATUS polled across three ends (into ARMED under AUTO_REARM, into
                       IDLE with the earlier result kept, into IDLE from an odd clock): the
                       first word out of ACQUIRE shows RESULT_VALID and the new set's flag
ld4_top_abort_publish  ABORT writes on ready's clock and the clock after, the record still
                       running, the previous set unread and read: no RESULT cause, no
                       overrun, the overrun of a later set as 8.5 gives it
ld4_top_reset_sweep    one-clock hard resets (rst_n low on one edge) in ACQUIRE, on phases
                       drawn from a fixed seed: in the first, a middle and the next-to-last
                       sweep, in a frame, on the strobe and the record write, between two
                       sweeps; THRESH .. WINDOW, CTRL, IRQ_ENABLE, both indexes, sticky
                       errors, causes, irq and earlier results away from their reset values.
                       After each: the pins and every register at the reset values of 8.1,
                       8.3 and 9, readback refused, then a measurement's results against the
                       model; the last measurement read back in full
ld4_top_reset_publish  the same in the last sweep's period: while the peak finders run, on
                       their done, while the interpolator runs, on the clocks of ready, the
                       publish and done, and with the new result shown, the record running
ld4_top_reset_read     one-clock hard resets in the first wait state of a BUF_DATA and of a
                       CORR_DATA read, idle with a result and a record shown and both
                       indexes mid-way: reset values, then a measurement read back in full
ld4_top_reset_first    the first reset out of the random initial state lasting one clock:
                       the pins and registers at their reset values (CONFIG 0x041058C0),
                       then a measurement read back in full
=====================  ======================================================================

12.2 Checkers
-------------

==================  ==========================================================================
checker             properties
==================  ==========================================================================
ld4_interp_chk      ``done`` exactly 68 clocks and ``ready`` exactly 66 clocks after a load
                    not cut by abort or soft reset, never otherwise; the divider loads and
                    finishes exactly 17 clocks apart, three times a run; no load while
                    busy; results change only on ``done`` or soft reset; \|d\| <= 2^15;
                    d = 0 when OOR or FLAT; OOR and FLAT never both; L = k x 2^16 + d;
                    u >= 0 and v >= 0 at an in-range load; ``busy`` exactly on clocks
                    1..67 of a run; the OOR input equal to \|k\| = 146 at the load; FLAT
                    equal to (not OOR and u + v <= 0) at ``done``; d at ``done`` equal to
                    an independent evaluation of 6.2 from the published k, a, b, c; ns
                    always the rounded L x NS_PER_SAMPLE / 2^16 of 6.5
loran_delay4_chk    the three ``peak`` ``done`` pulses on one clock; ``meas_ctrl``'s
                    ``win_done`` is ``ld4_interp``'s ``ready``, which comes only in ACQUIRE;
                    RESULT_VALID rises only on the publish clock, 2 clocks after
                    ``ready``; on the clock after ``ready`` still ACQUIRE (unless an abort
                    or soft reset), a measurement ended by its window ends on the publish
                    clock or later with RESULT_VALID, and RECORD_READY never rises without
                    RESULT_VALID; publish at most 80 clocks after ``corr``'s last
                    write-back, and one for every window not cut by abort or soft reset;
                    ``m_adc_start`` period exactly SAMPLE_DIV
ld4_regs_chk        the refusal decision of every setup phase equal to the rules of 8.4
                    (written from the map, with "armed" and the ABORT and SOFT_RESET
                    windows of 8.4);
                    commands exactly those of the accepted CTRL write; locked registers
                    stable while armed; STATUS.ARMED and STATUS.RESULT_VALID equal to the
                    rules' view on every clock; a publish a new set only with RESULT_VALID
                    shown: RESULT_OVERRUN, the unread state and the RESULT cause follow
                    only new sets (8.5); ``irq`` the registered OR of the enabled causes
unit checkers at    ``adc_if_chk``, ``trig_chk``, ``capbuf_chk``, ``corr_chk``, ``peak_chk``,
the new parameters  ``meas_ctrl_chk`` and ``apb_slave_chk`` bound to this top's instances, at
                    their widths: the same properties for every channel and lane; in
                    ``corr`` each lane's write-back value is its own sum and no lane
                    overflows
==================  ==========================================================================

A comparison with an earlier clock counts only when ``rst_n`` was high at that clock, so a
reset of one clock is not taken for a change; a hard reset cancels a divide in progress, and
RESULT_VALID rising within two clocks of a reset edge fails.

12.3 Proofs (SymbiYosys)
------------------------

=================  =========================================================================
proof              what it shows
=================  =========================================================================
ld4_corr_sweep     ``corr`` at NUM_PAIRS = 3: every lag word written back exactly once per
                   sample in a window, in order, on consecutive clocks, and so every lag of
                   each of the three pairs; both macros of a bank receive the same
                   controls; never a read and a write on one bank
ld4_interp_div     ``ld4_interp``: the divider completes exactly 17 clocks after each load;
                   ``done`` exactly 68 clocks after an uncut load and never without one;
                   no publish after an abort or soft reset in the run
=================  =========================================================================

Each property is also concurrent SVA in the checkers. Each proof runs under about 60 s.

12.4 Figures
------------

The targets are this page's and the requirements'. Results of the top-level tests and the
flow, each with the make target that measured it; the unit-level rows are measured by their
unit tests:

=================================================  ===============================================
figure (target)                                    measured by, result
=================================================  ===============================================
first write-back after the strobe (under 16        ``make run-ld4_top_impulse``: 7 clocks on all
clocks; design 7), all three pairs                 1324 sweeps; the unit: ``make
                                                   run-ld4_corr_random``
293 consecutive write-backs per sweep              ``make run-ld4_top_impulse``: 1324 sweeps of
                                                   293; the unit: ``make run-ld4_corr_random``
publish after the last write-back (at most 80      ``make run-ld4_top_impulse``: 71 clocks, both
clocks; design 71)                                 runs; the 68 clocks from ``peak``: ``make
                                                   run-ld4_interp_directed``
divider clocks per pair (exactly 17)               ``make formal-ld4_interp_div``: proven
start period (exactly 1136, zero jitter)           ``make run-ld4_top_resets``: 1136 clocks over
                                                   4313 periods across hard and soft resets
integer lag equal to the model's (at least 95 %    ``make run-ld4_top_stats``: 24 of 24 pairs
of pairs), misses printed                          (100 %), no miss
correlation values bit for bit (every case)        every ``ld4_top_*`` test: the three pairs'
                                                   879 values of every case equal
interpolated lag bit for bit (every case)          ``make run-ld4_top_frac``: 6 of 6 pairs;
                                                   ``make run-ld4_top_stats``: 24 of 24
interpolated-lag error against the true delay,     ``make run-ld4_top_frac``: RMS 0.035, worst
RMS and worst (figure, no target)                  0.064 samples (6 pairs); ``make
                                                   run-ld4_top_stats`` (noisy): RMS 0.087, worst
                                                   0.205 samples (24 pairs)
cells and area                                     ``make synth BLOCK=loran_delay4``: 20 047
                                                   standard cells, 2 930 flops, 0.317 mm2; with
                                                   the seven macros (0.601 mm2) 0.918 mm2
worst setup slack at the slow corner (no negative  floorplan stage after ``make synth``
slack at 20 ns)                                    (``make floorplan BLOCK=loran_delay4``), ideal
                                                   clock, no wires: +9.43 ns (an ``m_adc_sdata``
                                                   pin to its synchronizer, 10 ns input delay);
                                                   worst register-to-register path 7.90 ns
                                                   (+11.61 ns), the record macro's 7.25 ns read
                                                   to PRDATA; in ``corr`` 6.53 ns, in
                                                   ``ld4_interp`` 6.21 ns
layout: routed nets, DRC, setup and hold slack     ``make pnr BLOCK=loran_delay4``: not run yet
                                                   (at release)
=================================================  ===============================================

``make lint-loran_delay4`` and ``make elab-loran_delay4`` join ``make lint`` and ``make elab``.
``make synth`` runs once on this top to find long paths (the three lanes, the divider, the
nanosecond multiply); a path that misses 20 ns at the slow corner is pipelined in the RTL,
and the schedule of 6.6 and the targets above are updated with it. None missed: every
register-to-register path is under 8 ns before placement, so no stage was added. The
floorplan's hold check at the macro inputs (-0.97 ns, ideal clocks) is the one
``loran_delay``'s layout repairs after clock-tree synthesis (``spec.rst`` section 14).

The parabola through three correlation values is biased for band-limited signals: the
error depends on the signal's bandwidth and on where the true delay falls between two
samples, and is largest near a quarter sample. ``ld4_top_frac`` reports it; it is a figure,
not a target.
