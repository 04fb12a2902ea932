#!/usr/bin/env python3
"""Reference model of loran_delay, written from its specification and register map.

Reads a test plan and its waveform (tests/cases), walks the sample stream in time order and
writes the plan again with every expected value filled in, for the top-level bench to check.
With --fft it checks the tone records the bench read back through their spectrum.
"""
import argparse
import sys

import numpy as np

SAMPLE_DIV = 1136
SAMPLE_RATE = 50e6 / SAMPLE_DIV
SAMPLE_PHASE = 70  # 54 + 4 x LEAD_BITS
TAG_PHASE = 72  # the tagged stream, TRIG_LATENCY = 2 clocks after the strobe
LEAD_BITS = 4
MAX_LAG = 146
NUM_LAGS = 2 * MAX_LAG + 1
BUF_DEPTH = 2048
PRIME_SAMPLES = 292
WINDOW_MAX = 1024
# Clocks of one period as edge phases; a pulse "on clock c" is high in the cycle that ends
# with the edge of phase c. An ABORT write completing on the edge of phase p is registered
# by apb_regs and again by meas_ctrl, so its pulse reaches the datapath on clock p + 2, with
# trig_enable low from the same clock.
ABORT_REACH = 2
TRIG_LAST_DROP = SAMPLE_PHASE + 2  # the entry clock of a sample in trig and the clock after
CORR_STROBE = TAG_PHASE + 1  # the tagged strobe at corr, clock 0 of its pipeline
PEAK_DONE = CORR_STROBE + 7 + 2 * MAX_LAG + 3  # done, 3 clocks after the last lag
WIN_DONE = PEAK_DONE - 2  # win_done, clock 300 of the last sweep: the publish 2 clocks later
RECORD_WRITE = CORR_STROBE  # capbuf writes a sample on the clock of its strobe
REG_PHASE = 500  # the bench's register traffic after an `at`
# The pin is sampled 60 ns after the launching sclk edge: a converter answering within
# LATE_NS_SAFE gives the right bit, one answering after LATE_NS_MIN the bit before it.
LATE_NS_SAFE = 55
LATE_NS_MIN = 65
# A converter answering after LATE_NS_MAX would give the bit two before: not modelled.
LATE_NS_MAX = 135
# The bench finishes reading a measurement back within this many sample periods of its end
# (about 13,000 clocks: 17 periods at the shortest legal SAMPLE_DIV of 768).
READBACK_PERIODS = 24

REG = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_ENABLE": 0x00C, "IRQ_STATUS": 0x010,
    "THRESH": 0x014, "HOLDOFF": 0x018, "PRETRIG": 0x01C, "WINDOW": 0x020,
    "RESULT_LAG": 0x024, "PEAK_VALUE": 0x028, "PEAK_PREV": 0x02C, "PEAK_NEXT": 0x030,
    "TRIG_TIME": 0x034, "SAMPLE_COUNT": 0x038, "LIVE": 0x03C, "BUF_INDEX": 0x040,
    "BUF_DATA": 0x044, "CORR_INDEX": 0x048, "CORR_DATA": 0x04C,
}
ID_VALUE = 0x4C440100
CTRL_RESET = 0x300
THRESH_RESET = 0x00040820
PRETRIG_RESET = 256
WINDOW_RESET = 1024
CTRL_ARM, CTRL_ABORT, CTRL_SOFT_RESET, CTRL_SW_TRIG = 0x1, 0x2, 0x4, 0x8
CTRL_MODE_MASK = 0x310
CTRL_AUTO_REARM = 0x10
IRQ_TRIG, IRQ_RESULT, IRQ_RECORD, IRQ_ADC_ERR = 0x1, 0x2, 0x4, 0x8
STATE_IDLE, STATE_ARMED, STATE_WAIT_TRIG, STATE_ACQUIRE = 0, 1, 2, 3
STICKY_MASK = 0x70000
# STATUS fields: STATE 1:0, ARMED 2, TRIGGERED 3, FIRST_CH 5:4, RESULT_VALID 6, OUT_OF_RANGE 7,
# RECORD_READY 8, PRIMED 9.
STATUS_STATE, STATUS_ARMED, STATUS_TRIGGERED, STATUS_FIRST_CH = 0x3, 0x4, 0x8, 0x30
STATUS_RESULT_VALID, STATUS_OUT_OF_RANGE, STATUS_RECORD_READY = 0x40, 0x80, 0x100
STATUS_PRIMED = 0x200
STATUS_RESULT_OVERRUN = 0x40000


def code_to_sample(code):
    """12-bit offset-binary code to the signed 8-bit sample {~code[11], code[10:4]}."""
    return ((int(code) >> 4) & 0xFF) - 128


def u32(value):
    return int(value) & 0xFFFFFFFF


def correlate(x0, x1, trig, window):
    """R[k], k = -146..+146, over the window that starts 146 samples before T."""
    a = np.asarray(x1[trig - 2 * MAX_LAG:trig + window], dtype=np.int64)
    v = np.asarray(x0[trig - MAX_LAG:trig - MAX_LAG + window], dtype=np.int64)
    assert len(a) == window + 2 * MAX_LAG and len(v) == window
    corr = np.correlate(a, v, "valid")
    assert len(corr) == NUM_LAGS
    return [int(c) for c in corr]


def peak(corr):
    """Argmax in sweep order: a later lag wins if greater, or equal with a smaller |k|."""
    best = 0
    for kk in range(1, NUM_LAGS):
        if corr[kk] > corr[best] or (corr[kk] == corr[best]
                                     and abs(kk - MAX_LAG) < abs(best - MAX_LAG)):
            best = kk
    prev_value = corr[best - 1] if best > 0 else 0
    next_value = corr[best + 1] if best < NUM_LAGS - 1 else 0
    lag = best - MAX_LAG
    return lag, corr[best], prev_value, next_value, int(abs(lag) == MAX_LAG)


def thresh_fields(thresh):
    return thresh & 0xFF, (thresh >> 8) & 0xFF, (thresh >> 16) & 0xF


def status_after_command(held, command, accepted):
    """STATUS read back to back with a command write, from the STATUS held before it: from
    the clock after the write completes an accepted ARM shows ARMED with no trigger, result
    or record (FIRST_CH and PRIMED kept), a SOFT_RESET shows every measurement field 0; the
    sticky bits are kept. An ARM ignored while armed changes nothing."""
    if command == CTRL_ARM:
        if not accepted:
            return held
        cleared = (STATUS_STATE | STATUS_TRIGGERED | STATUS_RESULT_VALID | STATUS_OUT_OF_RANGE
                   | STATUS_RECORD_READY)
        return (held & ~cleared) | STATE_ARMED | STATUS_ARMED
    if command == CTRL_SOFT_RESET:
        return held & ~(STATUS_STATE | STATUS_ARMED | STATUS_TRIGGERED | STATUS_FIRST_CH
                        | STATUS_RESULT_VALID | STATUS_OUT_OF_RANGE | STATUS_RECORD_READY
                        | STATUS_PRIMED)
    raise SystemExit(f"model: b2b command {command:#x}")


class Measurement:
    def __init__(self, a0, holdoff, pretrig, window, ch_en, prime_start):
        self.a0, self.holdoff, self.pretrig, self.window = a0, holdoff, pretrig, window
        self.ch_en = ch_en
        self.enable = max(a0 + max(holdoff, pretrig), prime_start + PRIME_SAMPLES)
        self.sw_req = False
        self.trig = None
        self.first = 0
        self.end = None
        self.result_done = False
        self.record_done = False


class Model:
    """Walks the sample stream of one segment (hard reset to hard reset) in time order."""

    def __init__(self, wave):
        self.wave = wave
        self.out = []
        self.results = []
        self.mode_stats = False
        self.last_time = (0, 0)
        self.total = 0
        # Events of the whole plan, for the tally a random plan ends with.
        self.tally = dict(trig=0, done=0, result=0, err0=0, err1=0)
        self.reg_phase = False  # the last timed op was an `at`: commands land after the sweep

    # ---- hard reset: a new segment ---------------------------------------------------
    def hard_reset(self, offset, length):
        tokens = self.wave[offset:offset + length]
        self.code0 = [int(t) & 0xFFF for t in tokens]
        self.code1 = [(int(t) >> 12) & 0xFFF for t in tokens]
        self.bad = [set(), set()]
        # Frames whose pin the bench holds low (code 0, a good frame) or whose converter
        # answers after the sampling instant (each bit is taken one sclk late).
        self.stuck_low = [set(), set()]
        self.late = [set(), set()]
        self.x0, self.x1, self.err = [], [], []
        self.base = [0, 0]
        self.active = [False, False]
        self.base_hist = [[], []]
        self.prev = [0, 0]
        self.prime_start = 0
        self.thresh = THRESH_RESET
        self.ctrl = CTRL_RESET
        self.holdoff, self.pretrig, self.window = 0, PRETRIG_RESET, WINDOW_RESET
        self.irq_enable = 0
        self.irq_status = 0
        self.sticky = 0
        self.overrun = 0
        self.unread = False
        self.buf_index = 0
        self.corr_index = 0
        self.meas = None
        self.done_meas = None  # the measurement whose result is held
        self.rec_meas = None  # the measurement whose record is held
        self.result_valid = False
        self.rec_valid = False
        self.triggered = False
        self.first_ch = 0
        self.trig_time = 0
        self.pk = (0, 0, 0, 0, 0)
        self.pending_clear_after = None

    def sample_code(self, channel, n):
        codes = self.code0 if channel == 0 else self.code1
        if n >= len(codes):
            raise SystemExit(f"model: sample {n} is past the end of the waveform")
        return codes[n]

    # ---- one tagged sample -----------------------------------------------------------
    def step(self, result_dropped=False, result_shown=True):
        """Tag the next sample; with result_dropped, an ABORT stops its window's last sweep
        before peak publishes it. Without result_shown, a command taken since the window
        ended has STATUS show RESULT_VALID 0 on the publish clock: the result registers take
        the values, but it is no new result (no RESULT cause, not unread, no overrun)."""
        n = len(self.x0)
        level, hyst, shift = thresh_fields(self.thresh)
        err_bits = 0
        values = []
        for c in range(2):
            if n in self.bad[c]:
                value = self.prev[c]
                err_bits |= 1 << c
            elif n in self.stuck_low[c]:
                value = code_to_sample(0)
            elif n in self.late[c]:
                # The pin is sampled before the bit changes: the line's idle 0, then the
                # leading bits and code bits 11..1.
                value = code_to_sample(self.sample_code(c, n) >> 1)
            else:
                value = code_to_sample(self.sample_code(c, n))
            self.prev[c] = value
            values.append(value)
        rises = []
        for c in range(2):
            big = values[c] * 256
            diff = big - self.base[c]
            dev = abs(diff)
            if self.active[c]:
                new_active = dev >= (level - hyst) * 256
            else:
                new_active = dev >= level * 256
            rises.append((not self.active[c]) and new_active)
            if not new_active:
                self.base[c] = self.base[c] + (diff >> shift)
            assert -32768 <= self.base[c] <= 32767
            self.active[c] = new_active
            self.base_hist[c].append(self.base[c])
        self.x0.append(values[0])
        self.x1.append(values[1])
        self.err.append(err_bits)
        if err_bits:
            self.sticky |= err_bits << 16
            self.irq_status |= IRQ_ADC_ERR
            self.tally["err0"] += err_bits & 1
            self.tally["err1"] += err_bits >> 1
        meas = self.meas
        if meas is not None and meas.trig is None:
            ch_en = meas.ch_en
            mask = (int(rises[0] and (ch_en & 1)) | (int(rises[1] and (ch_en & 2) != 0) << 1))
            if n >= meas.enable and (meas.sw_req or mask):
                meas.trig = n
                meas.first = mask
                meas.sw_req = False
                meas.end = max(n + meas.window - 1, n + BUF_DEPTH - 1 - meas.pretrig)
                self.triggered = True
                self.first_ch = mask
                self.trig_time = n
                self.irq_status |= IRQ_TRIG
                self.tally["trig"] += 1
        if meas is not None and meas.trig is not None:
            if n == meas.trig + BUF_DEPTH - 1 - meas.pretrig:
                meas.record_done = True
                meas.record = [((self.x1[meas.trig - meas.pretrig + i] & 0xFF) << 8)
                               | (self.x0[meas.trig - meas.pretrig + i] & 0xFF)
                               for i in range(BUF_DEPTH)]
                self.rec_meas = meas
                self.rec_valid = True
                self.irq_status |= IRQ_RECORD
            if n == meas.trig + meas.window - 1 and not result_dropped:
                meas.result_done = True
                meas.corr = correlate(self.x0, self.x1, meas.trig, meas.window)
                meas.peak = peak(meas.corr)
                self.pk = meas.peak
                self.tally["result"] += 1
                if result_shown:
                    if self.unread:
                        self.overrun = 1
                    self.unread = True
                    self.done_meas = meas
                    self.result_valid = True
                    self.irq_status |= IRQ_RESULT
            if meas.record_done and meas.result_done:
                self.meas = None
                self.tally["done"] += 1
                if self.ctrl & CTRL_AUTO_REARM:
                    # Straight back to ARMED with an arm pulse: the record goes, the result
                    # stays, a software trigger requested in ACQUIRE carries over.
                    self.meas = Measurement(n + 1, self.holdoff, self.pretrig, self.window,
                                            (self.ctrl >> 8) & 3, self.prime_start)
                    self.meas.sw_req = meas.sw_req
                    self.rec_valid = False

    def advance(self, last):
        """Tag every sample up to and including `last`."""
        while len(self.x0) <= last:
            self.step()

    def at(self, n, phase, any_phase=False):
        """Bring the stream to the time of an edge of phase `phase` in period n."""
        if (n, phase) < self.last_time:
            raise SystemExit(f"model: plan goes back in time to sample {n} phase {phase}")
        self.last_time = (n, phase)
        self.reg_phase = False
        if self.pending_clear_after is not None and n < self.pending_clear_after:
            raise SystemExit(f"model: op at sample {n} overlaps the readback before "
                             f"{self.pending_clear_after}")
        if TAG_PHASE - 12 <= phase <= 400 and not any_phase:
            raise SystemExit(f"model: phase {phase} is too close to the sample strobe or sweep")
        self.advance(n if phase > TAG_PHASE else n - 1)

    def hazard(self, n, clock):
        """True when a pulse reaching the datapath on `clock` of period n falls within a few
        clocks of a record's completion, a peak's done or a measurement's end, where the
        outcome turns on the exact clock."""
        meas = self.meas
        if meas is None:
            return False
        if meas.trig is None:
            # The trigger sample is not known yet: any sample from the enable on may end
            # nothing, but a trigger on it is decided near the strobe.
            return n >= meas.enable and TAG_PHASE - 10 <= clock <= TAG_PHASE + 10
        ends = (meas.trig + BUF_DEPTH - 1 - meas.pretrig, meas.trig + meas.window - 1)
        if n == ends[0] and RECORD_WRITE - 10 <= clock <= RECORD_WRITE + 12:
            return True
        if n == ends[1] and PEAK_DONE - 12 <= clock <= PEAK_DONE + 10:
            return True
        return False

    # ---- derived register values -----------------------------------------------------
    def state(self):
        meas = self.meas
        if meas is None:
            return STATE_IDLE
        if meas.trig is not None:
            return STATE_ACQUIRE
        # ARMED -> WAIT_TRIG right after the sample before the first enabled one is tagged.
        return STATE_WAIT_TRIG if len(self.x0) >= meas.enable else STATE_ARMED

    def primed(self):
        return len(self.x0) >= self.prime_start + PRIME_SAMPLES

    def status(self):
        state = self.state()
        armed = state != STATE_IDLE
        value = state | (int(armed) << 2) | (int(self.triggered) << 3) | (self.first_ch << 4)
        value |= int(self.result_valid) << 6
        value |= int(self.result_valid and self.pk[4] == 1) << 7
        value |= int(self.rec_valid and not armed) << 8
        value |= int(self.primed()) << 9
        value |= self.sticky | (self.overrun << 18)
        return value

    def live(self):
        n = len(self.x0) - 1
        if n < 0:
            return 0
        return ((self.x0[n] & 0xFF) | ((self.x1[n] & 0xFF) << 8)
                | (((self.base_hist[0][n] >> 8) & 0xFF) << 16)
                | (((self.base_hist[1][n] >> 8) & 0xFF) << 24))

    def read_value(self, addr):
        """Value of a read with no side effect; None when the read is refused."""
        state = self.state()
        armed = state != STATE_IDLE
        values = {
            REG["ID"]: ID_VALUE, REG["CTRL"]: self.ctrl & CTRL_MODE_MASK,
            REG["STATUS"]: self.status(), REG["IRQ_ENABLE"]: self.irq_enable,
            REG["IRQ_STATUS"]: self.irq_status, REG["THRESH"]: self.thresh,
            REG["HOLDOFF"]: self.holdoff, REG["PRETRIG"]: self.pretrig,
            REG["WINDOW"]: self.window, REG["RESULT_LAG"]: u32(self.pk[0]),
            REG["PEAK_VALUE"]: u32(self.pk[1]), REG["PEAK_PREV"]: u32(self.pk[2]),
            REG["PEAK_NEXT"]: u32(self.pk[3]), REG["TRIG_TIME"]: self.trig_time,
            REG["SAMPLE_COUNT"]: len(self.x0), REG["LIVE"]: self.live(),
            REG["BUF_INDEX"]: self.buf_index, REG["CORR_INDEX"]: self.corr_index,
        }
        if addr in values:
            return values[addr]
        if addr == REG["BUF_DATA"]:
            if armed or not self.rec_valid:
                return None
            return self.rec_meas.record[self.buf_index]
        if addr == REG["CORR_DATA"]:
            if armed or not self.result_valid:
                return None
            return u32(self.done_meas.corr[self.corr_index])
        return None

    # ---- APB accesses ----------------------------------------------------------------
    def apb(self, write, addr, data, strb):
        """Expected (error, read value) of one access; applies its effect."""
        if addr & 3 or addr not in REG.values():
            return 1, 0
        if not write:
            value = self.read_value(addr)
            if value is None:
                return 1, 0
            if addr == REG["BUF_DATA"]:
                self.buf_index = (self.buf_index + 1) % BUF_DEPTH
            elif addr == REG["CORR_DATA"]:
                self.corr_index = (self.corr_index + 1) % NUM_LAGS
            elif addr == REG["RESULT_LAG"]:
                self.unread = False
            return 0, value
        lanes = 0
        for lane in range(4):
            if strb >> lane & 1:
                lanes |= 0xFF << (8 * lane)
        armed = self.state() != STATE_IDLE
        read_only = [REG[name] for name in ("ID", "RESULT_LAG", "PEAK_VALUE", "PEAK_PREV",
                                            "PEAK_NEXT", "TRIG_TIME", "SAMPLE_COUNT", "LIVE",
                                            "BUF_DATA", "CORR_DATA")]
        if addr in read_only:
            return 1, 0
        locked = {REG["THRESH"]: "thresh", REG["HOLDOFF"]: "holdoff",
                  REG["PRETRIG"]: "pretrig", REG["WINDOW"]: "window"}
        if addr in locked:
            merged = (getattr(self, locked[addr]) & ~lanes) | (data & lanes)
            if armed:
                return 1, 0
            if addr == REG["WINDOW"] and (merged == 0 or merged > WINDOW_MAX):
                return 1, 0
            if addr == REG["PRETRIG"] and merged >= BUF_DEPTH:
                return 1, 0
            if addr == REG["THRESH"]:
                level, hyst, _ = thresh_fields(merged)
                if level == 0 or hyst >= level:
                    return 1, 0
                merged &= 0xFFFFF
            if addr == REG["HOLDOFF"]:
                merged &= 0xFFFF
            setattr(self, locked[addr], merged)
            return 0, 0
        if addr == REG["BUF_INDEX"]:
            merged = (self.buf_index & ~lanes) | (data & lanes)
            if merged >= BUF_DEPTH:
                return 1, 0
            self.buf_index = merged
            return 0, 0
        if addr == REG["CORR_INDEX"]:
            merged = (self.corr_index & ~lanes) | (data & lanes)
            if merged >= NUM_LAGS:
                return 1, 0
            self.corr_index = merged
            return 0, 0
        if addr == REG["IRQ_ENABLE"]:
            self.irq_enable = ((self.irq_enable & ~lanes) | (data & lanes)) & 0xF
            return 0, 0
        if addr == REG["IRQ_STATUS"]:
            self.irq_status &= ~(data & lanes & 0xF)
            return 0, 0
        if addr == REG["STATUS"]:
            clear = data & lanes & STICKY_MASK
            self.sticky &= ~clear
            if clear & (1 << 18):
                self.overrun = 0
            return 0, 0
        if addr == REG["CTRL"]:
            self.ctrl = ((self.ctrl & ~lanes) | (data & lanes)) & CTRL_MODE_MASK
            if strb & 1:
                for command in (CTRL_SOFT_RESET, CTRL_ABORT, CTRL_ARM, CTRL_SW_TRIG):
                    if data & command:
                        self.command(command, armed)
                        break
            return 0, 0
        raise AssertionError(f"unhandled address {addr:#x}")

    def command(self, command, armed):
        if command in (CTRL_ARM, CTRL_SOFT_RESET) and self.reg_phase:
            # Written after an `at`, between the sweep and the next frame: the next sample
            # is a0 or the first one after the soft reset, with nothing cut.
            n = self.last_time[0]
            if command == CTRL_ARM:
                self.arm(n + 1)
            else:
                self.soft_reset(n, REG_PHASE)
            return
        if command == CTRL_ABORT:
            if armed:
                self.meas = None
                self.rec_valid = False
                self.result_valid = False
        elif command == CTRL_SW_TRIG:
            if armed and self.meas is not None:
                self.meas.sw_req = True
        else:
            raise SystemExit("model: ARM and SOFT_RESET go through the arm and softreset ops")

    def arm(self, n):
        if self.state() != STATE_IDLE:
            return
        self.meas = Measurement(n, self.holdoff, self.pretrig, self.window,
                                (self.ctrl >> 8) & 3, self.prime_start)
        self.triggered = False
        self.result_valid = False
        self.rec_valid = False

    def soft_reset(self, n, phase):
        """SOFT_RESET written at (n, phase): the next sample the datapath sees is n or n+1."""
        if phase < SAMPLE_PHASE - 8:
            first = n
            self.bad[0].add(n)
            self.bad[1].add(n)
        elif phase > SAMPLE_PHASE + 8:
            first = n + 1
        else:
            raise SystemExit("model: soft reset too close to the sample strobe")
        if len(self.x0) == n and first == n + 1:
            # Written during the sweep of sample n: the pulse reaches the datapath 2 to 4
            # clocks after the write's setup edge, before or after the peak's done.
            if self.hazard(n, phase + 2) or self.hazard(n, phase + 4):
                raise SystemExit(f"model: soft reset at sample {n} phase {phase} on the "
                                 "clocks of a record, result or measurement end")
            self.step(result_dropped=phase + 4 < PEAK_DONE)
        assert len(self.x0) == first
        self.base = [0, 0]
        self.active = [False, False]
        self.prime_start = first
        self.meas = None
        self.result_valid = False
        self.rec_valid = False
        self.triggered = False
        self.first_ch = 0
        self.trig_time = 0
        self.pk = (0, 0, 0, 0, 0)
        self.unread = False

    def abort(self, n, phase):
        """ABORT written to complete on the edge of phase `phase` in period n."""
        if self.pending_clear_after is not None and n < self.pending_clear_after:
            raise SystemExit(f"model: abort at sample {n} overlaps a readback")
        if (n, phase) < self.last_time:
            raise SystemExit(f"model: plan goes back in time to sample {n} phase {phase}")
        self.last_time = (n, phase)
        clock = phase + ABORT_REACH
        self.advance(n - 1)
        meas = self.meas
        if clock > TRIG_LAST_DROP:
            # Sample n is tagged before the abort; a trigger on it stands. The clocks of a
            # record's completion are left to the unit test.
            trig = n if meas is None or meas.trig is None else meas.trig
            if meas is not None and clock < RECORD_WRITE + 8 and (
                    n == trig + BUF_DEPTH - 1 - meas.pretrig):
                raise SystemExit("model: abort on the clocks of the record's last write")
            # A window that ends the measurement: from win_done on the state is IDLE (or
            # re-armed) and the abort no longer reaches the peak's pipeline the same way.
            if meas is not None and n == trig + meas.window - 1 and (
                    n >= trig + BUF_DEPTH - 1 - meas.pretrig) and abs(clock - PEAK_DONE) <= 6:
                raise SystemExit("model: abort on the clocks of a measurement's end")
            # STATUS shows the ABORT from the clock after its write: a publish from then on,
            # too late for the abort pulse to stop, is no new result.
            self.step(result_dropped=clock < PEAK_DONE, result_shown=phase >= PEAK_DONE)
        self.command(CTRL_ABORT, self.state() != STATE_IDLE)

    # ---- the plan --------------------------------------------------------------------
    def emit(self, *fields):
        self.out.append(" ".join(f if isinstance(f, str) else f"{u32(f):x}" for f in fields))

    def run(self, ops):
        for op in ops:
            self.run_op(op)
        self.finish()

    def finish(self):
        self.total += len(self.x0) + 2 * READBACK_PERIODS + 300
        self.out.insert(0, f"limit {int(self.total * SAMPLE_DIV * 1.3):x}")
        self.emit("end")

    def run_op(self, op):
        kind = op[0]
        args = [int(a, 0) for a in op[1:]] if kind != "mode" else []
        if kind == "mode":
            self.mode_stats = op[1] == "stats"
            self.emit("mode", int(self.mode_stats))
        elif kind in ("segment", "hardreset"):
            if kind == "hardreset":
                n, phase, low, offset, length = args
                self.hard_reset_at(n, phase)
                self.total += len(self.x0) + 2 * READBACK_PERIODS
                self.emit("hardreset", n, phase, low, offset, length)
            else:
                offset, length = args
                self.emit("segment", offset, length)
            self.hard_reset(offset, length)
            self.last_time = (0, 0)
            self.pending_clear_after = None
        elif kind == "badlead":
            channel, frame, pattern = args
            if frame < len(self.x0):
                raise SystemExit(f"model: leading-bit fault on frame {frame} comes late")
            if pattern & ((1 << LEAD_BITS) - 1):
                self.bad[channel].add(frame)
            self.emit("badlead", channel, frame, pattern)
        elif kind in ("stuck", "late"):
            # The bench holds a channel's sdata pin at a level, or delays its converter's
            # bits, from phase 0 of `frame` for `count` frames.
            channel, frame, count, value = args
            if frame <= len(self.x0):
                raise SystemExit(f"model: {kind} fault on frame {frame} comes late")
            frames = range(frame, frame + count)
            if kind == "stuck":
                # High: the leading bits are ones, a bad frame. Low: a good frame of code 0.
                (self.bad if value else self.stuck_low)[channel].update(frames)
            elif value > LATE_NS_MAX:
                raise SystemExit(f"model: converter delay {value} ns is beyond one bit late")
            elif value >= LATE_NS_MIN:
                self.late[channel].update(frames)
            elif value > LATE_NS_SAFE:
                raise SystemExit(f"model: converter delay {value} ns is at the sampling instant")
            self.emit(kind, channel, frame, count, value)
        elif kind == "config":
            n, thresh, holdoff, pretrig, window, ctrl, irq_enable = args
            self.at(n, 500)
            for addr, value in ((REG["THRESH"], thresh), (REG["HOLDOFF"], holdoff),
                                (REG["PRETRIG"], pretrig), (REG["WINDOW"], window),
                                (REG["CTRL"], ctrl & CTRL_MODE_MASK),
                                (REG["IRQ_ENABLE"], irq_enable)):
                err, _ = self.apb(True, addr, value, 0xF)
                if err:
                    raise SystemExit(f"model: config value {value:#x} at {addr:#x} refused")
            self.reg_phase = True
            self.emit("config", n, thresh, holdoff, pretrig, window, ctrl, irq_enable)
        elif kind == "arm":
            n, phase = args
            if phase > SAMPLE_PHASE - 10:
                raise SystemExit("model: the bench arms before the sample strobe only")
            self.at(n, phase)
            self.arm(n)
            self.emit("arm", n, phase, len(self.x0), self.status())
        elif kind == "swtrig":
            self.command(CTRL_SW_TRIG, self.state() != STATE_IDLE)
            self.emit("swtrig")
        elif kind == "softreset":
            n, phase = args
            if TAG_PHASE - 12 <= phase <= 400:
                # During the sweep of sample n: the stream up to n - 1, then sample n with
                # the reset landing in its sweep.
                self.at(n, SAMPLE_PHASE - 20)
                self.last_time = (n, phase)
            else:
                self.at(n, phase)
            self.soft_reset(n, phase)
            self.emit("softreset", n, phase)
        elif kind == "live":
            n = args[0]
            self.at(n, 500)
            self.reg_phase = True
            self.emit("live", n, self.live())
        elif kind == "at":
            n = args[0]
            self.at(n, 500)
            self.reg_phase = True
            self.emit("at", n)
        elif kind == "apb":
            write, addr, data, strb = args
            err, value = self.apb(bool(write), addr, data, strb)
            self.emit("apb", write, addr, data, strb, err, value)
        elif kind == "cmd":
            # A command write (ARM or SOFT_RESET) at an edge, nothing after it. It completes
            # two clocks later: an ARM completing by SAMPLE_PHASE - 8 makes sample n a0, one
            # completing at SAMPLE_PHASE + 8 or later the next sample.
            n, phase, command = args
            self.at(n, phase)
            if command == CTRL_ARM:
                if phase + 2 <= SAMPLE_PHASE - 8:
                    self.arm(n)
                elif phase + 2 >= SAMPLE_PHASE + 8:
                    self.arm(n + 1)
                else:
                    raise SystemExit("model: ARM completing next to the sample strobe")
            elif command == CTRL_SOFT_RESET:
                self.soft_reset(n, phase)
            else:
                raise SystemExit(f"model: cmd command {command:#x}")
            self.emit("cmd", n, phase, command)
        elif kind == "statuspoll":
            # STATUS read back to back from phase `phase` of sample n on, across the publish of
            # the result of a window whose last sample is n, while its record still runs; a
            # RESULT_LAG read follows the first STATUS that shows the new result. Every STATUS
            # is the one before the publish or the one after it: the publish changes
            # RESULT_VALID, OUT_OF_RANGE and RESULT_OVERRUN together, nothing else.
            n, phase, count = args
            if len(self.x0) > n:
                raise SystemExit(f"model: statuspoll at sample {n} comes after its sample")
            overrun = self.overrun
            self.at(n, phase, any_phase=True)
            meas = self.done_meas
            if (self.meas is not meas or meas is None or meas.record_done
                    or meas.trig + meas.window - 1 != n or phase >= PEAK_DONE - 8):
                raise SystemExit(f"model: statuspoll at sample {n} without a publish in its "
                                 "sweep, a running record and a start before the publish")
            after = self.status()
            published = STATUS_RESULT_VALID | STATUS_OUT_OF_RANGE | STATUS_RESULT_OVERRUN
            before = (after & ~published) | (overrun << 18)
            _, lag = self.apb(False, REG["RESULT_LAG"], 0, 0)
            self.emit("statuspoll", n, phase, count, before, after, lag)
        elif kind == "endpoll":
            # STATUS read back to back from phase `phase` of sample n on, across the end of a
            # measurement whose record completed before its window, n being the window's last
            # sample. The window counts as done from the clock after win_done, so the
            # measurement ends on the clock peak publishes its result: every STATUS is the one
            # before the end (ACQUIRE, the earlier result) or the one after it (IDLE with the
            # record ready, or ARMED again under AUTO_REARM, with the new result); a
            # RESULT_LAG read follows the first STATUS after the end.
            n, phase, count = args
            if len(self.x0) > n or (n, phase) < self.last_time:
                raise SystemExit(f"model: endpoll at sample {n} comes after its sample")
            self.advance(n - 1)
            meas = self.meas
            if (meas is None or meas.trig is None or meas.trig + meas.window - 1 != n
                    or meas.trig + BUF_DEPTH - 1 - meas.pretrig > n
                    or not TAG_PHASE + 8 <= phase < PEAK_DONE - 8):
                raise SystemExit(f"model: endpoll at sample {n} without a measurement ending "
                                 "by its window there, or not starting before its end")
            overrun = self.overrun
            before = self.status()
            self.at(n, phase, any_phase=True)
            if self.meas is meas:
                raise SystemExit(f"model: endpoll at sample {n}: the measurement goes on")
            after = self.status()
            _, lag = self.apb(False, REG["RESULT_LAG"], 0, 0)
            assert before & STATUS_RESULT_OVERRUN == overrun << 18
            self.emit("endpoll", n, phase, count, before, after, lag)
        elif kind == "softresetat":
            # SOFT_RESET written to complete on the edge of phase `phase` of sample n, the last
            # sample of a running measurement's window, while its record still runs. STATUS
            # shows it from the next clock: a publish from then on is no new result (no
            # RESULT cause, no overrun), whether or not the pulse, 1 to 3 clocks after the
            # write, comes in time to stop it; the results are cleared either way.
            n, phase = args
            if (n, phase) < self.last_time:
                raise SystemExit(f"model: plan goes back in time to sample {n} phase {phase}")
            self.last_time = (n, phase)
            self.advance(n - 1)
            meas = self.meas
            if (meas is None or meas.trig is None or meas.trig + meas.window - 1 != n
                    or meas.trig + BUF_DEPTH - 1 - meas.pretrig <= n
                    or not CORR_STROBE + 12 <= phase <= PEAK_DONE + 12):
                raise SystemExit(f"model: softresetat at sample {n} phase {phase} away from "
                                 "the publish of a running measurement")
            self.step(result_dropped=phase < PEAK_DONE)
            self.soft_reset(n, phase)
            self.emit("softresetat", n, phase)
        elif kind == "armb2b":
            # ARM and, back to back with it, a write that the lock must refuse.
            n, phase, addr, data = args
            self.at(n, phase)
            self.arm(n)
            err, _ = self.apb(True, addr, data, 0xF)
            self.emit("armb2b", n, phase, addr, data, err, len(self.x0), self.status())
        elif kind == "b2b":
            # A command write (ARM or SOFT_RESET) at an edge and, back to back with it, any
            # access; the register values after both.
            n, phase, command, write, addr, data, strb = args
            self.at(n, phase)
            # A read returns the values held at the clock of its setup phase, the clock on
            # which the command is registered: the registers before it. The readback rules
            # and STATUS count from that clock, so BUF_DATA and CORR_DATA are judged after
            # it and STATUS shows the command's view of the registers before it.
            held = None
            if not write and addr not in (REG["BUF_DATA"], REG["CORR_DATA"]):
                held = self.read_value(addr)
                if addr == REG["STATUS"]:
                    held = status_after_command(held, command,
                                                self.state() == STATE_IDLE)
            if command == CTRL_ARM:
                self.arm(n if phase < SAMPLE_PHASE - 8 else n + 1)
            elif command == CTRL_SOFT_RESET:
                self.soft_reset(n, phase)
            else:
                raise SystemExit(f"model: b2b command {command:#x}")
            err, value = self.apb(bool(write), addr, data, strb)
            if held is not None and not err:
                value = held
            self.emit("b2b", n, phase, command, write, addr, data, strb, err, value,
                      len(self.x0), self.status())
        elif kind == "abort":
            n, phase = args
            self.abort(n, phase)
            self.emit("abort", n, phase)
        elif kind == "irqpin":
            self.emit("irqpin", int((self.irq_status & self.irq_enable) != 0))
        elif kind == "tally":
            tally = self.tally
            self.emit("tally", tally["trig"], tally["done"], tally["result"], tally["err0"],
                      tally["err1"])
        elif kind == "tone":
            pass
        elif kind == "measure":
            self.measure(int(op[1], 0), int(op[2], 0), int(op[3], 0))
        elif kind == "end":
            pass
        else:
            raise SystemExit(f"model: unknown op {kind}")

    def hard_reset_at(self, n, phase):
        """The stream up to a hard reset at the edge of phase `phase` in period n: a sample
        in its sweep when the reset comes keeps what happened before it."""
        if TAG_PHASE - 12 <= phase <= 400:
            self.at(n, SAMPLE_PHASE - 20)
            self.last_time = (n, phase)
            if phase >= TAG_PHASE + 12:
                if self.hazard(n, phase):
                    raise SystemExit(f"model: hard reset at sample {n} phase {phase} on the "
                                     "clocks of a record, result or measurement end")
                self.step(result_dropped=phase < PEAK_DONE)
            elif phase > SAMPLE_PHASE - 8:
                raise SystemExit(f"model: hard reset at phase {phase}, on the sample strobe")
        else:
            self.at(n, phase)

    def measure(self, case_id, gen_delay, dump):
        meas = self.meas
        if meas is None:
            raise SystemExit(f"model: case {case_id} measures with nothing armed")
        while self.meas is meas:
            self.step()
        end = meas.end
        self.last_time = (end, 1000)
        status = self.status()
        irq_status = self.irq_status
        irq = int((irq_status & self.irq_enable) != 0)
        lag, value, prev_value, next_value, oor = meas.peak
        self.results.append({"case": case_id, "a0": meas.a0, "trig": meas.trig, "end": end,
                             "lag": lag, "delay": gen_delay, "corr": meas.corr})
        self.emit("measure", case_id, gen_delay, dump, meas.a0, meas.trig, meas.first,
                  meas.window, lag, value, prev_value, next_value, oor, status, irq_status,
                  irq)
        self.emit("corr", *meas.corr)
        self.emit("rec", *meas.record)
        # The bench reads RESULT_LAG, clears IRQ_STATUS and the sticky bits and reads the
        # correlation and the record back with both indexes ending at 0.
        self.unread = False
        self.irq_status = 0
        self.sticky = 0
        self.overrun = 0
        self.buf_index = 0
        self.corr_index = 0
        for n in range(end + 1, min(end + READBACK_PERIODS, len(self.code0))):
            if n in self.bad[0] or n in self.bad[1]:
                raise SystemExit(f"model: bad frame {n} inside the readback of case {case_id}")
        self.pending_clear_after = end + READBACK_PERIODS


def parse_plan(path):
    ops = []
    with open(path) as plan:
        for line in plan:
            line = line.split("#", 1)[0].strip()
            if line:
                ops.append(line.split())
    return ops


def read_wave(path):
    tokens = []
    with open(path) as wave:
        for line in wave:
            line = line.split("//", 1)[0]
            tokens.extend(int(t, 16) for t in line.split())
    return np.array(tokens, dtype=np.int64)


def run_model(ops, wave):
    model = Model(wave)
    model.run(ops)
    return model


def fft_check(ops, dump_dir):
    """Peak bin of each channel's record spectrum at the tone's frequency."""
    failures = 0
    tones = [op for op in ops if op[0] == "tone"]
    if not tones:
        print("FAIL no tone case in the plan")
        return 1
    for op in tones:
        case_id, freq0, freq1 = int(op[1], 0), float(op[2]), float(op[3])
        path = f"{dump_dir}/record_{case_id}.hex"
        try:
            words = [int(t, 16) for t in open(path).read().split()]
        except OSError:
            print(f"FAIL case {case_id}: no record dump {path}")
            failures += 1
            continue
        if len(words) != BUF_DEPTH:
            print(f"FAIL case {case_id}: record dump has {len(words)} words")
            failures += 1
            continue
        data = np.array(words, dtype=np.int64)
        channels = [((data & 0xFF) ^ 0x80) - 0x80, (((data >> 8) & 0xFF) ^ 0x80) - 0x80]
        for channel, freq in ((0, freq0), (1, freq1)):
            samples = channels[channel].astype(float)
            spectrum = np.abs(np.fft.rfft((samples - samples.mean()) * np.hanning(BUF_DEPTH)))
            got = int(np.argmax(spectrum[1:])) + 1
            want = int(round(freq * BUF_DEPTH / SAMPLE_RATE))
            verdict = "PASS" if got == want else "FAIL"
            failures += got != want
            print(f"{verdict} case {case_id} channel {channel}: tone {freq:.1f} Hz, "
                  f"peak bin {got}, expected bin {want}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("plan")
    parser.add_argument("--wave", help="waveform of the plan (hex tokens {code1, code0})")
    parser.add_argument("--out", help="expected-value file for the bench")
    parser.add_argument("--fft", metavar="DIR", help="check the tone records dumped in DIR")
    args = parser.parse_args()
    ops = parse_plan(args.plan)
    if args.fft:
        return fft_check(ops, args.fft)
    model = run_model(ops, read_wave(args.wave))
    with open(args.out, "w") as out:
        out.write("\n".join(model.out) + "\n")
    for result in model.results:
        print(f"case {result['case']}: a0 {result['a0']} T {result['trig']} end "
              f"{result['end']} lag {result['lag']} generated delay {result['delay']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
