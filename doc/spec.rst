===============================================
loran_delay: two-microphone acoustic delay core
===============================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

``loran_delay`` is the digital core of a two-microphone acoustic delay meter. It drives two
serial 12-bit microphone ADCs, keeps the 8 most significant bits of each code, watches both
channels for a loud impulse, records both channels around the trigger, cross-correlates the
two channels over lags -146..+146 in real time and reports the lag of the correlation peak,
the time difference of arrival, over a 32-bit APB4 slave.

Figures taken from *Adquisición de audio con un micrófono con fpga* (Encina, Trujillo):
44.1 kHz sampling set by a divide-by-284 counter of the 12.5 MHz converter clock and a start
pulse held high for one sclk period (section 2); 8 of the converter's 12 bits kept
(section 1); microphones 1 m apart, so the delay never exceeds 3.3 ms (section 1); a trigger
on the impulse rising a fixed amount above the background average (section 3.2); tones of
known frequency used to check the acquisition through their spectrum (section 4).

At 50 MHz, 284 periods of 12.5 MHz are SAMPLE_DIV = 1136 clocks (44.014 kHz), and
3.3 ms is 145.2 sample periods, rounded up to MAX_LAG = 146.

One clock ``clk`` (50 MHz, also PCLK) and one synchronous active-low reset ``rst_n``
(PRESETn, synchronized outside the block). A reset has no minimum length: one edge with
``rst_n`` low is a complete reset.

::

   m_adc0_sdata --+
   m_adc1_sdata --+
                  v
            +-----------+ sample  +--------+ tagged  +----------+
            |  adc_if   |-------->|  trig  |-------->|  capbuf  |  2 x 1024x16 SRAM
            | sync_2ff  | stream  |        | stream  +----------+
   sclk <---|  x2       |         +--------+    |    +----------+
   start0 <-|           |             ^  |      +--->|   corr   |  512x16 history SRAM
   start1 <-+-----------+             |  |           |          |  2 x 256x32 accumulators
                  ^                   |  +--trig_out +----------+
                  | soft_reset        | enable           | final sweep
            +-----------+  arm/abort  |                  v
            | meas_ctrl |-------------+             +--------+
            |           |<-- primed, win_done,      |  peak  |
            +-----------+    rec_done               +--------+
                  ^  commands                            |
   s_apb_* <-> +----------+<--------- status, results ---+
   irq     <-- | apb_regs |<--------> readback (capbuf, corr)
               +----------+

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
s_apb_pprot        in   3      accepted and ignored: every register is open to every access
s_apb_prdata       out  32     read data; 0 on writes and on errors
s_apb_pready       out  1      low only during readback wait states
s_apb_pslverr      out  1      error response, valid with PREADY in the access phase
m_adc_sclk         out  1      converter clock, 12.5 MHz, shared, registered
m_adc0_start       out  1      channel 0 start line, registered
m_adc1_start       out  1      channel 1 start line, registered
m_adc0_sdata       in   1      channel 0 serial data, asynchronous to clk
m_adc1_sdata       in   1      channel 1 serial data, asynchronous to clk
irq                out  1      level interrupt, active high, registered
trig_out           out  1      one-clock registered pulse on the trigger sample
=================  ===  =====  ===========================================================

sclk and the start lines are data outputs of flops, never clocks inside the block.

2.2 Parameters
--------------

The top level takes SAMPLE_DIV and LEAD_BITS and passes them to ``adc_if``; the other
parameters are the units' own, fixed by the RAM plan. Each unit checks its own at elaboration
(a ``generate`` branch that instantiates an undefined module on an illegal value), so a
parameter either works or the build fails.

==========  =======  ============  ====================================================
parameter   default  legal range   meaning
==========  =======  ============  ====================================================
SAMPLE_DIV  1136     multiple of   clocks per sample period
                     4, >= 768
LEAD_BITS   4        0..16         leading zero bits before the 12 data bits of a frame
MAX_LAG     146      fixed 146     lags -MAX_LAG..+MAX_LAG; the RAM plan is built for it
WINDOW_MAX  1024     fixed 1024    largest WINDOW; sets the accumulator width (26 bits)
BUF_DEPTH   2048     fixed 2048    record depth in sample pairs
==========  =======  ============  ====================================================

The lower bound on SAMPLE_DIV keeps the frame (at most 54 + 4 x 16 = 118 clocks), the
trigger latency and the 293-lag sweep with its pipeline (under 320 clocks) inside one
period with room to spare. MAX_LAG, WINDOW_MAX and BUF_DEPTH are fixed by the RAM plan
(section 9); any other value fails at elaboration. Defaults and register constants live in
``rtl/loran_delay_defs.vh``.

3. ADC interface (``adc_if``)
=============================

3.1 Timebase
------------

A phase counter ``p`` runs 0..SAMPLE_DIV-1. Edge *t* is the *t*-th rising clock edge at
which ``rst_n`` is sampled high (the first is edge 0); its phase is ``p = t mod SAMPLE_DIV``.
"At phase p" below means "at an edge of phase p"; a registered output set at that edge shows
its new value in the cycle that follows. Only the hard reset touches the timebase.

All ADC outputs are registered functions of the phase:

================  ===========================================================
output            value in the cycle after an edge of phase p
================  ===========================================================
m_adc_sclk        1 when p mod 4 is 2 or 3, else 0 (12.5 MHz, 50 % duty)
m_adc0/1_start    1 when p is 0..3, else 0 (one sclk period)
sample_valid      1 when p = SAMPLE_PHASE = 54 + 4 x LEAD_BITS (70 by default)
================  ===========================================================

During reset all three outputs are 0. So the first start rises on edge 0, the first
clock after reset release, and every SAMPLE_DIV = 1136 clocks after it, with zero jitter.
sclk rises at phase 2, in the middle of the start pulse, and falls at phases 0 mod 4.

3.2 Frame
---------

The converter (the documents' PmodMic behaviour) sees the start line high on an sclk rising
edge and then launches one bit on each of the next LEAD_BITS + 12 sclk falling edges:
LEAD_BITS zero bits, then code bits 11 down to 0. A start seen during a frame restarts the
frame. Bit *i* (i = 0 .. LEAD_BITS + 11) is launched at phase 4 + 4i.

::

   phase    0   2   4   6   8  10  12  14  16        4+4i     9+4i
   clk     _|^|_|^|_|^|_|^|_|^|_|^|_|^|_|^|_|^ ... 
   sclk    ____/^^^\___/^^^\___/^^^\___/^^^\__ ...
   start   /^^^^^^^\___________________________ ...
   sdata   =========X  L0  X  L1  X  L2  X L3 ... X bit i ... (launched on sclk fall)
   pin sampled               ^7      ^11           ^3+4i+4
   bit taken                   ^9      ^13             ^9+4i  (after sync_2ff)

Each sdata line passes through ``sync_2ff``. The first synchronizer flop samples the pin at
phase 7 + 4i, 60 ns after the launching sclk falling edge and 20 ns before the next one; the
deserializer takes the synchronized bit at phase 9 + 4i. The 60 ns cover the converter's
clock-to-data time plus the board round trip (sclk output delay and sdata input delay); the
20 ns before the next launch are covered by the converter's data hold time after the falling
edge. The last bit is taken at phase 53 + 4 x LEAD_BITS, and the sample strobe follows at
SAMPLE_PHASE.

3.3 Sample conversion and errors
--------------------------------

The 12-bit offset-binary code is cut to bits 11..4 (bits 3..0 are taken and dropped) and
its MSB inverted:
``x = {~code[11], code[10:4]}``, read as two's complement. 0x000 maps to -128, 0x800 to 0,
0xFFF to +127.

A frame is **bad** when any leading bit is 1, or when a soft reset reaches ``adc_if`` at a
phase in 0 .. SAMPLE_PHASE - 1 (the frame is in flight and is cut short; both channels are
bad). For a bad frame the channel repeats its previous sample value and its ``sample_err``
bit is 1 on that strobe. The previous value is 0 after a hard reset and is kept across soft
reset. A hard reset in mid-frame is not an error: the timebase restarts, the next start
restarts the converter's frame, and the first sample after reset is a normal one.

The sticky per-channel error bits and the interrupt cause live in ``apb_regs``, which sees
``err`` on the tagged stream.

3.4 Ports
---------

==================  ===  =====  ==========================================================
port                dir  width  meaning
==================  ===  =====  ==========================================================
clk, rst_n          in   1
soft_reset          in   1      one-clock pulse from ``meas_ctrl``; cuts a frame in flight
m_adc_sclk          out  1      see 3.1
m_adc0_start        out  1
m_adc1_start        out  1
m_adc0_sdata        in   1      raw pin; synchronized inside by ``sync_2ff``
m_adc1_sdata        in   1
sample_valid        out  1      one-clock strobe, once per period, never skipped
sample_x0           out  8      signed sample, channel 0 (valid with the strobe)
sample_x1           out  8      signed sample, channel 1
sample_err          out  2      bit c: channel c's frame was bad, its value is repeated
==================  ===  =====  ==========================================================

4. Sample stream
================

``adc_if`` produces one sample every SAMPLE_DIV clocks, from reset release until the next
hard reset, never skipped, never early or late. ``trig`` forwards it exactly
TRIG_LATENCY = 2 clocks later with the trigger tag; this **tagged stream** (``valid``, ``x0``,
``x1``, ``err``, ``trig``, ``first``) is what ``capbuf``, ``corr``, ``meas_ctrl`` and
``apb_regs`` all see, on the same clock. Nothing downstream ever stalls it.
The fields ``x0``, ``x1``, ``err``, ``trig`` and ``first`` mean something only with
``valid``. Every unit downstream of ``adc_if`` finishes its work on one sample well inside the period;
each accepts the stream at any spacing of 400 clocks or more (unit benches use a shorter
spacing than SAMPLE_DIV to run faster).

Sample *n* is the sample of the frame started by the *n*-th start pulse after the hard
reset (n = 0 first). SAMPLE_COUNT counts tagged samples since the hard reset, so sample *n*
is counted as *n*; TRIG_TIME is the *n* of the trigger sample T.

Schedule of one period (default parameters; later units depend only on the strobe):

=============  =============================================================
phase          activity
=============  =============================================================
0..3           start lines high
4..67          frame: 16 bits launched every 4 clocks
70             ``sample_valid`` (adc_if); sample in the cycle after
72             tagged stream valid (trig); ``trig_out`` on a trigger sample
73..           ``capbuf`` write; ``corr`` history write, x0 read, 293 x1 reads
~85..~380      ``corr`` write-backs: 293 consecutive clocks
~385           ``peak`` result, window done, after the last sweep
rest           idle; APB readback of the record or correlation (when allowed)
=============  =============================================================

5. Trigger (``trig``)
=====================

5.1 Baseline and detector
-------------------------

Per channel c, on every sample from ``adc_if`` (whether or not a measurement runs):

::

   X        = x * 256                        (Q8.8, 17-bit signed)
   diff     = X - base                       (18-bit signed)
   dev      = |diff|                         (unsigned, at most 65280)
   active'  = active ? (dev >= (LEVEL - HYST) * 256)
                     : (dev >= LEVEL * 256)
   base'    = active' ? base : base + (diff >>> SHIFT)   (arithmetic shift, rounds down)
   rise     = !active & active'

``base`` is a 16-bit signed Q8.8 value (-128.0 .. 127.996), reset to 0 by hard and soft
reset; ``active`` is reset to 0. ``base`` never leaves the range of X: each update moves it
part of the way towards X. LEVEL (1..255), HYST (0..LEVEL-1) and SHIFT (0..15) are the
THRESH fields. The baseline freezes on any sample after which the detector is active, so an
impulse does not pull it. ``base`` and ``active`` of both channels are outputs, shown in
LIVE.

5.2 Firing
----------

The trigger fires on sample *s* when all hold, all evaluated on the clock on which *s* enters
``trig``:

- ``trig_enable`` from ``meas_ctrl`` is high (state WAIT_TRIG, section 8),
- the trigger has not fired since the last ARM or soft reset (fire once per arm); the
  400-clock sample spacing of section 4 is what keeps a second sample from entering before
  the flag of the first is set,
- either ``rise`` on a channel whose CTRL.CH_EN bit is 1, or the software trigger request
  from ``meas_ctrl`` is pending.

A crossing fires, not a level: a channel already active when the trigger is enabled must
release first. The first-channel mask ``first[c] = rise[c] & CH_EN[c]`` is reported with the
trigger sample; both bits are set when both channels cross on the same sample, and it is 0
for a software trigger with no crossing. On the trigger sample the tagged stream carries
``trig = 1`` and the mask; ``trig_out`` is high for that one clock.

Stage 1 (the clock ``s_valid`` is high) forms ``diff`` and ``dev`` and captures the
configuration and every firing condition; stage 2 compares (``dev >= K * 256`` is
``dev[15:8] >= K``), updates ``base`` and ``active``, and decides the trigger. ``base0``,
``base1`` and ``active`` show a sample's update from the clock its ``m_valid`` is high. A soft
reset on a sample's entry clock or the clock after drops that sample's baseline update and
trigger; the sample is still forwarded, untagged. An ABORT pulse on either of those clocks
drops the trigger only (the enable was sampled before the measurement ended; a tag emerging
after the abort would start a window in IDLE). An arm on the clock a fire is decided clears
the fired flag; that fire belongs to the previous arm. A trigger dropped by ABORT or soft
reset does not set the fired flag. An ABORT or soft-reset pulse on the clock the tag leaves
``trig`` does not drop it; ``capbuf`` and ``corr`` ignore ``s_trig`` on that clock.

5.3 Ports
---------

=================  ===  =====  ===========================================================
port               dir  width  meaning
=================  ===  =====  ===========================================================
clk, rst_n         in   1
soft_reset         in   1      pulse: baselines and detectors to 0, fired flag cleared
abort              in   1      pulse from ``meas_ctrl``: drops a trigger in flight
arm                in   1      pulse from ``meas_ctrl``: clears the fired flag
cfg_level          in   8      THRESH.LEVEL
cfg_hyst           in   8      THRESH.HYST
cfg_shift          in   4      THRESH.SHIFT
cfg_ch_en          in   2      CTRL.CH_EN
trig_enable        in   1      level from ``meas_ctrl``
sw_trig_req        in   1      level from ``meas_ctrl``: software trigger pending
s_valid            in   1      sample stream from ``adc_if``
s_x0, s_x1         in   8      signed samples
s_err              in   2
m_valid            out  1      tagged stream, exactly 2 clocks after ``s_valid``
m_x0, m_x1         out  8
m_err              out  2
m_trig             out  1      this is the trigger sample T
m_first            out  2      first-channel mask, valid with ``m_trig``
trig_out           out  1      registered pulse, high in the same cycle as ``m_valid & m_trig``
base0, base1       out  16     current baselines, Q8.8 signed
active             out  2      current detector states
=================  ===  =====  ===========================================================

6. Capture record (``capbuf``)
==============================

BUF_DEPTH = 2048 sample pairs {x1, x0} in two 1024x16 SRAM macros; address bit 10 selects
the macro. On ARM the write pointer goes to 0; each tagged sample from then on is written at
the pointer, which wraps at 2048. Let a0 be the first sample written after ARM.

On the trigger sample T (written at address ``wT``) the record start is fixed at
``start = (wT - PRETRIG) mod 2048``, and exactly 2048 - PRETRIG pairs are written from T on,
T included; then the pointer stops and the record is complete (``rec_done`` pulse set at
phase SAMPLE_PHASE + 3, the edge that writes the last pair; ``rec_valid`` high). The trigger
is enabled only once PRETRIG samples were written since ARM, so every pair of the record
belongs to this measurement, and the post-trigger writes never reach ``start``: no overrun.

Record index i (0..2047) reads address ``(start + i) mod 2048``, so index PRETRIG is always
sample T and the host never sees the wrap: index i holds sample T - PRETRIG + i.

The first pair written is the first tagged sample after the clock of the ``arm`` pulse; a
sample on the clock of an ABORT or soft-reset pulse is not written. ``meas_ctrl`` arms only
from IDLE, so an ARM never arrives while capturing.
ABORT and soft reset stop the writes and clear ``rec_valid`` from the clock of their pulse,
and mask a ``rec_done`` on that clock;
ARM clears it too. Readback data and ``rd_valid`` follow ``rd_req`` by exactly 2 clocks;
``rd_index`` is sampled with ``rd_req``.

=================  ===  =====  ===========================================================
port               dir  width  meaning
=================  ===  =====  ===========================================================
clk, rst_n         in   1
soft_reset         in   1      pulse: stop, no record
arm                in   1      pulse: pointer to 0, start writing, no record
abort              in   1      pulse: stop, no record
cfg_pretrig        in   11     PRETRIG, 0..2047, stable while armed
s_valid            in   1      tagged stream
s_x0, s_x1         in   8
s_trig             in   1
capturing          out  1      writing (from ARM until complete, ABORT or soft reset)
rec_done           out  1      pulse: the last post-trigger pair is written
rec_valid          out  1      a complete record exists
rd_req             in   1      readback request, index in ``rd_index``; only when not
                               ``capturing``
rd_index           in   11     record index
rd_valid           out  1      1 to 3 clocks after ``rd_req``; data valid with it
rd_x0, rd_x1       out  8      the pair at that record index
=================  ===  =====  ===========================================================

7. Correlator (``corr``)
========================

7.1 Definition
--------------

With T the trigger sample, W the WINDOW register (1..1024) and x0, x1 the signed samples:

::

   R[k] = sum over m = T-146 .. T-146+W-1 of x0[m] * x1[m+k],     k = -146 .. +146
        = np.correlate(x1[T-292 : T+W], x0[T-146 : T-146+W], 'valid')[k + 146]

A positive k means channel 1 hears the sound k samples after channel 0. Index
``kk = k + 146`` (0..292) names a lag in the ports and in CORR_INDEX.

7.2 History and priming
-----------------------

``corr`` writes every tagged sample {x1, x0} into a one-port 512x16 SRAM at a wrapping
pointer, whether or not a measurement runs. Sweep j (j = 0..W-1) runs in the period of
sample n = T + j and covers m = n - 146: it needs x0[n-146] and x1[n-292 .. n]. The history
is **primed** once 292 samples have been written since the hard or soft reset: ``primed``
and STATUS.PRIMED rise on the clock after the strobe of the 292nd tagged sample and stay
high until the next reset, and the trigger is not enabled before it, so sample T always
has its 292 predecessors in the history. A sample on the clock of a soft reset is written but
not counted; ``s_trig`` while ``primed`` is low is ignored.

7.3 Sweep and accumulators
--------------------------

Per sample of a running window, the history port does 1 write (sample n), 1 read
(x0[n-146]) and 293 reads (x1[n-292] .. x1[n]), one per clock. The 293 accumulators are
26-bit signed; lag kk lives in the even bank at address kk/2 when kk is even, in the odd bank
at (kk-1)/2 when kk is odd (two 256x32 SRAM macros, 147 and 146 words used). The sweep
visits kk = 0..292 on consecutive clocks. The read of lag kk and the write-back of lag
kk - L share a clock; L is odd, so they fall in different banks and each bank port does one
thing per clock.

::

   clock     c      c+1    c+2    c+3    c+4   ...
   even     rd 0          rd 2   wr 0   rd 4   wr 2
   odd             rd 1          rd 3   wr 1   rd 5     (L = 3 in this picture)

Sweep 0 writes the product without reading (no clearing pass); sweep W-1 also streams each
final value to ``peak`` as it is written. On the clock after the write-back of kk = 292 of
sweep W-1 the window is done (``win_done`` pulse, one clock); the 293 values stay in the
banks until the next window starts. ``busy`` rises the clock after the trigger sample and
falls with ``win_done``.

An ``abort`` or ``soft_reset`` on clock t masks ``m_pk_*`` and ``win_done`` on clock t and
stops the window; accesses already on a port complete, none follow, and no ``win_done``
comes. The next window's sweep 0 overwrites all 293 accumulators, so nothing of the stopped
window survives. A WINDOW outside 1..1024 cannot reach ``corr`` (the register refuses it);
should one arrive, it runs ((W-1) mod 1024) + 1 sweeps, so overflow stays impossible.

Readback (only while not ``busy``): ``rd_req`` and ``rd_index`` are registered before they
reach the banks, so no path runs from the APB ports to a macro pin; the bank reads on the
next clock, and ``rd_valid`` and ``rd_data`` follow ``rd_req`` by exactly 2 clocks.

The pipeline of lag kk, clock 0 being the strobe: 1 history write; 2 read of x0[n-146];
3 + kk read of x1; 4 + kk history data out and bank read of kk; 5 + kk x1 and bank word
registered; 6 + kk product and 26-bit add; 7 + kk write-back. The bank read of kk and the
write-back of kk - 3 share a clock (L = 3). The first write-back comes 7 clocks after the
strobe; ``win_done`` at clock 300.

**Width.** ``|x0 x1| <= 128 x 128 = 2^14``, so ``|R| <= 2^24`` at W = 1024, and +2^24 (both
inputs -128 throughout) needs 26 signed bits. Overflow is impossible and asserted against in
the checker.

**Targets.** From the clock on which the tagged strobe is high at ``corr`` to the
write-back of kk = 0: under 16 clocks. The 293 write-backs of a sweep fall on 293
consecutive clocks. Each lag is written exactly once per sample while a window runs.

**Pipeline.** The SRAM output, the 8x8 signed multiply and the 26-bit add each sit in a
stage of their own, so each stage meets 20 ns at the slow corner with the macro's
clock-to-output delay.

7.4 Ports
---------

=================  ===  =====  ===========================================================
port               dir  width  meaning
=================  ===  =====  ===========================================================
clk, rst_n         in   1
soft_reset         in   1      pulse: window stopped, history re-primes
abort              in   1      pulse: window stopped, no ``win_done``
cfg_window         in   11     W, 1..1024, stable while armed
s_valid            in   1      tagged stream
s_x0, s_x1         in   8
s_trig             in   1      starts a window on this sample (ignored while ``busy``)
primed             out  1      history holds 292 samples since reset
busy               out  1      a window runs (from the trigger sample to ``win_done``)
win_done           out  1      pulse after the last write-back of the last sweep
m_pk_valid         out  1      final-sweep stream to ``peak``, one lag a clock
m_pk_index         out  9      kk, 0..292, in order
m_pk_value         out  26     R at that lag, signed
m_pk_first         out  1      with kk = 0
m_pk_last          out  1      with kk = 292
acc_wr_valid       out  1      an accumulator write-back on this clock (for checkers and
                               measurement)
acc_wr_index       out  9      its kk
rd_req             in   1      readback request; only when not ``busy``; registered
                               before the banks
rd_index           in   9      kk, sampled with ``rd_req``
rd_valid           out  1      exactly 2 clocks after ``rd_req``; data valid with it
rd_data            out  26     R[kk - 146], signed
=================  ===  =====  ===========================================================

8. Peak (``peak``)
==================

``peak`` runs an argmax over the final-sweep stream, one lag a clock. A new lag k replaces
the best so far when its value is greater, or when it is equal and ``|k| < |best|``. Between +k
and -k of equal value -k, visited first, is kept. ``result_oor`` is set when the winner is
k = -146 or +146; lag and value are still reported. ``result_prev`` and ``result_next`` are
R[k-1] and R[k+1] of the winner, 0 where they fall outside -146..+146, for sub-sample
interpolation by the host.

The result outputs change only on the clock of ``done`` (3 clocks after ``s_pk_last``; the
bound is 4), and hold until the next final sweep's ``done``. Soft reset clears them to 0 and
wins over a ``done`` on the same clock; a sweep whose first lag came before a soft reset
gives no ``done``. ``done`` comes 2 clocks after ``win_done``, on the clock on which
``result_valid`` rises and, with the record complete, ``meas_ctrl`` shows ACQUIRE left
(section 9). An
ABORT pulse drops a sweep still in the pipeline (the correlator's last lag leaves up to 3
clocks before ``done``) and keeps the published results, so a stopped window never reaches
the registers.

=================  ===  =====  ===========================================================
port               dir  width  meaning
=================  ===  =====  ===========================================================
clk, rst_n         in   1
soft_reset         in   1
abort              in   1      pulse from ``meas_ctrl``: drops a sweep in flight
s_pk_valid         in   1      from ``corr``
s_pk_index         in   9
s_pk_value         in   26
s_pk_first         in   1
s_pk_last          in   1
done               out  1      pulse: results updated
result_lag         out  9      signed lag of the peak, -146..+146
result_value       out  26     R at the peak
result_prev        out  26     R[lag-1], 0 at lag -146
result_next        out  26     R[lag+1], 0 at lag +146
result_oor         out  1      peak at +-146
=================  ===  =====  ===========================================================

9. Measurement control (``meas_ctrl``)
======================================

::

            ARM                    enabled            trigger
   IDLE ----------> ARMED ------------------> WAIT_TRIG ------> ACQUIRE
    ^  ^              |                          |                 |
    |  +---- ABORT ---+-------- ABORT -----------+----- ABORT -----+
    |                                                              |
    +--------------- window done and record done ------------------+
                     (auto re-arm: straight back to ARMED)

=============  ========================================  ==========================
state          leaves when                               to
=============  ========================================  ==========================
IDLE           ARM command                               ARMED (``arm`` pulse)
ARMED          n_arm >= HOLDOFF, n_arm >= PRETRIG and    WAIT_TRIG
               ``primed``
WAIT_TRIG      tagged sample with ``trig``               ACQUIRE
ACQUIRE        ``win_done`` (from the clock after it)    IDLE, or ARMED with an
               and ``rec_done`` both seen, in either     ``arm`` pulse if AUTO_REARM
               order
any but IDLE   ABORT command                             IDLE (``abort`` pulse)
any            SOFT_RESET command                        IDLE (``soft_reset`` pulse)
=============  ========================================  ==========================

``n_arm`` counts the tagged samples after the clock of the ``arm`` pulse, the pairs that
``capbuf`` writes from pointer 0 (saturating at 65535); the condition is re-evaluated on
every clock, so with HOLDOFF = PRETRIG = 0 and a primed history the trigger is enabled before
a0. ``trig_enable = (state == WAIT_TRIG)``. All outputs are registered: an input sampled at
an edge shows in the state, pulses and flags in the cycle after it. SOFT_RESET takes priority
over ABORT, and ABORT over the state table. ARM while armed is ignored; ABORT in IDLE is
ignored. A software-trigger command in any armed state, ACQUIRE included, sets
``sw_trig_req`` on the clock an ABORT's pulse would come (2 clocks after the write
completes), so a SW_TRIG completing at phase SAMPLE_PHASE - 1 or earlier can fire that
period's sample; it serves the next enabled sample, which under AUTO_REARM may be in the next
measurement. It clears when the trigger fires (unless a new request comes on that clock), on
ABORT, soft reset and any return to IDLE; in IDLE the command is ignored.

"Armed" (STATUS.ARMED, and the register rules) is every state but IDLE; ``apb_regs`` shows
its start and its end from the clock after the ARM, ABORT or SOFT_RESET write completes
(``registers.rst`` section 3). An ARM write whose APB access completes at a phase up to
SAMPLE_PHASE - 8 makes that period's sample a0; one that completes at SAMPLE_PHASE + 8 or
later makes the next period's sample a0. Between the two it is one or the other. (The
command reaches ``capbuf`` 2 clocks after the APB write completes and capture starts the
clock after, so the design meets the first bound with 8 clocks to spare.)

``result_valid`` is set 2 clocks after a ``win_done`` in ACQUIRE, on the clock ``peak``
publishes (its ``done`` and the new results), and cleared by the ARM command, ABORT and soft
reset; one of those taken on the clock of ``win_done`` or the clock between leaves it clear.
An automatic re-arm keeps it, so the host can read a result while the next measurement
runs. (Result overrun is flagged by ``apb_regs``, section 10.) The window counts towards
leaving ACQUIRE from the clock after ``win_done``: a measurement whose record is already
complete ends on the publish clock, so STATE, RECORD_READY and RESULT_VALID change together;
on the clock between it is still ACQUIRE (an ARM then is ignored, an ABORT is taken).

A SOFT_RESET command reaches ``adc_if``, ``trig``, ``capbuf``, ``corr`` and ``peak`` as a
one-clock ``soft_reset`` pulse at most 3 clocks after the APB write completes. The ABORT
command reaches ``trig``, ``capbuf``, ``corr`` and ``peak`` as a one-clock ``abort`` pulse 2
clocks after the APB write completes, with ``trig_enable`` low from the same clock: an ABORT
that completes at phase SAMPLE_PHASE or earlier drops that period's trigger, one that
completes at SAMPLE_PHASE + 1 or later lets it stand (and stops the window it started).
``win_done`` and ``rec_done`` count towards leaving ACQUIRE from the trigger clock on; one
seen before the trigger is ignored.

=================  ===  =====  ===========================================================
port               dir  width  meaning
=================  ===  =====  ===========================================================
clk, rst_n         in   1
cmd_arm            in   1      one-clock command pulses from ``apb_regs``
cmd_abort          in   1
cmd_soft_reset     in   1
cmd_sw_trig        in   1
cfg_auto_rearm     in   1      CTRL.AUTO_REARM
cfg_holdoff        in   16     HOLDOFF
cfg_pretrig        in   11     PRETRIG
s_valid            in   1      tagged stream strobe
s_trig             in   1      tagged stream trigger tag
primed             in   1      from ``corr``
win_done           in   1      from ``corr``
rec_done           in   1      from ``capbuf``
soft_reset         out  1      pulse to the datapath
arm                out  1      pulse to ``trig`` and ``capbuf``
abort              out  1      pulse to ``trig``, ``capbuf``, ``corr`` and ``peak``
trig_enable        out  1      to ``trig``
sw_trig_req        out  1      to ``trig``
state              out  2      IDLE 0, ARMED 1, WAIT_TRIG 2, ACQUIRE 3
armed              out  1      state is not IDLE
result_valid       out  1
meas_done          out  1      pulse: a measurement ended (both parts done)
=================  ===  =====  ===========================================================

10. Registers (``apb_regs``)
============================

The register map, fields, access types, reset values, error rules, wait states and
interrupts are in ``registers.rst``. ``apb_regs`` derives RECORD_READY as
``rec_valid & !armed`` and OUT_OF_RANGE as ``result_valid & pk_oor`` (``result_valid`` rises
on the clock of ``pk_done``, when ``pk_oor`` and the results change, so a STATUS word never
pairs it with an earlier result's flag), takes a ``pk_done`` as a new result (RESULT cause,
unread, overrun) only when STATUS shows RESULT_VALID on its clock (``registers.rst``
section 4), counts SAMPLE_COUNT on the tagged stream, latches
TRIG_TIME and FIRST_CH on the trigger sample, and keeps the sticky bits and interrupt
status. A readback fetch raises ``buf_rd_req`` or ``corr_rd_req``
for one clock and completes the APB access when the matching ``*_rd_valid`` arrives (1 to 3
clocks later), within the wait-state bound.

=================  ===  =====  ===========================================================
port               dir  width  meaning
=================  ===  =====  ===========================================================
clk, rst_n         in   1
s_apb_*            --   --     the APB4 slave ports of the top level (section 2.1)
cmd_arm            out  1      one-clock command pulses, registered
cmd_abort          out  1
cmd_soft_reset     out  1
cmd_sw_trig        out  1
cfg_auto_rearm     out  1      CTRL.AUTO_REARM
cfg_ch_en          out  2      CTRL.CH_EN
cfg_level          out  8      THRESH.LEVEL
cfg_hyst           out  8      THRESH.HYST
cfg_shift          out  4      THRESH.SHIFT
cfg_holdoff        out  16     HOLDOFF
cfg_pretrig        out  11     PRETRIG
cfg_window         out  11     WINDOW
state              in   2      from ``meas_ctrl``
armed              in   1
result_valid       in   1
soft_reset         in   1      ``meas_ctrl`` pulse: clears TRIGGERED, FIRST_CH, TRIG_TIME
rec_valid          in   1      from ``capbuf``
rec_done           in   1
primed             in   1      from ``corr``
s_valid            in   1      tagged stream from ``trig``
s_x0, s_x1         in   8
s_err              in   2
s_trig             in   1
s_first            in   2
base0, base1       in   16     baselines from ``trig``
pk_done            in   1      from ``peak``: ``done``
pk_lag             in   9      ``result_lag``
pk_value           in   26     ``result_value``
pk_prev            in   26     ``result_prev``
pk_next            in   26     ``result_next``
pk_oor             in   1      ``result_oor``
buf_rd_req         out  1      to ``capbuf`` ``rd_req``
buf_rd_index       out  11     to ``capbuf`` ``rd_index``
buf_rd_valid       in   1      from ``capbuf``
buf_rd_x0          in   8
buf_rd_x1          in   8
corr_rd_req        out  1      to ``corr`` ``rd_req``
corr_rd_index      out  9      to ``corr`` ``rd_index``
corr_rd_valid      in   1      from ``corr``
corr_rd_data       in   26
irq                out  1      registered interrupt level
=================  ===  =====  ===========================================================

11. Resets
==========

=====================================  ===================  ===================
what                                   hard reset           soft reset
=====================================  ===================  ===================
timebase, sclk, start lines            restart at phase 0   kept, no jitter
frame in flight                        dropped, not an      cut: repeated
                                       error                samples, errors set
previous sample (repeat value)         0                    kept
baselines, detectors                   0                    0
trigger fired flag, sw trigger req     cleared              cleared
measurement state                      IDLE                 IDLE
history priming                        re-primes            re-primes
window, record, RECORD_READY           none                 none
peak results, RESULT_VALID, OOR        0                    0
TRIGGERED, FIRST_CH, TRIG_TIME         0                    0
configuration registers, CTRL fields   reset values         kept
IRQ_ENABLE, IRQ_STATUS, sticky errors  0                    kept
result unread state (for overrun)      cleared              cleared
LIVE samples                           0                    kept
SAMPLE_COUNT                           0                    kept
BUF_INDEX, CORR_INDEX                  0                    kept
=====================================  ===================  ===================

The SRAM macros have no reset. Nothing reads a word before it was written: the history only
after priming, the accumulators only after sweep 0 wrote them, the record only inside a
complete record.

12. RAMs
========

==================  ===========  ======================================  ====================
RAM                 shape used   macro (IHP SG13G2, one port, bit mask)  wrapper
==================  ===========  ======================================  ====================
corr history        512 x 16     RM_IHPSG13_1P_512x16_c2_bm_bist         ``sram_1p_512x16``
accumulators, even  147 of 256   RM_IHPSG13_1P_256x32_c2_bm_bist         ``sram_1p_256x32``
                    x 32
accumulators, odd   146 of 256   RM_IHPSG13_1P_256x32_c2_bm_bist         ``sram_1p_256x32``
                    x 32
record, low half    1024 x 16    RM_IHPSG13_1P_1024x16_c2_bm_bist        ``sram_1p_1024x16``
record, high half   1024 x 16    RM_IHPSG13_1P_1024x16_c2_bm_bist        ``sram_1p_1024x16``
==================  ===========  ======================================  ====================

Every wrapper has the same ports: ``clk``, ``req`` (access this clock), ``we`` (1 write,
0 read), ``addr``, ``wdata``, ``rdata``. A read's data appears on ``rdata`` in the cycle after
the request and holds until the next read. The wrapper ties A_DLY to 1, the bit mask to all
ones and the BIST port off. Simulation uses the project's behavioural model of each macro
(``tests/models``): one-cycle read latency, contents unknown at start (random under random
initial state) and an assertion on any access the project does not use (write and read
together, A_DLY low, BIST enabled).

13. Clocking, timing and I/O
============================

One clock domain, 20 ns. The only asynchronous inputs are the two sdata pins, each through
``sync_2ff``. ``rst_n`` is synchronized outside the block. The constraints (``flow/``) give
the clock and, on every port, a latest (``-max``) and an earliest (``-min``) delay, each with
its reason: inputs, on chip or asynchronous, may change at the clock edge (earliest 0), the
on-chip receivers of the APB, ``irq`` and ``trig_out`` outputs hold 0.2 ns after it, and the
converter pins need no hold beyond the edge.

14. Layout notes
================

``make pnr`` takes the block through the OpenROAD flow on IHP SG13G2 (``flow/``) and
``make pnr-report`` prints routed nets, router DRC count and the worst setup and hold slack
per corner on the extracted parasitics.

Hold at the SRAM inputs. The shortest paths of the block end at the macros' data, address
and enable pins: one flop and a buffer, about 0.23 ns at the fast corner, against a macro
hold requirement of 0.19 to 0.33 ns and the 0.25 ns clock uncertainty. What covers the rest
is clock skew: CTS builds one tree for the five macros and one for the 1,000-odd flops, and
the flops' clock arrives later. The worst path of a run with a 0.2 ns hold margin
(``u_corr.hist_wdata_reg[10]`` to the history macro's ``A_DIN[10]``, fast corner, ns):

=========================================  ==================  ======================
                                           after global route  after detailed route
                                           (estimated)         (extracted)
=========================================  ==================  ======================
launch clock latency at the flop           0.850               0.513
data path (clock to Q, buffer, wires)      0.264               0.230
capture clock latency at the macro's CLK   0.446               0.347
clock uncertainty                          0.250               0.250
macro hold requirement                     0.186               0.235
slack                                      +0.232              -0.089
=========================================  ==================  ======================

The register tree's latency is estimated 0.34 ns too late at global route, the macro
branch's 0.10 ns: the skew that covers the hold requirement shrinks from 0.40 to 0.17 ns, and
the sharper slew after extraction raises the requirement by 0.05 ns. The gap was 0.25 to
0.32 ns on every failing pin (17 pins, all on the correlator's three macros). Hold repair
runs at global route, so its margin must cover that gap: the flow settings repair hold there
with a 0.4 ns margin and skip the clock-tree stage's repair (its placement-based estimate is
coarser, and a margin there spent the repair buffer budget). A clock-tree run with
``-delay_buffer_derate 0``, meant to drop the three latency-balancing buffers on the macro
branch, inserted the same three and built the same tree, so it was not taken further.

Hold on the port paths. With the earliest arrivals of section 13 (inputs at the clock edge,
on-chip receivers holding 0.2 ns), every input path reaches its first flop with no clock
latency on the launch side, against the register tree's 0.4 to 0.8 ns at the capture side:
global route finds 1,140 hold endpoints before repair, and the repair at the 0.4 ns margin
inserts 52 hold buffers and resizes 14 cells. No input reaches a macro pin without a flop:
the correlator readback request is registered (section 7), like the record's. Worst hold
slack after routing, fast corner, on the extracted parasitics: +0.203 ns to an output
(``s_apb_prdata``), +0.545 ns from an input (to ``u_apb_regs``' HOLDOFF flops), +0.266 ns at
a macro pin (``A_MEN`` of the odd accumulator bank). The worst setup slack at the slow
corner is +5.055 ns, on an APB input path (``s_apb_paddr`` to PRDATA's flops) (``make pnr``, which ends with ``make pnr-report``: worst
slack per corner, and worst hold from the inputs, to the outputs and at the macro pins).
