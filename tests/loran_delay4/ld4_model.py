#!/usr/bin/env python3
"""Reference model of loran_delay4, written from its specification (doc/loran_delay4.rst).

interpolate() is the parabolic peak interpolation of section 6, bit for bit. Model reads a
test plan and its four-channel waveform (tests/cases/loran_delay4), walks the sample stream
in time order and writes the plan again with every expected value filled in, for the
top-level bench; what is the same per channel or pair comes from loran_delay's model.
With --self-test it checks interpolate() against the worked examples of section 6.8.
"""
import argparse
import os
import random
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import loran_model as lm  # noqa: E402

FRAC_BITS = 16
NS_PER_SAMPLE = 22720
MAX_LAG = 146


def interpolate(k, a, b, c, ns_per_sample=NS_PER_SAMPLE):
    """Section 6.2: k + d from R[k-1] = a, R[k] = b, R[k+1] = c, with d rounded to the
    nearest 2^-16 sample and the delay in ns rounded to the nearest integer, both ties away
    from zero on the magnitude."""
    oor = int(abs(k) == MAX_LAG)
    u = b - a
    v = b - c
    flat = int(not oor and u + v <= 0)
    delta = 0
    if not oor and not flat:
        numer = abs(u - v)
        denom = 2 * (u + v)
        q1 = (numer << (FRAC_BITS + 1)) // denom
        mag = (q1 + 1) >> 1
        delta = -mag if u < v else mag
    frac = k * (1 << FRAC_BITS) + delta
    ns_mag = (abs(frac) * ns_per_sample + (1 << (FRAC_BITS - 1))) >> FRAC_BITS
    ns = -ns_mag if frac < 0 else ns_mag
    return {"lag": k, "value": b, "prev": a, "next": c, "delta": delta, "frac": frac,
            "ns": ns, "oor": oor, "flat": flat}


# Section 6.8: k, a, b, c, d, L, ns, OOR, FLAT.
WORKED_EXAMPLES = (
    (12, 9000, 10000, 7000, -16384, 770048, 266960, 0, 0),
    (-40, 500, 500, 100, -32768, -2654208, -920160, 0, 0),
    (3, 100, 500, 500, 32768, 229376, 79520, 0, 0),
    (5, 1, 3, 0, -6554, 321126, 111328, 0, 0),
    (7, -20, 100, -20, 0, 458752, 159040, 0, 0),
    (0, 34463, 100000, 34465, 1, 1, 0, 0, 0),
    (0, 0, 0, 0, 0, 0, 0, 0, 1),
    (146, 5000, 8000, 0, 0, 9568256, 3317120, 1, 0),
)


def self_test():
    failures = 0
    for row in WORKED_EXAMPLES:
        k, a, b, c, delta, frac, ns, oor, flat = row
        got = interpolate(k, a, b, c)
        want = {"lag": k, "value": b, "prev": a, "next": c, "delta": delta, "frac": frac,
                "ns": ns, "oor": oor, "flat": flat}
        verdict = "PASS" if got == want else "FAIL"
        failures += got != want
        print(f"{verdict} 6.8 row k={k} a={a} b={b} c={c}: {got}")
    # Ties: d of +0.5 unit (row 6, above); ns of L = +-512 is +-177.5, rounded to +-178.
    # u - v = +-2046 over u + v = 2^17 gives Q1 = 1023, d = +-512 at k = 0.
    for a, c, frac, ns in ((33441, 35487, 512, 178), (35487, 33441, -512, -178)):
        got = interpolate(0, a, 100000, c)
        verdict = "PASS" if (got["frac"], got["ns"]) == (frac, ns) else "FAIL"
        failures += verdict == "FAIL"
        print(f"{verdict} 6.8 ns tie L={got['frac']}: ns {got['ns']}, expected L={frac} "
              f"ns {ns}")
    # Register words of 6.8.
    for value, word in ((-16384, 0xFFFFC000), (-2654208, 0xFFD78000), (-920160, 0xFFF1F5A0)):
        got = value & 0xFFFFFFFF
        verdict = "PASS" if got == word else "FAIL"
        failures += got != word
        print(f"{verdict} 6.8 word {value} = {got:#010x}, expected {word:#010x}")
    # Exchanging the two channels of a pair (a and c swap) negates d exactly.
    for k, a, b, c, *_ in WORKED_EXAMPLES:
        if abs(k) != MAX_LAG:
            left, right = interpolate(k, a, b, c), interpolate(k, c, b, a)
            if left["delta"] != -right["delta"]:
                failures += 1
                print(f"FAIL symmetry k={k}: d {left['delta']} against {right['delta']}")
    # The divider's extra quotient bit against exact rational rounding, ties away from zero.
    rng = random.Random(8)
    for _ in range(20000):
        b = rng.randint(-2**25, 2**25 - 1)
        a, c = b - rng.choice((0, 1, 2, rng.randint(0, 2**25))), b - rng.randint(0, 2**25)
        k = rng.randint(-MAX_LAG + 1, MAX_LAG - 1)
        got = interpolate(k, a, b, c)
        u, v = b - a, b - c
        exact = Fraction(u - v, 2 * (u + v)) if u + v > 0 else Fraction(0)
        mag = int(abs(exact) * 2**FRAC_BITS + Fraction(1, 2))
        want = -mag if exact < 0 else mag
        ns_exact = abs(Fraction(got["frac"] * NS_PER_SAMPLE, 2**FRAC_BITS))
        ns_want = int(ns_exact + Fraction(1, 2)) * (-1 if got["frac"] < 0 else 1)
        if got["delta"] != want or got["ns"] != ns_want or abs(want) > 2**15:
            failures += 1
            print(f"FAIL exact rounding k={k} a={a} b={b} c={c}: d {got['delta']} ns "
                  f"{got['ns']}, expected d {want} ns {ns_want}")
            break
    print("FAIL self-test" if failures else "PASS self-test")
    return 1 if failures else 0


# ---- the block --------------------------------------------------------------------------
NUM_CHANNELS = 4
NUM_PAIRS = 3
CORR_ENTRIES = NUM_PAIRS * lm.NUM_LAGS  # CORR_INDEX 0..878
INTERP_CLOCKS = 68  # ld4_interp done after the peak done (section 6.6)
READY_CLOCK = 66  # ld4_interp ready, meas_ctrl's win_done (section 7)
# Clocks of a period as edge phases, in the convention of loran_delay's model: the results
# publish on PUBLISH, an abort pulse before it drops them; meas_ctrl counts the window done
# from the clock after READY, so a measurement whose record is complete ends on PUBLISH.
PUBLISH = lm.PEAK_DONE + INTERP_CLOCKS
READY = lm.PEAK_DONE + READY_CLOCK
HAZARD_CLOCKS = 6  # outcome of a pulse this close to a measurement's end turns on one clock
SHOW_DELAY = 1  # STATUS shows an accepted command from the edge after its write (section 8.2)
REG_PHASE = lm.REG_PHASE
QUIET_LOW, QUIET_HIGH = lm.SAMPLE_PHASE - 8, PUBLISH + 12  # no timed op in between but abort
IDLE_MAX = 64  # idle clocks in a register visit: the visit stays clear of the next strobe

REG = dict(lm.REG, LIVE_HI=0x050, CONFIG=0x054)
PAIR_BASE, PAIR_STRIDE = 0x080, 0x020
PAIR_FIELDS = ("LAG", "VALUE", "PREV", "NEXT", "FRAC", "NS", "DELTA", "FLAGS")
for _pair in range(1, NUM_PAIRS + 1):
    for _index, _field in enumerate(PAIR_FIELDS):
        REG[f"P{_pair}_{_field}"] = PAIR_BASE + PAIR_STRIDE * (_pair - 1) + 4 * _index
LAG_ALIASES = {REG["RESULT_LAG"]} | {REG[f"P{p}_LAG"] for p in range(1, NUM_PAIRS + 1)}
WRITABLE = {REG[name] for name in ("CTRL", "STATUS", "IRQ_ENABLE", "IRQ_STATUS", "THRESH",
                                   "HOLDOFF", "PRETRIG", "WINDOW", "BUF_INDEX", "CORR_INDEX")}
ID_VALUE = 0x4C340100
CTRL_RESET = 0xF00
CTRL_MODE_MASK = 0xF10  # AUTO_REARM and CH_EN; the command bits read 0
ERR_BIT = (16, 17, 19, 20)  # STATUS.ADCc_ERR
OVERRUN_BIT = 18
STICKY_MASK = sum(1 << b for b in ERR_BIT) | (1 << OVERRUN_BIT)
COMMANDS = (lm.CTRL_SOFT_RESET, lm.CTRL_ABORT, lm.CTRL_ARM, lm.CTRL_SW_TRIG)  # first one acts
ZERO_RESULT = dict.fromkeys(("lag", "value", "prev", "next", "delta", "frac", "ns", "oor",
                             "flat"), 0)


def config_word(sample_div):
    return (20 * sample_div) | (FRAC_BITS << 16) | (NUM_CHANNELS << 24)


def lane_word(samples):
    """Samples of the four channels of one instant, channel c in bits 8c+7:8c."""
    return sum((int(value) & 0xFF) << (8 * c) for c, value in enumerate(samples))


class Model:
    """Walks the four-channel sample stream of each segment (hard reset to hard reset)."""

    def __init__(self, wave, sample_div=lm.SAMPLE_DIV):
        self.wave = wave
        self.sample_div = sample_div
        self.ns_per_sample = 20 * sample_div
        self.out = []
        self.cases = []
        self.total = 0
        self.last_time = (0, 0)

    # ---- hard reset -------------------------------------------------------------------
    def hard_reset(self, offset, length):
        tokens = [int(t) for t in self.wave[offset:offset + length]]
        self.codes = [[(t >> (12 * c)) & 0xFFF for t in tokens] for c in range(NUM_CHANNELS)]
        self.bad = [set() for _ in range(NUM_CHANNELS)]
        self.x = [[] for _ in range(NUM_CHANNELS)]
        self.base = [0] * NUM_CHANNELS
        self.active = [False] * NUM_CHANNELS
        self.base_hist = [[] for _ in range(NUM_CHANNELS)]
        self.prev = [0] * NUM_CHANNELS
        self.prime_start = 0
        self.thresh, self.ctrl = lm.THRESH_RESET, CTRL_RESET
        self.holdoff, self.pretrig, self.window = 0, lm.PRETRIG_RESET, lm.WINDOW_RESET
        self.irq_enable = self.irq_status = self.sticky = 0
        self.unread = False
        self.buf_index = self.corr_index = 0
        self.meas = self.done_meas = self.rec_meas = None
        self.result_valid = self.rec_valid = self.triggered = False
        self.first_ch = self.trig_time = 0
        self.published = [dict(ZERO_RESULT) for _ in range(NUM_PAIRS)]
        self.reg_phase = False
        self.pending_clear_after = None
        self.last_time = (0, 0)

    def count(self):
        return len(self.x[0])

    # ---- one tagged sample -----------------------------------------------------------
    def step(self, result_dropped=False, result_masked=False):
        """One tagged sample. A window's end publishes its results unless `result_dropped`;
        with `result_masked` STATUS shows RESULT_VALID 0 on the publish clock."""
        n = self.count()
        if n >= len(self.codes[0]):
            raise SystemExit(f"model: sample {n} is past the end of the waveform")
        level, hyst, shift = lm.thresh_fields(self.thresh)
        err_bits = 0
        rise_mask = 0
        for c in range(NUM_CHANNELS):
            if n in self.bad[c]:
                err_bits |= 1 << c
            else:
                self.prev[c] = lm.code_to_sample(self.codes[c][n])
            value = self.prev[c]
            self.x[c].append(value)
            # spec.rst 5.1 per channel: Q8.8 baseline, detector with hysteresis.
            diff = value * 256 - self.base[c]
            limit = (level - hyst) if self.active[c] else level
            now_active = abs(diff) >= limit * 256
            rise_mask |= int(now_active and not self.active[c]) << c
            if not now_active:
                self.base[c] += diff >> shift
            self.active[c] = now_active
            self.base_hist[c].append(self.base[c])
        if err_bits:
            self.sticky |= sum(1 << ERR_BIT[c] for c in range(NUM_CHANNELS) if err_bits >> c & 1)
            self.irq_status |= lm.IRQ_ADC_ERR
        meas = self.meas
        if meas is None:
            return
        if meas.trig is None:
            first = rise_mask & meas.ch_en
            if n >= meas.enable and (meas.sw_req or first):
                meas.trig, meas.first, meas.sw_req = n, first, False
                meas.end = max(n + meas.window - 1, n + lm.BUF_DEPTH - 1 - meas.pretrig)
                self.triggered, self.first_ch, self.trig_time = True, first, n
                self.irq_status |= lm.IRQ_TRIG
        if meas.trig is None:
            return
        trig = meas.trig
        if n == trig + lm.BUF_DEPTH - 1 - meas.pretrig:
            first_sample = trig - meas.pretrig
            meas.record = [lane_word([self.x[c][first_sample + i] for c in range(NUM_CHANNELS)])
                           for i in range(lm.BUF_DEPTH)]
            meas.record_done = True
            self.rec_meas, self.rec_valid = meas, True
            self.irq_status |= lm.IRQ_RECORD
        if n == trig + meas.window - 1 and not result_dropped:
            self.publish(meas, new=not result_masked)
        if meas.record_done and meas.result_done:
            self.end_measurement(meas, n)

    def end_measurement(self, meas, n):
        """Record and results both done in sample n: the measurement ends (section 7; with the
        record complete first, on the publish clock), straight into ARMED under AUTO_REARM."""
        self.meas = None
        if self.ctrl & lm.CTRL_AUTO_REARM:
            self.meas = lm.Measurement(n + 1, self.holdoff, self.pretrig, self.window,
                                       self.ch_en(), self.prime_start)
            self.meas.sw_req = meas.sw_req
            self.rec_valid = False

    def publish(self, meas, new=True):
        """The three correlations, peaks and interpolations of a window (sections 4.3, 6).
        The result registers take the set; it is a new set (unread, overrun over an unread
        one, RESULT cause, RESULT_VALID) only when `new`: STATUS shows RESULT_VALID on the
        publish clock (section 8.5)."""
        meas.corr, meas.results = [], []
        for pair in range(1, NUM_PAIRS + 1):
            corr = lm.correlate(self.x[0], self.x[pair], meas.trig, meas.window)
            lag, value, prev_value, next_value, oor = lm.peak(corr)
            result = interpolate(lag, prev_value, value, next_value, self.ns_per_sample)
            assert result["oor"] == oor
            meas.corr.append(corr)
            meas.results.append(result)
        meas.result_done = True
        self.published = meas.results
        if not new:
            return
        if self.unread:
            self.sticky |= 1 << OVERRUN_BIT
        self.unread = True
        self.done_meas, self.result_valid = meas, True
        self.irq_status |= lm.IRQ_RESULT

    def advance(self, last):
        while self.count() <= last:
            self.step()

    def at(self, n, phase, timed=False):
        """Bring the stream to the edge of phase `phase` in period n."""
        self.check_time(n, phase, timed)
        self.reg_phase = False
        self.advance(n if phase > lm.TAG_PHASE else n - 1)

    def check_time(self, n, phase, timed):
        if (n, phase) < self.last_time:
            raise SystemExit(f"model: plan goes back in time to sample {n} phase {phase}")
        if self.pending_clear_after is not None and n < self.pending_clear_after:
            raise SystemExit(f"model: op at sample {n} overlaps the readback before "
                             f"{self.pending_clear_after}")
        if not timed and QUIET_LOW <= phase <= QUIET_HIGH:
            raise SystemExit(f"model: phase {phase} is too close to the strobe, sweep or publish")
        if phase >= self.sample_div:
            raise SystemExit(f"model: phase {phase} is past the period")
        self.last_time = (n, phase)

    # ---- register values -------------------------------------------------------------
    def ch_en(self):
        return (self.ctrl >> 8) & 0xF

    def state(self):
        meas = self.meas
        if meas is None:
            return lm.STATE_IDLE
        if meas.trig is not None:
            return lm.STATE_ACQUIRE
        return lm.STATE_WAIT_TRIG if self.count() >= meas.enable else lm.STATE_ARMED

    def status(self):
        state = self.state()
        armed = state != lm.STATE_IDLE
        oor = any(result["oor"] for result in self.published)
        primed = self.count() >= self.prime_start + lm.PRIME_SAMPLES
        return (state | int(armed) << 2 | int(self.triggered) << 3 | (self.first_ch & 3) << 4
                | int(self.result_valid) << 6 | int(self.result_valid and oor) << 7
                | int(self.rec_valid and not armed) << 8 | int(primed) << 9
                | self.first_ch << 12 | self.sticky)

    def live(self, first_channel):
        n = self.count() - 1
        if n < 0:
            return 0
        pair = (first_channel, first_channel + 1)
        return (lane_word([self.x[c][n] for c in pair])
                | lane_word([self.base_hist[c][n] >> 8 for c in pair]) << 16)

    def pair_value(self, addr):
        pair, field = divmod(addr - PAIR_BASE, PAIR_STRIDE)
        result = self.published[pair]
        field = PAIR_FIELDS[field // 4]
        if field == "FLAGS":
            return result["oor"] | result["flat"] << 1
        key = {"LAG": "lag", "VALUE": "value", "PREV": "prev", "NEXT": "next", "FRAC": "frac",
               "NS": "ns", "DELTA": "delta"}[field]
        return lm.u32(result[key])

    def read_value(self, addr):
        """Value of a read; None when the read is refused."""
        armed = self.state() != lm.STATE_IDLE
        if PAIR_BASE <= addr < PAIR_BASE + NUM_PAIRS * PAIR_STRIDE:
            return self.pair_value(addr)
        first = self.published[0]
        names = ("ID", "CTRL", "STATUS", "IRQ_ENABLE", "IRQ_STATUS", "THRESH", "HOLDOFF",
                 "PRETRIG", "WINDOW", "RESULT_LAG", "PEAK_VALUE", "PEAK_PREV", "PEAK_NEXT",
                 "TRIG_TIME", "SAMPLE_COUNT", "LIVE", "BUF_INDEX", "CORR_INDEX", "LIVE_HI",
                 "CONFIG")
        words = (ID_VALUE, self.ctrl & CTRL_MODE_MASK, self.status(), self.irq_enable,
                 self.irq_status, self.thresh, self.holdoff, self.pretrig, self.window,
                 first["lag"], first["value"], first["prev"], first["next"], self.trig_time,
                 self.count(), self.live(0), self.buf_index, self.corr_index, self.live(2),
                 config_word(self.sample_div))
        values = {REG[name]: lm.u32(word) for name, word in zip(names, words)}
        if addr in values:
            return values[addr]
        # Readback: refused while armed and when there is nothing to read (section 8.4).
        if addr == REG["BUF_DATA"] and self.rec_valid and not armed:
            return self.rec_meas.record[self.buf_index]
        if addr == REG["CORR_DATA"] and self.result_valid and not armed:
            pair, kk = divmod(self.corr_index, lm.NUM_LAGS)
            return lm.u32(self.done_meas.corr[pair][kk])
        return None

    def mapped(self, addr):
        return addr & 3 == 0 and (addr in REG.values())

    def apb(self, write, addr, data, strb):
        """Expected (error, read value) of one access; applies its effect (section 8.4)."""
        if not self.mapped(addr):
            return 1, 0
        if not write:
            value = self.read_value(addr)
            if value is None:
                return 1, 0
            # Reads with an effect: the readback indexes advance, a LAG read takes the set.
            steps = {REG["BUF_DATA"]: ("buf_index", lm.BUF_DEPTH),
                     REG["CORR_DATA"]: ("corr_index", CORR_ENTRIES)}
            if addr in steps:
                name, size = steps[addr]
                setattr(self, name, (getattr(self, name) + 1) % size)
            self.unread = self.unread and addr not in LAG_ALIASES
            return 0, value
        if addr not in WRITABLE:
            return 1, 0
        lanes = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
        armed = self.state() != lm.STATE_IDLE
        names = {REG["THRESH"]: "thresh", REG["HOLDOFF"]: "holdoff", REG["PRETRIG"]: "pretrig",
                 REG["WINDOW"]: "window", REG["BUF_INDEX"]: "buf_index",
                 REG["CORR_INDEX"]: "corr_index"}
        if addr in names:
            merged = (getattr(self, names[addr]) & ~lanes) | (data & lanes)
            level, hyst, _ = lm.thresh_fields(merged)
            refused = {
                "thresh": armed or level == 0 or hyst >= level,
                "holdoff": armed,
                "pretrig": armed or merged >= lm.BUF_DEPTH,
                "window": armed or merged == 0 or merged > lm.WINDOW_MAX,
                "buf_index": merged >= lm.BUF_DEPTH,
                "corr_index": merged >= CORR_ENTRIES,
            }[names[addr]]
            if refused:
                return 1, 0
            masks = {"thresh": 0xFFFFF, "holdoff": 0xFFFF}
            setattr(self, names[addr], merged & masks.get(names[addr], 0xFFFFFFFF))
        elif addr == REG["IRQ_ENABLE"]:
            self.irq_enable = ((self.irq_enable & ~lanes) | (data & lanes)) & 0xF
        elif addr == REG["IRQ_STATUS"]:
            self.irq_status &= ~(data & lanes & 0xF)
        elif addr == REG["STATUS"]:
            self.sticky &= ~(data & lanes & STICKY_MASK)
        elif addr == REG["CTRL"]:
            self.ctrl = ((self.ctrl & ~lanes) | (data & lanes)) & CTRL_MODE_MASK
            acting = [command for command in COMMANDS if data & command] if strb & 1 else []
            if acting:
                self.command(acting[0], armed)
        return 0, 0

    def command(self, command, armed):
        if command in (lm.CTRL_ARM, lm.CTRL_SOFT_RESET):
            if not self.reg_phase:
                raise SystemExit("model: ARM and SOFT_RESET outside a register visit go "
                                 "through the arm and softreset ops")
            n = self.last_time[0]
            if command == lm.CTRL_ARM:
                self.arm(n + 1)
            else:
                self.soft_reset(n, REG_PHASE)
        elif command == lm.CTRL_ABORT:
            # STATUS and the register rules follow an accepted ABORT from the clock after
            # its write (section 8.2), as they do ARM and SOFT_RESET.
            if armed:
                self.meas = None
                self.rec_valid = self.result_valid = False
        elif armed and self.meas is not None:
            self.meas.sw_req = True

    def arm(self, a0):
        if self.state() != lm.STATE_IDLE:
            return
        self.meas = lm.Measurement(a0, self.holdoff, self.pretrig, self.window, self.ch_en(),
                                   self.prime_start)
        self.triggered = self.result_valid = self.rec_valid = False

    def soft_reset(self, n, phase):
        """SOFT_RESET completing at (n, phase): in the frame it cuts sample n (all four
        channels repeat their previous sample), after the publish the next sample is n + 1."""
        if phase < QUIET_LOW:
            first = n
            for bad in self.bad:
                bad.add(n)
        elif phase > QUIET_HIGH:
            first = n + 1
        else:
            raise SystemExit(f"model: soft reset at phase {phase}, in the sweep")
        self.base = [0] * NUM_CHANNELS
        self.active = [False] * NUM_CHANNELS
        self.prime_start = first
        self.meas = None
        self.result_valid = self.rec_valid = self.triggered = False
        self.first_ch = self.trig_time = 0
        self.published = [dict(ZERO_RESULT) for _ in range(NUM_PAIRS)]
        self.unread = False

    def abort(self, n, phase):
        """ABORT completing on the edge of phase `phase` in period n: its pulse reaches the
        datapath ABORT_REACH clocks later."""
        self.check_time(n, phase, timed=True)
        self.reg_phase = False
        self.advance(n - 1)
        clock = phase + lm.ABORT_REACH
        meas = self.meas
        if clock > lm.TRIG_LAST_DROP:
            trig = n if meas is None or meas.trig is None else meas.trig
            if meas is not None:
                record_end = trig + lm.BUF_DEPTH - 1 - meas.pretrig
                window_end = trig + meas.window - 1
                if n == record_end and clock < lm.RECORD_WRITE + 8:
                    raise SystemExit("model: abort on the clocks of the record's last write")
                if n == window_end and n >= record_end and (
                        min(abs(clock - READY), abs(clock - PUBLISH)) <= HAZARD_CLOCKS):
                    raise SystemExit("model: abort on the clocks of a measurement's end")
            # An abort pulse on the publish clock or later is too late to drop the publish;
            # STATUS shows the ABORT from the edge after its write, so a write completing on
            # ready's clock or the next leaves the publish with RESULT_VALID 0 (8.5).
            self.step(result_dropped=clock < PUBLISH,
                      result_masked=phase + SHOW_DELAY <= PUBLISH)
        self.command(lm.CTRL_ABORT, self.state() != lm.STATE_IDLE)

    # ---- the plan --------------------------------------------------------------------
    def emit(self, *fields):
        self.out.append(" ".join(f if isinstance(f, str) else f"{lm.u32(f):x}" for f in fields))

    def run(self, ops):
        for op in ops:
            self.run_op(op)
        self.total += self.count() + 2 * lm.READBACK_PERIODS + 300
        self.out.insert(0, f"limit {int(self.total * self.sample_div * 1.3):x}")
        self.emit("end")

    def run_op(self, op):
        kind = op[0]
        args = [int(a, 0) for a in op[1:]] if kind not in ("mode", "tone") else []
        if kind == "mode":
            self.emit("mode", int(op[1] == "stats"))
        elif kind == "segment":
            offset, length = args
            self.hard_reset(offset, length)
            self.emit("segment", offset, length)
        elif kind == "hardreset":
            n, phase, low, offset, length = args
            self.at(n, phase)
            self.total += self.count() + 2 * lm.READBACK_PERIODS
            self.hard_reset(offset, length)
            self.emit("hardreset", n, phase, low, offset, length)
        elif kind == "badlead":
            channel, frame, pattern = args
            if frame < self.count():
                raise SystemExit(f"model: leading-bit fault on frame {frame} comes late")
            if pattern & ((1 << lm.LEAD_BITS) - 1):
                self.bad[channel].add(frame)
            self.emit("badlead", channel, frame, pattern)
        elif kind == "config":
            n, thresh, holdoff, pretrig, window, ctrl, irq_enable = args
            self.at(n, REG_PHASE)
            for name, value in (("THRESH", thresh), ("HOLDOFF", holdoff), ("PRETRIG", pretrig),
                                ("WINDOW", window), ("CTRL", ctrl & CTRL_MODE_MASK),
                                ("IRQ_ENABLE", irq_enable)):
                if self.apb(True, REG[name], value, 0xF)[0]:
                    raise SystemExit(f"model: config value {value:#x} of {name} refused")
            self.reg_phase = True
            self.emit("config", n, thresh, holdoff, pretrig, window, ctrl, irq_enable)
        elif kind == "arm":
            n, phase = args
            if phase >= QUIET_LOW:
                raise SystemExit("model: the bench arms before the sample strobe only")
            self.at(n, phase)
            self.arm(n)
            self.emit("arm", n, phase)
        elif kind == "swtrig":
            self.command(lm.CTRL_SW_TRIG, self.state() != lm.STATE_IDLE)
            self.emit("swtrig")
        elif kind == "softreset":
            n, phase = args
            self.at(n, phase)
            self.soft_reset(n, phase)
            self.emit("softreset", n, phase)
        elif kind == "abort":
            n, phase = args
            self.abort(n, phase)
            self.emit("abort", n, phase)
        elif kind == "at":
            self.at(args[0], REG_PHASE)
            self.reg_phase = True
            self.emit("at", args[0])
        elif kind == "idle":
            if not self.reg_phase or not 0 < args[0] <= IDLE_MAX:
                raise SystemExit("model: idle clocks belong in a register visit, at most "
                                 f"{IDLE_MAX}")
            self.emit("idle", args[0])
        elif kind == "poll":
            self.poll(*args)
        elif kind == "apb":
            write, addr, data, strb = args
            err, value = self.apb(bool(write), addr, data, strb)
            self.emit("apb", write, addr, data, strb, err, value)
        elif kind == "measure":
            self.measure(*args)
        elif kind == "end":
            pass
        elif kind == "tone":
            pass  # read by the spectrum check of the dumped records
        else:
            raise SystemExit(f"model: unknown op {kind}")

    def poll(self, n, phase, count):
        """STATUS read `count` times back to back from the edge of phase `phase` in period n,
        the period whose sweep ends the window: the words before and after the publish
        (RESULT_VALID rises with the results, 2 clocks after ready, section 7; a measurement
        whose record is complete ends on that clock too), and the new RESULT_LAG, which the
        bench reads after the first word with RESULT_VALID."""
        self.check_time(n, phase, timed=True)
        self.reg_phase = False
        last = phase + 2 * (count + 1)
        if not (phase < READY - 2 and last > PUBLISH + 2 and last < self.sample_div):
            raise SystemExit(f"model: poll of sample {n} from phase {phase} does not span "
                             "ready and the publish within the period")
        self.advance(n - 1)
        meas = self.meas
        self.step(result_dropped=True)
        if (meas is None or meas is not self.meas or meas.trig is None
                or n != meas.trig + meas.window - 1):
            raise SystemExit(f"model: no publish in sample {n} of the running measurement")
        before = self.status()
        self.publish(meas)
        if meas.record_done:
            self.end_measurement(meas, n)
        after = self.status()
        self.unread = False
        self.last_time = (n, last)
        self.emit("poll", n, phase, count, PUBLISH, before, after, self.published[0]["lag"])

    def measure(self, case_id, dump, *true_delays):
        """Run to the end of the armed measurement; the bench reads every result, the
        correlations and the record back, then clears the interrupts and sticky bits."""
        meas = self.meas
        if meas is None or len(true_delays) != NUM_PAIRS:
            raise SystemExit(f"model: case {case_id} measures with nothing armed")
        while self.meas is meas:
            self.step()
        if self.meas is not None:
            raise SystemExit(f"model: case {case_id} re-arms; the bench reads back in IDLE")
        end = meas.end
        self.last_time = (end, REG_PHASE)
        irq = int(self.irq_status & self.irq_enable != 0)
        self.emit("measure", case_id, dump, end, meas.trig, meas.first, self.status(),
                  self.irq_status, irq, *true_delays)
        for pair, result in enumerate(meas.results, 1):
            self.emit("pair", pair, *(self.pair_value(REG[f"P{pair}_{field}"])
                                      for field in PAIR_FIELDS))
        self.emit("corr", *[value for corr in meas.corr for value in corr])
        self.emit("rec", *meas.record)
        self.cases.append({"case": case_id, "trig": meas.trig, "end": end,
                           "results": meas.results, "delays": true_delays, "corr": meas.corr,
                           "record": meas.record})
        self.unread = False
        self.irq_status = self.sticky = 0
        self.buf_index = self.corr_index = 0
        self.pending_clear_after = end + lm.READBACK_PERIODS
        for n in range(end + 1, min(end + lm.READBACK_PERIODS, len(self.codes[0]))):
            if any(n in bad for bad in self.bad):
                raise SystemExit(f"model: bad frame {n} inside the readback of case {case_id}")


def run_model(ops, wave, sample_div=lm.SAMPLE_DIV):
    model = Model(wave, sample_div)
    model.run(ops)
    return model


def fft_check(ops, dump_dir):
    """The record each tone case dumped: every channel's spectrum peaks at its tone's bin."""
    tones = [op for op in ops if op[0] == "tone"]
    failures = 0 if tones else 1
    if not tones:
        print("FAIL no tone case in the plan")
    for op in tones:
        case_id, freqs = int(op[1], 0), [float(f) for f in op[2:]]
        path = os.path.join(dump_dir, f"record_{case_id}.hex")
        words = np.array([int(t, 16) for t in open(path).read().split()], dtype=np.int64) \
            if os.path.exists(path) else np.zeros(0, dtype=np.int64)
        if len(words) != lm.BUF_DEPTH or len(freqs) != NUM_CHANNELS:
            print(f"FAIL case {case_id}: record dump {path} missing or short, or no four tones")
            failures += 1
            continue
        for c, freq in enumerate(freqs):
            samples = ((((words >> (8 * c)) & 0xFF) ^ 0x80) - 0x80).astype(float)
            spectrum = np.abs(np.fft.rfft((samples - samples.mean()) * np.hanning(lm.BUF_DEPTH)))
            got = int(np.argmax(spectrum[1:])) + 1
            want = int(round(freq * lm.BUF_DEPTH / lm.SAMPLE_RATE))
            failures += got != want
            print(f"{'PASS' if got == want else 'FAIL'} case {case_id} channel {c}: tone "
                  f"{freq:.1f} Hz, peak bin {got}, expected bin {want}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("plan", nargs="?")
    parser.add_argument("--wave", help="waveform of the plan (hex tokens, code c in bits "
                        "12c+11:12c)")
    parser.add_argument("--out", help="expected-value file for the bench")
    parser.add_argument("--sample-div", type=int, default=lm.SAMPLE_DIV,
                        help="SAMPLE_DIV of the build (sets NS_PER_SAMPLE and CONFIG)")
    parser.add_argument("--self-test", action="store_true",
                        help="check interpolate() against section 6.8")
    parser.add_argument("--fft", metavar="DIR", help="check the tone records dumped in DIR")
    args = parser.parse_args()
    if args.self_test:
        return self_test()
    if args.fft:
        return fft_check(lm.parse_plan(args.plan), args.fft)
    if not (args.plan and args.wave and args.out):
        parser.error("a plan, --wave and --out are needed")
    model = run_model(lm.parse_plan(args.plan), lm.read_wave(args.wave), args.sample_div)
    with open(args.out, "w") as out:
        out.write("\n".join(model.out) + "\n")
    for case in model.cases:
        lags = " ".join(f"{r['lag']}/{r['frac'] / 2**FRAC_BITS:.4f}" for r in case["results"])
        print(f"case {case['case']}: T {case['trig']} end {case['end']} lag/interpolated {lags}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
