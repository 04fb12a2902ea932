===========================================================
dotmatrix: dot-matrix display driver for the measured delay
===========================================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

``dotmatrix`` drives a row-scanned LED matrix of 8 rows by COLS columns and shows on it the
time difference of arrival measured by ``loran_delay``: as a lag in samples, in
microseconds, or as a path difference in millimetres at a programmable speed of sound. It
takes the result straight from a result port, so it shows results without software, or
from a register write. Software may also write its own text, or draw raw pixels.
*Adquisición de audio con un micrófono con fpga* (Encina, Trujillo), section 3
("Integración del Trabajo"), has a display block that receives the measured time difference
and shows it on a matrix display; this block is that display.

The columns are shifted serially into external shift-register drivers with an output latch
and an output enable (the usual 74HC595-style chain); the 8 row lines drive the row
switches. One row is lit at a time; the next row's columns are shifted while the current
row is lit. Text is rendered through a hand-written 5x7 font ROM; the delay is formatted in
hardware with a sequential binary-to-BCD converter. Text and pixels are both
double-buffered and swap at a frame boundary, so nothing tears.

One clock ``clk`` (50 MHz, also PCLK) and one synchronous active-low reset ``rst_n``
(PRESETn, synchronized outside the block). All inputs are synchronous to ``clk`` (the
result port comes from ``loran_delay`` on the same clock), so the block has no
synchronizer. Conventions common to the companion blocks are in ``common.rst``.

::

   s_res_valid  --+
   s_res_lag    --+-> +--------+  capture  +--------+ chars, len  +------------+
   s_res_flags  --+   |        |---------->| dm_fmt |------------>| dm_textbuf |
                      |        |  FMT,     | dm_bcd |   back      | front/back |
   s_apb_* <-> apb_ ->| dm_regs|  SOUND    +--------+             | + lengths  |
   irq  <---- reg_if  |        |------------------- text writes ->|            |
                      |        |------------------- pixel writes  +------------+
                      |        |                        |                | front char
                      |        |                        v                v
                      |        |                  +------------+   +-----------+
                      |        |                  | dm_pixbuf  |   | dm_render |<- dm_font
                      |        |  SCAN, BRIGHT,   | front/back |-->| (2-stage) |
                      |        |  CTRL            +------------+   +-----------+
                      |        |-----------+           ^ swap            | column bit
                      +--------+           v           |                 v
                          ^   events  +---------+  frame boundary   +---------+
                          +-----------| dm_scan |------------------>| pins    |-> m_col_sdata
                                      | slots,  |  walker (column,  | (flops) |-> m_col_sclk
                      +-----------+   | shifter |   char, glyph col)|         |-> m_col_latch
                      | dm_scroll |<->|         |------------------>|         |-> m_col_oe_n
                      +-----------+   +---------+                   +---------+-> m_row[7:0]

2. Parameters
=============

=========  =======  ===========  ======================================================
parameter  default  legal range  meaning
=========  =======  ===========  ======================================================
COLS       48       8..256       columns of the matrix (eight 5x7 characters with one
                                 blank column each at the default)
=========  =======  ===========  ======================================================

Any other COLS fails at elaboration (a ``generate`` branch instantiates an undefined
module). Fixed constants (``rtl/dotmatrix/dotmatrix_defs.vh``): 8 rows, TEXT_MAX = 32
characters per text buffer, glyph cell 6 columns (5 glyph columns and one blank column).
Derived: CH = min(floor(COLS / 6), 32), the characters that fit on the display (8 at the
default); NPW = ceil(COLS / 4), the pixel words.

3. Ports
========

=============  ===  =====  ===============================================================
port           dir  width  meaning
=============  ===  =====  ===============================================================
clk            in   1      50 MHz clock, also the APB PCLK
rst_n          in   1      synchronous active-low reset (PRESETn)
s_apb_psel     in   1      APB4 select
s_apb_penable  in   1      APB4 enable (access phase)
s_apb_pwrite   in   1      1 write, 0 read
s_apb_paddr    in   12     byte address; only word-aligned addresses are mapped
s_apb_pwdata   in   32     write data
s_apb_pstrb    in   4      byte-lane write strobes, honoured per lane
s_apb_pprot    in   3      accepted and ignored
s_apb_prdata   out  32     read data; 0 on writes and on errors
s_apb_pready   out  1      always high: every access completes with no wait state
s_apb_pslverr  out  1      error response, with PREADY in the access phase
s_res_valid    in   1      one-clock strobe: a result on ``s_res_lag`` / ``s_res_flags``
s_res_lag      in   9      signed lag in samples (two's complement, -256..+255; loran_delay
                           gives -146..+146, its RESULT_LAG bits 8:0)
s_res_flags    in   2      bit 0 out of range (peak at +-146), bit 1 no result
m_col_sdata    out  1      column serial data, registered
m_col_sclk     out  1      column shift clock, a registered data output (never a clock
                           inside the block); the chain shifts on its rising edge
m_col_latch    out  1      column output latch, registered; the chain latches on its
                           rising edge
m_col_oe_n     out  1      column output enable, active low, registered
m_row          out  8      row lines, active high, registered; bit r drives row r (row 0 is
                           the top row)
irq            out  1      level interrupt, active high, registered
=============  ===  =====  ===============================================================

Idle values (during reset, while CTRL.EN is 0): ``m_col_sdata`` 0, ``m_col_sclk`` 0,
``m_col_latch`` 0, ``m_col_oe_n`` 1, ``m_row`` 0.

Board convention: within one row's shift, bit b (b = 0..COLS-1) is the pixel of column b
and column 0 is shifted first, so after COLS rising edges of ``m_col_sclk`` chain stage
COLS-1-b holds column b (the board wires chain stage COLS-1-b to column b). A 1 in the chain
lights the LED when its row line is high and ``m_col_oe_n`` is low.

4. Timing conventions
=====================

*Edge n* is a rising edge of ``clk``; a flop loaded at edge n shows its new value from edge
n to edge n+1, and "from edge n" means "in the cycle that starts at edge n". Edge R is the
first edge at which ``rst_n`` is sampled high. An APB write *completes at edge E*: E is the
edge that ends its access phase; the register holds the new value from edge E. A result is
*captured at edge t0*: ``s_res_valid`` is sampled high at t0, or a RESULT write completes at
t0.

5. Scan
=======

5.1 Slots
---------

The scanner runs in *slots* of T_row clocks. After enable it runs one *priming slot*, then
slots for rows 0, 1, .., 7, 0, 1, .. without end. A *frame* is the 8 slots of rows 0..7.
During the slot of row r, row r is lit and row (r+1) mod 8 is shifted; the priming slot
lights nothing and shifts row 0.

Each slot has three phases, with DEAD, STEP and H = SHIFT_DIV + 1 from the SCAN register
(values in force for the slot, section 5.4)::

   T_row = 2 * DEAD + 64 * STEP   clocks

   slot cycle k:  0 ........ DEAD-1 | DEAD ........... DEAD+64*STEP-1 | ... T_row-1
   phase          PRE (blank)       | LIT                             | POST (blank)

   m_col_latch    _/‾‾‾‾\_____________________________________________________________
                   k < H (ready slots only)
   m_row[r]       __________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____________
   m_col_oe_n     ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\____________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
                                     BRIGHT*STEP
   m_col_sclk     ___________________/‾\_/‾\_/‾\ ... _/‾\_____________________________
   m_col_sdata    ------------------< b0 >< b1 >... <bCOLS-1>-------------------------
                                    shift of the next row from k = DEAD

On the pins, for a slot whose cycle 0 is at edge P (the pins show slot cycle k from edge
P + k):

=============  ==============================================================================
pin            value in slot cycle k
=============  ==============================================================================
m_col_latch    1 for 0 <= k < H, in a *ready* slot of a row; 0 otherwise
m_row          bit r set for DEAD <= k < DEAD + 64 * STEP in a ready slot of row r, unless
               CTRL.BLANK; 0 otherwise (0 throughout the priming slot)
m_col_oe_n     0 for DEAD <= k < DEAD + BRIGHT * STEP in a ready slot, unless CTRL.BLANK;
               1 otherwise
m_col_sdata    bit b of the shifted row for DEAD + 2Hb <= k < DEAD + 2H(b+1), b = 0..COLS-1;
               0 outside the shift
m_col_sclk     1 for DEAD + 2Hb + H <= k < DEAD + 2H(b+1), b = 0..COLS-1; 0 otherwise
=============  ==============================================================================

So each bit is set up H clocks before its rising shift edge and held H clocks after it, the
shift clock is f_clk / 2H (12.5 MHz at the default H = 2), and the latch rises DEAD clocks
after the previous row went dark and DEAD clocks before the next row lights: the rows and
OE are blanked for DEAD clocks on both sides of every row change (2 DEAD clocks between two
lit rows). The shift of the next row starts at k = DEAD of the current slot and ends at
k = DEAD + 2H * COLS (exclusive).

5.2 Ready slots and underrun
----------------------------

A slot of a row is *ready* when the shift of its row, made in the previous slot, finished
within that slot: DEAD + 2H * COLS <= T_row of the previous slot, that is

    2 * H * COLS <= DEAD + 64 * STEP        (values of the previous slot)

A shift that has not finished at the end of its slot is abandoned (``m_col_sdata`` and
``m_col_sclk`` return to 0 from cycle 0 of the next slot). A slot that is not ready gives
no latch pulse and is dark (no row line, OE high) for its whole length, and sets
IRQ_STATUS.UNDERRUN: *underrun* means that a row's column data could not be shifted out
in time for its latch, so the row was blanked rather than latched incomplete. With the
register rules of section 8 it happens only when the programmed shift is longer than the
slot allows (for example DEAD = 1, STEP = 1, H = 1 at COLS = 48: 96 > 65). The latch never
transfers a partly shifted row.

5.3 Refresh and brightness
--------------------------

==============================  ===============================================  ==========
figure                          formula (clocks)                                 default
==============================  ===============================================  ==========
slot                            T_row = 2 DEAD + 64 STEP                         6244
frame (8 slots)                 T_frame = 8 T_row                                49952
frame rate                      f_clk / T_frame                                  1000.96 /s
lit window of a row             64 STEP                                          6144
OE low per row and frame        BRIGHT * STEP                                    3072
pixel duty                      BRIGHT * STEP / T_frame                          6.15 %
shift of one row                2 H COLS                                         192
==============================  ===============================================  ==========

Brightness has 65 levels, BRIGHT = 0 (dark) to 64 (OE low for the whole lit window). At the
defaults (DEAD 50, STEP 96, SHIFT_DIV 1, BRIGHT 32) the refresh is 1000.96 frames a second,
above the 100 of the requirements; STEP up to 974 keeps 100 frames a second at DEAD 50. The
slowest programmable frame (DEAD 255, STEP 65535) is 33,558,000 clocks, 1.49 frames a second.

5.4 When settings take effect
-----------------------------

=====================  ========================================================================
setting                takes effect
=====================  ========================================================================
CTRL.EN 0 -> 1         write completing at E: the priming slot starts on the pins at P = E + 3
                       (after reset, with EN at its reset value 1: P = R + 2)
CTRL.EN 1 -> 0         pins idle from E + 3; the scanner restarts with a priming slot at the
                       next enable (the chain contents are then not trusted)
CTRL.BLANK             pins: ``m_row`` forced 0 and ``m_col_oe_n`` forced 1 from E + 2 while
                       set; shifting, latching, events and scrolling go on
SCAN, BRIGHT           taken at the start of each frame: slot 0 and the priming slot use the
                       register values of a write completing at E <= P - 3, P being the slot's
                       cycle-0 edge on the pins; the other slots keep their frame's values
CTRL.MODE, swaps,      taken at the frame boundary (section 6.4)
SCROLL.RATE
=====================  ========================================================================

6. Image sources
================

CTRL.MODE selects the image of a frame: 0 text, 1 pixel. The mode in use (STATUS.MODE) is
taken at each frame boundary.

6.1 Text mode
-------------

The front text buffer holds L = front length characters (0..32, ASCII codes). Each
character is a cell of 6 columns: glyph columns 0..4 from the font ROM (section 11) and one
blank column. Glyph column bytes have bit i = row i (bit 0 the top row); bit 7 is always 0,
so row 7 is dark in text mode. A code missing from the table shows the ``block`` glyph
(code 0x7F).

The text scrolls when it is wider than the display: SCROLLING = (6 L > COLS). For display
column x (0..COLS-1) define the virtual column v:

- not scrolling: v = x;
- scrolling: v = (o + x) mod (6 (L + 1)), with o the scroll offset (section 6.2). The text
  is followed by one blank character cell before it repeats.

With c = floor(v / 6) and g = v mod 6, the pixel of row r, column x is bit r of the glyph
column byte ``font(text[c])[g]`` when g <= 4 and c < L, and 0 otherwise (g = 5, the gap
cell c = L, columns past the text).

6.2 Scrolling
-------------

The offset o (0 .. 6(L+1) - 1, read as SCROLL_POS = character floor(o/6), glyph column
o mod 6) and a frame counter n change only at frame boundaries. At each boundary, after the
swaps of section 6.4, with L the new front length:

1. not SCROLLING: o = 0, n = 0;
2. SCROLLING and o >= 6 (L + 1) (the new text is shorter): o = 0, n = 0;
3. SCROLLING, SCROLL.RATE = R > 0: if n + 1 >= R then o = (o + 1) mod 6(L + 1) and n = 0,
   else n = n + 1;
4. SCROLLING, R = 0: o and n hold (scrolling stopped).

So the text moves one column to the left every R frames (R = 40 at reset: 25 columns a
second at the default refresh). A new text of a scrolling length keeps the offset, so a
stream of results does not restart the scroll. The scroll state runs in pixel mode too.

6.3 Pixel mode
--------------

The front pixel buffer holds one byte per column; bit r of byte x is the pixel of row r,
column x, all 8 rows used. Software writes the back buffer through the PIXEL window
(section 8) and requests a swap with CTRL.PIX_SWAP.

6.4 Double buffering and the frame boundary
-------------------------------------------

There are two text buffers (32 characters and a length each) and two pixel buffers. APB and
the formatter write the *back* buffers; the scanner reads the *front*. A swap exchanges
front and back (no copy: the new back holds the frame before). A swap is requested by
setting a pending flag (STATUS.PIX_PEND, STATUS.TXT_PEND) and is applied at the next frame
boundary.

The *frame boundary* of a frame is the edge B = P7 - 1, with P7 the cycle-0 edge on the pins
of the frame's row-7 slot (the slot that shifts row 0 of the next frame); the priming slot
also has one, B = P - 1. From B on, the row data comes from the new front. At B:

- pending swaps with their flag set at an edge <= B - 1 are applied and their flags clear;
- the mode in use takes CTRL.MODE (written at an edge <= B - 1);
- the scroll step of section 6.2 runs (SCROLL.RATE written at an edge <= B - 1);
- FRAME_COUNT increments and IRQ_STATUS.FRAME sets; ``irq`` follows at B + 1 = P7, the
  edge of the row-7 slot's latch pulse.

Row 7 of a frame was shifted in the frame's row-6 slot, so the frame's data has been read
out completely at B: this is the "frame done" point of the interrupt. Every lit frame shows
one buffer only.

A back buffer is locked while its swap is pending: a write to it is refused (section 8).
While CTRL.EN is 0 there is no frame boundary: requests stay pending, the mode in use and
the scroll state hold.

7. Delay formatter
==================

7.1 Result capture
------------------

A result {lag, flags} is captured at edge t0 from the port (``s_res_valid`` high) or from a
RESULT write. The RESULT register then reads it. If CTRL.TXT_SRC is 1 at t0 the result is
also *queued* for the formatter (STATUS.RES_NEW = 1); while TXT_SRC is 0 results are only
captured. When a port strobe and a RESULT write complete on the same edge the port result
is captured and the write is lost (IRQ_STATUS.DROP sets).

The formatter starts at edge s, the first edge after t0 at which, in the cycle before it,
the formatter is idle (STATUS.FMT_BUSY 0), RES_NEW is 1, TXT_SRC is 1 and TXT_PEND is 0. It
takes the queued result (RES_NEW clears at s unless a new result is captured at s), FMT and
SOUND as they are in the cycle before s. It always takes 80 clocks:

- STATUS.FMT_BUSY is 1 from edge s to edge s + 80;
- from edge s + 80 the back text buffer holds the string in positions 0..31 (positions at
  and past the string's length hold spaces, 0x20), TEXT_LEN holds its length, and TXT_PEND
  is 1; the string is shown from the first frame boundary B >= s + 81.

So at most one result is rendered per frame. A result queued (TXT_SRC 1) while RES_NEW is
1, at an edge other than a start edge, replaces the queued one, which is never shown:
IRQ_STATUS.DROP sets. A result captured while TXT_SRC is 0 leaves the queue as it is.

A TEXT or TEXT_LEN read while FMT_BUSY is 1 may return a partly written string; the front
buffer and the display are not affected.

7.2 Arithmetic
--------------

mag = ``|lag|`` (0..256), neg = (lag < 0). FMT.MODE and FMT.DEC select:

=======  ===========================  ========  ==========  =====  ============
MODE     quantity                     P         unit of P   E      unit string
=======  ===========================  ========  ==========  =====  ============
0        lag in samples               mag       1 sample    0      ``smp``
1        time, 22.72 us a sample      mag x     0.01 us     2      micro ``s``
                                      2272                         (0xB5 0x73)
2        path difference at the       mag x     1e-6 mm     6      ``mm``
         speed of sound c = SOUND     SOUND x
         x 0.1 m/s                    2272
=======  ===========================  ========  ==========  =====  ============

One sample is 1136 clocks of 20 ns = 22.72 us exactly, and a path of 22.72 us x c is
mag x SOUND x 2272 x 1e-6 mm exactly, so P is an exact integer (at most 38,117,130,240,
under 2^36). DEC (0..2) is the number of decimal places shown; in MODE 0 it is taken as 0.
With D = E - DEC digits dropped, rounding half up on the magnitude (half away from zero on
the signed value):

    Q = floor((P + H) / 10^D),   H = 5 x 10^(D-1) if D > 0, else 0

Q is shown as its integer part floor(Q / 10^DEC) without leading zeros (at least one digit,
so "0"), then, when DEC > 0, a decimal point and the DEC digits Q mod 10^DEC with leading
zeros. The minus sign stands right before the first digit when neg and Q > 0 (a value that
rounds to 0 shows no sign); a positive value has no sign.

In hardware: a 9-step shift-and-add multiply of mag by SOUND (MODE 2) or 1, a constant
multiply by 2272 (MODE 1, 2) with the rounding constant H added, a 36-step shift-and-add-3
(double dabble) conversion to 11 BCD digits, then the digit selection. Widths: mag 9 bits,
product 25 bits, P 36 bits, 11 BCD digits.

7.3 Strings
-----------

The *content* is, in priority order:

============================  ==========================================
condition                     content
============================  ==========================================
flags bit 1 (no result)       ``NO RESULT`` (9 characters)
flags bit 0 (out of range)    ``OUT OF RANGE`` (12 characters)
otherwise                     [``-``] integer digits [``.`` decimals] unit
============================  ==========================================

The string is the content right-aligned in CH characters: with n characters of content,
max(0, CH - n) spaces are put in front. The string length (TEXT_LEN) is max(n, CH). A
string longer than the display scrolls (section 6.2). Examples at COLS = 48 (CH = 8), SOUND
3430 (343.0 m/s); ``_`` stands for a space, ``u`` for the micro sign 0xB5:

=====  ======  ===  ================  =====================================
lag    MODE    DEC  string            note
=====  ======  ===  ================  =====================================
-146   1       0    ``_-3317us``      P = 331,712, Q = 3317
-146   1       2    ``-3317.12us``    10 characters: scrolls
-146   2       0    ``_-1138mm``      P = 1,137,772,160 + 500,000
146    2       2    ``1137.77mm``     9 characters: scrolls
5      0       x    ``____5smp``
0      1       2    ``__0.00us``
-1     2       0    ``_____0mm``      SOUND = 1: Q = 0, no sign
x      x       x    ``NO RESULT``     flags = 2 or 3
=====  ======  ===  ================  =====================================

Characters used: space 0x20, ``-`` 0x2D, ``.`` 0x2E, digits 0x30..0x39, ``m`` 0x6D,
``p`` 0x70, ``s`` 0x73, micro 0xB5 and the upper-case letters of the messages.

8. Registers
============

APB4 at PCLK = clk, 12-bit byte address, 32-bit registers on word-aligned offsets, every
access with no wait state (PREADY always high). Access types as in ``registers.rst``: RW,
RO, W1C, SC. Unlisted bits read 0 and are ignored on write; PSTRB merges per byte lane and
the checks apply to the merged value; PPROT is ignored. Offsets, fields and reset values
are also in ``rtl/dotmatrix/dotmatrix_defs.vh``.

8.1 Map
-------

=============  ============  ======  ==========  ============================================
offset         name          access  reset       notes
=============  ============  ======  ==========  ============================================
0x000          ID            RO      0x444D0100  "DM", major 1, minor 0
0x004          CTRL          mixed   0x00000009  enable, blank, mode, text source, swaps
0x008          STATUS        RO      0x00000001  scanner and buffer state (RUN 0 until edge R,
                                                 1 from R)
0x00C          IRQ_ENABLE    RW      0x00000000  bits 2:0, per cause
0x010          IRQ_STATUS    W1C     0x00000000  bits 2:0, per cause
0x014          SCAN          RW      0x00600132  DEAD 50, SHIFT_DIV 1, STEP 96
0x018          BRIGHT        RW      0x00000020  LEVEL 32
0x01C          SCROLL        RW      0x00000028  RATE 40
0x020          FMT           RW      0x00000001  MODE 1 (microseconds), DEC 0
0x024          SOUND         RW      0x00000D66  3430 = 343.0 m/s
0x028          RESULT        RW      0x00020000  last captured result (NO_RESULT at reset)
0x02C          TEXT_LEN      RW      0x00000000  back text length, 0..32
0x030          SCROLL_POS    RO      0x00000000  scroll offset
0x034          FRAME_COUNT   RO      0x00000000  frame boundaries since reset, wraps at 2^32
0x100..0x11C   TEXT          RW      0x20202020  back text buffer, 4 characters a word
0x400..        PIXEL         RW      0x00000000  back pixel buffer, NPW words up to
                                                 0x400 + 4 (NPW - 1), 4 columns a word
=============  ============  ======  ==========  ============================================

Every other offset is unmapped (PIXEL words past NPW too).

8.2 Fields
----------

CTRL (0x004)

=====  ========  ======  =====  ===========================================================
bit    field     access  reset  meaning
=====  ========  ======  =====  ===========================================================
0      EN        RW      1      scanner enable (section 5.4)
1      BLANK     RW      0      global blank: rows off and OE high; scan goes on
2      MODE      RW      0      0 text, 1 pixel, taken at the frame boundary
3      TXT_SRC   RW      1      1: the front text comes from the formatter (results); 0:
                                software writes TEXT and TEXT_LEN
8      PIX_SWAP  SC      0      request a pixel-buffer swap (STATUS.PIX_PEND)
9      TXT_SWAP  SC      0      request a text-buffer swap (STATUS.TXT_PEND); acts only
                                when the merged TXT_SRC is 0, STATUS.FMT_BUSY is 0 in
                                its access phase and the formatter does not start on
                                the completing edge; ignored otherwise
=====  ========  ======  =====  ===========================================================

A swap request while its flag is already set changes nothing. CTRL writes are never
refused. At reset the block shows results without software: enabled, text mode, text
from the formatter, microseconds without decimals.

STATUS (0x008), read-only (a write is refused)

=====  =========  ===============================================================
bit    field      meaning
=====  =========  ===============================================================
0      RUN        the scanner is running (not idle)
1      PIX_PEND   a pixel swap is pending
2      TXT_PEND   a text swap is pending
3      FMT_BUSY   the formatter is rendering (section 7.1)
4      RES_NEW    a result is queued for the formatter
5      SCROLLING  the front text is wider than the display (6 L > COLS)
6      MODE       the mode in use (taken at the last frame boundary)
13:8   FRONT_LEN  length L of the front text
=====  =========  ===============================================================

RUN follows CTRL.EN: it is 1 from edge E + 1 after an EN write completing at E sets EN, 0
from E + 1 after one that clears it (R at reset).

IRQ_ENABLE (0x00C), IRQ_STATUS (0x010)

=====  =========  ==================================================================
bit    cause      set when
=====  =========  ==================================================================
0      FRAME      a frame boundary (section 6.4), edge B
1      UNDERRUN   a slot is not ready (section 5.2), edge P - 1 of that slot
2      DROP       a captured result is lost before being rendered (section 7.1), at
                  the capture edge
=====  =========  ==================================================================

IRQ_STATUS bits set on their cause whatever IRQ_ENABLE holds and clear on a write of 1 (a
cause on the same edge wins). ``irq`` is a flop loaded with OR(IRQ_STATUS AND IRQ_ENABLE):
it follows a change of either at the next edge.

SCAN (0x014)

=====  =========  =====  ========================================================
bits   field      reset  meaning
=====  =========  =====  ========================================================
7:0    DEAD       50     blank clocks on each side of a row change, 1..255
10:8   SHIFT_DIV  1      H = SHIFT_DIV + 1: the shift clock is high H and low H
                         clocks (f_clk / 2H)
31:16  STEP       96     clocks per brightness step; the lit window is 64 STEP
=====  =========  =====  ========================================================

BRIGHT (0x018): bits 6:0 LEVEL, 0..64, reset 32: OE is low BRIGHT x STEP clocks of each
lit window.

SCROLL (0x01C): bits 7:0 RATE, reset 40: frames per one-column scroll step; 0 stops.

FMT (0x020): bits 1:0 MODE (0 samples, 1 microseconds, 2 millimetres; reset 1), bits 5:4
DEC (decimal places 0..2; reset 0).

SOUND (0x024): bits 15:0 speed of sound in 0.1 m/s, 1..65535, reset 3430.

RESULT (0x028): bits 8:0 LAG (signed), bit 16 OUT_OF_RANGE, bit 17 NO_RESULT. A write
captures {LAG, flags} as a result (section 7.1) and is never refused; a read returns the
last captured result.

TEXT_LEN (0x02C): bits 5:0, length of the back text buffer, 0..32.

SCROLL_POS (0x030): bits 2:0 glyph column o mod 6, bits 13:8 character floor(o / 6).

FRAME_COUNT (0x034): frame boundaries since reset (the priming slot's counts).

TEXT (0x100 + 4w, w = 0..7): byte lane n holds back-buffer character 4w + n.

PIXEL (0x400 + 4w, w = 0..NPW-1): byte lane n holds back-buffer column 4w + n (bit r =
row r); lanes of columns >= COLS read 0 and ignore writes.

8.3 Errors (PSLVERR)
--------------------

A refused access completes with PSLVERR, has no effect and returns PRDATA 0.

=========================================================  ==================================
condition                                                  effect
=========================================================  ==================================
unmapped offset, or PADDR[1:0] not 0                       PSLVERR, no effect
write to ID, STATUS, SCROLL_POS or FRAME_COUNT             PSLVERR, no effect
SCAN with DEAD 0, STEP 0 or DEAD < SHIFT_DIV + 1           PSLVERR, register unchanged
BRIGHT with LEVEL above 64                                 PSLVERR, register unchanged
FMT with MODE 3 or DEC 3                                   PSLVERR, register unchanged
SOUND with bits 15:0 zero                                  PSLVERR, register unchanged
TEXT_LEN above 32                                          PSLVERR, register unchanged
TEXT or TEXT_LEN write while TXT_SRC is 1, TXT_PEND is 1   PSLVERR, buffer unchanged
or FMT_BUSY is 1
PIXEL write while PIX_PEND is 1                            PSLVERR, buffer unchanged
=========================================================  ==================================

The state conditions are those of the setup phase. None of them can change between setup
and completion of a transfer (TXT_SRC and the pending flags change only on APB writes or
at a frame boundary, which only clears them; the formatter starts only while TXT_SRC is 1),
so the decision stands for the whole transfer.

8.4 Typical use
---------------

::

   results from loran_delay: nothing to program; optionally FMT, SOUND, BRIGHT
   software text:   CTRL = EN | TXT_SRC=0; write TEXT words, TEXT_LEN; CTRL.TXT_SWAP;
                    wait for IRQ FRAME or STATUS.TXT_PEND = 0 before the next text
   pixels:          CTRL.MODE = 1; write PIXEL words; CTRL.PIX_SWAP; wait as above

9. Resets
=========

- **Hard reset** (``rst_n`` low): every register to its reset value; the scanner idle, the
  pins idle; text buffers filled with spaces and lengths 0, pixel buffers 0, buffer 0 front
  of each pair; no swap pending; scroll offset and counter 0; no result queued; the
  formatter idle; FRAME_COUNT 0. Unlike the common rule for data storage, the buffers are
  reset, because the scanner and APB read them from the first frame. With EN at its reset
  value, the priming slot starts on the pins at R + 2: a blank display (front length 0)
  until the first result.
- **Scanner restart**: CTRL.EN = 0 returns the scanner to idle (pins idle from E + 3); the
  buffers, pending flags, scroll state and formatter are kept. There is no other soft reset.
- Reset in operation: any slot phase, shift or formatting in flight is dropped; the latch,
  row and OE pins are idle from the first reset edge (they are reset flops).

10. Units
=========

=============  ==========================================================================
unit           what it owns
=============  ==========================================================================
apb_reg_if     shared APB4 front end (``common.rst`` section 2); PRDATA, PREADY, PSLVERR
dm_regs        register decode, every refusal, CTRL, configuration, RESULT capture and
               queue, IRQ_STATUS, IRQ_ENABLE, ``irq``, FRAME_COUNT
dm_scan        slot sequencing, shadow SCAN and BRIGHT, shifter, underrun, frame boundary,
               column walker (character and glyph column), pin flops
dm_render      column fetch (front text character, front pixel byte), font lookup and bit
               select, one pipeline stage
dm_font        the 5x7 glyph ROM, a case statement (section 11)
dm_textbuf     two text buffers with their lengths, front select, TXT_PEND and swap
dm_pixbuf      two pixel buffers, front select, PIX_PEND and swap
dm_scroll      scroll offset and frame counter (section 6.2)
dm_fmt         formatter sequence: multiply, round, BCD, digit selection, string writes
dm_bcd         sequential binary-to-BCD converter (shift-and-add-3), 36 bits to 11 digits
=============  ==========================================================================

11. Glyph table
===============

Five column bytes per glyph, col0 the leftmost; bit i of a byte is row i, bit 0 the top
row, bit 7 always 0. Codes are ASCII (0xB5 the Latin-1 micro sign); every code not listed
renders as ``block`` (0x7F).

====== =======  ====  ====  ====  ====  ====
code   glyph    col0  col1  col2  col3  col4
====== =======  ====  ====  ====  ====  ====
0x20   space    0x00  0x00  0x00  0x00  0x00
0x21   ``!``    0x00  0x00  0x5F  0x00  0x00
0x25   ``%``    0x23  0x13  0x08  0x64  0x62
0x2B   ``+``    0x08  0x08  0x3E  0x08  0x08
0x2D   ``-``    0x08  0x08  0x08  0x08  0x08
0x2E   ``.``    0x00  0x60  0x60  0x00  0x00
0x2F   ``/``    0x20  0x10  0x08  0x04  0x02
0x30   ``0``    0x3E  0x51  0x49  0x45  0x3E
0x31   ``1``    0x00  0x42  0x7F  0x40  0x00
0x32   ``2``    0x42  0x61  0x51  0x49  0x46
0x33   ``3``    0x21  0x41  0x45  0x4B  0x31
0x34   ``4``    0x18  0x14  0x12  0x7F  0x10
0x35   ``5``    0x27  0x45  0x45  0x45  0x39
0x36   ``6``    0x3C  0x4A  0x49  0x49  0x30
0x37   ``7``    0x01  0x71  0x09  0x05  0x03
0x38   ``8``    0x36  0x49  0x49  0x49  0x36
0x39   ``9``    0x06  0x49  0x49  0x29  0x1E
0x3A   ``:``    0x00  0x36  0x36  0x00  0x00
0x3C   ``<``    0x08  0x14  0x22  0x41  0x00
0x3D   ``=``    0x14  0x14  0x14  0x14  0x14
0x3E   ``>``    0x00  0x41  0x22  0x14  0x08
0x3F   ``?``    0x02  0x01  0x51  0x09  0x06
0x41   ``A``    0x7E  0x11  0x11  0x11  0x7E
0x42   ``B``    0x7F  0x49  0x49  0x49  0x36
0x43   ``C``    0x3E  0x41  0x41  0x41  0x22
0x44   ``D``    0x7F  0x41  0x41  0x22  0x1C
0x45   ``E``    0x7F  0x49  0x49  0x49  0x41
0x46   ``F``    0x7F  0x09  0x09  0x09  0x01
0x47   ``G``    0x3E  0x41  0x49  0x49  0x7A
0x48   ``H``    0x7F  0x08  0x08  0x08  0x7F
0x49   ``I``    0x00  0x41  0x7F  0x41  0x00
0x4A   ``J``    0x20  0x40  0x41  0x3F  0x01
0x4B   ``K``    0x7F  0x08  0x14  0x22  0x41
0x4C   ``L``    0x7F  0x40  0x40  0x40  0x40
0x4D   ``M``    0x7F  0x02  0x0C  0x02  0x7F
0x4E   ``N``    0x7F  0x04  0x08  0x10  0x7F
0x4F   ``O``    0x3E  0x41  0x41  0x41  0x3E
0x50   ``P``    0x7F  0x09  0x09  0x09  0x06
0x51   ``Q``    0x3E  0x41  0x51  0x21  0x5E
0x52   ``R``    0x7F  0x09  0x19  0x29  0x46
0x53   ``S``    0x46  0x49  0x49  0x49  0x31
0x54   ``T``    0x01  0x01  0x7F  0x01  0x01
0x55   ``U``    0x3F  0x40  0x40  0x40  0x3F
0x56   ``V``    0x1F  0x20  0x40  0x20  0x1F
0x57   ``W``    0x3F  0x40  0x38  0x40  0x3F
0x58   ``X``    0x63  0x14  0x08  0x14  0x63
0x59   ``Y``    0x07  0x08  0x70  0x08  0x07
0x5A   ``Z``    0x61  0x51  0x49  0x45  0x43
0x6D   ``m``    0x7C  0x04  0x18  0x04  0x78
0x70   ``p``    0x7C  0x14  0x14  0x14  0x08
0x73   ``s``    0x48  0x54  0x54  0x54  0x20
0x7F   block    0x7F  0x7F  0x7F  0x7F  0x7F
0xB5   micro    0x7C  0x20  0x20  0x1C  0x20
====== =======  ====  ====  ====  ====  ====

12. Verification plan
=====================

Tests (``tests/dotmatrix/``, written from this page, independently of the RTL):

- A display model from the pins only: it rebuilds the chain from ``m_col_sdata`` on each
  rising ``m_col_sclk``, the latched row on each rising ``m_col_latch``, and integrates per
  frame the clocks each pixel is lit (row line high, OE low, latched bit 1). It checks that
  no pixel is lit while the row lines change, the slot timing of section 5.1 cycle by
  cycle, and compares each frame's image with the reference model's.
- A reference model (Python or SystemVerilog) with its own glyph table typed from
  section 11, its own formatter from section 7, the scroll rules of section 6.2 and the
  boundary rules of section 6.4.
- Cases: every MODE and DEC over every lag -146..+146, plus -256 and +255; out of range; no
  result; several SOUND values (1, 3430, 15000, 65535); scrolling (text longer than CH,
  RATE 0, 1 and 3, shorter new text); pixel mode with swaps and refused writes while
  pending; brightness 0, 1, 32, 63, 64; BLANK; EN off and on; underrun settings; register
  traffic during a frame (SCAN, BRIGHT, MODE, swaps landing at B - 2, B - 1, B); every
  PSLVERR rule; result drops; reset in operation; random register traffic and results on
  fixed seeds. Short scan settings (for example DEAD 2, STEP 4, SHIFT_DIV 0) keep the tests
  short.
- One-clock reset (``dm_reset1``): ``rst_n`` low at one edge while the display scans,
  scrolls (offset not 0), the formatter runs and a text and a pixel swap are pending, three
  drawn clocks each: pins idle and ``irq`` 0 in the clock after the reset edge, the reset
  values of section 8.1 with FRAME_COUNT 1 and back buffers of spaces and zeros, then a
  result, a scrolling text and a pixel image against the model on every clock.
- First reset one clock long out of the random initial state (``dm_reset1_first``,
  ``+first_reset=1``): the same checks.

Checkers (``checkers/dotmatrix/``, bound, concurrent SVA): at most one row line high; OE
low only with a row line high (so OE is high whenever the row lines are dark, in particular
across every row change); no change from one lit row to another without a dark cycle; the
dark run before a row different from the last lit one is at least DEAD; the latch only
while rows are dark and OE is high; a latch only after exactly COLS shift-clock rising
edges since its row's shift began; ``m_col_sdata`` stable while ``m_col_sclk`` is high; the
pins equal the slot state two clocks earlier; the scroll offset inside the text and its
gap cell, 0 while the text fits, moving only at a frame boundary; FMT_BUSY exactly 80
clocks; the formatter never starts with a swap
pending; back-buffer writes never while locked; ``irq`` is the registered OR of status and
enable; the APB rules through ``apb_slave_chk``; the idle pins in the clock after a reset
edge. A comparison with an earlier clock counts only when ``rst_n`` was high at that clock,
so a reset of one clock is not taken for a change.

Proofs (``formal/dotmatrix/``, SymbiYosys, k-induction, COLS = 8):

=============  =================================================  ============================
proof          properties                                         environment
=============  =================================================  ============================
dm_scan_rows   one row line at a time; OE only with a row line;   dm_scan alone, every input
               the latch only with rows dark and OE high; no      free but SCAN within the
               direct row-to-row change; DEAD dark slot cycles    register rules (DEAD >= 1,
               before a row lights; pins = slot state two         STEP >= 1, DEAD >= H), reset
               clocks earlier                                     at any time
dm_scan_latch  every latch rise, on the pins and on the slot      as above
               state, exactly COLS shift-clock rises after the
               start of its row's shift
dm_buffers     no back-buffer write (APB or formatter) while its  the whole block, APB4 master
               swap is pending; one text writer a clock; no text  rules, result port free
               swap pending while the formatter writes
=============  =================================================  ============================

The same properties are the checkers' concurrent SVA.

13. Figures to be measured
==========================

=========================================  ===================================================
figure                                     measured by
=========================================  ===================================================
refresh at the defaults (1000.96 frames/s  to be measured by the block's tests (``make test``)
by the formula)
brightness levels seen on OE (65)          to be measured by the block's tests
formatter latency (80 clocks by design)    to be measured by the block's tests
worst setup slack at the slow corner       ``make synth BLOCK=dotmatrix`` and the floorplan
                                           stage; see the README
cell area                                  ``make synth BLOCK=dotmatrix``
proof run times                            ``make formal-dm_scan_rows``, ``formal-dm_scan_latch``,
                                           ``formal-dm_buffers``
=========================================  ===================================================
