"""NumPy reference of the pdm_rx decimation chain (doc/pdm_rx.rst, sections 5 and 6).

Holds the coefficient tables of section 5.3, an integer model of the CIC, scaling, FIR,
high-pass, gain and rounding for one channel started at window 0, the second-order
sigma-delta modulator of the bench's stimulus, the frequency response of CIC x FIR and the
FFT SNR measurement used on the block's output.
"""

import numpy as np

CIC_ORDER = 5
FIR1_HALF = [36, -449, 1119, -2107, 3426, -4892, 6267, -7100,
             6893, -4986, 726, 6648, -17896, 33846, -54076, 65313]
FIR2_HALF = [115, -235, -481, 64, 849, 78, -1264, -381,
             1758, 908, -2100, -1594, 2268, 2453, -2022, -3296,
             1329, 4013, -7, -4276, -1914, 3794, 4568, -1825,
             -8058, -3689, 12877, 28836]
PDM_CLK_HZ = 50e6
# Settings of section 6: the default, the 48 kHz class that carries the targets, and the
# second 48 kHz-class setting whose figures are stated, not targets.
DEFAULT_DIV, DEFAULT_R, DEFAULT_D = 16, 71, 1
K48_DIV, K48_R, K48_D = 12, 43, 2
K48_R32_DIV, K48_R32_R, K48_R32_D = 16, 32, 2


def output_rate_hz(div, r_decim, d_decim):
    """fs_out = 50 MHz / (DIV R D)."""
    return PDM_CLK_HZ / (div * r_decim * d_decim)


def k48_band_hz():
    """The passband edge 0.4 fs_out of the 48 kHz-class setting (19.38 kHz)."""
    return 0.4 * output_rate_hz(K48_DIV, K48_R, K48_D)


def fir_table(decim):
    """Full symmetric table of FIR1 (decim 1) or FIR2 (decim 2), Q2.16 integers."""
    half = FIR1_HALF if decim == 1 else FIR2_HALF
    return np.array(half + half[::-1], dtype=np.int64)


def scale_shift(r_decim):
    """S of section 5.2: max(0, 5 ceil(log2 R) - 22)."""
    bits = int(np.ceil(np.log2(r_decim)))
    return max(0, CIC_ORDER * bits - 22)


def cic_outputs(bits, r_decim):
    """c[m] of section 5.1 for a +-1 stream that starts at window 0 (exact integers)."""
    x = np.where(np.asarray(bits) != 0, 1, -1).astype(np.int64)
    windows = len(x) // r_decim
    h_cic = np.ones(1, dtype=np.int64)
    for _ in range(CIC_ORDER):
        h_cic = np.convolve(h_cic, np.ones(r_decim, dtype=np.int64))
    full = np.convolve(x[:windows * r_decim], h_cic)
    return full[r_decim - 1:windows * r_decim:r_decim]


def chain(bits, r_decim, d_decim, hpf_k=10, bypass=False, gain=4):
    """Output samples (unmuted, unclipped flags aside) of one channel started at window 0.

    Returns (out, clipped), one entry per output set: every window for D = 1, odd windows
    for D = 2.
    """
    c = cic_outputs(bits, r_decim)
    shift = scale_shift(r_decim)
    x_f = c if shift == 0 else (c + (1 << (shift - 1))) >> shift
    taps = fir_table(d_decim)
    acc = np.convolve(x_f, taps)[:len(x_f)]
    y_f = (acc + (1 << 15)) >> 16
    if d_decim == 2:
        y_f = y_f[1::2]
    out = np.zeros(len(y_f), dtype=np.int64)
    clipped = np.zeros(len(y_f), dtype=bool)
    dc_state = 0
    for idx, value in enumerate(y_f.tolist()):
        if bypass:
            y_h = value
        else:
            y_h = value - (dc_state >> 16)
            dc_state += y_h << (16 - hpf_k)
        rounded = ((y_h << gain) + 64) >> 7
        clipped[idx] = rounded > 32767 or rounded < -32768
        out[idx] = min(max(rounded, -32768), 32767)
    return out, clipped


def sigma_delta2(signal, zero_hz=10000.0, pdm_hz=3.125e6):
    """Second-order 1-bit modulator in error-feedback form, input in [-1, 1].

    NTF(z) = 1 - 2 cos(w0) z^-1 + z^-2: both noise zeros at zero_hz (w0 = 2 pi zero_hz /
    pdm_hz), the usual in-band optimisation of a second-order loop; zero_hz = 0 gives
    (1 - z^-1)^2. Returns the bits, 1 for +1.
    """
    coef1 = -2.0 * np.cos(2.0 * np.pi * zero_hz / pdm_hz)
    err1 = err2 = 0.0
    bits = np.zeros(len(signal), dtype=np.uint8)
    for idx, value in enumerate(np.asarray(signal, dtype=float).tolist()):
        quant_in = value + coef1 * err1 + err2
        out = 1.0 if quant_in >= 0.0 else -1.0
        err2 = err1
        # An overloaded loop is limited as a real modulator's integrators are.
        err1 = min(max(out - quant_in, -4.0), 4.0)
        bits[idx] = 1 if out > 0 else 0
    return bits


def cic_response(freqs_out, r_decim, d_decim):
    """|CIC| (linear, DC gain 1), the exact response at decimation R, at frequencies in
    units of the output rate."""
    f_pdm = np.asarray(freqs_out, dtype=float) / (d_decim * r_decim)  # units of the PDM rate
    num = np.sin(np.pi * f_pdm * r_decim)
    den = r_decim * np.sin(np.pi * f_pdm)
    with np.errstate(invalid="ignore", divide="ignore"):
        cic = np.where(np.abs(den) < 1e-300, 1.0, num / den)
    return np.abs(cic) ** CIC_ORDER


def fir_response(freqs_c, d_decim):
    """|FIR| (linear, DC gain 1) of table FIR1 or FIR2 at frequencies in units of the CIC
    output rate f_c (periodic in f_c)."""
    taps = fir_table(d_decim).astype(float) / 65536.0
    tap_index = np.arange(len(taps))
    return np.abs(np.exp(-2j * np.pi * np.outer(np.asarray(freqs_c, dtype=float), tap_index))
                  @ taps)


def cic_fir_response(freqs_out, r_decim, d_decim):
    """|CIC x FIR| (linear, DC gain 1) at frequencies in units of the output rate."""
    freqs_out = np.asarray(freqs_out, dtype=float)
    return cic_response(freqs_out, r_decim, d_decim) * fir_response(freqs_out / d_decim, d_decim)


def response_figures(r_decim, d_decim, points=4001, period_points=8000):
    """Ripple (dB min, max) to 0.4 fs_out, stopband from 0.6 fs_out (D = 2), worst fold.

    The stopband runs from 0.6 fs_out to the PDM Nyquist frequency, R D / 2 fs_out, FIR
    images included, on a grid of period_points a unit of fs_out. The FIR response is
    periodic in the CIC output rate f_c = D fs_out, so it is computed once for each of the D
    phases of f = k + u (k an integer, 0 <= u < 1) and multiplied by the exact CIC response
    at every f. A band folds onto 0 .. 0.4 fs_out from k fs_out +- f0: at the CIC decimation
    for k a multiple of D (fold_cic), at the FIR decimation for the other k (fold_fir, D = 2).
    """
    band = np.linspace(0.0, 0.4, points)
    pass_db = 20 * np.log10(cic_fir_response(band, r_decim, d_decim))
    figures = {"ripple_min": float(pass_db.min()), "ripple_max": float(pass_db.max())}
    nyquist = r_decim * d_decim / 2.0
    if d_decim == 2:
        frac = np.arange(period_points) / period_points
        fir_phase = [fir_response((frac + phase) / d_decim, d_decim) for phase in range(d_decim)]
        worst, worst_at = -np.inf, 0.0
        for k_int in range(int(nyquist) + 1):
            freqs = k_int + frac
            keep = (freqs >= 0.6) & (freqs <= nyquist)
            if not np.any(keep):
                continue
            resp = cic_response(freqs[keep], r_decim, d_decim) * fir_phase[k_int % d_decim][keep]
            if float(np.max(resp)) > worst:
                worst = float(np.max(resp))
                worst_at = float(freqs[keep][np.argmax(resp)])
        figures["stop_atten"] = float(-20 * np.log10(worst))
        figures["stop_worst_at"] = worst_at
        near = np.linspace(0.6, 1.0, 4001)
        near_db = 20 * np.log10(cic_fir_response(near, r_decim, d_decim))
        figures["stop_0p6_1p0"] = float(-near_db.max())
    # Every band folding onto 0 .. 0.4 fs_out: f = k fs_out +- f0, k = 1 .. R D - 1
    fir_fold = {}
    for phase in range(d_decim):
        for sign in (-1.0, 1.0):
            fir_fold[(phase, sign)] = fir_response((phase + sign * band) / d_decim, d_decim)
    worst = {"cic": np.inf, "fir": np.inf}
    for k_fold in range(1, r_decim * d_decim):
        where = "cic" if k_fold % d_decim == 0 else "fir"
        for sign in (-1.0, 1.0):
            resp = cic_response(k_fold + sign * band, r_decim, d_decim) * \
                fir_fold[(k_fold % d_decim, sign)]
            fold_db = 20 * np.log10(np.maximum(resp, 1e-300))
            worst[where] = min(worst[where], float(-np.max(fold_db)))
    figures["fold_cic"] = worst["cic"]
    figures["fold_fir"] = worst["fir"]
    figures["fold_atten"] = min(worst["cic"], worst["fir"])
    return figures


def chain_impulse(r_decim, d_decim):
    """Impulse response of CIC x FIR at the PDM rate (DC gain 1): the CIC's R^5 taps
    convolved with the FIR taps spaced R apart. An independent route to the response."""
    h_cic = np.ones(1)
    for _ in range(CIC_ORDER):
        h_cic = np.convolve(h_cic, np.ones(r_decim))
    h_cic /= float(r_decim) ** CIC_ORDER
    taps = fir_table(d_decim).astype(float) / 65536.0
    fir_up = np.zeros((len(taps) - 1) * r_decim + 1)
    fir_up[::r_decim] = taps
    return np.convolve(h_cic, fir_up)


def stop_atten_fft(r_decim, d_decim, fft_points=1 << 20):
    """Attenuation from 0.6 fs_out to the PDM Nyquist frequency by a long FFT of the chain's
    impulse response (cross-check of response_figures)."""
    resp = np.abs(np.fft.rfft(chain_impulse(r_decim, d_decim), fft_points))
    freqs = np.arange(len(resp)) / fft_points * r_decim * d_decim  # units of fs_out
    return float(-20 * np.log10(np.max(resp[freqs >= 0.6])))


def snr_db(samples, fs_out, tone_hz, f_low=20.0, f_high_frac=0.4):
    """SNR of a tone by FFT: Kaiser window (beta 20), tone bins +-10 around the tone, noise
    over f_low .. f_high_frac fs_out excluding them; the power of both in the same window."""
    data = np.asarray(samples, dtype=float)
    window = np.kaiser(len(data), 20.0)
    # the window-weighted mean, so that no DC leaks into the bins above 20 Hz
    data = data - np.sum(data * window) / np.sum(window)
    spectrum = np.abs(np.fft.rfft(data * window)) ** 2
    freqs = np.fft.rfftfreq(len(data), 1.0 / fs_out)
    tone_bin = int(round(tone_hz / fs_out * len(data)))
    tone_mask = np.abs(np.arange(len(spectrum)) - tone_bin) <= 10
    band = (freqs >= f_low) & (freqs <= f_high_frac * fs_out)
    signal = spectrum[tone_mask].sum()
    noise = spectrum[band & ~tone_mask].sum()
    noise_bins = np.count_nonzero(band & ~tone_mask)
    # the tone bins' share of the noise, at the noise floor's mean density
    noise_total = noise * np.count_nonzero(band) / noise_bins
    return 10 * np.log10(signal / noise_total)
