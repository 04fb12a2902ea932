"""Re-check of the corr unit bench with np.correlate (specification, Correlator, Definition).

Reads the samples fed to corr (corr_stim.txt: x0 then one sample per lane) and what the bench
observed (corr_obs.txt: one value per lane) in the current directory; every lane p is
channel p + 1 against channel 0. Exits 1 on any mismatch or on missing or incomplete data.
"""

import sys

import numpy as np

MAX_LAG = 146
NUM_LAGS = 2 * MAX_LAG + 1
PRIME_SAMPLES = 292
WINDOW_MAX = 1024
ACC_LIMIT = 1 << 25  # 26-bit signed accumulator


def fail(msg, failures):
    failures.append(msg)
    print(f"FAIL {msg}")


def read_stimulus(path):
    samples = {}
    resets = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "S":
                samples[int(fields[1])] = [int(value) for value in fields[2:]]
            elif fields[0] == "R":
                resets.append(int(fields[1]))
    count = len(samples)
    if sorted(samples) != list(range(count)):
        raise ValueError("sample indices are not 0..N-1")
    if count == 0 or len({len(values) for values in samples.values()}) != 1:
        raise ValueError("no samples, or lines with different lane counts")
    table = np.array([samples[i] for i in range(count)], dtype=np.int64)
    if table.shape[1] < 2:
        raise ValueError("sample lines without a lane")
    return table[:, 0], table[:, 1:].T, resets


def read_observed(path):
    windows = {}
    stream = {}
    readback = {}
    read_done = set()
    end_count = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            if tag == "W":
                windows[int(fields[1])] = (int(fields[2]), int(fields[3]), fields[4])
            elif tag in ("P", "B"):
                table = stream if tag == "P" else readback
                table.setdefault(int(fields[1]), []).append(
                    (int(fields[2]), [int(value) for value in fields[3:]]))
            elif tag == "RB":
                read_done.add(int(fields[1]))
            elif tag == "END":
                end_count = int(fields[1])
    return windows, stream, readback, read_done, end_count


def check_values(name, window_id, observed, expected, failures, in_order):
    """One lane: observed is [(kk, value)], expected the model's 293 values."""
    kks = [kk for kk, _ in observed]
    if in_order and kks != list(range(NUM_LAGS)):
        fail(f"window {window_id} {name}: lags not 0..{NUM_LAGS - 1} in order", failures)
    if sorted(kks) != list(range(NUM_LAGS)):
        fail(f"window {window_id} {name}: {len(kks)} values, not each lag once", failures)
        return 0
    bad = 0
    for kk, value in observed:
        if value != expected[kk]:
            bad += 1
            if bad <= 10:
                fail(f"window {window_id} {name} kk={kk} (k={kk - MAX_LAG}): "
                     f"expected {expected[kk]}, got {value}", failures)
    if bad > 10:
        fail(f"window {window_id} {name}: {bad} mismatches in all", failures)
    return NUM_LAGS - bad


def lane_of(observed, lane):
    """[(kk, [v0, v1, ..])] to [(kk, v_lane)]; a missing lane reads as None."""
    return [(kk, values[lane] if lane < len(values) else None) for kk, values in observed]


def main():
    failures = []
    try:
        x0, lanes, resets = read_stimulus("corr_stim.txt")
        windows, stream, readback, read_done, end_count = read_observed("corr_obs.txt")
    except (OSError, ValueError) as err:
        print(f"FAIL corr model: cannot read the bench files: {err}")
        return 1
    if end_count is None:
        fail("observation file incomplete (no END line)", failures)
    elif end_count != len(windows):
        fail(f"{end_count} windows started, {len(windows)} recorded", failures)

    checked = 0
    values = 0
    for window_id in sorted(windows):
        trig, length, status = windows[window_id]
        if status != "done":
            if window_id in stream:
                fail(f"window {window_id} ({status}) has stream values", failures)
            continue
        if not 1 <= length <= WINDOW_MAX:
            fail(f"window {window_id}: W={length} outside 1..{WINDOW_MAX}", failures)
            continue
        last_reset = max([r for r in resets if r <= trig], default=0)
        if trig - PRIME_SAMPLES < last_reset:
            fail(f"window {window_id}: T={trig} less than {PRIME_SAMPLES} samples after "
                 f"the reset at sample {last_reset}", failures)
            continue
        if trig + length > len(x0):
            fail(f"window {window_id}: samples up to {trig + length - 1} not recorded",
                 failures)
            continue
        for lane, x_lane in enumerate(lanes):
            expected = np.correlate(x_lane[trig - 2 * MAX_LAG:trig + length],
                                    x0[trig - MAX_LAG:trig - MAX_LAG + length], "valid")
            if len(expected) != NUM_LAGS:
                fail(f"window {window_id}: model gives {len(expected)} lags", failures)
                continue
            if np.any(np.abs(expected) >= ACC_LIMIT):
                fail(f"window {window_id} lane {lane}: model value outside 26 bits", failures)
            name = "stream" if len(lanes) == 1 else f"lane {lane} stream"
            if window_id not in stream:
                fail(f"window {window_id}: no final-sweep stream recorded", failures)
            else:
                values += check_values(name, window_id, lane_of(stream[window_id], lane),
                                       expected, failures, True)
            if window_id in read_done:
                values += check_values(name.replace("stream", "readback"), window_id,
                                       lane_of(readback.get(window_id, []), lane), expected,
                                       failures, False)
        checked += 1
    if checked == 0:
        fail("no finished window to check", failures)
    print(f"corr model: {len(x0)} samples, {len(lanes)} lanes, {checked} windows, "
          f"{len(read_done)} read back, {values} values match np.correlate, "
          f"{len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
