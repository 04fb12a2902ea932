================
Register map
================

APB4 slave at PCLK = clk, 12-bit byte address, 32-bit registers on word-aligned offsets.
Register accesses complete with no wait state. BUF_DATA and CORR_DATA reads of allowed
accesses insert between 1 and ``LD_READ_WAIT_MAX`` = 3 wait states (PREADY low). Offsets,
fields and reset values are also in ``rtl/loran_delay_defs.vh``.

Access types: RW read-write; RO read-only; W1C write one to clear; SC write one to act,
self-clearing, reads 0. Bits not listed read 0 and are ignored on write. PSTRB is honoured
per byte lane: a write merges ``PWDATA`` into the lanes whose strobe is set, and the value
checks below apply to the merged value. The range checks of PRETRIG, WINDOW, BUF_INDEX and
CORR_INDEX apply to the whole 32-bit merged value, so a write with any bit set above the
field is refused. THRESH checks only LEVEL and HYST; its bits 31:20 are ignored. A command bit acts only when its lane's strobe is
set. PPROT is ignored. Reads ignore PSTRB.

1. Map
======

======  ============  ======  ============  ==================================================
offset  name          access  reset         notes
======  ============  ======  ============  ==================================================
0x000   ID            RO      0x4C440100    "LD", major 1, minor 0
0x004   CTRL          mixed   0x00000300    commands and modes
0x008   STATUS        RO/W1C  0x00000000    state, flags, sticky errors
0x00C   IRQ_ENABLE    RW      0x00000000    bits 3:0, per cause
0x010   IRQ_STATUS    W1C     0x00000000    bits 3:0, per cause
0x014   THRESH        RW*     0x00040820    LEVEL 32, HYST 8, SHIFT 4
0x018   HOLDOFF       RW*     0x00000000    bits 15:0, samples after ARM
0x01C   PRETRIG       RW*     0x00000100    bits 10:0, 256
0x020   WINDOW        RW*     0x00000400    bits 10:0, 1024
0x024   RESULT_LAG    RO      0             bits 8:0 signed lag, sign-extended to 32 bits
0x028   PEAK_VALUE    RO      0             R at the peak, 26-bit signed, sign-extended
0x02C   PEAK_PREV     RO      0             R[lag-1], 0 at lag -146
0x030   PEAK_NEXT     RO      0             R[lag+1], 0 at lag +146
0x034   TRIG_TIME     RO      0             sample number n of the trigger sample
0x038   SAMPLE_COUNT  RO      0             tagged samples since hard reset (n + 1 after
                                            sample n), wraps at 2^32
0x03C   LIVE          RO      0             latest samples and baselines
0x040   BUF_INDEX     RW      0x00000000    bits 10:0, record index of the next BUF_DATA read
0x044   BUF_DATA      RO      --            record pair at BUF_INDEX; BUF_INDEX += 1
0x048   CORR_INDEX    RW      0x00000000    bits 8:0, kk = lag + 146 of the next CORR_DATA
0x04C   CORR_DATA     RO      --            R[CORR_INDEX - 146]; CORR_INDEX += 1
======  ============  ======  ============  ==================================================

RW* registers are locked while armed (section 3). Every other offset, 0x050..0xFFC, is
unmapped.

2. Fields
=========

CTRL (0x004)
------------

=====  ===========  ======  =====  =================================================
bit    field        access  reset  meaning
=====  ===========  ======  =====  =================================================
0      ARM          SC      0      start a measurement (ignored while armed)
1      ABORT        SC      0      end the measurement: no result, no record
2      SOFT_RESET   SC      0      datapath to idle, see the reset table of the spec
3      SW_TRIG      SC      0      software trigger on the next enabled sample
4      AUTO_REARM   RW      0      re-arm when a measurement ends
9:8    CH_EN        RW      11     trigger enable per channel (bit 8 channel 0)
=====  ===========  ======  =====  =================================================

When one write sets several command bits, only the first of SOFT_RESET, ABORT, ARM,
SW_TRIG acts. CTRL writes are never refused (for a mapped, aligned address).

STATUS (0x008)
--------------

=====  ===============  ======  =====================================================
bit    field            access  meaning
=====  ===============  ======  =====================================================
1:0    STATE            RO      IDLE 0, ARMED 1, WAIT_TRIG 2, ACQUIRE 3
2      ARMED            RO      STATE is not IDLE
3      TRIGGERED        RO      the trigger fired since the last accepted ARM command
5:4    FIRST_CH         RO      first-channel mask of the last trigger
6      RESULT_VALID     RO      a result is held (set when ``peak`` publishes it, 2
                                clocks after the window ends, so that with
                                RESULT_VALID 1 OUT_OF_RANGE and the result
                                registers always belong to the same result; cleared
                                by the ARM command, ABORT and soft reset; kept by
                                auto re-arm)
7      OUT_OF_RANGE     RO      the held result's peak is at +-146
8      RECORD_READY     RO      a complete record exists and nothing is armed
9      PRIMED           RO      the correlator history is primed
16     ADC0_ERR         W1C     sticky: a channel 0 frame was bad
17     ADC1_ERR         W1C     sticky: a channel 1 frame was bad
18     RESULT_OVERRUN   W1C     sticky: a result replaced one whose RESULT_LAG had not
                                been read
=====  ===============  ======  =====================================================

A write to STATUS is never refused; only the W1C bits react, and an event on the clock of
the clearing write wins.

IRQ_ENABLE (0x00C), IRQ_STATUS (0x010)
--------------------------------------

=====  ========  ===============================================================
bit    cause     set when
=====  ========  ===============================================================
0      TRIG      the trigger fires (tagged sample with ``trig``)
1      RESULT    ``peak`` publishes a result that STATUS shows valid (section 4)
2      RECORD    the record completes
3      ADC_ERR   a tagged sample carries ``err`` on either channel
=====  ========  ===============================================================

IRQ_STATUS bits set on their cause whatever IRQ_ENABLE holds, and clear on a write of 1
(a cause on the same clock wins). ``irq`` is a registered ``|(IRQ_STATUS & IRQ_ENABLE)``.

THRESH (0x014)
--------------

=====  ======  =====  =======================================================
bits   field   reset  meaning
=====  ======  =====  =======================================================
7:0    LEVEL   32     detector threshold, sample LSBs above the baseline
15:8   HYST    8      release at LEVEL - HYST
19:16  SHIFT   4      baseline time constant: 2^SHIFT samples
=====  ======  =====  =======================================================

A value with LEVEL = 0 or HYST >= LEVEL is refused.

LIVE (0x03C)
------------

=====  =========================================================
bits   meaning
=====  =========================================================
7:0    x0 of the latest tagged sample
15:8   x1 of the latest tagged sample
23:16  integer part (bits 15:8) of the channel 0 baseline
31:24  integer part of the channel 1 baseline
=====  =========================================================

x0 and x1 show a tagged sample from the clock after its strobe, the baselines from the
strobe's clock (``spec.rst`` section 5.2).

BUF_DATA (0x044), CORR_DATA (0x04C)
-----------------------------------

BUF_DATA: bits 7:0 x0, bits 15:8 x1 of the pair at record index BUF_INDEX (index PRETRIG is
the trigger sample), upper bits 0; BUF_INDEX then advances by one, 2047 wrapping to 0.
CORR_DATA: R[CORR_INDEX - 146] sign-extended to 32 bits; CORR_INDEX then advances by one,
292 wrapping to 0. A refused read returns 0 and leaves the index unchanged.

3. Errors (PSLVERR)
===================

PSLVERR is given in the access phase with PREADY; a refused access has no effect and
returns PRDATA 0. Every condition below is checked for every access.

=======================================================  =======================================
condition                                                effect
=======================================================  =======================================
unmapped offset (0x050..0xFFC) or PADDR[1:0] not 0       PSLVERR, no effect, PRDATA 0
write to ID, RESULT_LAG .. LIVE, BUF_DATA, CORR_DATA     PSLVERR, no effect
write to THRESH, HOLDOFF, PRETRIG or WINDOW while armed  PSLVERR, register unchanged
WINDOW of 0 or above 1024                                PSLVERR, register unchanged
PRETRIG of 2048 or more                                  PSLVERR, register unchanged
THRESH with LEVEL 0 or HYST >= LEVEL                     PSLVERR, register unchanged
BUF_INDEX of 2048 or more, CORR_INDEX of 293 or more     PSLVERR, register unchanged
BUF_DATA read while armed or with no complete record     PSLVERR, PRDATA 0, index unchanged
CORR_DATA read while armed or with no valid result       PSLVERR, PRDATA 0, index unchanged
=======================================================  =======================================

"Armed" is STATUS.ARMED, and counts from the clock after the ARM write completes: a
locked-register write that follows an ARM write back to back is refused. It ends on the
clock after an ABORT write that meets a running measurement completes: a locked-register
write back to back with such an ABORT is accepted, and BUF_DATA and CORR_DATA reads are
refused from that clock (an aborted measurement leaves no record and no result). From the
clock after a SOFT_RESET write completes nothing is armed (a locked-register write back to
back with it is accepted) and BUF_DATA and CORR_DATA reads are refused (there is no record
and no result from then on).

STATUS follows the same clock. From the clock after an accepted ARM write completes, STATUS
reads STATE = ARMED, ARMED = 1 and TRIGGERED, RESULT_VALID, OUT_OF_RANGE and RECORD_READY 0
(FIRST_CH is kept); from the clock after an ABORT write that meets a running measurement
completes, it reads STATE = IDLE and ARMED, RESULT_VALID, OUT_OF_RANGE and RECORD_READY 0
(TRIGGERED, FIRST_CH and PRIMED are kept); from the clock after a SOFT_RESET write completes
it reads STATE = IDLE, ARMED, TRIGGERED, FIRST_CH, RESULT_VALID, OUT_OF_RANGE, RECORD_READY
and PRIMED 0. A status poll back to back with the command never sees the measurement that
came before it. The sticky bits are not touched by these commands. The other registers
change when the measurement control acts on the command, one clock later for ARM
(TRIGGERED's source and the result) and ABORT, and two for SOFT_RESET (RESULT_LAG, PEAK_*,
TRIG_TIME).

Refused accesses complete with no wait state. Allowed BUF_DATA and CORR_DATA reads insert
1 to 3 wait states while ``apb_regs`` fetches the word from ``capbuf`` or ``corr``.

4. Result overrun
=================

A result is *new* when ``peak`` publishes it and STATUS shows RESULT_VALID on that clock;
it is then *unread* until RESULT_LAG is read or a soft reset. A read returns the values held at the clock of its setup phase: a RESULT_LAG read
that completes on the clock ``peak`` updates returns the old result, which counts as read,
and the new one stays unread. A new
result while the previous one is unread sets STATUS.RESULT_OVERRUN. The soft reset clears
the unread state with its pulse at ``peak`` (``spec.rst`` section 9); a result published
before that pulse is judged against the previous one. A publish that STATUS does not show
valid, because an ABORT, ARM or soft reset was taken after its window ended (an ABORT write
completing on the clock the window ends, or one clock later; a soft-reset pulse on the
publish clock), counts for nothing: the result registers take its values, but it is not
unread, sets no overrun and raises no RESULT interrupt. This matters with AUTO_REARM, where
the next measurement starts as soon as one ends.

5. Typical use
==============

::

   write THRESH, HOLDOFF, PRETRIG, WINDOW      (while idle)
   write IRQ_ENABLE = RESULT | RECORD
   write CTRL.ARM
   wait for irq (or poll STATUS.RESULT_VALID and STATUS.RECORD_READY)
   read RESULT_LAG, PEAK_VALUE, PEAK_PREV, PEAK_NEXT, STATUS.OUT_OF_RANGE
   write CORR_INDEX = 0; read CORR_DATA 293 times        (optional)
   write BUF_INDEX = 0; read BUF_DATA 2048 times         (optional)
   write IRQ_STATUS = 0xF
