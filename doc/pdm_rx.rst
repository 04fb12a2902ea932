===========================================
pdm_rx: PDM microphone decimation front end
===========================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

``pdm_rx`` clocks one or two lines of stereo PDM microphones, decimates each microphone's
1-bit stream to 16-bit PCM and delivers all channels of one instant together, on a stream
port and through an APB-readable FIFO. It is its own top, usable alone, and follows the
companion-block conventions of ``common.rst`` (APB slave ``apb_reg_if``, ``sync_2ff``,
``sync_fifo``). The default setting gives 50 MHz / 1136 = 44.014 kHz, the sample rate of
``loran_delay``, so the two can be paired.

Per channel: CIC decimator of order 5 (decimation R, 8..128), FIR droop compensator and
band filter (decimation D = 1 or 2, one shared multiplier), first-order DC-blocking
high-pass (bypassable), gain by shift, saturating round to 16 bits with a sticky clip bit,
mute while the filters settle.

::

              m_pdm_clk <--------------------------------+
                                                         |
   s_pdm_data[l] -> sync_2ff -> capture A (ch 2l) --+    |   +-----------------+
                         |    (phase CAPT_A)         |    +---| pdm_rx_timing   |
                         +--> capture B (ch 2l+1) -+ |        | run control,    |
                              (phase CAPT_B)       | |        | PDM clock,      |
                                                   v v        | windows, frames |
                                     +-----------------+      +-----------------+
                                     | pdm_rx_cic_int  |  x NCH     | frame  | seq
                                     | 5 integrators,  |            v        v
                                     | 37 bits         |      +------------------+
                                     +-----------------+      | pdm_rx_seq       |
                                              | snapshot      +------------------+
                                              v                  |  control pulses
                                     +-----------------+         |
                                     | pdm_rx_comb     |<--------+
                                     | 5 combs, shared |         |
                                     | subtractor,     |         |
                                     | scale to 24 b   |         |
                                     +-----------------+         |
                                              | x_f              |
                                              v                  |
                   +-------------+   +-----------------+         |
                   | pdm_rx_coef |-->| pdm_rx_fir      |<--------+
                   | case ROM    |   | delay lines,    |         |
                   +-------------+   | one 24x18 MAC   |         |
                                     +-----------------+         |
                                              | y_f (26 b)       |
                                              v                  |
                                     +-----------------+         |
                                     | pdm_rx_post     |<--------+
                                     | HPF, gain,      |
                                     | round, mute     |---> m_valid, m_ch
                                     +-----------------+
                                              | sample set
                                              v
   s_apb_* <-> apb_reg_if <-> pdm_rx_regs <-> sync_fifo (FIFO_DEPTH sets) ---> irq

One clock ``clk`` at 50 MHz (the APB PCLK) and one synchronous active-low reset ``rst_n``.
``m_pdm_clk`` is a flop output, never a clock inside the block.

2. Parameters
=============

==========  =======  ==========================  ========================================
parameter   default  legal range                 meaning
==========  =======  ==========================  ========================================
NUM_LINES   1        1 or 2                      PDM data lines; NCH = 2 x NUM_LINES
                                                 channels
FIFO_DEPTH  16       16, 32, 64 or 128           sample sets held by the FIFO
==========  =======  ==========================  ========================================

Any other value fails at elaboration (a ``generate`` branch instantiates an undefined
module). Defaults, widths and register constants are in ``rtl/pdm_rx/pdm_rx_defs.vh``
(prefix ``PD_``).

3. Ports
========

=================  ===  ===========  =====================================================
port               dir  width        meaning
=================  ===  ===========  =====================================================
clk                in   1            50 MHz clock, also the APB PCLK
rst_n              in   1            synchronous active-low reset (PRESETn)
s_apb_psel         in   1            APB4 select
s_apb_penable      in   1            APB4 enable (access phase)
s_apb_pwrite       in   1            1 write, 0 read
s_apb_paddr        in   12           byte address
s_apb_pwdata       in   32           write data
s_apb_pstrb        in   4            byte-lane write strobes
s_apb_pprot        in   3            accepted and ignored
s_apb_prdata       out  32           read data; 0 on writes and errors
s_apb_pready       out  1            always high: no register access waits
s_apb_pslverr      out  1            error response, with PREADY in the access phase
m_pdm_clk          out  1            PDM clock to the microphones, a flop output
s_pdm_data         in   NUM_LINES    PDM data lines, asynchronous to ``clk``; line l
                                     carries channel 2l and channel 2l+1
m_valid            out  1            one-clock strobe: a sample set is on ``m_ch``
m_ch               out  32 x         sample set: channel c in bits 16c+15:16c, signed
                        NUM_LINES    (16 x NCH bits)
irq                out  1            level interrupt, active high, a flop output
=================  ===  ===========  =====================================================

**Channels.** Line l is shared by two microphones. Channel 2l (microphone *A*) drives the
line after the rising edge of ``m_pdm_clk`` and is captured at phase CAPT_A; channel 2l+1
(microphone *B*) drives after the falling edge and is captured at phase CAPT_B (section
4.2). So with one line ``m_ch = {ch1, ch0}`` and with two ``{ch3, ch2, ch1, ch0}``.

**Stream.** ``m_valid`` is high for one clock per sample set; ``m_ch`` changes only on the
edge that raises ``m_valid`` and holds until the next set. The stream has no back-pressure:
a receiver takes every set. Between two sets there are exactly R x DIV x D clocks
(section 6).

4. PDM clock and capture
========================

4.1 Run control
---------------

The block is *stopped* after reset: ``m_pdm_clk`` low, no capture, no output. It *runs*
while CTRL.EN is 1. Three register events request a **restart**: a CTRL write that sets EN
from 0 to 1, and an accepted PDM_CLK or DECIM write while EN is 1. A CTRL write that
clears EN from 1 to 0 requests a **stop**. A request is served at the next *period
boundary*: edge E, the first clock edge after the write's completion edge W at which the
block is stopped or the running phase counter wraps (phase DIV-1 before E). At E:

- EN = 1 (restart): the active settings DIV, CAPT_A, CAPT_B, R and D are loaded from the
  registers (values held in the clock before E), every channel's filter state is cleared,
  a sample set in progress is abandoned (its ``m_valid`` never comes; a set due at E itself,
  V(m) = E, is abandoned too: no ``m_valid``, ``m_ch`` unchanged, no FIFO push), the period counter
  and the window counter restart, and the phase counter is 0: E is E_r(0), the first PDM
  period begins and ``m_pdm_clk`` rises.
- EN = 0 (stop): ``m_pdm_clk`` stays low, filter state is cleared, a set in progress is
  abandoned (a set due at E as well). The FIFO keeps its contents.

PDM_CLK and DECIM read back a written value at once; the datapath runs on the active
copies until E. A second request before E replaces the first; the action follows EN at E.
Restarting at a period boundary keeps every ``m_pdm_clk`` pulse whole: a divisor change
never shortens a high or low phase below DIV_old / 2 clocks. When the block is stopped,
E = W + 1. STATUS.RUNNING is 1 from E_r(0) to the stop edge.

4.2 PDM clock, phases and capture points
----------------------------------------

While running, a phase counter p counts 0..DIV-1, DIV = PDM_CLK.DIV (even, 8..254,
default 16: 3.125 MHz). E_r(k) is the edge where p becomes 0 for the k-th time after the
restart (k = 0 at the restart edge). ``m_pdm_clk`` is 1 in the clocks after edges
E_r(k) .. E_r(k) + DIV/2 - 1 and 0 after E_r(k) + DIV/2 .. E_r(k) + DIV - 1: it rises at
E_r(k) and falls at E_r(k) + DIV/2 (E_f(k)).

Bit n (n = 0, 1, 2, ...) of a channel with capture phase P is the level of its line as
sampled by the first ``sync_2ff`` flop at edge **E_r(n) + P** (P = CAPT_A for channel 2l,
CAPT_B for channel 2l+1, each 0..DIV-1, in 20 ns steps). A 1 counts +1, a 0 counts -1.

::

   phase p      0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15   0
   m_pdm_clk   /‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_______________________________/‾
   mic A       ==X    A(n) driven after the rise       X=== released ============
   mic B       =========== B(n-1) ====================X    B(n) after the fall  X=
   sampled     ^ B bit n (CAPT_B = 0)              ^ A bit n (CAPT_A = 8)

The defaults (CAPT_A = 8 = DIV/2, CAPT_B = 0) sample each microphone at the end of its
drive window, where a microphone's data is valid with up to 160 ns of clock-to-data delay
plus board delay at 3.125 MHz. Software moves the points in 20 ns steps to match other
delays; the two synchronizer clocks and the capture register are inside the block's
pipeline and do not enter these figures. Bit 0 of channel B with CAPT_B = 0 is taken at
the restart edge itself, before any clock edge has reached the microphones: it is whatever
the line holds (a startup bit, muted like every early sample, section 5.7).

4.3 Windows and channel activity
--------------------------------

Window m (m = 0, 1, ...) of every channel is bits mR .. mR + R - 1, R = DECIM.R. Its
boundary is E_r(mR). At each window boundary, channel c becomes **active** for window m
when CTRL.CH_EN[c] is 1 in the clock before the boundary (so a CH_EN write completing at
edge W counts from the first boundary at W + 1 or later); channels c >= NCH do not exist.
A channel inactive in a window has all its filter state held at zero, its lane reads 0,
and it starts afresh, all state zero, with the first window in which it is active: it
*starts* there. At a restart every enabled channel starts at window 0.

5. Decimation chain (bit exact)
===============================

All arithmetic below is two's complement on integers; ``>>>`` is an arithmetic shift
right (floor division by a power of two); ``floor`` rounds towards minus infinity.
Channels are independent: no value of one channel affects another. For a channel that
starts at window m0, x[n] = +1 or -1 for n >= m0 R and x[n] = 0 for n < m0 R.

5.1 CIC decimator, order N = 5
------------------------------

::

   I_1[n] = I_1[n-1] + x[n]                 integrators at the PDM rate, zero at the start
   I_k[n] = I_k[n-1] + I_(k-1)[n]           (k = 2..5, direct form, no extra delay)
   s[m]   = I_5[mR + R - 1]                 decimation at the last bit of window m
   C_0[m] = s[m]
   C_k[m] = C_(k-1)[m] - C_(k-1)[m-1]       (k = 1..5, differential delay 1, C[m0-1] = 0)
   c[m]   = C_5[m]                          CIC output of window m

Equivalently c[m] = sum over j = 0 .. 5(R-1) of h_cic[j] x[mR + R - 1 - j], with h_cic the
5-fold convolution of R ones, DC gain R^5. ``|c[m]| <= R^5 <= 2^35``, so the CIC output needs
37 bits (range -2^35 .. +2^35). Integrators and combs are 37 bits wide and wrap modulo
2^37; by the usual CIC argument the wrapped arithmetic gives c[m] exactly, since c[m] fits.
37 = N log2(R_max) + 2 = 5 x 7 + 2 (a +-1 input needs 2 bits).

**Why order 5.** The CIC alone sets the attenuation of the bands that fold onto the
passband when it decimates. At the 48 kHz-class setting (D = 2) the passband edge 0.4 fs_out
is 0.2 of the CIC output rate f_c, and the first band folding onto it lies at 0.8 f_c:
order 5 attenuates it by CIC(0.8 f_c) / CIC(0.2 f_c) = 60.2 dB relative to the passband edge
it lands on, 60.6 dB with FIR2's edge taper (section 5.3), order 4 by 48 dB only, short of
the 60 dB target. Order 5 is the lowest that meets it; order 6 would add 7 bits to every
register. No FIR can add to this figure beyond its own taper at the edge (at most the
0.5 dB of the ripple budget): the same 60.2 dB bounds the attenuation at 1.6 fs_out, where
FIR2 repeats its passband edge about f_c.

5.2 Scaling to the FIR input
----------------------------

::

   B   = ceil(log2 R)                       R 8: 3;  9..16: 4;  17..32: 5;  33..64: 6;  65..128: 7
   S   = max(0, 5B - 22)                    S   0      0          3           8           13
   x_f[m] = (c[m] + 2^(S-1)) >>> S   for S > 0;   x_f[m] = c[m] for S = 0

x_f is 24-bit signed, ``|x_f| <= 2^22`` (round half up cannot pass 2^22 because
``c[m] <= 2^(5B)``).
Full scale (all ones, x = +1) gives x_f = R^5 / 2^S: 2^22 for R a power of two of 32 or more,
about 2^17.75 for R = 71 (71^5 / 2^13 = 220242.8, rounded to 220243) and about 2^19.13 for
R = 43 (43^5 / 2^8 = 574251.7, rounded to 574252).

5.3 FIR
-------

One linear-phase FIR per decimation, 18-bit signed coefficients with 16 fraction bits
(Q2.16), each table summing to exactly 65536 (DC gain 1):

::

   y_f = (sum over t = 0..T-1 of h[t] x_f[m - t]  +  2^15) >>> 16          (x_f[m'] = 0 for m' < m0)

- D = 1: table FIR1, T = 32 taps; an output for every window m (m >= m0).
- D = 2: table FIR2, T = 56 taps; an output only for odd m (m = 1, 3, 5, ... counted from
  the restart): output set j is window 2j + 1. x_f enters the FIR for every window.

The sum is exact (44-bit accumulator; ``sum |h|`` is 6.585 for FIR1 and 2.901 for FIR2, so
``|sum| < 2^41``); y_f is 26-bit signed, ``|y_f| < 2^25``, never saturated.

Both tables are symmetric, h[t] = h[T-1-t]; the first half is given, t = 0 upwards.

FIR1 (D = 1, T = 32), h[0..15]::

       36    -449    1119   -2107    3426   -4892    6267   -7100
     6893   -4986     726    6648  -17896   33846  -54076   65313

FIR2 (D = 2, T = 56), h[0..27]::

      115    -235    -481      64     849      78   -1264    -381
     1758     908   -2100   -1594    2268    2453   -2022   -3296
     1329    4013      -7   -4276   -1914    3794    4568   -1825
    -8058   -3689   12877   28836

**Method.** Each table is a near-minimax linear-phase design: weighted least squares on a
dense grid (8000 points over 0 .. 0.5 f_c) with Lawson's iterative reweighting (100
iterations) and the DC gain held at exactly 1, against the exact CIC response of its design
setting (R = 71 for FIR1, R = 43 for FIR2). ``doc/pdm_rx_fir_design.py`` (NumPy) makes both
tables and prints them with the figures below; the RTL table is written by hand from it.
The weight of each band is the inverse of its tolerance:

========  ===============================================================  =================
table     bands (f in units of the FIR input rate f_c)                     tolerance
========  ===============================================================  =================
FIR1      pass 0 .. 0.4: desired 10^(-0.4 (f / 0.4)^4 / 20) / CIC(f)       +-0.03 dB of
                                                                           CIC x FIR
          stop 0.48 .. 0.5: desired 0                                      0.115 (gain bound)
FIR2      pass 0 .. 0.2: desired 10^(-0.36 (f / 0.2)^32 / 20) / CIC(f)     +-0.07 dB of
                                                                           CIC x FIR
          image 0.2 .. 0.3: CIC(1 - f) H(f), the product at 2 - 2f fs_out  60.47 dB below 1
          stop 0.3 .. 0.5: max(CIC(f), CIC(1 - f)) H(f)                    64.5 dB below 1
========  ===============================================================  =================

Then the taps were rounded to 16 fraction bits, and the rounding residue put on the two
centre taps so that each table sums to exactly 65536.

FIR2's transition band 0.2 .. 0.3 f_c comes back about f_c, at 1.4 .. 1.6 fs_out, where the
CIC alone gives only 43 .. 63 dB: the *image* band carries the CIC's attenuation at 1 - f
as its weight, so the table keeps the product there at the level its passband edge
gives at 1.6 fs_out. That level is fixed by the CIC: the passband edge 0.2 f_c seen at
0.8 f_c is CIC(0.8) / CIC(0.2) = 60.2 dB down, plus the FIR's own taper at the edge.
FIR2's passband is therefore tapered by 0.36 dB at its edge, steeply (f^32), and FIR1's by
0.4 dB (f^4): FIR1's taper passes less of the modulator's shaped noise, which rises
steeply towards 0.4 fs_out (about +0.3 dB of SNR at the default setting, section 11.4);
both stay inside the +-0.5 dB ripple budget. FIR1 has no stopband of its own: at D = 1
nothing is decimated after it, and the 0.48..0.5 band only keeps its gain above 0.4 f_c
from growing. Fifty-six taps is the most the MAC schedule takes at DIV x R = 256 with four
channels (section 6); 48 taps leave the image band at 59.7 .. 60.0 dB.

Design figures (computed by ``doc/pdm_rx_fir_design.py`` from the rounded tables and the
exact CIC response, not measured):

=================================================  ====================  ====================
figure                                             D = 1, R = 71         D = 2, R = 43
=================================================  ====================  ====================
passband ripple 0 .. 0.4 fs_out (CIC x FIR)        -0.419 .. +0.018 dB   -0.438 .. +0.072 dB
attenuation from 0.6 fs_out to the PDM Nyquist     (no decimation)       60.23 dB (at 1.52
frequency                                                                fs_out)
attenuation 0.6 .. 1.4 fs_out (every band folding  (no decimation)       63.97 dB
onto the passband at the FIR decimation)
attenuation 1.4 .. 1.6 fs_out (FIR2's image)       (no decimation)       60.23 dB
worst band folding onto 0 .. 0.4 fs_out at the     18.0 dB (a figure,    60.62 dB (at 1.6
CIC decimation                                     not a target)         fs_out)
=================================================  ====================  ====================

The same FIR2 at R = 32 (DIV 16, D 2, 48.828 kHz, a stated setting, not a target): ripple
-0.437 .. +0.072 dB, 60.21 dB from 0.6 fs_out up, 63.97 dB over 0.6 .. 1.4 fs_out, 60.60 dB
for the worst folding band. FIR1 at R = 32: ripple -0.410 .. +0.018 dB; at R = 8:
-0.243 .. +0.036 dB.

At D = 1 (R = 71 is prime, the FIR cannot decimate) the band folding onto the passband edge
from 0.6 fs_out is attenuated by the CIC alone, by 18.0 dB; deeper into the passband the
attenuation grows: 36.9 dB for the fold from 0.7 fs_out onto 0.3 fs_out, 60.2 dB from 0.8
fs_out onto 0.2 fs_out.

5.4 DC-blocking high-pass
-------------------------

Per channel, once per output set, on y_f (the HPF state dc is 43-bit signed, zero at the
start; K = FILTER.HPF_K, 4..15):

::

   BYPASS = 0:   y_h = y_f - (dc >>> 16)              28-bit signed
                 dc  = dc + y_h * 2^(16 - K)          (exact: no bit is dropped)
   BYPASS = 1:   y_h = y_f ;  dc = 0

This is H(z) = (1 - z^-1) / (1 - (1 - 2^-K) z^-1) with the state kept to 16 fraction bits;
the corner is about fs_out 2^-K / (2 pi): 6.8 Hz at K = 10 and 44.014 kHz. ``|dc >>> 16|``
never passes ``max |y_f| + 1``, so 43 bits hold it. The HPF runs during the mute.

5.5 Gain, rounding and saturation
---------------------------------

::

   g   = y_h * 2^G                        G = FILTER.GAIN, 0..15
   r   = (g + 64) >>> 7                   round half up to the output LSB
   out = min(max(r, -32768), 32767)       clip: r > 32767 or r < -32768

At G = 0 full scale at the FIR input (2^22) maps to 2^15, the 16-bit full scale: R a power
of two of 32 or more needs G = 0; R = 71 needs G = 4 for a full-scale input to reach
-1.51 dBFS (220243 x 2^4 / 2^7 rounds to 27530); R = 43 needs G = 2 for -5.2 dBFS (17945).
One step more (G = 5 at R = 71, G = 3 at R = 43) puts a full-scale input 4.5 dB or 0.8 dB
above the 16-bit range (it clips) but a -6 dBFS signal at -1.5 or -5.2 dBFS: the 16-bit
rounding then costs about 0.07 dB instead of 0.25 dB of the SNR at the default setting
(section 11.4). ``clip`` sets STATUS.CLIP[c].

5.6 FILTER timing
-----------------

HPF_K, HPF_BYPASS and GAIN are sampled once per window, at the frame edge F(m) of
section 6; one set always uses one setting for all its channels. A FILTER write completing
at edge W applies to every set whose frame edge is W + 1 or later.

5.7 Mute and channel lanes
--------------------------

Each channel counts its output sets from its start. At the start its mute count M is loaded
with SETTLE.COUNT (the register value at the start). For each output set while the channel
is active: if M > 0 the lane is 0 and M decreases by one, else the lane is ``out``. A lane
is also 0 when its channel is inactive in the set's window (window 2j + 1 for D = 2). A
muted or inactive lane never sets CLIP. STATUS.MUTED[c] is 1 while channel c is inactive
or M > 0: it falls at edge F(m) + 56 (c + 1) + 13 (the clock that channel c's lane of the
set of window m is computed, section 6), m the window of the channel's last muted set, and
rises at a restart or stop edge E and at the boundary of a window in which the channel is
inactive.

SETTLE is at least 40 (smaller values are refused): that covers the CIC and FIR fill, the
sets whose inputs still include the zeros before the start, at both decimations (D = 1:
4 + 31 = 35 sets; D = 2: windows up to 4 + 55 = 59, 30 sets). The reset value 256 also lets the high-pass settle for
about 0.25 of its time constant at K = 10; software that wants the DC step fully gone
raises SETTLE (4.6 time constants, 1 %: 4711 sets at K = 10 would need a value above the
field's 4095, so it uses a smaller K at start-up or waits).

6. Timing summary
=================

Let F(m) = E_r((m + 1) R) + 6, the **frame edge** of window m (the channel with the latest
capture phase has integrated its last bit by then). The set of window m (every m for
D = 1, odd m for D = 2) appears on the stream at edge

::

   V(m) = F(m) + LAT,   LAT = 56 x NCH + 14   (126 clocks for NUM_LINES = 1, 238 for 2)

``m_valid`` is high in the clock after V(m); ``m_ch`` takes the new set at V(m). The FIFO
push happens in the same clock (level + 1 at V(m) + 1). In clocks from the restart edge:
V(m) = E_r(0) + (m + 1) R DIV + 6 + LAT. Consecutive sets are R x DIV x D clocks apart,
with no jitter, from the first set after a restart until the next restart or stop.

A set needs R x DIV >= 256 clocks a window (the comb, 5 x NCH clocks, and the MAC, 56 x NCH
clocks, one sweep of 56 steps a channel for both tables, finish inside one window; with four
channels the set is out at 238 < 256): settings with DIV x R < 256 are refused. Channel c's
lane of a set is computed at edge F(m) + 56 (c + 1) + 13.

=====================================  ========================================
event                                  edge
=====================================  ========================================
restart or stop request served         first edge after W at a period boundary
first PDM clock rise                   E_r(0), the restart edge
bit n of a channel sampled at the pin  E_r(n) + CAPT
frame edge of window m                 F(m) = E_r((m + 1) R) + 6
sample set of window m                 V(m) = F(m) + 56 NCH + 14
FIFO level and OVERRUN                 V(m) + 1
CLIP[c] and IRQ_STATUS.CLIP            V(m) + 1
IRQ_STATUS.FIFO_LEVEL (level >= THR)   the clock after the level reaches THRESH
``irq``                                one clock after the IRQ_STATUS bit
=====================================  ========================================

Default setting: DIV 16, R 71, D 1: 1136 clocks a set, 44.014 kHz. 48 kHz-class setting:
DIV 12 (4.1667 MHz), R 43, D 2: 1032 clocks a set, 50 MHz / 1032 = 48.450 kHz. The higher
PDM clock raises the modulator's oversampling ratio by 4/3 (about +6 dB of SNR for a
second-order loop), which a 1-bit second-order microphone needs for 80 dB at this band.
R 43 at DIV 12: 516 clocks a window (at least 256 for the comb and MAC with one or two
lines: sets out at 126 or 238), B = 6, S = 8 (section 5.2), CAPT_A = 6 for the mid-period
point (PDM_CLK = 0x0000060C, DECIM = 0x0000012B). DIV 16, R 32, D 2 (1024 clocks, 48.828
kHz, the 3.072 MHz / 64 ratio of common audio PDM practice at 3.125 MHz) stays a legal
setting with its figures stated (section 5.3), not targets.

7. FIFO and interrupts
======================

Every set on the stream is also pushed into a ``sync_fifo`` of FIFO_DEPTH sets (16 x NCH
bits wide), muted and inactive lanes included. A push into a full FIFO is dropped, unless
a FIFO_DATA read pops a set on the same edge (the set is then stored); a dropped push (the
FIFO keeps the older sets) sets STATUS.OVERRUN and IRQ_STATUS.OVERRUN. The stream is never
affected. Software reads a set through FIFO_DATA0 (``{ch1, ch0}``) and, with two
lines, FIFO_DATA1 (``{ch3, ch2}``); the read of the last word of a set pops it: FIFO_DATA0
with one line, FIFO_DATA1 with two. A read of either while the FIFO is empty is refused.
FIFO_CTRL.FLUSH empties the FIFO at the edge where its write completes (edge W): a set
pushed at edge W is discarded with the rest, without OVERRUN, and a set pushed at edge
W + 1 or later is kept; a FIFO_STATUS read whose setup phase follows the write back to back
reads the level after edge W.

IRQ_STATUS causes (sticky, write 1 to clear; a cause on the same clock wins over the clear):

=====  ==========  ===================================================================
bit    cause       set on every clock where
=====  ==========  ===================================================================
0      FIFO_LEVEL  the FIFO level is at least FIFO_CTRL.THRESH (a level cause: while the
                   level stays at or above THRESH a clear has no effect)
1      OVERRUN     a push was dropped
2      CLIP        an active, unmuted lane of a set clipped
=====  ==========  ===================================================================

``irq`` = registered OR of (IRQ_STATUS AND IRQ_ENABLE).

8. Register map
===============

APB4, 12-bit byte address, 32-bit registers, conventions of ``common.rst`` section 2: PSTRB
merges per byte lane and checks apply to the merged value, PPROT ignored, reads ignore
PSTRB, unlisted bits read 0 and are ignored on write, no wait states.

======  ============  ======  ============  =============================================
offset  name          access  reset         notes
======  ============  ======  ============  =============================================
0x000   ID            RO      0x50440100    "PD", version 1.0
0x004   CTRL          RW      see below     EN, CH_EN
0x008   PDM_CLK       RW      0x00000810    DIV 16, CAPT_A 8, CAPT_B 0
0x00C   DECIM         RW      0x00000047    R 71, D 1
0x010   FILTER        RW      0x0000040A    HPF_K 10, BYPASS 0, GAIN 4
0x014   SETTLE        RW      0x00000100    COUNT 256
0x018   STATUS        RO/W1C  0x000F0000    CLIP, OVERRUN, MUTED (all 1 when stopped)
0x01C   IRQ_ENABLE    RW      0x00000000    bits 2:0
0x020   IRQ_STATUS    W1C     0x00000000    bits 2:0
0x024   FIFO_CTRL     RW/SC   0x00000008    THRESH 8, FLUSH
0x028   FIFO_STATUS   RO      0x00000100    LEVEL, EMPTY, FULL
0x02C   FIFO_DATA0    RO      --            {ch1, ch0} of the head set
0x030   FIFO_DATA1    RO      --            {ch3, ch2} of the head set (NUM_LINES = 2)
0x034   CONFIG        RO      see below     NCH, FIFO_DEPTH
======  ============  ======  ============  =============================================

Every other offset (0x038..0xFFC, and 0x030 when NUM_LINES = 1) is unmapped.

CTRL (0x004), reset 0x00000030 (NUM_LINES = 1) or 0x000000F0 (NUM_LINES = 2)

=====  ======  =====  ==============================================================
bits   field   reset  meaning
=====  ======  =====  ==============================================================
0      EN      0      run (section 4.1): 0 to 1 restarts, 1 to 0 stops
7:4    CH_EN   all 1  channel enables, bit 4 + c for channel c; bits of absent
                      channels read 0 and are ignored
=====  ======  =====  ==============================================================

PDM_CLK (0x008): DIV bits 7:0 (even, 8..254), CAPT_A bits 15:8, CAPT_B bits 23:16 (each
0..DIV-1). DECIM (0x00C): R bits 7:0 (8..128), D2 bit 8 (0: D = 1, 1: D = 2). FILTER
(0x010): HPF_K bits 3:0 (4..15), HPF_BYPASS bit 4, GAIN bits 11:8 (0..15). SETTLE (0x014):
COUNT bits 11:0 (40..4095).

STATUS (0x018)

=====  ========  ======  ==========================================================
bits   field     access  meaning
=====  ========  ======  ==========================================================
3:0    CLIP      W1C     sticky, bit c: a lane of channel c clipped
8      OVERRUN   W1C     sticky: a FIFO push was dropped
19:16  MUTED     RO      bit c: channel c is inactive or muted (1 for absent channels)
24     RUNNING   RO      the block runs (section 4.1)
=====  ========  ======  ==========================================================

An event on the clock of the clearing write wins.

FIFO_CTRL (0x024): THRESH bits 7:0 (1..FIFO_DEPTH, reset 8), FLUSH bit 8 (SC: empty the
FIFO; reads 0). FIFO_STATUS (0x028): LEVEL bits 7:0, EMPTY bit 8, FULL bit 9. CONFIG
(0x034): NCH bits 3:0 (2 or 4), FIFO_DEPTH bits 15:8 (reset value is the parameter:
0x00001002 at the defaults).

8.1 Errors (PSLVERR)
--------------------

A refused access has no effect, returns PRDATA 0 and PSLVERR in its access phase.

===========================================================  ============================
condition                                                    effect
===========================================================  ============================
unmapped offset, or PADDR[1:0] not 0                         PSLVERR, no effect
write to ID, FIFO_STATUS, FIFO_DATA0, FIFO_DATA1, CONFIG     PSLVERR, no effect
PDM_CLK with DIV odd or below 8                              PSLVERR, register unchanged
PDM_CLK with CAPT_A >= DIV or CAPT_B >= DIV                  PSLVERR, register unchanged
DECIM with R below 8 or above 128                            PSLVERR, register unchanged
PDM_CLK or DECIM making DIV x R below 256 (with the other    PSLVERR, register unchanged
register's current value)
FILTER with HPF_K below 4                                    PSLVERR, register unchanged
SETTLE with COUNT below 40                                   PSLVERR, register unchanged
FIFO_CTRL with THRESH 0 or above FIFO_DEPTH                  PSLVERR, nothing flushed
read of FIFO_DATA0 or FIFO_DATA1 while the FIFO is empty     PSLVERR, PRDATA 0, no pop
===========================================================  ============================

CTRL, STATUS, IRQ_ENABLE and IRQ_STATUS writes are never refused. An accepted PDM_CLK or
DECIM write while EN is 1 restarts the block (section 4.1) even if it changes nothing.
The emptiness of a FIFO_DATA read is decided in its setup phase; the FIFO cannot empty
before its completion (only the read itself pops).

8.2 Typical use
---------------

::

   write PDM_CLK, DECIM, FILTER, SETTLE       (any order; restarts only while EN = 1)
   write FIFO_CTRL.THRESH = 8; IRQ_ENABLE = FIFO_LEVEL | OVERRUN
   write CTRL = EN | CH_EN
   on irq: read FIFO_STATUS.LEVEL sets through FIFO_DATA0 (and FIFO_DATA1); write IRQ_STATUS

9. Reset behaviour
==================

``rst_n`` low: every register to its reset value, the block stopped (``m_pdm_clk`` 0,
``m_valid`` 0, ``m_ch`` 0, ``irq`` 0), FIFO empty, all channel state zero. Nothing runs until
CTRL.EN is written 1. A restart (section 4.1) is the soft reset of the datapath: it clears
channel state and timing but no register and not the FIFO. A stop clears channel state.
Storage that is data only (FIR delay lines, FIFO words) is not reset; the FIR never reads a
delay-line word written before the channel's start (such taps count as zero), and the FIFO
never reads an unwritten word.

10. Units
=========

=================  ============================================================================
unit               function
=================  ============================================================================
pdm_rx             top: instances, NUM_LINES and FIFO_DEPTH checks
pdm_rx_regs        register file: decode, refusal rules, CTRL/..., STATUS, IRQ, FIFO pop
pdm_rx_timing      run control and period-boundary requests, active settings, phase counter,
                   ``m_pdm_clk``, period and window counters, channel activity, capture
                   strobes per channel (two clocks behind the pin, aligned with ``sync_2ff``),
                   frame edge
pdm_rx_cic_int     one channel's five integrators, updated in a five-clock sweep after each
                   captured bit, and the window snapshot
pdm_rx_comb        the five comb stages of every channel on one 37-bit subtractor, 5 clocks
                   a channel; scaling to 24 bits
pdm_rx_seq         per-frame schedule: comb start, MAC start per channel, output strobe
pdm_rx_fir         per channel a 56-word delay line that rotates while its taps are read;
                   one 24 x 18 multiplier in two pipeline stages and a 44-bit accumulator,
                   one multiply-accumulate a clock over all channels and taps
pdm_rx_coef        the coefficient ROM: a case statement over (D, tap)
pdm_rx_post        HPF, gain, rounding, saturation, mute counters, lane registers
sync_2ff           one per line
sync_fifo          the sample-set FIFO
apb_reg_if         the APB front end
=================  ============================================================================

The FIR delay lines rotate: every word of a channel's 56 x 24-bit line moves on each of its 56
MAC clocks, so 1344 flops a channel toggle 56 times a set, and the lines are more than half of
the block's flops. An addressed line (one word written per window, the tap read through a
56-to-1 multiplexer of 24 bits) would cut the lines' switching to about one fifty-sixth at the
cost of that multiplexer; a latch- or SRAM-based register file behind a wrapper would also
take most of their area. Neither is built.

11. Verification plan
=====================

11.1 Tests (``tests/pdm_rx/``)
------------------------------

The bench drives ``s_pdm_data`` from behavioural stereo microphones that follow
``m_pdm_clk`` (microphone A drives after each rise, B after each fall, with a stated delay,
the line released in between), playing 1-bit streams generated in NumPy by a sigma-delta
modulator of stated order into ``tests/cases/pdm_rx/`` with their generator: tones, sweeps,
silence, full-scale overload, DC. A NumPy reference model written from sections 4 to 7
gives every set bit for bit; the bench compares the stream and the FIFO (read over APB)
against it.

- Bit exact against the model at the default and 48 kHz-class settings and at random
  settings on fixed seeds (DIV, CAPT_A, CAPT_B, R, D, HPF_K, BYPASS, GAIN, SETTLE, CH_EN),
  with NUM_LINES = 1 and 2.
- Cadence: sets exactly R x DIV x D clocks apart; the first set at V(0) (D = 1) or V(1)
  (D = 2) after a restart; LAT as stated; ``m_pdm_clk`` period DIV and duty 50 %.
- Restart and stop at period boundaries, divisor changes on the fly (no short pulse of
  ``m_pdm_clk``), reset in operation, channel enable and disable at window boundaries,
  mute counts, a data line stuck high or low (full-scale clip, CLIP sticky), overload.
- One-clock reset (section 9: ``rst_n`` sampled low at one edge only) after 45 full-scale
  sets (HPF bypassed, GAIN 4), the set 0x6B8A6B8A as the model's: 20 clocks of
  ``m_pdm_clk``, ``m_valid``, ``m_ch`` and ``irq`` 0, every register at its reset value, the
  FIFO empty, then the run again bit exact (``pdm_reset1_fullscale``).
- 24 one-clock resets at phases drawn on a fixed seed (V(m), V(m) + 1, F(m), inside the MAC
  sweep, while the integrators run, the window boundary) at the default, DIV 8 / R 32 and
  48 kHz-class settings, with the lanes non-zero, the FIFO holding sets and ``irq`` high;
  after each the reset pins and registers, then a run bit exact, stream and FIFO
  (``pdm_reset1``; two lines: ``pdm_l2_reset1``).
- The first reset out of the random initial state lasting one clock (``+first_reset=1``):
  the reset pins and registers, then 60 sets at DIV 8 / R 32 bit exact
  (``pdm_first_reset``, ``pdm_first_reset_s2``; two lines: ``pdm_l2_first_reset``).
- FIFO: level interrupt at THRESH, overrun flag and dropped sets, flush, reads while empty,
  two-word sets with two lines; every PSLVERR rule of section 8.1; reset values; PSTRB.
- Measured in the model from the block's output: SNR of a 1 kHz tone at -6 dBFS through a
  second-order sigma-delta modulator, FFT, 20 Hz to 0.4 fs_out, at the default and the
  48 kHz-class setting (target >= 80 dB); passband ripple of CIC x FIR to 0.4 fs_out at both
  (target +-0.5 dB); at the 48 kHz-class setting the attenuation from 0.6 fs_out up and of
  every band folding onto the passband (target >= 60 dB); at the default setting the
  folding attenuation as a figure.

11.2 Checkers (``checkers/pdm_rx/``)
------------------------------------

Bound SystemVerilog checkers, with assertions on in every test. A comparison with an earlier
clock (``$stable``, ``$past``, ``$rose``, ``$fell``) counts only when ``rst_n`` was high at
that clock, so a reset of one clock is not taken for a change:

===================  =========================================================================
checker (bound to)   assertions
===================  =========================================================================
pdm_rx_chk           ``m_valid`` exactly LAT after a frame that computes and only then; sets
(pdm_rx)             exactly D windows apart; the set loaded on the clock before ``m_valid``
                     and only after the FIR sweep; ``m_ch`` changes only with ``m_valid``;
                     in the clock after a reset edge ``m_valid`` 0 and ``m_ch`` 0
pdm_rx_timing_chk    ``m_pdm_clk`` rises at phase 0 and falls at DIV/2 (or at a stop), its
(pdm_rx_timing)      level from the phase; requests served only at period boundaries; the
                     active settings legal; capture strobes at their phases; frame edges at
                     phase 6 of a window's first period, exactly R x DIV clocks apart; in
                     the clock after a reset edge the block stopped, ``m_pdm_clk`` 0
pdm_rx_comb_chk      the CIC width at least 5 log2(128) + 2 = 37 (elaboration, no overflow by
(pdm_rx_comb)        construction); the comb output within +-2^(5 ceil(log2 R)); the FIR input
                     within +-2^22
pdm_rx_fir_chk       no delay line written while it rotates; no sweep started while one runs;
(pdm_rx_fir)         the sum within +-2^41
pdm_rx_post_chk      the FIR output within +-2^25; the set loaded after its last lane
(pdm_rx_post)
sync_fifo_chk,       FIFO invariants and the APB rules (shared checkers)
apb_slave_chk
===================  =========================================================================

11.3 Proofs (SymbiYosys, k-induction)
-------------------------------------

=====================  ==========================================================================
proof                  what it shows
=====================  ==========================================================================
pdm_cadence,           the timing unit and the sequencer against a model of sections 4.1, 4.2
pdm_cadence_k48,       and 6: ``m_pdm_clk`` is high exactly in phases 0 .. DIV/2 - 1 of a
pdm_cadence_small,     running period; requests are served at period boundaries; ``m_valid``
pdm_cadence_l2         comes exactly at V(m), once per output period, consecutive sets
                       exactly R x DIV x D clocks apart, none while stopped; the MAC start and
                       the set load at their clocks. DIV and R are fixed per proof (16/71,
                       12/43, 8/32, and 16/32 with two lines); D, the capture phases, the
                       channel enables, EN and the restart and stop requests are free
pdm_cadence_gen        the same model for every legal DIV, R and D, all settings free: phase
(the slowest proof,    modulo DIV, period index modulo R, requests at period boundaries, the
about 100 s)           PDM clock, frame edges, the set exactly LAT after a computing frame
                       edge
sync_fifo              the shared FIFO (``formal/sync_fifo.sby``): level against a counting
                       model, flags, pointer distance, dropped pushes, ignored pops, flush, and
                       order and contents (one freely chosen word followed from push to pop),
                       at DEPTH 16
=====================  ==========================================================================

The checkers' concurrent assertions are the simulation twins of the proofs' properties:
``a_pdm_clk_level``, ``a_frame_spacing``, ``a_set_latency``, ``a_set_period`` and
``a_serve_boundary`` state in SVA what ``a_pdm_clk``, ``a_valid``, ``a_cadence`` and
``a_restart`` state against the model.

11.4 Figures
------------

Measured so far, FIFO_DEPTH 16:

=============================================  ==================================================
figure                                         value, measured by
=============================================  ==================================================
cell area after synthesis                      0.526 mm2, 32779 cells, 4818 flops
                                               (``make synth BLOCK=pdm_rx``, synth_stat, 56-tap
                                               FIR2); NUM_LINES = 2: 0.844 mm2, 8249 flops with
                                               the earlier 48-tap FIR2, not measured since
                                               (``make synth BLOCK=pdm_rx
                                               VERILOG_TOP_PARAMS="NUM_LINES 2"``)
worst setup slack, slow corner, 20 ns clock    +9.00 ns at the floorplan stage, ideal clock
                                               (2_floorplan_final report after ``make synth``);
                                               TNS 0
=============================================  ==================================================

Measured by the block's tests (targets of section 11.1):

=============================================  ==================================================
figure (target)                                value, measured by
=============================================  ==================================================
bit-exact sets and FIFO, every tested setting  every set of the stream and the FIFO equal to the
                                               model's at the default, the 48 kHz-class and the
                                               DIV 16 / R 32 / D 2 settings, one and two lines
                                               (``make test``, the ``pdm_*`` tests; ``make pdm-long``)
SNR at the default setting (>= 80 dB)          80.11 / 80.24 dB for the two channels at GAIN 5;
                                               the modulator alone 80.16 / 80.55 dB
                                               (``make run-pdm_snr_default``)
SNR at the 48 kHz-class setting (>= 80 dB)     83.91 / 84.31 dB at GAIN 3; the modulator alone
                                               84.67 / 84.79 dB (``make run-pdm_snr_k48_r43``)
SNR at DIV 16 / R 32 / D 2 (a figure)          77.14 / 78.06 dB; the modulator alone at
                                               3.125 MHz 77.13 / 78.12 dB (``make
                                               run-pdm_snr_k48``, which checks 80 dB and fails)
ripple to 0.4 fs_out (+-0.5 dB)                -0.419 .. +0.018 dB (R 71, D 1); -0.438 .. +0.072
                                               dB (R 43, D 2); -0.437 .. +0.072 dB (R 32, D 2)
attenuation from 0.6 fs_out, R 43 D 2          60.23 dB at 1.523 fs_out, the FIR images
(>= 60 dB)                                     included; 63.97 dB over 0.6 .. 1.0 fs_out
folding onto the passband, R 43 D 2            60.62 dB at the CIC decimation, 63.97 dB at the
(>= 60 dB)                                     FIR decimation
folding at the default (a figure)              18.03 dB at the passband edge
                                               (all five: ``make run-pdm_response``, from the
                                               tables and the exact CIC response)
layout: routed nets, DRC, setup and hold       ``make pnr BLOCK=pdm_rx`` (not yet run)
=============================================  ==================================================

**SNR expectation.** The target stays 80 dB (section 11.1), measured with the bench's
second-order 1-bit modulator. At the default setting (3.125 MHz, band 20 Hz .. 17.6 kHz,
OSR 89) the modulator alone gives about 80.2 .. 80.5 dB, so the decimator has almost nothing
to spend. Its losses, from a NumPy run of sections 5.1 .. 5.5 on the bench's 1 kHz streams
(4096-point FFTs, first 60 sets skipped): the CIC's folding of the shaped noise (18 dB at the
band edge, no FIR decimation at R = 71) and FIR1's ripple together about 0.15 dB; the 16-bit
output rounding 0.25 dB at GAIN 4 (the tone at -7.5 dBFS), 0.07 dB at GAIN 5; the
intermediate roundings (x_f, y_f) and the DC blocker (bypassed in the SNR tests) below
0.01 dB. FIR1's 0.4 dB taper at the top of the band passes less of the noise, which rises
as f^4 there, and wins back about 0.3 dB. With GAIN 5 the model gives about 80.1 and
80.3 dB for the two streams: met, with 0.1 .. 0.3 dB of margin only, the rest being the
modulator's. At the 48 kHz-class setting (4.1667 MHz, band to 19.4 kHz, OSR 108) the
modulator gives about 84 .. 85 dB and the model of the chain about 84 dB at GAIN 3 (83 dB at
GAIN 2). These are design estimates; the figures that count are the SNR tests'.
