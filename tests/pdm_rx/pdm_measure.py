"""Post step of the pdm_rx SNR and response tests: the figures of doc/pdm_rx.rst 11.1.

snr: SNR of the block's output (samples.txt, written by the bench) by FFT, 20 Hz to
0.4 fs_out, and the stimulus' own limit over the same band for comparison.
response: ripple, stopband and folding attenuation of CIC x FIR from the specification's
tables (the tables the block's bit-exact tests check), at the default and both 48 kHz-class
settings.
Appends MEASURE lines to sim.log; exits 1 when a target is missed.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pdm_model  # noqa: E402

SNR_TARGET_DB = 80.0
RIPPLE_TARGET_DB = 0.5
STOP_TARGET_DB = 60.0
FFT_POINTS = 4096
CROSS_CHECK_DB = 0.1


def load_stream(path):
    words = [int(line, 16) for line in open(path, encoding="ascii")
             if line.strip() and not line.startswith("//")]
    bits = np.array([(word >> bit) & 1 for word in words for bit in range(32)], dtype=np.uint8)
    return bits


def stimulus_limit(path, band_hz, pdm_hz):
    """SNR of the 1-bit stream itself over 20 Hz .. band_hz (no decimator), long FFT."""
    bits = load_stream(path)[:262144]
    data = 2.0 * bits - 1.0
    window = np.kaiser(len(data), 20.0)
    data = data - np.sum(data * window) / np.sum(window)
    spectrum = np.abs(np.fft.rfft(data * window)) ** 2
    freqs = np.fft.rfftfreq(len(data), 1.0 / pdm_hz)
    tone = np.abs(freqs - 1000.0) <= 10 * pdm_hz / len(data)
    band = (freqs >= 20.0) & (freqs <= band_hz)
    noise = spectrum[band & ~tone].sum() * np.count_nonzero(band) / np.count_nonzero(band & ~tone)
    return 10 * np.log10(spectrum[tone].sum() / noise)


def run_snr(args, lines):
    rows = np.loadtxt("samples.txt", dtype=np.int64, ndmin=2)
    fs_out = 50e6 / args.clocks
    ok = True
    if len(rows) < args.skip + FFT_POINTS:
        lines.append(f"FAIL {args.name}: {len(rows)} sets, {args.skip + FFT_POINTS} needed")
        return False
    for ch in range(rows.shape[1] - 1):
        samples = rows[args.skip:args.skip + FFT_POINTS, ch + 1]
        value = pdm_model.snr_db(samples, fs_out, 1000.0)
        lines.append(f"MEASURE {args.name}_ch{ch}_snr_db {value:.2f} (target >= {SNR_TARGET_DB})")
        if value < SNR_TARGET_DB:
            ok = False
    for label, name in (("a", args.stimulus_a), ("b", args.stimulus_b)):
        path = os.path.join(args.cases, name + ".hex")
        value = stimulus_limit(path, 0.4 * fs_out, pdm_model.PDM_CLK_HZ / args.div)
        lines.append(f"MEASURE {args.name}_stimulus_{label}_limit_db {value:.2f} "
                     "(1-bit stream alone, same band)")
    return ok


def run_response(lines):
    """The default and the 48 kHz-class setting carry targets; DIV 16 / R 32 / D 2 figures."""
    ok = True
    settings = ((pdm_model.DEFAULT_R, pdm_model.DEFAULT_D, "default", True),
                (pdm_model.K48_R, pdm_model.K48_D, "k48_r43", True),
                (pdm_model.K48_R32_R, pdm_model.K48_R32_D, "k48_r32", False))
    for r_decim, d_decim, label, targets in settings:
        fig = pdm_model.response_figures(r_decim, d_decim)
        name = f"MEASURE pdm_response_{label}"
        goal = "target" if targets else "a figure, not a target: the target is"
        lines.append(f"{name}_ripple_db {fig['ripple_min']:.3f} .. {fig['ripple_max']:.3f} "
                     f"(R {r_decim} D {d_decim}; {goal} within +-{RIPPLE_TARGET_DB})")
        if targets and max(abs(fig["ripple_min"]), abs(fig["ripple_max"])) > RIPPLE_TARGET_DB:
            ok = False
        if d_decim == 2:
            lines.append(f"{name}_stop_from_0p6_db {fig['stop_atten']:.2f} (worst at "
                         f"{fig['stop_worst_at']:.3f} fs_out; every frequency from 0.6 fs_out "
                         f"to the PDM Nyquist, FIR images included; {goal} >= {STOP_TARGET_DB})")
            lines.append(f"{name}_stop_0p6_to_1p0_db {fig['stop_0p6_1p0']:.2f} "
                         "(0.6 .. 1.0 fs_out only)")
            cross = pdm_model.stop_atten_fft(r_decim, d_decim)
            lines.append(f"{name}_stop_fft_db {cross:.2f} (the same figure by an FFT of the "
                         "chain's impulse response)")
            if abs(cross - fig["stop_atten"]) > CROSS_CHECK_DB:
                lines.append(f"FAIL pdm_response_{label}: the two stopband figures differ by more "
                             f"than {CROSS_CHECK_DB} dB")
                ok = False
            lines.append(f"{name}_fold_cic_db {fig['fold_cic']:.2f} (worst band folding onto "
                         f"0 .. 0.4 fs_out at the CIC decimation; {goal} >= {STOP_TARGET_DB})")
            lines.append(f"{name}_fold_fir_db {fig['fold_fir']:.2f} (worst band folding onto "
                         f"0 .. 0.4 fs_out at the FIR decimation; {goal} >= {STOP_TARGET_DB})")
            if targets and min(fig["stop_atten"], fig["fold_atten"]) < STOP_TARGET_DB:
                ok = False
        else:
            lines.append(f"{name}_fold_db {fig['fold_atten']:.2f} "
                         "(worst band folding onto 0 .. 0.4 fs_out; a figure, not a target)")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("snr", "response"))
    parser.add_argument("--name", default="pdm_snr")
    parser.add_argument("--clocks", type=int, default=1136, help="clocks per output set")
    parser.add_argument("--skip", type=int, default=60, help="sets skipped at the start")
    parser.add_argument("--div", type=int, default=16, help="PDM clock divisor of the run")
    parser.add_argument("--stimulus-a", default="tone1k_a", help="stimulus of channel A")
    parser.add_argument("--stimulus-b", default="tone1k_b", help="stimulus of channel B")
    parser.add_argument("--cases", default="../../tests/cases/pdm_rx")
    args = parser.parse_args()
    lines = []
    ok = run_snr(args, lines) if args.mode == "snr" else run_response(lines)
    with open("sim.log", "a", encoding="ascii") as log:
        for line in lines:
            print(line)
            log.write(line + "\n")
        if not ok:
            log.write(f"FAIL {args.mode}: a target of doc/pdm_rx.rst 11.1 is missed\n")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
