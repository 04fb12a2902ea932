#!/usr/bin/env python3
"""Stimulus for loran_delay4's top-level tests: waveforms and plans in tests/cases/loran_delay4.

Each test gets <test>.hex (one token per sample period, the 12-bit code of channel c in bits
12c+11:12c) and <test>.plan (the bench's operations in time order, run through ld4_model.py
for the expected values). Fractional delays are band-limited: the burst is low-passed and
delayed by a linear phase in the FFT domain, exact for a band-limited signal. Fixed seeds;
run from the repository root:
    python3 tests/loran_delay4/gen_ld4_cases.py [test ...]
"""
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))
import gen_cases as gc  # noqa: E402
import ld4_model as l4  # noqa: E402
import loran_model as lm  # noqa: E402

CASES_DIR = os.path.join(HERE, "..", "cases", "loran_delay4")
HEADER = ("made by tests/loran_delay4/gen_ld4_cases.py (fixed seeds); remake with "
          "python3 tests/loran_delay4/gen_ld4_cases.py")
CH_ALL = 0xF
# Tests whose checks do not depend on the period run at the shortest legal SAMPLE_DIV
# (test.mk builds them so): the sample stream and every checked value but the nanoseconds
# and CONFIG are counted in samples, and the model scales those with the build.
CORNERS_SAMPLE_DIV = 768
IRQ_ALL = 0xF
NO_DELAY = 0x80000000  # true-delay word of a case with none (silence, tones)
PULSE_LEAD = 200  # samples of the pulse buffer before the burst's onset: > MAX_LAG
PULSE_SPAN = 1024  # pulse buffer, long enough that the circular shift never wraps
BAND_EDGES = (0.30, 0.42)  # cycles per sample: pass below, raised-cosine taper, stop above


def delayed_bursts(delays, amplitude=90.0, tau=25.0, freq=0.07):
    """One band-limited decaying burst, delayed by each of `delays` (samples, fractional
    allowed) through a linear phase exp(-j 2 pi f delay) on its spectrum."""
    buffer = np.zeros(PULSE_SPAN)
    shape = gc.burst(amplitude, tau, freq)
    buffer[PULSE_LEAD:PULSE_LEAD + len(shape)] = shape
    spectrum = np.fft.rfft(buffer)
    f = np.fft.rfftfreq(PULSE_SPAN)
    low, high = BAND_EDGES
    taper = np.clip((high - f) / (high - low), 0.0, 1.0)
    spectrum *= 0.5 - 0.5 * np.cos(np.pi * taper)
    return [np.fft.irfft(spectrum * np.exp(-2j * np.pi * f * d), PULSE_SPAN) for d in delays]


class Builder(gc.Builder):
    """Grows one test: segments of four-channel waveform between hard resets and the plan.
    loran_delay's builder gives the segment bookkeeping and the plan; the waveform has four
    channels here and the model is loran_delay4's."""

    def __init__(self, name, seed, sample_div=lm.SAMPLE_DIV, mode="directed"):
        self.name = name
        self.sample_div = sample_div
        self.rng = np.random.default_rng(seed)
        self.ops = [["mode", mode]]
        self.done_tokens = []
        self.case_id = 0
        self.cases = []
        self.new_segment(None)

    # ---- waveform --------------------------------------------------------------------
    def new_segment(self, reset_op):
        self.segment_offset = sum(len(t) for t in self.done_tokens)
        self.v = np.zeros((l4.NUM_CHANNELS, 0))
        fields = reset_op if reset_op is not None else ["segment"]
        self.ops.append([str(f) for f in fields] + [str(self.segment_offset), "0"])
        self.segment_op = self.ops[-1]
        self.prime_start = 0
        self.free_at = 0

    def length(self):
        return self.v.shape[1]

    def extend_to(self, count, sigma=2.0):
        extra = count - self.length()
        if extra > 0:
            self.v = np.concatenate([self.v, self.rng.normal(0, sigma, (l4.NUM_CHANNELS, extra))],
                                    axis=1)

    def add(self, channel, start, values):
        self.extend_to(start + len(values))
        self.v[channel, start:start + len(values)] += values

    def segment_tokens(self):
        tokens = np.zeros(self.length(), dtype=np.int64)
        for c in range(l4.NUM_CHANNELS):
            tokens |= gc.to_codes(self.v[c]) << (12 * c)
        return tokens

    def run_model(self):
        self.segment_op[-1] = str(self.length())
        return l4.run_model(self.ops, self.all_tokens(), self.sample_div)

    # ---- plan ------------------------------------------------------------------------
    def config(self, n, level_hyst_shift=(32, 8, 4), holdoff=0, pretrig=256, window=1024,
               ch_en=CH_ALL, irq_enable=IRQ_ALL, auto_rearm=False):
        self.extend_to(n + 1)
        ctrl = ch_en << 8 | (lm.CTRL_AUTO_REARM if auto_rearm else 0)
        self.op("config", n, hex(gc.thresh(*level_hyst_shift)), holdoff, pretrig, window,
                hex(ctrl), hex(irq_enable))
        self.cfg = dict(holdoff=holdoff, pretrig=pretrig, window=window)

    def enable_sample(self, a0):
        return max(a0 + max(self.cfg["holdoff"], self.cfg["pretrig"]),
                   self.prime_start + lm.PRIME_SAMPLES)

    def measure(self, delays=None, dump=0):
        """Close a measurement: run the model to its end, trim the waveform after the
        readback. `delays` are the true delays of pairs 1..3 in samples, None for a signal
        with no delay to measure."""
        case_id = self.case_id
        self.case_id += 1
        words = [hex(NO_DELAY)] * l4.NUM_PAIRS if delays is None else \
            [round(d * 2**l4.FRAC_BITS) for d in delays]
        self.op("measure", case_id, dump, *words)
        case = self.run_model().cases[-1]
        end = case["end"] + lm.READBACK_PERIODS + 4
        self.extend_to(end)
        self.v = self.v[:, :end]
        self.free_at = case["end"] + lm.READBACK_PERIODS
        self.cases.append(case)
        return case

    def impulse_case(self, delays, sigma=2.0, gains=(1.0, 0.85, 0.9, 0.8), offset=0,
                     amplitude=90.0, **cfg):
        """The same band-limited burst on the four channels, channel p (p = 1..3) delayed by
        delays[p - 1] samples against channel 0, in a measurement of its own."""
        n_cfg = self.free_at
        self.extend_to(n_cfg, sigma)
        self.config(n_cfg, **cfg)
        a0 = n_cfg + 1
        self.add_impulse(self.enable_sample(a0) + offset, delays, sigma, gains, amplitude)
        self.op("arm", a0, 0)
        return self.measure(delays)

    def add_impulse(self, first, delays, sigma=2.0, gains=(1.0, 0.85, 0.9, 0.8),
                    amplitude=90.0, tail=lm.BUF_DEPTH + 400):
        """Bursts whose earliest onset comes at or after sample `first`."""
        onset = first + int(np.ceil(max(0.0, -min(delays)))) + 4
        self.extend_to(onset + tail + int(max(0, max(delays))), sigma)
        for c, values in enumerate(delayed_bursts([0.0] + list(delays), amplitude)):
            self.add(c, onset - PULSE_LEAD, gains[c] * values)
        return onset

    def trigger_of(self, a0, last):
        """The trigger sample of a measurement armed at a0, from the model run to `last`."""
        self.op("at", last)
        model = self.run_model()
        self.ops.pop()
        if not model.triggered or model.trig_time < a0:
            raise SystemExit(f"{self.name}: no trigger between {a0} and {last}")
        return model.trig_time

    def hard_reset(self, n, phase, low):
        self.extend_to(n + 1)
        self.close_segment()
        self.new_segment(["hardreset", n, phase, low])

    def write(self, extra_ops=()):
        self.close_segment()
        tokens = np.concatenate(self.done_tokens)
        os.makedirs(CASES_DIR, exist_ok=True)
        base = os.path.join(CASES_DIR, self.name)
        with open(base + ".hex", "w") as wave:
            wave.write(f"// {self.name} waveform: {HEADER}\n")
            wave.write("// one token per sample period: code of channel c in bits 12c+11:12c\n")
            for start in range(0, len(tokens), 12):
                wave.write(" ".join(f"{int(t):012x}" for t in tokens[start:start + 12]) + "\n")
        with open(base + ".plan", "w") as plan:
            plan.write(f"# {self.name} plan: {HEADER}\n")
            plan.write("# operations in time order; sample numbers count from the last hard "
                       "reset\n")
            for op in self.ops + list(extra_ops):
                plan.write(" ".join(op) + "\n")
            plan.write("end\n")
        l4.run_model(self.ops, tokens, self.sample_div)  # the finished plan must run
        print(f"{self.name}: {len(tokens)} samples, {len(self.cases)} measurements")


# ---- tests ---------------------------------------------------------------------------
def ld4_top_impulse():
    b = Builder("ld4_top_impulse", 401)
    b.impulse_case((37, -53, 0))
    b.impulse_case((120, -97, -130), holdoff=150, pretrig=100, window=300,
                   level_hyst_shift=(40, 12, 3))
    b.write()


def ld4_top_frac():
    b = Builder("ld4_top_frac", 402)
    b.impulse_case((10.25, -20.5, 3.75))
    b.impulse_case((-0.3, 47.6, -131.2), sigma=3.0, pretrig=200, window=800)
    b.write()


def ld4_top_corners():
    b = Builder("ld4_top_corners", 403, sample_div=CORNERS_SAMPLE_DIV)
    # Delays of exactly +146 and -146 on pairs 1 and 2, all four channels clipped at full
    # scale.
    b.impulse_case((146, -146, 30), amplitude=400.0, gains=(1.0, 1.0, 1.0, 1.0))
    # Silence (every code mid-scale, R = 0 everywhere) by software trigger: FLAT.
    n_cfg = b.free_at
    b.extend_to(n_cfg)
    # PRETRIG above 292: the window's first history sample is already silent.
    b.config(n_cfg, pretrig=400, window=300)
    quiet_from = n_cfg + 1
    b.extend_to(quiet_from + lm.BUF_DEPTH + 400)
    b.v[:, quiet_from:] = 0.0
    b.op("arm", quiet_from, 0)
    b.op("swtrig")
    b.measure()
    # Tones of known frequency on the four channels, software trigger, spectrum checked.
    n_cfg = b.free_at
    b.extend_to(n_cfg)
    b.config(n_cfg, pretrig=1024, window=1024, ch_en=0)
    freqs = (1000.0, 2500.0, 4000.0, 6500.0)
    t = np.arange(lm.BUF_DEPTH + 1600)
    for c, freq in enumerate(freqs):
        b.add(c, n_cfg + 1, 60.0 * np.sin(2 * np.pi * freq / lm.SAMPLE_RATE * t + c))
    b.op("arm", n_cfg + 1, 0)
    b.op("swtrig")
    b.op("tone", b.case_id, *freqs)
    b.measure(dump=1)
    b.write()


def ld4_top_resets():
    b = Builder("ld4_top_resets", 404)
    # Hard reset in the middle of a frame while armed, then a measurement after it.
    b.config(0, pretrig=300)
    b.op("arm", 1, 0)
    b.hard_reset(40, 30, 7)
    b.impulse_case((-75, 9, 133))
    # Soft reset in the middle of a frame while waiting for the trigger: that frame is
    # repeated on all four channels with their sticky errors, the history re-primes.
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=300)
    b.op("arm", n_cfg + 1, 0)
    cut = n_cfg + 60
    b.op("softreset", cut, 30)
    b.op("at", cut + 2)
    for name in ("STATUS", "IRQ_STATUS", "P1_LAG", "P2_FRAC", "P3_NS", "TRIG_TIME", "LIVE",
                 "LIVE_HI"):
        b.op("apb", 0, hex(l4.REG[name]), 0, 0)
    b.op("apb", 1, hex(l4.REG["STATUS"]), hex(0x1F0000), 0xF)
    b.op("apb", 1, hex(l4.REG["IRQ_STATUS"]), 0xF, 0xF)
    # A soft reset between the publish and the next frame, then re-arm and measure.
    soft = cut + 4
    b.extend_to(soft + 1)
    b.op("softreset", soft, l4.REG_PHASE)
    b.prime_start = soft + 1
    b.free_at = soft + 1
    # Bad leading bits on channels 2, 3 and 0 before the trigger: each repeats its previous
    # sample in the stream and the record, and sets its own sticky bit.
    for channel, frame, pattern in ((2, 60, 0x1), (3, 130, 0x8), (0, 200, 0x6)):
        b.op("badlead", channel, soft + frame, hex(pattern))
    b.impulse_case((55, -140, 0.5))
    b.write()


ROUND_SPACING = 45  # samples from an ABORT to the next ARM: the detectors have released


def abort_round(b, a0, phase_at, delays=(2, -3, 5)):
    """ARM, an impulse, ABORT on a chosen edge, then the registers read back."""
    b.op("arm", a0, 0)
    b.add_impulse(a0 + 3, delays, tail=80)
    trig = b.trigger_of(a0, a0 + 30)
    n, phase = phase_at(trig)
    b.op("abort", n, phase)
    b.op("at", n + 1)
    for name in ("STATUS", "IRQ_STATUS", "P1_LAG", "P1_FRAC", "P2_DELTA", "P3_NS", "P3_FLAGS",
                 "CORR_DATA", "BUF_DATA"):
        b.op("apb", 0, hex(l4.REG[name]), 0, 0)
    b.op("apb", 1, hex(l4.REG["IRQ_STATUS"]), 0xF, 0xF)
    b.free_at = n + 2
    return n + ROUND_SPACING


def ld4_top_aborts():
    b = Builder("ld4_top_aborts", 405, sample_div=CORNERS_SAMPLE_DIV)
    # ABORT on each clock around the trigger sample's entry to trig, once primed.
    short = dict(pretrig=0, window=8)
    b.config(lm.PRIME_SAMPLES, **short)
    a0 = lm.PRIME_SAMPLES + 1
    for phase in range(62, 81):
        a0 = abort_round(b, a0, lambda trig, phase=phase: (trig, phase))
    b.free_at = a0
    b.impulse_case((-44, 101, -7))
    # ABORT around the last sweep's end, the peak, the interpolation run and the publish.
    b.config(b.free_at, **short)
    a0 = b.free_at + 1
    phases = list(range(368, 379)) + list(range(384, 433, 6)) + list(range(438, 449))
    for phase in phases:
        a0 = abort_round(b, a0, lambda trig, phase=phase: (trig + 7, phase))
    b.free_at = a0
    b.impulse_case((0, -146, 146))
    b.write()


def ld4_top_regs():
    b = Builder("ld4_top_regs", 406)

    def read(name_or_addr):
        addr = l4.REG[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        b.op("apb", 0, hex(addr), 0, 0)

    def write(name_or_addr, data, strb=0xF):
        addr = l4.REG[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        b.op("apb", 1, hex(addr), hex(data), hex(strb))

    b.extend_to(20)
    b.op("at", 10)
    # Reset values, the ID and CONFIG words, every mapped register.
    for addr in sorted(set(l4.REG.values()) - {l4.REG["BUF_DATA"], l4.REG["CORR_DATA"]}):
        read(addr)
    # Unmapped and misaligned offsets, read and write.
    for addr in (0x058, 0x05C, 0x07C, 0x0E0, 0x0FC, 0x100, 0x7F0, 0xFFC, 0x001, 0x006, 0x082,
                 0x0A3):
        read(addr)
        write(addr, 0xFFFFFFFF)
    # Writes to read-only registers.
    for name in ("ID", "RESULT_LAG", "PEAK_VALUE", "PEAK_PREV", "PEAK_NEXT", "TRIG_TIME",
                 "SAMPLE_COUNT", "LIVE", "BUF_DATA", "CORR_DATA", "LIVE_HI", "CONFIG"):
        write(name, 0x12345678)
    for pair in range(1, l4.NUM_PAIRS + 1):
        for field in l4.PAIR_FIELDS:
            write(f"P{pair}_{field}", 0xFFFFFFFF)
    # Value checks, with byte strobes merged before the check.
    b.op("at", 12)
    for name, value, strb in (("WINDOW", 0, 0xF), ("WINDOW", 1025, 0xF), ("WINDOW", 0x10000, 0xF),
                              ("WINDOW", 0xFF10, 0x1), ("WINDOW", 0x200, 0x2),
                              ("WINDOW", 1024, 0xF), ("PRETRIG", 2048, 0xF),
                              ("PRETRIG", 0x7FF, 0x3), ("PRETRIG", 256, 0xF),
                              ("THRESH", 0x40800, 0xF), ("THRESH", 0x42020, 0xF),
                              ("THRESH", 0x4001F, 0x1), ("THRESH", 0x40820, 0xF),
                              ("HOLDOFF", 0xABCD1234, 0xF), ("HOLDOFF", 0, 0xC),
                              ("BUF_INDEX", 2048, 0xF), ("BUF_INDEX", 2047, 0xF),
                              ("CORR_INDEX", 879, 0xF), ("CORR_INDEX", 878, 0xF),
                              ("CORR_INDEX", 0x1FF, 0x2), ("IRQ_ENABLE", 0xFF, 0xF),
                              ("CTRL", 0xFFFF0000, 0xC), ("CTRL", 0x0310, 0x2)):
        write(name, value, strb)
        read(name)
    # Readback with no record and no result.
    read("BUF_DATA")
    read("CORR_DATA")
    write("CTRL", 0xF00)
    write("HOLDOFF", 0)
    write("BUF_INDEX", 0)
    write("CORR_INDEX", 0)
    # Locked while armed; CTRL never refused; readback refused while armed.
    b.config(b.length(), pretrig=256, window=1024)
    a0 = b.length()
    b.op("arm", a0, 0)
    b.add_impulse(b.enable_sample(a0), (12, -34, 56))
    b.op("at", a0 + 5)
    for name, value in (("THRESH", 0x40820), ("HOLDOFF", 3), ("PRETRIG", 10), ("WINDOW", 5)):
        write(name, value)
        read(name)
    read("BUF_DATA")
    read("CORR_DATA")
    read("STATUS")
    write("CTRL", 0xF10)
    write("CTRL", 0xF00)
    b.measure((12, -34, 56))
    # CORR_INDEX over the three pairs and its wrap; BUF_INDEX wrap.
    b.op("at", b.free_at)
    for index in (292, 293, 585, 586, 877):
        write("CORR_INDEX", index)
        read("CORR_DATA")
        read("CORR_DATA")
        read("CORR_INDEX")
    write("CORR_INDEX", 878)
    read("CORR_DATA")
    read("CORR_INDEX")
    write("BUF_INDEX", 2047)
    read("BUF_DATA")
    read("BUF_INDEX")
    # A complete record and result: readable, then refused from the access after a
    # SOFT_RESET write; an ARM write locks from the next access on, an ABORT write unlocks
    # from the next access on.
    read("BUF_DATA")
    read("CORR_DATA")
    write("CTRL", 0xF00 | lm.CTRL_SOFT_RESET)
    read("BUF_DATA")
    read("CORR_DATA")
    read("STATUS")
    write("CTRL", 0xF00 | lm.CTRL_ARM)
    write("WINDOW", 100)
    read("STATUS")
    write("CTRL", 0xF00 | lm.CTRL_ABORT)
    read("STATUS")
    write("WINDOW", 100)
    read("WINDOW")
    write("WINDOW", 1024)
    b.op("at", b.free_at + 2)
    read("STATUS")
    read("SAMPLE_COUNT")
    b.prime_start = b.free_at + 1
    b.free_at += lm.PRIME_SAMPLES + 4
    # Result overrun: two publishes with no lag read between, ended by ABORT after the
    # publish; cleared through STATUS; a read of any pair's LAG counts as the read.
    b.config(b.free_at + 1, pretrig=0, window=8)
    a0 = b.free_at + 2
    for alias in (None, "P2_LAG", "RESULT_LAG", "P3_LAG"):
        b.op("arm", a0, 0)
        b.add_impulse(a0 + 3, (1, 2, 3), tail=80)
        trig = b.trigger_of(a0, a0 + 30)
        b.op("abort", trig + 8, 100)
        b.op("at", trig + 8)
        read("STATUS")
        if alias:
            read(alias)
        write("STATUS", 1 << l4.OVERRUN_BIT)
        read("STATUS")
        read("IRQ_STATUS")
        write("IRQ_STATUS", 0xF)
        a0 = trig + 70
    b.write()


def reg_ops(b):
    """Plan helpers: a read or a write of a register by name, the model gives the outcome."""
    def read(name):
        b.op("apb", 0, hex(l4.REG[name]), 0, 0)

    def write(name, data, strb=0xF):
        b.op("apb", 1, hex(l4.REG[name]), hex(data), hex(strb))
    return read, write


def ld4_top_unlock():
    """The lock follows STATUS.ARMED from the clock after each command write: a locked write
    back to back with ARM is refused, back to back with SOFT_RESET (the block still ARMED in
    meas_ctrl on its setup phase) or with an ABORT that meets the measurement it is accepted."""
    b = Builder("ld4_top_unlock", 408, sample_div=CORNERS_SAMPLE_DIV)
    read, write = reg_ops(b)
    b.extend_to(12)
    # ARM after reset, every channel enabled: the history is not primed, so the block stays
    # ARMED. Ten idle clocks, SOFT_RESET, and WINDOW = 7 back to back.
    b.op("at", 2)
    write("CTRL", 0xF00 | lm.CTRL_ARM)
    read("STATUS")
    b.op("idle", 10)
    write("CTRL", 0xF00 | lm.CTRL_SOFT_RESET)
    write("WINDOW", 7)
    read("WINDOW")
    read("STATUS")
    # The other locked registers: refused back to back with ARM, accepted back to back with
    # SOFT_RESET.
    b.op("at", 4)
    for name, value in (("THRESH", 0x30A20), ("HOLDOFF", 9), ("PRETRIG", 33)):
        write("CTRL", 0xF00 | lm.CTRL_ARM)
        write(name, value)
        read(name)
        b.op("idle", 10)
        write("CTRL", 0xF00 | lm.CTRL_SOFT_RESET)
        write(name, value)
        read(name)
    # Back to back with ARM refused, with an ABORT that meets the measurement accepted; the
    # readback refused back to back with SOFT_RESET.
    b.op("at", 6)
    write("CTRL", 0xF00 | lm.CTRL_ARM)
    write("WINDOW", 100)
    read("WINDOW")
    b.op("idle", 10)
    write("CTRL", 0xF00 | lm.CTRL_ABORT)
    write("WINDOW", 100)
    read("WINDOW")
    read("STATUS")
    write("CTRL", 0xF00 | lm.CTRL_ARM)
    b.op("idle", 10)
    write("CTRL", 0xF00 | lm.CTRL_SOFT_RESET)
    read("CORR_DATA")
    read("STATUS")
    b.write()


POLL_COUNT = 10  # STATUS reads of a poll: 20 clocks, from before ready to after the publish
POLL_LEAD = 8  # clocks from the first poll's setup edge before ready (edge phases)


def ld4_top_status_poll():
    """STATUS polled on every clock around a publish: RESULT_VALID rises with the results, so
    no word shows it with the OUT_OF_RANGE flag of the set before. x0 is +100 on every sample,
    x1..x3 0 but one sample of +100; WINDOW 1 and a software trigger on sample T give
    R_p[k] = 100 x_p[T - 146 + k], a single peak where the +100 sample falls: at T, lag +146
    (OUT_OF_RANGE), at T - 146, lag 0. The measurements alternate the two, polled from an
    even and then an odd clock, and end by ABORT after the publish (the record still runs)."""
    b = Builder("ld4_top_status_poll", 409, sample_div=CORNERS_SAMPLE_DIV)
    read, write = reg_ops(b)
    length = 1100
    b.extend_to(length)
    b.v[:, :] = 0.0
    b.v[0, :] = 100.0
    b.config(2, pretrig=0, window=1, ch_en=0, irq_enable=0)
    # Each window reads x_p over T - 292 .. T: the rounds are spaced so that it holds one
    # +100 sample only.
    a0 = lm.PRIME_SAMPLES + 8
    for lag, parity, spacing in ((146, 0, 300), (0, 0, 160), (146, 1, 300), (0, 1, 0)):
        b.op("arm", a0, 0)
        b.op("swtrig")
        trig = b.trigger_of(a0, a0 + 2)
        b.v[1:, trig + lag - lm.MAX_LAG] = 100.0
        b.op("poll", trig, l4.READY - POLL_LEAD + parity, POLL_COUNT)
        b.op("at", trig + 1)
        read("STATUS")
        read("RESULT_LAG")
        for pair in range(1, l4.NUM_PAIRS + 1):
            for field in l4.PAIR_FIELDS:
                read(f"P{pair}_{field}")
        write("CTRL", lm.CTRL_ABORT)
        read("STATUS")
        read("P1_FLAGS")
        read("CORR_DATA")
        a0 = trig + spacing
    if a0 >= length:
        raise SystemExit("ld4_top_status_poll: the waveform is too short")
    b.write()


END_PRETRIG = 2041  # the record completes on sample T + 6 ...
END_WINDOW = 8  # ... before the window's last sample T + 7


def ld4_top_end_poll():
    """A measurement whose record is complete ends on its publish clock, 2 clocks after
    ready, with RESULT_VALID and the new set's OUT_OF_RANGE (section 7). PRETRIG 2041 and
    WINDOW 8 complete the record before the window ends. x0 is +100 on sample T - 146 only
    and x_p on sample T - 146 + k_p only, so the window gives R_p = 10000 at k_p and 0
    elsewhere. STATUS is polled back to back across three ends: from an even clock into
    ARMED under AUTO_REARM (no set before), from an even clock into IDLE with the first set
    still valid (AUTO_REARM cleared meanwhile), from an odd clock into IDLE. Only the even
    polls read the clock before the publish, the one on which an end could show early."""
    b = Builder("ld4_top_end_poll", 410, sample_div=CORNERS_SAMPLE_DIV)
    read, write = reg_ops(b)
    b.extend_to(4, sigma=0.0)
    b.v[:, :] = 0.0
    b.config(2, pretrig=END_PRETRIG, window=END_WINDOW, ch_en=0, irq_enable=0, auto_rearm=True)
    a0 = 3
    rounds = (((146, 10, -20), 0, True), ((0, 5, -7), 0, False), ((-146, 33, 0), 1, False))
    for index, (lags, parity, rearmed) in enumerate(rounds):
        if index != 1:
            b.op("arm", a0, 0)
        b.op("swtrig")
        last = a0 + END_PRETRIG + 4
        b.extend_to(last + 1, sigma=0.0)
        trig = b.trigger_of(a0, last)
        b.v[0, trig - lm.MAX_LAG] = 100.0
        for pair, lag in enumerate(lags, 1):
            b.v[pair, trig - lm.MAX_LAG + lag] = 100.0
        end = trig + END_WINDOW - 1
        b.extend_to(end + 8, sigma=0.0)
        b.op("poll", end, l4.READY - POLL_LEAD + parity, POLL_COUNT)
        b.op("at", end + 1)
        for name in ("STATUS", "IRQ_STATUS", "RESULT_LAG"):
            read(name)
        for pair in range(1, l4.NUM_PAIRS + 1):
            for field in l4.PAIR_FIELDS:
                read(f"P{pair}_{field}")
        # Readback: refused while re-armed; once idle, pair 1's peak value and the instant
        # of x0's +100 sample.
        write("CORR_INDEX", lags[0] + lm.MAX_LAG)
        read("CORR_DATA")
        write("BUF_INDEX", END_PRETRIG - lm.MAX_LAG)
        read("BUF_DATA")
        write("IRQ_STATUS", IRQ_ALL)
        if rearmed:
            # AUTO_REARM off for the measurement already armed, its trigger requested.
            write("CTRL", 0)
            read("CTRL")
            read("STATUS")
            a0 = end + 1
        else:
            a0 = end + 2
    b.write()


def publish_abort_round(b, a0, phase_at, lag_read, delays=(2, -3, 5)):
    """ARM, an impulse, ABORT on a chosen edge, then STATUS, IRQ_STATUS and the result
    registers but the LAG words (whose read would take the unread state); with `lag_read`
    RESULT_OVERRUN is cleared and RESULT_LAG read."""
    read, write = reg_ops(b)
    b.op("arm", a0, 0)
    b.add_impulse(a0 + 3, delays, tail=80)
    trig = b.trigger_of(a0, a0 + 30)
    n, phase = phase_at(trig)
    b.op("abort", n, phase)
    b.op("at", n + 1)
    for name in ("STATUS", "IRQ_STATUS", "P1_VALUE", "P2_FRAC", "P3_NS", "P3_FLAGS",
                 "CORR_DATA"):
        read(name)
    if lag_read:
        write("STATUS", 1 << l4.OVERRUN_BIT)
        read("RESULT_LAG")
        read("STATUS")
    write("IRQ_STATUS", IRQ_ALL)
    b.free_at = n + 2
    return n + ROUND_SPACING


def ld4_top_abort_publish():
    """A publish met by an ABORT taken after ready counts for nothing (section 8.5): ABORT
    writes complete on ready's clock and on the clock after it, in the window's last sample
    with the record still running (PRETRIG 0, WINDOW 8), the set before unread (rounds 2, 3)
    or read (rounds 5, 6). The registers take the set, but RESULT_VALID, IRQ_STATUS.RESULT
    and RESULT_OVERRUN stay 0 and the unread state is left as it was: round 4's set, ended by
    an ABORT after its publish like round 1's, sets RESULT_OVERRUN over round 1's set, still
    unread; the closing measurement, after rounds 5 and 6, does not."""
    b = Builder("ld4_top_abort_publish", 411, sample_div=CORNERS_SAMPLE_DIV)
    short = dict(pretrig=0, window=8)
    b.config(lm.PRIME_SAMPLES, **short)
    a0 = lm.PRIME_SAMPLES + 1

    def after_publish(trig):
        return trig + 8, 100

    def on_ready(trig):
        return trig + short["window"] - 1, l4.READY

    def after_ready(trig):
        return trig + short["window"] - 1, l4.READY + 1

    for phase_at, lag_read in ((after_publish, False), (on_ready, False), (after_ready, False),
                               (after_publish, True), (on_ready, False), (after_ready, False)):
        a0 = publish_abort_round(b, a0, phase_at, lag_read)
    b.free_at = a0
    b.impulse_case((-44, 101, -7), **short)
    b.write()


def ld4_top_stats():
    b = Builder("ld4_top_stats", 407, sample_div=CORNERS_SAMPLE_DIV, mode="stats")
    for _ in range(8):
        delays = tuple(float(d) for d in np.round(b.rng.uniform(-120, 120, 3), 4))
        gains = (1.0,) + tuple(b.rng.uniform(0.6, 1.0, 3))
        b.impulse_case(delays, sigma=float(b.rng.uniform(3.0, 7.0)), gains=gains,
                       amplitude=float(b.rng.uniform(60, 100)),
                       pretrig=int(b.rng.integers(150, 600)),
                       window=int(b.rng.integers(400, 1025)))
    b.write()


# ---- one-clock hard resets -------------------------------------------------------------
# rst_n low on one edge is a complete hard reset (section 9 sets no minimum length). Each
# reset below is followed by the bench's check of the pins and registers against their reset
# values (+reset_check), the model's view of sample 0 and a measurement checked against it.
RESET_LOW = 1
SPIKE = 100.0  # channel 0's one loud sample in a checked measurement
READ_VISIT = 120  # readback reads per register visit: at most 600 clocks, two periods apart


def reset_one_clock(b, n, phase):
    """rst_n low on the edge after the edge of `phase` in period n only. The plan counts an
    edge as n x SAMPLE_DIV + phase; the model keeps its ops clear of the strobe, the sweep and
    the publish, so a reset there is written from the next period, as a negative phase."""
    if l4.QUIET_LOW <= phase <= l4.QUIET_HIGH:
        n, phase = n + 1, phase - b.sample_div
    b.extend_to(n + 1)
    b.v = b.v[:, :n + 1]  # the segment's waveform ends with the period of the reset
    b.hard_reset(n, phase, RESET_LOW)


def restart_visit(b):
    """Sample 0 after a hard reset as the model sees it: the stream restarted (SAMPLE_COUNT,
    LIVE, LIVE_HI), idle and unprimed, no cause, no result."""
    read, _ = reg_ops(b)
    b.extend_to(2)
    b.op("at", 0)
    for name in ("STATUS", "SAMPLE_COUNT", "LIVE", "LIVE_HI", "IRQ_STATUS", "TRIG_TIME",
                 "P2_FRAC"):
        read(name)
    b.free_at = 1


def spike_measurement(b, lags, window):
    """A measurement configured and armed from b.free_at, triggered by software on its first
    primed sample T. x0 has one +100 sample inside the window and channel p one loud sample
    lags[p - 1] later, so R_p peaks at that lag. On the window's last sample the model checks
    STATUS, the causes, the trigger time, the live samples and every result register; an
    ABORT then ends it, its record still running."""
    read, write = reg_ops(b)
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=0, window=window, ch_en=0)
    a0 = n_cfg + 1
    b.op("arm", a0, 0)
    b.op("swtrig")
    b.extend_to(b.enable_sample(a0) + 2)
    trig = b.trigger_of(a0, b.enable_sample(a0) + 1)
    check = trig + window - 1
    b.extend_to(check + 2)
    spike_at = trig - lm.MAX_LAG + int(b.rng.integers(0, window))
    b.v[0, spike_at] = SPIKE
    for pair, lag in enumerate(lags, 1):
        b.v[pair, spike_at + lag] = float(b.rng.uniform(50.0, 100.0))
    b.op("at", check)
    for name in ("STATUS", "IRQ_STATUS", "TRIG_TIME", "SAMPLE_COUNT", "LIVE", "LIVE_HI",
                 "RESULT_LAG", "PEAK_VALUE", "PEAK_PREV", "PEAK_NEXT"):
        read(name)
    for pair in range(1, l4.NUM_PAIRS + 1):
        for field in l4.PAIR_FIELDS:
            read(f"P{pair}_{field}")
    write("CTRL", lm.CTRL_ABORT)
    read("STATUS")
    b.free_at = check + 1


def far_measurement(b, window, delays):
    """A measurement configured and armed from b.free_at with what a hard reset clears away
    from its reset value: THRESH, HOLDOFF, PRETRIG 0, WINDOW, CTRL (channel 0 disabled,
    AUTO_REARM), IRQ_ENABLE, both readback indexes; bad leading bits on channels 1 and 3
    (sticky errors, ADC_ERR cause), the earlier results held, and an impulse that triggers it
    (TRIGGERED, FIRST_CH, TRIG_TIME, TRIG cause, irq high). Returns its trigger sample T:
    sweep j of the window runs in period T + j."""
    _, write = reg_ops(b)
    n_cfg = b.free_at
    b.config(n_cfg, level_hyst_shift=(40, 12, 3), holdoff=int(b.rng.integers(3, 20)),
             pretrig=0, window=window, ch_en=0xE, auto_rearm=True)
    write("CORR_INDEX", int(b.rng.integers(1, l4.CORR_ENTRIES)))
    write("BUF_INDEX", int(b.rng.integers(1, lm.BUF_DEPTH)))
    a0 = n_cfg + 1
    for channel, frame in ((1, a0 + 1), (3, a0 + 2)):
        b.op("badlead", channel, frame, hex(0x5))
    b.op("arm", a0, 0)
    onset = b.add_impulse(b.enable_sample(a0) + 2, delays, tail=lm.MAX_LAG + 200)
    return b.trigger_of(a0, onset + max(0, max(delays)) + 4)


def far_snapshot(b, n):
    """The registers of the far measurement on the period before its reset, checked against
    the model: what the reset must clear."""
    read, _ = reg_ops(b)
    b.op("at", n)
    for name in ("STATUS", "IRQ_STATUS", "IRQ_ENABLE", "CTRL", "THRESH", "HOLDOFF", "PRETRIG",
                 "WINDOW", "TRIG_TIME", "SAMPLE_COUNT", "LIVE", "LIVE_HI", "BUF_INDEX",
                 "CORR_INDEX", "P3_FRAC"):
        read(name)


def random_lags(b, span=lm.MAX_LAG - 1):
    return tuple(int(lag) for lag in b.rng.integers(-span, span + 1, l4.NUM_PAIRS))


def reset_rounds(b, resets):
    """For each (window, sweep, phases) of `resets`: a checked measurement, a far one, and a
    one-clock reset on a phase drawn from `phases` in the period of sweep `sweep` of its
    window (a function of the window). After the last, a measurement read back in full."""
    for window_range, sweep_of, phases in resets:
        restart_visit(b)
        spike_measurement(b, random_lags(b), int(b.rng.integers(4, 17)))
        window = int(b.rng.integers(*window_range))
        trig = far_measurement(b, window, random_lags(b, 40))
        phase = int(b.rng.integers(phases[0], phases[1] + 1))
        period = trig + sweep_of(window)
        far_snapshot(b, period - 1)
        reset_one_clock(b, period, phase)
    restart_visit(b)
    b.impulse_case(random_lags(b, 120))


def middle(window):
    return window // 2


def ld4_top_reset_sweep():
    """One-clock hard resets in ACQUIRE while the three pairs' correlators sweep (history reads
    from phase 74, write-backs 79..371): in the first sweep, which writes without reading, a
    middle one and the one before the last; in a middle sweep's period also in the frame, on
    the strobe, the tag and the record write (70..73) and between two sweeps."""
    b = Builder("ld4_top_reset_sweep", 412, sample_div=CORNERS_SAMPLE_DIV)
    windows = (8, 25)
    last_window = b.sample_div - 1
    reset_rounds(b, ((windows, lambda w: 0, (74, 371)),
                     (windows, middle, (74, 371)),
                     (windows, lambda w: w - 2, (74, 371)),
                     (windows, middle, (4, 61)),
                     (windows, middle, (66, 73)),
                     (windows, middle, (372, last_window))))
    b.write()


def ld4_top_reset_publish():
    """One-clock hard resets in the period of the last sweep: while the peak finders run
    (79..371), on the clock of their done, while the interpolator runs, on ready's clock, on
    the publish clock and on done's clock (rst_n low on the edges of phases 441, 442, 443),
    and with the new result shown, the record still running."""
    b = Builder("ld4_top_reset_publish", 413, sample_div=CORNERS_SAMPLE_DIV)
    windows = (1, 7)

    def last(window):
        return window - 1

    def shown(window):
        return window

    # rst_n falls after the edge of phase p and is sampled low on the edge of phase p + 1.
    # The model's clock constants name the edge that ends a pulse's clock: PEAK_DONE - 1
    # resets on peak's done, READY - 1 on ready's, PUBLISH - 2 on the publish clock and
    # PUBLISH - 1 on done's.
    reset_rounds(b, ((windows, last, (80, 370)),
                     (windows, last, (lm.PEAK_DONE - 1, lm.PEAK_DONE - 1)),
                     (windows, last, (lm.PEAK_DONE, l4.READY - 3)),
                     (windows, last, (l4.READY - 1, l4.READY - 1)),
                     (windows, last, (l4.PUBLISH - 2, l4.PUBLISH - 2)),
                     (windows, last, (l4.PUBLISH - 1, l4.PUBLISH - 1)),
                     (windows, shown, (0, b.sample_div - 1))))
    b.write()


def natural_measurement(b, delays, pretrig, window):
    """A measurement configured and armed from b.free_at that ends on its own; returns the
    sample after its end (section 7: the record and the window both done)."""
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=pretrig, window=window)
    a0 = n_cfg + 1
    onset = b.add_impulse(b.enable_sample(a0), delays)
    b.op("arm", a0, 0)
    trig = b.trigger_of(a0, onset + max(0, max(delays)) + 4)
    end = max(trig + window - 1, trig + lm.BUF_DEPTH - 1 - pretrig)
    b.extend_to(end + 2 * lm.READBACK_PERIODS)
    return end + 1


def readback_visits(b, name, count, start):
    """`count` reads of a readback register in visits of READ_VISIT from sample `start`;
    returns the sample of the next visit."""
    read, _ = reg_ops(b)
    for first in range(0, count, READ_VISIT):
        b.op("at", start)
        for _ in range(min(READ_VISIT, count - first)):
            read(name)
        start += 2
    return start


def ld4_top_reset_read():
    """One-clock hard resets in a readback with a result shown (IDLE, RESULT_VALID,
    RECORD_READY, both indexes mid-way): rst_n low in the first wait state of a BUF_DATA read
    (+cut_readback), after the correlations and part of the record were read back; then a
    measurement read back in full, and a reset in the wait state of a CORR_DATA read."""
    b = Builder("ld4_top_reset_read", 414, sample_div=CORNERS_SAMPLE_DIV)
    read, write = reg_ops(b)
    restart_visit(b)
    after = natural_measurement(b, (33, -90, 128), pretrig=256, window=600)
    b.op("at", after)
    for name in ("STATUS", "IRQ_STATUS", "TRIG_TIME", "RESULT_LAG", "PEAK_VALUE"):
        read(name)
    for pair in range(1, l4.NUM_PAIRS + 1):
        for field in l4.PAIR_FIELDS:
            read(f"P{pair}_{field}")
    write("CORR_INDEX", 0)
    write("BUF_INDEX", 0)
    visit = readback_visits(b, "CORR_DATA", l4.CORR_ENTRIES, after + 2)
    visit = readback_visits(b, "BUF_DATA", int(b.rng.integers(600, 1400)), visit)
    # The last visit's 20 reads end by phase 600; the reset's read starts on phase 640.
    readback_visits(b, "BUF_DATA", 20, visit)
    reset_one_clock(b, visit, 640)
    restart_visit(b)
    b.impulse_case((-12, 71, -140))
    visit = b.free_at
    b.op("at", visit)
    write("CORR_INDEX", int(b.rng.integers(1, l4.CORR_ENTRIES - 20)))
    for _ in range(20):
        read("CORR_DATA")
    reset_one_clock(b, visit, 640)
    restart_visit(b)
    spike_measurement(b, random_lags(b), 9)
    b.write()


def ld4_top_reset_first():
    """The first reset out of the random initial state lasting one clock
    (+first_reset_clocks=1): the pins and registers at their reset values, CONFIG's at the
    default SAMPLE_DIV, then a measurement read back in full."""
    b = Builder("ld4_top_reset_first", 415)
    restart_visit(b)
    b.impulse_case((-61, 17, 104))
    b.write()


GENERATORS = (ld4_top_impulse, ld4_top_frac, ld4_top_corners, ld4_top_resets, ld4_top_aborts,
              ld4_top_regs, ld4_top_stats, ld4_top_unlock, ld4_top_status_poll, ld4_top_end_poll,
              ld4_top_abort_publish, ld4_top_reset_sweep, ld4_top_reset_publish,
              ld4_top_reset_read, ld4_top_reset_first)


def main():
    wanted = sys.argv[1:]
    for generator in GENERATORS:
        if not wanted or generator.__name__ in wanted:
            generator()
    return 0


if __name__ == "__main__":
    sys.exit(main())
