#!/usr/bin/env python3
"""Stimulus for the top-level tests: 12-bit waveforms and test plans in tests/cases.

Each test gets <test>.hex (one token per sample, {code1, code0}, 24 bits) and <test>.plan
(the bench's operations in time order). Fixed seeds; run from the repository root:
    python3 tests/model/gen_cases.py [test ...]
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import loran_model as lm  # noqa: E402

CASES_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cases")
HEADER = ("made by tests/model/gen_cases.py (fixed seeds); remake with "
          "python3 tests/model/gen_cases.py")
IRQ_RESULT_RECORD = lm.IRQ_RESULT | lm.IRQ_RECORD


def thresh(level, hyst, shift):
    return level | (hyst << 8) | (shift << 16)


def to_codes(values):
    """Sample values in 8-bit LSBs to 12-bit offset-binary codes, clipped at full scale."""
    return np.clip(np.round(2048 + 16 * np.asarray(values)), 0, 4095).astype(np.int64)


def burst(amplitude, tau, freq, length=None):
    """A decaying tone burst whose first sample is its largest."""
    if length is None:
        length = int(6 * tau) + 1
    t = np.arange(length)
    return amplitude * np.exp(-t / tau) * np.cos(2 * np.pi * freq * t)


class Builder:
    """Grows one test: segments of waveform between hard resets and the plan over them."""

    def __init__(self, name, seed, mode="directed"):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.ops = [["mode", mode]]
        self.done_tokens = []
        self.new_segment(None)
        self.case_id = 0
        self.results = []

    # ---- waveform --------------------------------------------------------------------
    def new_segment(self, reset_op):
        self.segment_offset = sum(len(t) for t in self.done_tokens)
        self.v0 = np.zeros(0)
        self.v1 = np.zeros(0)
        if reset_op is None:
            self.ops.append(["segment", str(self.segment_offset), "0"])
        else:
            self.ops.append(reset_op + [str(self.segment_offset), "0"])
        self.segment_op = self.ops[-1]
        self.prime_start = 0
        self.free_at = 0

    def length(self):
        return len(self.v0)

    def extend_to(self, count, sigma0=2.0, sigma1=None):
        if sigma1 is None:
            sigma1 = sigma0
        extra = count - self.length()
        if extra > 0:
            self.v0 = np.concatenate([self.v0, self.rng.normal(0, sigma0, extra)])
            self.v1 = np.concatenate([self.v1, self.rng.normal(0, sigma1, extra)])

    def add(self, channel, start, values):
        self.extend_to(start + len(values))
        target = self.v0 if channel == 0 else self.v1
        target[start:start + len(values)] += values

    def put(self, channel, start, values):
        self.extend_to(start + len(values))
        target = self.v0 if channel == 0 else self.v1
        target[start:start + len(values)] = values

    def trim(self, count):
        self.v0 = self.v0[:count]
        self.v1 = self.v1[:count]

    def segment_tokens(self):
        return (to_codes(self.v1) << 12) | to_codes(self.v0)

    def all_tokens(self):
        return np.concatenate(self.done_tokens + [self.segment_tokens()])

    def close_segment(self):
        self.segment_op[-1] = str(self.length())
        self.done_tokens.append(self.segment_tokens())

    def run_model(self):
        self.segment_op[-1] = str(self.length())
        return lm.run_model(self.ops, self.all_tokens())

    # ---- plan ------------------------------------------------------------------------
    def op(self, *fields):
        self.ops.append([str(f) for f in fields])

    def config(self, n, level_hyst_shift=(32, 8, 4), holdoff=0, pretrig=256, window=1024,
               ch_en=3, irq_enable=IRQ_RESULT_RECORD):
        self.extend_to(n + 1)
        self.op("config", n, hex(thresh(*level_hyst_shift)), holdoff, pretrig, window,
                hex(ch_en << 8), hex(irq_enable))
        self.cfg = dict(holdoff=holdoff, pretrig=pretrig, window=window)

    def enable_sample(self, a0):
        return max(a0 + max(self.cfg["holdoff"], self.cfg["pretrig"]),
                   self.prime_start + lm.PRIME_SAMPLES)

    def measure(self, delay, dump=0, tail=None):
        """Close a measurement: run the model to find its end, trim the waveform after it."""
        case_id = self.case_id
        self.case_id += 1
        self.op("measure", case_id, delay, dump)
        if tail:
            self.extend_to(self.length() + tail)
        result = self.run_model().results[-1]
        end = result["end"]
        self.extend_to(end + lm.READBACK_PERIODS + 4)
        self.trim(end + lm.READBACK_PERIODS + 4)
        self.free_at = end + lm.READBACK_PERIODS
        self.results.append(result)
        return result

    def impulse_case(self, delay, sigma=2.0, amplitude=90.0, tau=25.0, freq=0.07, gain=0.85,
                     offset=0, ch_en=3, **cfg):
        """Burst on the leading channel at sample p, the same burst delay samples later on
        the other (channel 1 lags for a positive delay)."""
        n_cfg = self.free_at
        self.extend_to(n_cfg, sigma)
        self.config(n_cfg, ch_en=ch_en, **cfg)
        a0 = n_cfg + 1
        p = self.enable_sample(a0) + offset
        self.extend_to(p + lm.BUF_DEPTH + 400 + abs(delay), sigma)
        shape = burst(amplitude, tau, freq)
        lead, lag_channel = (0, 1) if delay >= 0 else (1, 0)
        self.add(lead, p, shape)
        self.add(lag_channel, p + abs(delay), gain * shape)
        self.op("arm", a0, 0)
        return self.measure(delay), p


def write_test(builder, extra_ops=()):
    builder.close_segment()
    tokens = np.concatenate(builder.done_tokens)
    base = os.path.join(CASES_DIR, builder.name)
    with open(base + ".hex", "w") as wave:
        wave.write(f"// {builder.name} waveform: {HEADER}\n")
        wave.write("// one token per sample period: code of channel 1 (bits 23:12) and of "
                   "channel 0 (bits 11:0)\n")
        for start in range(0, len(tokens), 16):
            wave.write(" ".join(f"{int(t):06x}" for t in tokens[start:start + 16]) + "\n")
    with open(base + ".plan", "w") as plan:
        plan.write(f"# {builder.name} plan: {HEADER}\n")
        plan.write("# operations in time order; sample numbers count from the last hard "
                   "reset\n")
        for op in builder.ops + list(extra_ops):
            plan.write(" ".join(op) + "\n")
        plan.write("end\n")
    lm.run_model(builder.ops, tokens)  # the finished plan must run through the model
    print(f"{builder.name}: {len(tokens)} samples, {len(builder.results)} measurements")


# ---- tests ---------------------------------------------------------------------------
def top_impulse():
    b = Builder("top_impulse", 101)
    cases = [
        dict(delay=37),
        dict(delay=-53, holdoff=150, pretrig=100, window=300, level_hyst_shift=(40, 12, 3)),
        dict(delay=0, pretrig=500, window=512, gain=1.0),
        dict(delay=120, ch_en=2, window=400, freq=0.11),
        dict(delay=-97, ch_en=1, pretrig=300, window=600, tau=15.0),
        dict(delay=5, holdoff=20, pretrig=1000, window=200, tau=8.0, offset=7),
        dict(delay=-1, level_hyst_shift=(50, 20, 0), window=200, offset=13, freq=0.04),
    ]
    for case in cases:
        result, p = b.impulse_case(**case)
        # Only the lagging channel enabled: the trigger comes with the delayed copy.
        lagging_only = case.get("ch_en") == (2 if case["delay"] > 0 else 1)
        expect_trig = p + abs(case["delay"]) if lagging_only else p
        assert result["trig"] == expect_trig, (case, result["trig"], expect_trig)
        assert result["lag"] == case["delay"], (case, result["lag"])
    write_test(b)


def top_corners():
    b = Builder("top_corners", 202)
    # Trigger enable limited by the history priming: first enabled sample 292.
    result, p = b.impulse_case(delay=-20, pretrig=100, window=300)
    assert result["lag"] == -20
    assert p == lm.PRIME_SAMPLES and result["trig"] == p
    # Delays at both ends of the lag range: out of range.
    sharp = dict(sigma=1.0, amplitude=100.0, tau=5.0, freq=0.21)
    result, _ = b.impulse_case(delay=-146, window=400, **sharp)
    assert result["lag"] == -146
    result, _ = b.impulse_case(delay=146, window=300, **sharp)
    assert result["lag"] == 146
    # The impulse on the pretrigger boundary, PRETRIG above HOLDOFF and below it.
    for holdoff, pretrig in ((50, 300), (400, 120)):
        n_before = b.free_at + 1
        result, p = b.impulse_case(delay=31, holdoff=holdoff, pretrig=pretrig, window=256)
        assert p == n_before + max(holdoff, pretrig) and result["trig"] == p
    # Rising one sample before the boundary: the detector is active when enabled and must
    # release first; a second impulse follows.
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=200, window=256)
    enable = b.enable_sample(n_cfg + 1)
    b.extend_to(enable + lm.BUF_DEPTH + 400)
    b.add(0, enable - 1, burst(90.0, 20.0, 0.02))
    b.add(1, enable - 1 + 12, 0.8 * burst(90.0, 20.0, 0.02))
    b.add(0, enable + 200, burst(90.0, 20.0, 0.05))
    b.add(1, enable + 200 + 12, 0.8 * burst(90.0, 20.0, 0.05))
    b.op("arm", n_cfg + 1, 0)
    result = b.measure(12)
    assert result["trig"] > enable, result
    print(f"  rise before the boundary {enable - 1}: trigger at {result['trig']}")
    # HOLDOFF = PRETRIG = 0 with a primed history: the trigger is enabled on a0 itself;
    # WINDOW = 1.
    result, p = b.impulse_case(delay=3, holdoff=0, pretrig=0, window=1)
    assert result["trig"] == p == result["a0"]
    # PRETRIG = 2047: one post-trigger pair.
    result, p = b.impulse_case(delay=-9, pretrig=2047, window=16)
    assert result["trig"] == p
    # Both channels clipped at code 0x000 over the whole window: every R is +2^24, all
    # equal, so lag 0 wins on the tie rules. Software trigger, channel triggers off.
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=292, window=1024, ch_en=0)
    a0 = n_cfg + 1
    trig = b.enable_sample(a0)
    b.extend_to(trig + lm.BUF_DEPTH)
    b.put(0, trig - 300, np.full(1400, -300.0))
    b.put(1, trig - 300, np.full(1400, -300.0))
    b.op("arm", a0, 0)
    b.op("swtrig")
    result = b.measure(0)
    assert result["trig"] == trig and result["lag"] == 0
    assert all(value == 1 << 24 for value in result["corr"])
    # A loud burst clipping both channels at 0x000 and 0xFFF.
    b.impulse_case(delay=25, amplitude=400.0, tau=60.0, freq=0.03, gain=1.0, window=512)
    # Known-frequency tones captured by software trigger, checked through their spectrum.
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=1024, window=1024, ch_en=0)
    a0 = n_cfg + 1
    trig = b.enable_sample(a0)
    b.extend_to(trig + lm.BUF_DEPTH, sigma0=1.0)
    start = n_cfg - 10
    t = np.arange(b.length() - start)
    freq0, freq1 = 1000, 2500
    b.add(0, start, 70.0 * np.sin(2 * np.pi * freq0 / lm.SAMPLE_RATE * t + 0.3))
    b.add(1, start, 60.0 * np.sin(2 * np.pi * freq1 / lm.SAMPLE_RATE * t + 1.1))
    b.op("arm", a0, 0)
    b.op("swtrig")
    tone_case = b.case_id
    result = b.measure(0, dump=1)
    assert result["trig"] == trig
    write_test(b, extra_ops=[["tone", str(tone_case), str(freq0), str(freq1)]])


def top_stats():
    b = Builder("top_stats", 303, mode="stats")
    hits = 0
    count = 40
    for _ in range(count):
        delay = int(b.rng.integers(-140, 141))
        sigma = float(b.rng.uniform(2.0, 12.0))
        result, _ = b.impulse_case(
            delay=delay, sigma=sigma, amplitude=float(b.rng.uniform(90, 125)),
            tau=float(b.rng.uniform(4, 14)), freq=float(b.rng.uniform(0.002, 0.02)),
            gain=float(b.rng.uniform(0.25, 1.0)), offset=int(b.rng.integers(0, 40)),
            window=int(b.rng.choice([256, 512, 768, 1024])), level_hyst_shift=(64, 16, 5))
        hits += result["lag"] == delay
    print(f"  model lag equals the generated delay in {hits} of {count} cases")
    write_test(b)


def top_resets():
    b = Builder("top_resets", 404)
    b.impulse_case(delay=60, pretrig=200, window=256)
    b.impulse_case(delay=-30, window=300)  # re-arm
    # Armed and triggered, then a soft reset written in mid-frame while acquiring; an ARM
    # in the same period makes the cut sample a0, the software trigger fires when enabled.
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=400, window=300)
    a0 = n_cfg + 1
    p = b.enable_sample(a0) + 5
    soft = p + 300
    b.extend_to(soft + lm.BUF_DEPTH + 600)
    b.add(0, p, burst(90.0, 25.0, 0.07))
    b.add(1, p + 20, 0.8 * burst(90.0, 25.0, 0.07))
    b.op("arm", a0, 0)
    b.op("softreset", soft, 30)
    b.op("arm", soft, 45)
    b.op("swtrig")
    b.op("live", soft)
    b.prime_start = soft
    b.add(0, soft + 420, burst(90.0, 25.0, 0.07))
    b.add(1, soft + 420 + 44, 0.8 * burst(90.0, 25.0, 0.07))
    b.op("badlead", 1, soft + 600, hex(0x2))
    # Distinct values around the cut frames, so that a repeat cannot pass by chance.
    b.put(0, soft - 1, np.array([60.0, -70.0]))
    b.put(1, soft - 1, np.array([-50.0, 75.0]))
    b.put(1, soft + 599, np.array([70.0, -70.0]))
    result = b.measure(44)
    assert result["trig"] == soft + 400 and result["a0"] == soft
    # Armed and triggered, then a hard reset in mid-frame; a measurement after it.
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=256, window=256)
    a0 = n_cfg + 1
    p = b.enable_sample(a0) + 3
    b.extend_to(p + 200)
    b.add(0, p, burst(90.0, 25.0, 0.07))
    b.add(1, p + 15, 0.8 * burst(90.0, 25.0, 0.07))
    b.op("arm", a0, 0)
    b.extend_to(p + 101)
    b.trim(p + 101)
    b.close_segment()
    b.new_segment(["hardreset", str(p + 100), "40", "37"])
    b.extend_to(30)
    b.op("at", 5)
    for name in ("STATUS", "SAMPLE_COUNT", "RESULT_LAG", "PEAK_VALUE", "TRIG_TIME",
                 "IRQ_STATUS", "IRQ_ENABLE", "CTRL", "THRESH", "PRETRIG", "WINDOW", "LIVE"):
        b.op("apb", 0, hex(lm.REG[name]), 0, 0)
    b.free_at = 19
    b.impulse_case(delay=-77, offset=8)
    # A soft reset outside the frame window cuts nothing.
    soft = b.free_at
    b.extend_to(soft + 40)
    b.op("softreset", soft, 600)
    b.op("live", soft + 1)
    b.op("at", soft + 2)
    b.op("apb", 0, hex(lm.REG["STATUS"]), 0, 0)
    write_test(b)


def top_regs():
    b = Builder("top_regs", 505)
    reg = lm.REG
    b.extend_to(40)

    def read(name_or_addr):
        addr = reg[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        b.op("apb", 0, hex(addr), 0, 0)

    def write(name_or_addr, data, strb=0xF):
        addr = reg[name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
        b.op("apb", 1, hex(addr), hex(data), hex(strb))

    # Reset values; readback with no record and no result.
    b.op("at", 3)
    for name in reg:
        read(name)
    # Unmapped and misaligned offsets, read and written.
    b.op("at", 4)
    for addr in (0x050, 0x054, 0x0FC, 0x800, 0xFFC, 0x001, 0x002, 0x003, 0x006, 0x015,
                 0x04D):
        read(addr)
        write(addr, 0xFFFFFFFF)
    write(0x005, 0x1)  # ARM through a misaligned CTRL address: refused, no effect
    read("STATUS")
    # Writes to read-only registers.
    b.op("at", 5)
    for name in ("ID", "RESULT_LAG", "PEAK_VALUE", "PEAK_PREV", "PEAK_NEXT", "TRIG_TIME",
                 "SAMPLE_COUNT", "LIVE", "BUF_DATA", "CORR_DATA"):
        write(name, 0x5A5A5A5A)
        read(name if name not in ("BUF_DATA", "CORR_DATA") else "STATUS")
    # Value checks on the merged value, byte lanes.
    b.op("at", 6)
    for value in (0, 1025, 2048, 0xFFFF, 1024, 1, 0x0FF):
        write("WINDOW", value)
    read("WINDOW")
    write("WINDOW", 0, 0x1)  # merged 0: refused
    read("WINDOW")
    write("WINDOW", 0x0300, 0x2)  # merged 0x3FF
    read("WINDOW")
    for value in (2048, 0xFFFF, 2047, 0):
        write("PRETRIG", value)
    read("PRETRIG")
    write("PRETRIG", 0x805, 0x1)  # lane 1 not written: merged 5
    read("PRETRIG")
    b.op("at", 7)
    for value in (thresh(0, 0, 4), thresh(32, 32, 4), thresh(32, 40, 4), thresh(32, 31, 2)):
        write("THRESH", value)
    read("THRESH")
    write("THRESH", 0x05, 0x1)  # LEVEL 5 with HYST 31: refused
    read("THRESH")
    write("HOLDOFF", 0x1234, 0x2)
    read("HOLDOFF")
    for value in (2048, 2047):
        write("BUF_INDEX", value)
    read("BUF_INDEX")
    for value in (293, 512, 292):
        write("CORR_INDEX", value)
    read("CORR_INDEX")
    read("BUF_DATA")
    read("CORR_DATA")
    read("BUF_INDEX")
    read("CORR_INDEX")
    b.op("at", 8)
    write("IRQ_ENABLE", 0xFF)
    read("IRQ_ENABLE")
    write("IRQ_STATUS", 0xF)
    write("STATUS", 0xFFFFFFFF)
    write("CTRL", 0x101, 0x2)  # ARM bit without its lane: CH_EN only
    read("CTRL")
    read("STATUS")
    write("CTRL", 0x313)  # ARM and ABORT: ABORT acts first (ignored while idle)
    read("STATUS")
    read("CTRL")
    # A measurement; the lock applies from the clock after the ARM write.
    n_cfg = 10
    b.config(n_cfg, level_hyst_shift=(40, 10, 4), pretrig=256, window=256)
    write("BUF_INDEX", 0)
    write("CORR_INDEX", 0)
    a0 = n_cfg + 1
    b.op("armb2b", a0, 0, hex(reg["WINDOW"]), hex(0x100))
    b.op("at", a0 + 2)
    write("THRESH", thresh(30, 5, 3))
    write("HOLDOFF", 3)
    write("PRETRIG", 10)
    write("WINDOW", 10)
    for name in ("THRESH", "HOLDOFF", "PRETRIG", "WINDOW", "STATUS"):
        read(name)
    read("BUF_DATA")
    read("CORR_DATA")
    write("BUF_INDEX", 5)
    read("BUF_INDEX")
    write("BUF_INDEX", 0)
    write("CTRL", 0x300)
    write("STATUS", 0x70000)
    enable = b.enable_sample(a0)
    b.op("at", enable - 3)
    read("STATUS")
    b.op("at", enable + 2)
    read("STATUS")
    p = enable + 10
    b.extend_to(p + lm.BUF_DEPTH + 300)
    b.add(0, p, burst(90.0, 25.0, 0.07))
    b.add(1, p + 66, 0.8 * burst(90.0, 25.0, 0.07))
    b.op("at", p + 3)
    read("STATUS")
    read("TRIG_TIME")
    read("BUF_DATA")
    result = b.measure(66)
    # Readback after the measurement, index wrap.
    n = b.free_at
    b.extend_to(n + 40)
    b.op("at", n)
    write("BUF_INDEX", 2047)
    read("BUF_DATA")
    read("BUF_INDEX")
    read("BUF_DATA")
    write("CORR_INDEX", 292)
    read("CORR_DATA")
    read("CORR_INDEX")
    read("CORR_DATA")
    read("RESULT_LAG")
    read("STATUS")
    # ARM, then ABORT: no result, no record.
    b.op("arm", n + 1, 0)
    b.op("at", n + 2)
    read("STATUS")
    read("BUF_DATA")
    read("CORR_DATA")
    write("CTRL", 0x302)
    b.op("at", n + 3)
    read("STATUS")
    read("BUF_DATA")
    read("CORR_DATA")
    read("BUF_INDEX")
    read("RESULT_LAG")
    read("TRIG_TIME")
    assert result["lag"] == 66
    write_test(b)


def top_aborts():
    b = Builder("top_aborts", 606)
    reg = lm.REG
    after_reads = ("STATUS", "IRQ_STATUS", "RESULT_LAG", "PEAK_VALUE", "PEAK_PREV",
                   "PEAK_NEXT", "TRIG_TIME", "CORR_DATA", "BUF_DATA", "STATUS")
    cases = []

    def aborted(n_arm, n_abort, phase, delay):
        """ARM at phase 0 of n_arm with an impulse on it, ABORT completing at `phase` of
        n_abort, then the registers once any window left running would have ended."""
        b.extend_to(n_arm + 60)
        b.op("at", n_arm - 1)
        b.op("apb", 1, hex(reg["IRQ_STATUS"]), hex(0xF), hex(0xF))
        b.add(0, n_arm, burst(90.0, 3.0, 0.05))
        b.add(1, n_arm + delay, 0.8 * burst(90.0, 3.0, 0.05))
        b.op("arm", n_arm, 0)
        b.op("abort", n_abort, phase)
        b.op("at", n_abort + 6)
        for name in after_reads:
            b.op("apb", 0, hex(reg[name]), 0, 0)
        cases.append((n_arm, n_abort, phase))
        b.free_at = n_arm + 60

    # A measurement first, so that the results an abort must keep are not the reset values.
    b.impulse_case(delay=23, pretrig=256, window=256)
    # ABORT on each clock around the trigger sample's entry: the trigger is dropped up to
    # the clock after its entry, and stands from the clock it is tagged on; either way the
    # window stops with the measurement. A measurement follows each half of the phases, the
    # first right after the last abort that drops the trigger.
    last_drop = lm.TRIG_LAST_DROP - lm.ABORT_REACH
    for phases, delay in ((range(last_drop - 8, last_drop + 1), -41),
                          (range(last_drop + 1, last_drop + 9), 119)):
        b.config(b.free_at, holdoff=0, pretrig=0, window=2)
        b.free_at += 2
        for phase in phases:
            aborted(b.free_at, b.free_at, phase, 4)
        b.impulse_case(delay=delay, pretrig=700, window=512)
    # ABORT on each clock around the end of the last sweep: win_done on clock 300 of it, the
    # peak's done 2 clocks later. An abort pulse before that done drops the window whole; one
    # on it or later lets the result be published. Written to complete on the win_done clock
    # or the clock after, the ABORT shows in STATUS by the publish clock, so the publish is no
    # new result (no RESULT cause); later, only RESULT_VALID goes. A measurement follows each
    # half.
    last_drop = lm.PEAK_DONE - 1 - lm.ABORT_REACH
    for phases, delay in ((range(last_drop - 8, last_drop + 1), 88),
                          (range(last_drop + 1, last_drop + 10), -3)):
        b.config(b.free_at, holdoff=0, pretrig=0, window=2)
        b.free_at += 2
        for phase in phases:
            aborted(b.free_at, b.free_at + 1, phase, 1)
        b.impulse_case(delay=delay, pretrig=1024, window=1024)

    # The plan must reach both outcomes on each side of each boundary.
    model = b.run_model()
    apb_ops = [op for op in b.ops if op[0] == "apb"]
    apb_lines = [line.split() for line in model.out if line.startswith("apb ")]
    assert len(apb_ops) == len(apb_lines)
    statuses = [int(line[6], 16) for op, line in zip(apb_ops, apb_lines)
                if op[1] == "0" and int(op[2], 0) == reg["STATUS"]]
    irq_reads = [int(line[6], 16) for op, line in zip(apb_ops, apb_lines)
                 if op[1] == "0" and int(op[2], 0) == reg["IRQ_STATUS"]]
    assert len(statuses) == 2 * len(cases) and len(irq_reads) == len(cases)
    for index, (n_arm, n_abort, phase) in enumerate(cases):
        status, irq_status = statuses[2 * index], irq_reads[index]
        assert status & 0x1C7 == 0, (phase, hex(status))  # idle, no result, no record
        assert irq_status & IRQ_RESULT_RECORD in (0, lm.IRQ_RESULT), (phase, irq_status)
        if n_arm == n_abort:
            assert bool(status & 0x8) == (phase + lm.ABORT_REACH > lm.TRIG_LAST_DROP)
            assert irq_status & IRQ_RESULT_RECORD == 0
        else:
            assert status & 0x8
            counted = bool(irq_status & lm.IRQ_RESULT)
            assert counted == (phase >= lm.PEAK_DONE), (phase, irq_status)
    write_test(b)


def top_softreset_b2b():
    """After an ARM that leaves the block ARMED (the history is not primed yet) and ten idle
    clocks, a SOFT_RESET write and, back to back with it, a write to each locked register
    (taken, its value read back) or a STATUS read (nothing armed)."""
    b = Builder("top_softreset_b2b", 909)
    reg = lm.REG
    probes = (("WINDOW", 7), ("STATUS", None), ("THRESH", thresh(40, 10, 3)),
              ("HOLDOFF", 99), ("PRETRIG", 300))
    b.extend_to(len(probes) + 4)
    for n, (name, data) in enumerate(probes):
        write = data is not None
        # The ARM write completes 2 clocks after its edge; the next setup phase 10 clocks later.
        b.op("cmd", n, lm.REG_PHASE, hex(lm.CTRL_ARM))
        b.op("b2b", n, lm.REG_PHASE + 12, hex(lm.CTRL_SOFT_RESET), int(write), hex(reg[name]),
             hex(data or 0), hex(0xF))
        if write:
            b.op("apb", 0, hex(reg[name]), 0, 0)
    model = b.run_model()
    b2b = [line.split() for line in model.out if line.startswith("b2b ")]
    reads = [line.split() for line in model.out if line.startswith("apb ")]
    assert len(b2b) == len(probes) and len(reads) == len(probes) - 1
    for (name, data), line in zip(probes, b2b):
        assert line[8] == "0", (name, line)  # accepted
        if data is None:
            assert int(line[9], 16) & lm.STATUS_ARMED == 0, line
    for (name, data), line in zip([p for p in probes if p[1] is not None], reads):
        assert int(line[6], 16) == data, (name, line)
    write_test(b)


def top_result_publish():
    """STATUS polled on every clock around four publishes, alternately at lag +146
    (OUT_OF_RANGE) and at lag 0, each the clock after the other's: x0 is +100 throughout, x1
    0 but for one +100 sample, WINDOW 1 and PRETRIG 0, only the software trigger enabled.
    Each measurement is aborted after its publish, while its record runs."""
    b = Builder("top_result_publish", 808)
    reg = lm.REG
    first, spacing = 300, 300  # trigger samples: no x1 sample of one window in another's
    poll_phase = lm.PEAK_DONE - 14  # 12 clocks before win_done (2 before the publish)
    poll_count = 16
    cases = ((lm.MAX_LAG, 0), (0, 0), (lm.MAX_LAG, 1), (0, 1))  # lag, poll phase offset
    length = first + spacing * len(cases) + 40
    b.put(0, 0, np.full(length, 100.0))
    b.put(1, 0, np.zeros(length))
    b.config(0, holdoff=0, pretrig=0, window=1, ch_en=0)
    for index, (lag, offset) in enumerate(cases):
        trig = first + spacing * index
        # R[k] = x0[T-146] x1[T-146+k]: the +100 of x1 at T-146+lag.
        b.v1[trig - lm.MAX_LAG + lag] = 100.0
        b.op("arm", trig - 20, 0)
        b.op("at", trig - 1)
        b.op("swtrig")
        b.op("statuspoll", trig, poll_phase + offset, poll_count)
        b.op("apb", 0, hex(reg["TRIG_TIME"]), 0, 0)
        b.op("abort", trig + 1, lm.REG_PHASE)
    model = b.run_model()
    polls = [line.split() for line in model.out if line.startswith("statuspoll ")]
    times = [line.split() for line in model.out if line.startswith("apb ")]
    assert len(polls) == len(cases) and len(times) == len(cases)
    for index, ((lag, _), poll, time) in enumerate(zip(cases, polls, times)):
        before, after, got_lag = (int(v, 16) for v in poll[4:7])
        assert int(time[6], 16) == first + spacing * index, time
        assert got_lag == lag, poll
        assert bool(after & lm.STATUS_OUT_OF_RANGE) == (lag == lm.MAX_LAG), poll
        assert after & lm.STATUS_RESULT_VALID and not before & lm.STATUS_RESULT_VALID, poll
        assert after & lm.STATUS_STATE == lm.STATE_ACQUIRE, poll
    write_test(b)


def flat_impulse_plan(b, length):
    """x0 at +100 throughout and x1 at 0, for results placed by one x1 sample each."""
    b.put(0, 0, np.full(length, 100.0))
    b.put(1, 0, np.zeros(length))


def software_measurement(b, n_arm, trig):
    """ARM at phase 0 of n_arm, SW_TRIG after sample trig - 1: trig is the trigger sample."""
    if n_arm is not None:
        b.op("arm", n_arm, 0)
    b.op("at", trig - 1)
    b.op("swtrig")


def end_cases(b, cases, pretrig, window, first_arm, rearm):
    """Measurements whose record completes before the window: each triggered by software on
    the sample after its first enabled one, its result at lag +146 or 0 by one x1 sample,
    STATUS polled back to back across its end from the poll phase + offset. Under AUTO_REARM
    (rearm) only the first is armed by a command, each next one by the re-arm."""
    reg = lm.REG
    poll_phase = lm.PEAK_DONE - 14  # 12 clocks before win_done
    a0 = first_arm
    ends = []
    for index, (lag, offset) in enumerate(cases):
        trig = a0 + pretrig + 1
        last = trig + window - 1
        # R[k] = 100 x the x1 samples at m + k, m over the window: one at the window's last
        # sample gives k = +146 alone; one at T - 146 gives every k from 1 - W to 0, and the
        # tie goes to k = 0.
        b.v1[last if lag == lm.MAX_LAG else trig - lm.MAX_LAG] = 100.0
        software_measurement(b, a0 if index == 0 or not rearm else None, trig)
        b.op("endpoll", last, poll_phase + offset, 16)
        b.op("apb", 0, hex(reg["STATUS"]), 0, 0)
        ends.append((lag, last))
        a0 = last + 1 if rearm else last + 3
    return ends


def check_end_polls(model, cases, rearm):
    polls = [line.split() for line in model.out if line.startswith("endpoll ")]
    assert len(polls) == len(cases), polls
    for (lag, _), poll in zip(cases, polls):
        before, after, got_lag = (int(v, 16) for v in poll[4:7])
        assert got_lag & 0x1FF == lag & 0x1FF, poll
        assert before & lm.STATUS_STATE == lm.STATE_ACQUIRE, poll
        assert after & lm.STATUS_RESULT_VALID, poll
        assert bool(after & lm.STATUS_OUT_OF_RANGE) == (lag == lm.MAX_LAG), poll
        if rearm:
            assert after & lm.STATUS_STATE == lm.STATE_ARMED, poll
            assert not after & lm.STATUS_RECORD_READY, poll
        else:
            assert after & lm.STATUS_STATE == lm.STATE_IDLE, poll
            assert after & lm.STATUS_RECORD_READY, poll
            assert not before & lm.STATUS_RESULT_VALID, poll


def top_end_publish():
    """Two measurements whose record completes before the window (PRETRIG 1990, WINDOW 60),
    STATUS polled back to back across each end, from an even and from an odd clock: the first
    word that shows the end (IDLE, RECORD_READY) shows RESULT_VALID and the new result's
    OUT_OF_RANGE (lag +146, then lag 0)."""
    b = Builder("top_end_publish", 1001)
    pretrig, window = 1990, 60
    cases = ((lm.MAX_LAG, 0), (0, 1))
    length = 2 * (pretrig + window + 8) + 20
    flat_impulse_plan(b, length)
    b.config(0, holdoff=0, pretrig=pretrig, window=window, ch_en=0, irq_enable=0)
    end_cases(b, cases, pretrig, window, first_arm=1, rearm=False)
    check_end_polls(b.run_model(), cases, rearm=False)
    write_test(b)


def top_end_rearm():
    """The same under AUTO_REARM: three measurements in a row, results alternately at +146 and
    0; each end polled (the second from an even, the third from an odd clock, each with the
    previous result and its opposite OUT_OF_RANGE held): the first word that shows the end
    (ARMED again) shows the new OUT_OF_RANGE. An ABORT stops the fourth."""
    b = Builder("top_end_rearm", 1002)
    pretrig, window = 1990, 60
    cases = ((lm.MAX_LAG, 0), (0, 0), (lm.MAX_LAG, 1))
    length = 3 * (pretrig + window + 8) + 20
    flat_impulse_plan(b, length)
    b.config(0, holdoff=0, pretrig=pretrig, window=window, ch_en=0, irq_enable=0)
    b.op("apb", 1, hex(lm.REG["CTRL"]), hex(lm.CTRL_AUTO_REARM), hex(0xF))
    ends = end_cases(b, cases, pretrig, window, first_arm=1, rearm=True)
    b.op("abort", ends[-1][1] + 2, lm.REG_PHASE)
    model = b.run_model()
    check_end_polls(model, cases, rearm=True)
    polls = [line.split() for line in model.out if line.startswith("endpoll ")]
    for poll in polls[1:]:
        before, after = int(poll[4], 16), int(poll[5], 16)
        assert before & lm.STATUS_RESULT_VALID, poll
        assert (before ^ after) & lm.STATUS_OUT_OF_RANGE, poll
    write_test(b)


def top_publish_met():
    """A publish met by a command taken since its window ended, the record still running:
    ABORT writes completing on the win_done clock and on the clock after, with the previous
    result unread and with it read, and SOFT_RESET writes completing on those clocks (from
    the first the soft-reset pulse lands on the publish clock). None is a new result: no
    RESULT cause, no RESULT_OVERRUN, RESULT_VALID 0, the unread state left as it was; the
    result registers take the aborted window's values. Between them, publishes with nothing
    taken: RESULT set, RESULT_OVERRUN exactly over an unread result."""
    b = Builder("top_publish_met", 1003)
    reg = lm.REG
    window = 2
    spacing = 300  # no x1 sample of one window in another's; a soft reset re-primes within it
    # (command, completion phase, read RESULT_LAG first); None: a normal publish, the
    # measurement aborted after it. Each result has its own PEAK_VALUE, 100 x its x1 sample.
    cases = [(None, None, False),
             ("abort", lm.WIN_DONE, False), ("abort", lm.WIN_DONE + 1, False),
             (None, None, False),
             ("abort", lm.WIN_DONE, True), ("abort", lm.WIN_DONE + 1, False),
             (None, None, False),
             ("softresetat", lm.WIN_DONE, False),
             (None, None, False),
             ("softresetat", lm.WIN_DONE + 1, False),
             (None, None, False)]
    trig = lm.PRIME_SAMPLES + 4
    plan = []
    for index, (command, phase, read_first) in enumerate(cases):
        plan.append((trig, command, phase, read_first, 20 + 5 * index))
        trig += spacing
    flat_impulse_plan(b, trig + 20)
    b.config(0, holdoff=0, pretrig=0, window=window, ch_en=0, irq_enable=lm.IRQ_RESULT)
    for trig, command, phase, read_first, amplitude in plan:
        last = trig + window - 1
        # R[k] = 100 (x1[T-146+k] + x1[T-145+k]): one x1 sample at T - 145 + 10 gives lags 10
        # and 11 the same value, and the tie goes to 10.
        b.v1[trig - lm.MAX_LAG + 1 + 10] = float(amplitude)
        if read_first:
            b.op("apb", 0, hex(reg["RESULT_LAG"]), 0, 0)
        software_measurement(b, trig - 3, trig)
        if command is None:
            b.op("abort", last, lm.REG_PHASE)
        else:
            b.op(command, last, phase)
        b.op("at", last + 1)
        for name in ("IRQ_STATUS", "STATUS", "PEAK_VALUE"):
            b.op("apb", 0, hex(reg[name]), 0, 0)
        b.op("irqpin")
        b.op("apb", 1, hex(reg["IRQ_STATUS"]), hex(0xF), hex(0xF))
        b.op("apb", 1, hex(reg["STATUS"]), hex(lm.STATUS_RESULT_OVERRUN), hex(0xF))
    model = b.run_model()
    reads = [line.split() for line in model.out if line.startswith("apb 0 ")]
    values = {name: [int(r[6], 16) for r in reads if int(r[2], 16) == reg[name]]
              for name in ("IRQ_STATUS", "STATUS", "PEAK_VALUE")}
    assert all(len(v) == len(plan) for v in values.values()), values
    for index, (trig, command, phase, read_first, amplitude) in enumerate(plan):
        irq, status, value = (values[name][index]
                              for name in ("IRQ_STATUS", "STATUS", "PEAK_VALUE"))
        assert bool(irq & lm.IRQ_RESULT) == (command is None), (index, irq)
        assert not status & lm.STATUS_RESULT_VALID, (index, status)
        assert value == (0 if command == "softresetat" else 100 * amplitude), (index, value)
        # Only the first normal publish after the first result, left unread through two
        # aborted publishes, is an overrun.
        assert bool(status & lm.STATUS_RESULT_OVERRUN) == (index == 3), (index, status)
    write_test(b)


# ---- top_random: constrained-random plans on the live model ---------------------------
RANDOM_SAMPLE_DIV = 768  # the build's SAMPLE_DIV (test.mk), for the bench's timing
APB_CLOCKS = 6  # an access with its wait states, rounded up
VISIT_OPS_MAX = 30  # accesses after an `at`, all done before the period ends
STATE_NAMES = ("IDLE", "ARMED", "WAIT_TRIG", "ACQUIRE")
LOCKED = ("THRESH", "HOLDOFF", "PRETRIG", "WINDOW")


class RandomPlan:
    """One random plan, its waveform grown as it goes and the reference model run along it,
    so that each draw knows the state it lands in and the bench's timing stays possible."""

    def __init__(self, name, seed):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.ops = []
        self.done_tokens = []
        self.model = lm.Model(np.zeros(0, dtype=np.int64))
        self.cover = {}
        self.emit("mode", "directed")
        self.new_segment(None)

    # ---- plan and waveform -------------------------------------------------------------
    def emit(self, *fields):
        op = [str(f) for f in fields]
        self.ops.append(op)
        self.model.run_op(op)
        return op

    def count(self, what):
        self.cover[what] = self.cover.get(what, 0) + 1

    def new_segment(self, reset):
        self.offset = sum(len(t) for t in self.done_tokens)
        self.sigma = float(self.rng.uniform(1.0, 6.0))
        self.v0 = np.zeros(0)
        self.v1 = np.zeros(0)
        if reset is None:
            self.segment_op = self.emit("segment", self.offset, 0)
        else:
            self.segment_op = self.emit(*reset, self.offset, 0)
        self.clock = 0  # the bench's time: edges since the hard reset, an upper estimate
        self.visit_ops = None
        self.free = 2  # the first sample a new episode may use
        self.extend_to(400)

    def close_segment(self, length):
        self.v0 = self.v0[:length]
        self.v1 = self.v1[:length]
        self.segment_op[-1] = str(length)
        self.done_tokens.append((to_codes(self.v1) << 12) | to_codes(self.v0))

    def sync(self):
        self.model.code0 = [int(c) for c in to_codes(self.v0)]
        self.model.code1 = [int(c) for c in to_codes(self.v1)]

    def extend_to(self, count):
        extra = count - len(self.v0)
        if extra > 0:
            self.v0 = np.concatenate([self.v0, self.rng.normal(0, self.sigma, extra)])
            self.v1 = np.concatenate([self.v1, self.rng.normal(0, self.sigma, extra)])
            self.sync()

    def add(self, channel, start, values):
        assert start > len(self.model.x0), "the model has already taken that sample"
        self.extend_to(start + len(values) + 4)
        target = self.v0 if channel == 0 else self.v1
        target[start:start + len(values)] += values
        self.sync()

    def impulse(self, p, delay=None):
        """A random burst on the leading channel at p and its copy delay samples later."""
        if delay is None:
            delay = int(self.rng.integers(-lm.MAX_LAG, lm.MAX_LAG + 1))
            if self.rng.random() < 0.2:
                delay = int(self.rng.choice([-lm.MAX_LAG, lm.MAX_LAG]))
        shape = burst(float(self.rng.uniform(50, 125)), float(self.rng.uniform(3, 30)),
                      float(self.rng.uniform(0.002, 0.12)))
        lead, other = (0, 1) if delay >= 0 else (1, 0)
        self.add(lead, p, shape)
        self.add(other, p + abs(delay), float(self.rng.uniform(0.3, 1.0)) * shape)
        self.count("impulse pairs")
        self.delays.append(delay)
        return delay

    # ---- timing ------------------------------------------------------------------------
    def edge(self, n, phase):
        return n * RANDOM_SAMPLE_DIV + phase

    def reachable(self, n, phase, lead=0):
        return self.edge(n, phase) - lead >= self.clock + 2

    def state(self):
        return STATE_NAMES[self.model.state()]

    def at(self, n):
        assert self.reachable(n, lm.REG_PHASE)
        self.extend_to(n + 4)
        self.emit("at", n)
        self.clock = self.edge(n, lm.REG_PHASE)
        self.visit_ops = 0
        self.free = max(self.free, n + 1)

    def apb(self, write, name, data=0, strb=0xF):
        assert self.visit_ops is not None and self.visit_ops < VISIT_OPS_MAX
        addr = lm.REG[name] if isinstance(name, str) else name
        if write and addr == lm.REG["CTRL"] and strb & 1:
            for command, label in ((lm.CTRL_SOFT_RESET, "SOFT_RESET"), (lm.CTRL_ABORT, "ABORT"),
                                   (lm.CTRL_ARM, "ARM"), (lm.CTRL_SW_TRIG, "SW_TRIG")):
                if data & command:
                    self.count(f"{label} in {self.state()}")
                    break
        op = self.emit("apb", int(write), hex(addr), hex(data), hex(strb))
        self.clock += APB_CLOCKS
        self.visit_ops += 1
        if int(self.model.out[-1].split()[5], 16):
            self.count("refused accesses")
        return op

    def read(self, name):
        return self.apb(0, name)

    def room(self):
        return VISIT_OPS_MAX - self.visit_ops

    def to_sample(self, n):
        """Run the model through sample n - 1 (no op in between may touch it)."""
        self.extend_to(n + 4)
        self.model.advance(n - 1)

    def ctrl_mode(self):
        return self.model.ctrl & lm.CTRL_MODE_MASK

    def ctrl_command(self, command):
        self.apb(1, "CTRL", self.ctrl_mode() | command)

    # ---- random register traffic ---------------------------------------------------------
    def random_value(self, name):
        """A legal or illegal value for a locked register, with its strobes."""
        rng = self.rng
        strb = 0xF if rng.random() < 0.7 else int(rng.integers(0, 16))
        legal = rng.random() < 0.6
        if name == "THRESH":
            level = int(rng.integers(18, 90))
            hyst = int(rng.integers(0, level))
            if not legal:
                level, hyst = ((0, 0), (level, level), (level, level + 5))[int(rng.integers(3))]
            value = thresh(level, hyst, int(rng.integers(0, 16))) | (int(rng.integers(16)) << 28)
            if strb & 0x3 != 0x3 and legal:
                strb |= 0x3
        elif name == "HOLDOFF":
            value = int(rng.integers(0, 700)) | (int(rng.integers(0, 256)) << 24)
            strb &= 0x9 if rng.random() < 0.5 else 0xB
        elif name == "PRETRIG":
            value = int(rng.integers(0, 2048)) if legal else int(rng.choice([2048, 0x1FFFF,
                                                                               1 << 20, 4095]))
        else:
            value = int(rng.integers(1, 1025)) if legal else int(rng.choice([0, 1025, 2047,
                                                                               1 << 16]))
        return value, strb

    def config_traffic(self, ops_max):
        """Random writes to the locked registers, the modes and the indexes, then reads."""
        rng = self.rng
        for _ in range(int(rng.integers(2, ops_max + 1))):
            if self.room() < 8:
                break
            kind = rng.random()
            if kind < 0.7:
                name = LOCKED[int(rng.integers(4))]
                value, strb = self.random_value(name)
                self.apb(1, name, value, strb)
                if rng.random() < 0.5:
                    self.read(name)
            elif kind < 0.8:
                self.apb(1, "BUF_INDEX", int(rng.choice([0, int(rng.integers(0, 2048)), 2048,
                                                         1 << 12])), int(rng.integers(1, 16)))
            elif kind < 0.9:
                self.apb(1, "CORR_INDEX", int(rng.choice([0, int(rng.integers(0, 293)), 293,
                                                          511])), int(rng.integers(1, 16)))
            else:
                self.apb(1, "IRQ_ENABLE", int(rng.integers(0, 16)))
        # Keep the measurement short enough for the run: HOLDOFF under 700.
        if self.model.holdoff >= 700 and self.model.state() == lm.STATE_IDLE:
            self.apb(1, "HOLDOFF", int(rng.integers(0, 300)))

    def status_reads(self, count=3):
        names = ("STATUS", "IRQ_STATUS", "TRIG_TIME", "SAMPLE_COUNT", "LIVE", "RESULT_LAG",
                 "PEAK_VALUE", "PEAK_PREV", "PEAK_NEXT", "BUF_DATA", "CORR_DATA", "BUF_INDEX",
                 "CORR_INDEX", "CTRL")
        self.read("STATUS")
        for _ in range(count):
            if self.room() < 2:
                break
            self.read(names[int(self.rng.integers(len(names)))])
        self.emit("irqpin")

    def readback_traffic(self):
        """BUF_DATA and CORR_DATA at a random index, right data or refused."""
        rng = self.rng
        if self.room() < 6:
            return
        self.apb(1, "BUF_INDEX", int(rng.integers(0, 2048)))
        for _ in range(int(rng.integers(1, 4))):
            self.read("BUF_DATA")
        self.apb(1, "CORR_INDEX", int(rng.integers(0, 293)))
        for _ in range(int(rng.integers(1, 4))):
            self.read("CORR_DATA")
        self.read("BUF_INDEX")
        self.read("CORR_INDEX")

    def clear_traffic(self):
        if self.rng.random() < 0.6 and self.room() >= 2:
            self.apb(1, "IRQ_STATUS", int(self.rng.integers(0, 16)) | 0x1)
            self.apb(1, "STATUS", 0x70000 if self.rng.random() < 0.7 else 0x10000)

    # ---- bad input -------------------------------------------------------------------------
    def bad_input(self, first, last):
        """A few faults on frames first..last: nonzero leading bits, stuck sdata, a late
        converter, on either channel, never two on one frame."""
        rng = self.rng
        used = set()
        for _ in range(int(rng.integers(0, 4))):
            if last - first < 8:
                return
            frame = int(rng.integers(first, last - 6))
            count = int(rng.integers(1, 5))
            frames = set(range(frame, frame + count))
            if frames & used:
                continue
            used |= frames
            channel = int(rng.integers(2))
            kind = rng.random()
            if kind < 0.35:
                self.emit("badlead", channel, frame, hex(int(rng.integers(1, 16))))
                self.count(f"leading-bit faults ch{channel}")
            elif kind < 0.55:
                self.emit("stuck", channel, frame, count, 1)
                self.count("stuck-high runs")
            elif kind < 0.75:
                self.emit("stuck", channel, frame, count, 0)
                self.count("stuck-low runs")
            else:
                late = int(rng.choice([40, 50, 75, 90]))
                self.emit("late", channel, frame, count, late)
                self.count("late converter runs" if late > 60 else "slow converter runs")

    # ---- timed commands ----------------------------------------------------------------------
    def pick_phase(self, n, low, high, pulse_after, avoid_strobe):
        """A phase in low..high whose command pulse is clear of a hazard; None if none."""
        for _ in range(40):
            # Mid-frame, mid-sweep or in the idle clocks of the period, a third each.
            region = self.rng.random()
            if region < 0.35:
                phase = int(self.rng.integers(low, lm.TAG_PHASE - 12))
            elif region < 0.7:
                phase = int(self.rng.integers(lm.TAG_PHASE + 13, 400))
            else:
                phase = int(self.rng.integers(low, high))
            if avoid_strobe and lm.TAG_PHASE - 12 <= phase <= lm.TAG_PHASE + 12:
                continue
            if not any(self.model.hazard(n, phase + d) for d in pulse_after):
                return phase
        return None

    def timed(self, kind, n):
        """ABORT, SOFT_RESET or hard reset at a random clock of period n; False if no clock
        of n is clear."""
        self.to_sample(n)
        state = self.state()
        div = RANDOM_SAMPLE_DIV
        if kind == "abort":
            phase = self.pick_phase(n, 2, div, (2,), True)
        elif kind == "softreset":
            phase = self.pick_phase(n, 0, div - 6, (2, 3, 4), True)
        else:
            phase = self.pick_phase(n, 0, div - 2, (0, 1), True)
        if phase is None or not self.reachable(n, phase, 2):
            return False
        if kind == "abort":
            self.emit("abort", n, phase)
            self.count(f"ABORT in {state}")
            self.clock = self.edge(n, phase) + 2
        elif kind == "softreset":
            self.emit("softreset", n, phase)
            self.count(f"SOFT_RESET in {state}")
            self.count("soft resets mid-frame" if phase < lm.SAMPLE_PHASE else
                       "soft resets mid-sweep" if phase <= 400 else "soft resets idle clocks")
            self.clock = self.edge(n, phase) + 3
        else:
            self.count(f"hard reset in {state}")
            self.count("hard resets mid-frame" if phase < lm.SAMPLE_PHASE else
                       "hard resets mid-sweep" if phase <= 400 else "hard resets idle clocks")
            self.close_segment(n + 2)
            self.new_segment(["hardreset", n, phase, int(self.rng.integers(1, 40))])
            return True
        self.visit_ops = None
        self.free = max(self.free, n + 1)
        return True

    # ---- one measurement episode -------------------------------------------------------------
    def episode(self):
        rng = self.rng
        n = self.free
        self.at(n)
        self.status_reads(2)
        self.readback_traffic()
        self.clear_traffic()
        # Commands that IDLE ignores (a soft reset here cuts nothing and keeps the record).
        for command in (lm.CTRL_ABORT, lm.CTRL_SW_TRIG, lm.CTRL_SOFT_RESET):
            if rng.random() < 0.3:
                self.ctrl_command(command)
        self.config_traffic(8)
        ending = str(rng.choice(["measure", "complete", "auto", "abort", "softreset", "hard"],
                                p=[0.2, 0.2, 0.15, 0.2, 0.15, 0.1]))
        auto = ending == "auto" or (ending in ("abort", "softreset", "hard") and
                                    rng.random() < 0.3)
        ch_en = int(rng.integers(0, 4)) if rng.random() < 0.3 else 3
        irq_enable = int(rng.integers(0, 16))
        if ending == "measure":
            irq_enable |= lm.IRQ_RESULT
        self.apb(1, "CTRL", (ch_en << 8) | (lm.CTRL_AUTO_REARM if auto else 0))
        self.apb(1, "IRQ_ENABLE", irq_enable)
        if self.model.window > 700 and rng.random() < 0.5:
            self.apb(1, "WINDOW", int(rng.integers(1, 300)))
        # Arm: a timed ARM early in the next period, an ARM with an access back to back
        # (refused while armed), or a CTRL write in this visit.
        how = rng.random()
        if ending != "measure" and how < 0.25:
            self.ctrl_command(lm.CTRL_ARM | (lm.CTRL_SW_TRIG if rng.random() < 0.3 else 0))
            a_n = n
        else:
            a_n = n + 1
            phase = int(rng.integers(0, 48))
            assert self.reachable(a_n, phase)
            state = self.state()
            if how < 0.6:
                self.emit("arm", a_n, phase)
                self.clock = self.edge(a_n, phase) + 8
            else:
                write = rng.random() < 0.4
                name = LOCKED[int(rng.integers(4))] if write else str(
                    rng.choice(["BUF_DATA", "CORR_DATA", "STATUS"]))
                value, strb = self.random_value(name) if write else (0, 0)
                self.emit("b2b", a_n, phase, lm.CTRL_ARM, int(write), hex(lm.REG[name]),
                          hex(value), hex(strb))
                if int(self.model.out[-1].split()[8], 16):
                    self.count("refused accesses")
                self.clock = self.edge(a_n, phase) + 14
            self.count(f"ARM in {state}")
            self.visit_ops = None
        meas = self.model.meas
        if meas is None:
            return
        self.count("measurements armed")
        enable = meas.enable
        window, pretrig = meas.window, meas.pretrig
        # The trigger: an impulse pair after the enable, a software trigger, or both.
        trig_at = enable + int(rng.integers(0, 120))
        sw_only = ch_en == 0 or rng.random() < 0.15
        if not sw_only:
            self.impulse(trig_at + 1)
        end_guess = trig_at + max(window, lm.BUF_DEPTH - pretrig) + 2
        self.extend_to(end_guess + 400)
        # Faults on frames ahead, before the window can end.
        self.bad_input(a_n + 2, trig_at + min(window, lm.BUF_DEPTH - pretrig))
        # Visits while armed: reads (readback refused), locked writes (refused), commands
        # landing in each state.
        visits = sorted(set(int(v) for v in rng.integers(a_n + 2, end_guess, 3)))
        if sw_only or rng.random() < 0.3:
            visits.append(int(rng.integers(max(a_n + 2, enable - 40), trig_at + 1)))
            visits = sorted(set(visits))
        sw_done = False
        for v in visits:
            if ending == "abort" and rng.random() < 0.2:
                break
            if v < self.free or not self.reachable(v, lm.REG_PHASE):
                continue
            self.at(v)
            self.status_reads(2)
            if rng.random() < 0.5:
                name = LOCKED[int(rng.integers(4))]
                value, strb = self.random_value(name)
                self.apb(1, name, value, strb)
            if rng.random() < 0.4:
                self.read("BUF_DATA")
                self.read("CORR_DATA")
            if rng.random() < 0.2:
                self.ctrl_command(lm.CTRL_ARM)  # ignored while armed
            if (sw_only and not sw_done and v >= enable - 40) or rng.random() < 0.15:
                self.ctrl_command(lm.CTRL_SW_TRIG)
                sw_done = True
        if sw_only and not sw_done:
            v = max(self.free, enable)
            self.at(v)
            self.ctrl_command(lm.CTRL_SW_TRIG)
        self.finish_episode(ending, a_n, end_guess)

    def finish_episode(self, ending, a_n, end_guess):
        rng = self.rng
        if ending in ("abort", "softreset", "hard"):
            for _ in range(20):
                n = int(rng.integers(max(self.free, a_n), end_guess + 60))
                if self.timed(ending, n):
                    break
            else:
                self.at(max(self.free, a_n))
                self.ctrl_command(lm.CTRL_ABORT)
            if ending != "hard":
                self.after_visit(self.free + int(rng.integers(1, 5)))
            return
        meas = self.model.meas
        if meas is None:
            self.after_visit(self.free)
            return
        self.wait_trigger(meas)
        if ending == "measure" and self.model.meas is meas:
            end = max(meas.trig + meas.window - 1, meas.trig + lm.BUF_DEPTH - 1 - meas.pretrig)
            self.extend_to(end + lm.READBACK_PERIODS + 40)
            case_id = self.cover.get("full readbacks", 0)
            self.emit("measure", case_id, 0, 0)
            self.count("full readbacks")
            self.free = self.model.pending_clear_after
            self.clock = self.edge(self.free, 0)
            self.visit_ops = None
            return
        if ending == "auto":
            # Chain measurements through auto re-arm, then stop the chain.
            for _ in range(int(rng.integers(1, 3))):
                self.run_to_end(meas)
                meas = self.model.meas
                if meas is None:
                    break
                self.count("auto re-arms")
                self.after_visit(self.free)
                if rng.random() < 0.5:
                    self.impulse(max(meas.enable, len(self.model.x0) + 2) +
                                 int(rng.integers(0, 60)))
                else:
                    self.ctrl_command(lm.CTRL_SW_TRIG)
                end_guess = max(meas.enable, len(self.model.x0)) + lm.BUF_DEPTH + 200
                self.extend_to(end_guess + 400)
            if self.model.meas is not None:
                stop = rng.random()
                v = self.free + int(rng.integers(0, 600))
                if stop < 0.4:
                    self.after_visit(v)
                    self.apb(1, "CTRL", self.ctrl_mode() & ~lm.CTRL_AUTO_REARM)
                    self.run_to_end(self.model.meas)
                elif stop < 0.7:
                    self.after_visit(v)
                    self.ctrl_command(lm.CTRL_ABORT)
                elif not self.timed("softreset", v):
                    self.after_visit(v)
                    self.ctrl_command(lm.CTRL_SOFT_RESET)
            self.after_visit(self.free + 1)
            return
        self.run_to_end(meas)
        self.after_visit(self.free)

    def wait_trigger(self, meas):
        """Run the model to the trigger; a software trigger when nothing has fired 150
        samples after the enable."""
        while self.model.meas is meas and meas.trig is None:
            n = len(self.model.x0)
            self.extend_to(n + 600)
            if n >= max(meas.enable, self.free) + 150 and self.reachable(n, lm.REG_PHASE):
                self.at(n)
                self.ctrl_command(lm.CTRL_SW_TRIG)
                self.count("late software triggers")
            self.model.advance(n)

    def run_to_end(self, meas):
        """Let the measurement run out."""
        self.wait_trigger(meas)
        while self.model.meas is meas:
            n = len(self.model.x0)
            self.extend_to(n + 600)
            self.model.advance(n)
        self.free = max(self.free, len(self.model.x0))
        self.count("measurements ended")

    def after_visit(self, n):
        """Registers, readback and interrupts at sample n."""
        n = max(n, self.free)
        while not self.reachable(n, lm.REG_PHASE):
            n += 1
        self.at(n)
        self.status_reads(6)
        for name in ("RESULT_LAG", "PEAK_VALUE", "STATUS"):
            self.read(name)
        self.readback_traffic()
        self.clear_traffic()
        self.emit("irqpin")


def top_random_plan(name, seed, episodes):
    plan = RandomPlan(name, seed)
    plan.delays = []
    for _ in range(episodes):
        plan.episode()
    n = plan.free + 2
    plan.at(n)
    plan.status_reads(4)
    plan.emit("tally")
    plan.close_segment(n + 30)
    tokens = np.concatenate(plan.done_tokens)
    final = lm.run_model(plan.ops, tokens)  # the finished plan must run through the model
    assert final.tally == plan.model.tally, (final.tally, plan.model.tally)
    base = os.path.join(CASES_DIR, name)
    with open(base + ".hex", "w") as wave:
        wave.write(f"// {name} waveform: {HEADER}\n")
        wave.write("// one token per sample period: code of channel 1 (bits 23:12) and of "
                   "channel 0 (bits 11:0)\n")
        for start in range(0, len(tokens), 16):
            wave.write(" ".join(f"{int(t):06x}" for t in tokens[start:start + 16]) + "\n")
    tally = final.tally
    with open(base + ".plan", "w") as out:
        out.write(f"# {name} plan: {HEADER}\n")
        out.write("# operations in time order; sample numbers count from the last hard "
                  "reset\n")
        out.write(f"# seed {seed}, {episodes} episodes; model tally: {tally['trig']} "
                  f"triggers, {tally['done']} measurements ended, {tally['result']} "
                  f"results, {tally['err0']}/{tally['err1']} bad frames\n")
        for key in sorted(plan.cover):
            out.write(f"# {key}: {plan.cover[key]}\n")
        if plan.delays:
            out.write(f"# impulse delays {min(plan.delays)}..{max(plan.delays)}\n")
        for op in plan.ops:
            out.write(" ".join(op) + "\n")
        out.write("end\n")
    print(f"{name}: {len(tokens)} samples, {tally}")
    return plan


def top_random_s1():
    top_random_plan("top_random_s1", 701, 8)


def top_random_s2():
    top_random_plan("top_random_s2", 702, 8)


def top_random_long():
    top_random_plan("top_random_long", 703, 80)


# ---- top_reset1: one-clock hard resets in operation, a measurement after each ----------------
RESET1_SAMPLE_DIV = 768  # the build's SAMPLE_DIV (test.mk): an edge named past its period
IRQ_ALL = lm.IRQ_TRIG | lm.IRQ_RESULT | lm.IRQ_RECORD | lm.IRQ_ADC_ERR
# Mid-frame, mid-period and idle clocks of the period, for resets outside a measurement.
RESET1_IDLE_REGIONS = ((4, 57), (lm.TAG_PHASE + 12, 400), (420, RESET1_SAMPLE_DIV - 8))
HELD_READS = ("STATUS", "IRQ_STATUS", "SAMPLE_COUNT", "TRIG_TIME", "LIVE", "RESULT_LAG",
              "BUF_INDEX", "CORR_INDEX")


def reset1_measurement(b):
    """A measurement after a reset (the bench has checked the reset values in period 0): an
    impulse pair of random delay, everything read back and checked against the model."""
    delay = int(b.rng.integers(-140, 141))
    result, _ = b.impulse_case(delay=delay, pretrig=int(b.rng.choice([256, 300, 400])),
                               window=int(b.rng.choice([300, 512])))
    assert result["lag"] == delay, (b.name, result["lag"], delay)


def reset1_armed(b, window, pretrig=0, delay=None):
    """Arm a measurement after the last one's readback, every interrupt enabled, both channels
    moved off 0 from a0 on (so that the baselines are too) and an impulse pair on the first
    enabled samples: returns its first sample p, the trigger sample."""
    n_cfg = b.free_at
    b.config(n_cfg, pretrig=pretrig, window=window, irq_enable=IRQ_ALL)
    a0 = n_cfg + 1
    p = b.enable_sample(a0) + int(b.rng.integers(0, 8))
    if delay is None:
        delay = int(b.rng.integers(-140, 141))
    b.extend_to(p + max(window, 160 + abs(delay)) + 10)
    for channel, offset in enumerate((b.rng.integers(8, 17), -b.rng.integers(8, 17))):
        b.add(channel, a0, np.full(b.length() - a0, float(offset)))
    shape = burst(90.0, 25.0, 0.07)
    lead, other = (0, 1) if delay >= 0 else (1, 0)
    b.add(lead, p, shape)
    b.add(other, p + abs(delay), 0.85 * shape)
    b.op("arm", a0, 0)
    return p


def reset1_held(b, n, trig=None, state=lm.STATE_ACQUIRE):
    """Registers read in period n, before a reset in period n + 1, against the model: STATUS,
    interrupts, counters, LIVE, the result and the indexes, away from their reset values."""
    b.op("at", n)
    for name in HELD_READS:
        b.op("apb", 0, hex(lm.REG[name]), 0, 0)
    b.op("irqpin")
    model = b.run_model()
    assert model.state() == state, (b.name, n, model.state())
    if trig is not None:
        assert model.meas.trig == trig, (b.name, n, model.meas.trig, trig)
    irq_line = model.out[-2].split()
    assert irq_line[0] == "irqpin" and irq_line[1] == "1", (b.name, n, irq_line)


def reset1_hard(b, n, phase, past_period=False):
    """Close the segment with a one-clock hard reset, rst_n low at the one edge after the edge
    of phase `phase` in period n, and open the next. With past_period the edge is named as
    phase + SAMPLE_DIV of period n - 1, the same edge of the build: the model, which declines a
    reset on the clocks of the sample strobe or of a window's end (the measurement in flight
    ends one way or another there, on the exact clock), then takes it after the last sample
    it has tagged. Nothing of that measurement outlives the reset, and these plans count no
    events across resets (no tally)."""
    b.extend_to(n + 2)
    b.trim(n + 2)
    b.close_segment()
    if past_period:
        b.new_segment(["hardreset", str(n - 1), str(phase + RESET1_SAMPLE_DIV), "1"])
    else:
        b.new_segment(["hardreset", str(n), str(phase), "1"])


def top_reset1_acquire():
    """One-clock hard resets in ACQUIRE, on clocks drawn from the seed in each part of the
    period: mid-frame, on the sample strobe and the tagged sample's entry, mid-sweep, and in
    the last sweep of the window while the peak runs; each followed by the reset values (the
    bench) and a measurement against the model."""
    b = Builder("top_reset1_acquire", 1101)
    rng = b.rng
    window = 200
    cases = (("sweep", (4, 57), False), ("sweep", (lm.SAMPLE_PHASE - 4, lm.TAG_PHASE + 9), True),
             ("sweep", (lm.TAG_PHASE + 12, lm.WIN_DONE - 12), False),
             ("last", (lm.TAG_PHASE + 12, lm.WIN_DONE - 12), False))
    for where, (low, high), past_period in cases:
        trig = reset1_armed(b, window)
        n = trig + (int(rng.integers(20, window - 20)) if where == "sweep" else window - 1)
        phase = int(rng.integers(low, high))
        reset1_held(b, n - 1, trig)
        print(f"  hard reset after sample {n} phase {phase}: sweep {n - trig} of {window}")
        reset1_hard(b, n, phase, past_period)
        reset1_measurement(b)
    write_test(b)


def reset1_window_end(b, cases):
    """Hard resets whose edge is a given clock of a window's last sweep; the edge is the one
    after the named phase."""
    for reset_edge, pretrig, window in cases:
        trig = reset1_armed(b, window, pretrig)
        n = trig + window - 1
        assert trig + lm.BUF_DEPTH - 1 - pretrig != n
        reset1_held(b, n - 1, trig)
        print(f"  hard reset edge at sample {n} phase {reset_edge}, PRETRIG {pretrig}")
        reset1_hard(b, n, reset_edge - 1, past_period=True)
        reset1_measurement(b)


def top_reset1_publish():
    """One-clock hard resets on the clocks of a window's end, the record still running: the
    reset edge on the clock that raises win_done, the win_done clock, the clock between and
    the publish clock; each followed by the reset values and a measurement."""
    b = Builder("top_reset1_publish", 1102)
    reset1_window_end(b, ((lm.WIN_DONE - 1, 0, 100), (lm.WIN_DONE, 0, 100),
                          (lm.WIN_DONE + 1, 0, 100), (lm.PEAK_DONE, 0, 100)))
    write_test(b)


def top_reset1_end():
    """One-clock hard resets just after a publish: on the clock after it, the record still
    running (RESULT_VALID just set), and on the publish clock of a measurement whose record
    is already complete, which ends on that clock; each followed by the reset values and a
    measurement."""
    b = Builder("top_reset1_end", 1105)
    reset1_window_end(b, ((lm.PEAK_DONE + 1, 0, 100), (lm.PEAK_DONE, 1990, 60)))
    write_test(b)


def reset1_held_idle(b, accesses, seed_regions):
    """After a measurement, with its result and record held: every configuration register
    and both indexes written away from their reset values and read back, four readbacks, an
    ADC error (sticky bit, IRQ_STATUS, irq high), the registers read; then a one-clock hard
    reset with the given access on the bus (the bench's +reset_access<k>) and a
    measurement."""
    reg = lm.REG
    for index, access in enumerate(accesses):
        n = b.free_at
        b.extend_to(n + 12)
        b.op("at", n)
        for name, value in (("THRESH", thresh(40, 10, 3)), ("HOLDOFF", 0x55),
                            ("PRETRIG", 0x3A5), ("WINDOW", 0x155), ("IRQ_ENABLE", IRQ_ALL),
                            ("CTRL", lm.CTRL_AUTO_REARM | 0x100), ("BUF_INDEX", 0x5A5),
                            ("CORR_INDEX", 0xA7)):
            b.op("apb", 1, hex(reg[name]), hex(value), hex(0xF))
        for name in ("BUF_DATA", "BUF_DATA", "CORR_DATA", "CORR_DATA", "THRESH", "HOLDOFF",
                     "PRETRIG", "WINDOW", "IRQ_ENABLE", "CTRL"):
            b.op("apb", 0, hex(reg[name]), 0, 0)
        b.op("badlead", index % 2, n + 2, hex(0x5))
        reset1_held(b, n + 4, state=lm.STATE_IDLE)
        model = b.run_model()
        status = model.status()
        assert status & lm.STATUS_RESULT_VALID and status & lm.STATUS_RECORD_READY, status
        assert model.irq_status == lm.IRQ_ADC_ERR and model.sticky, model.irq_status
        low, high = seed_regions[index % len(seed_regions)]
        phase = int(b.rng.integers(low, high))
        print(f"  hard reset after sample {n + 5} phase {phase}, {access} on the bus")
        reset1_hard(b, n + 5, phase)
        reset1_measurement(b)


def top_reset1_regs():
    """A one-clock hard reset with a result, a record, an interrupt and sticky errors held,
    meeting a BUF_DATA readback on its first wait state, a CORR_DATA readback on its second
    access edge and an ARM write on its completing edge (test.mk's +reset_access<k>)."""
    b = Builder("top_reset1_regs", 1103)
    reset1_measurement(b)
    reset1_held_idle(b, ("BUF_DATA", "CORR_DATA", "CTRL"), RESET1_IDLE_REGIONS)
    write_test(b)


def top_reset1_writes():
    """The same held state, the reset edge meeting a BUF_INDEX write on its completing edge,
    following an IRQ_ENABLE write by one clock, and with the bus idle (test.mk's
    +reset_access<k>)."""
    b = Builder("top_reset1_writes", 1106)
    reset1_measurement(b)
    reset1_held_idle(b, ("BUF_INDEX", "IRQ_ENABLE", "nothing"), RESET1_IDLE_REGIONS[::-1])
    write_test(b)


def top_reset1_first():
    """The first reset out of the random initial state lasts one clock (the bench's
    +first_reset_clocks=1): the reset values, then a measurement."""
    b = Builder("top_reset1_first", 1104)
    reset1_measurement(b)
    write_test(b)


GENERATORS = (top_impulse, top_corners, top_stats, top_resets, top_regs, top_aborts,
              top_softreset_b2b, top_result_publish, top_end_publish, top_end_rearm,
              top_publish_met, top_random_s1, top_random_s2, top_random_long,
              top_reset1_acquire, top_reset1_publish, top_reset1_end, top_reset1_regs,
              top_reset1_writes, top_reset1_first)


def main():
    os.makedirs(CASES_DIR, exist_ok=True)
    names = sys.argv[1:]
    unknown = set(names) - {generate.__name__ for generate in GENERATORS}
    if unknown:
        raise SystemExit(f"unknown test {sorted(unknown)}")
    for generate in GENERATORS:
        if not names or generate.__name__ in names:
            generate()


if __name__ == "__main__":
    main()
