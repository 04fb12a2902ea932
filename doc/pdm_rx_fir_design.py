"""Designs the FIR tables of doc/pdm_rx.rst (section 5.3) and prints them with their figures.

NumPy only. For each table: a near-minimax linear-phase design by weighted least squares
with Lawson's reweighting against the exact CIC response of its design setting, rounding to
Q2.16 with the residue on the centre taps, then the design figures of the page computed
from the rounded table. It emits no RTL: the table in rtl/pdm_rx/pdm_rx_coef.v is
hand-written from the printout. Run: python3 doc/pdm_rx_fir_design.py
"""

import numpy as np

CIC_ORDER = 5
COEF_ONE = 65536  # Q2.16
GRID_POINTS = 8000
LAWSON_ITERATIONS = 100

# FIR1 (D = 1), f in units of the FIR input rate f_c (= fs_out)
FIR1_TAPS = 32
FIR1_DESIGN_R = 71
FIR1_TAPER_DB = 0.4
FIR1_TAPER_POWER = 4
FIR1_PASS_DB = 0.03
FIR1_STOP_TOL = 0.115

# FIR2 (D = 2), f in units of f_c (= 2 fs_out)
FIR2_TAPS = 56
FIR2_DESIGN_R = 43
FIR2_PASS_EDGE = 0.2
FIR2_STOP_EDGE = 0.3
FIR2_TAPER_DB = 0.36
FIR2_TAPER_POWER = 32
FIR2_PASS_DB = 0.07
FIR2_STOP_DB = 64.5


def cic_response(freq, r_decim):
    """|CIC| of order 5, decimation R, DC gain 1; freq in units of the CIC output rate f_c."""
    freq = np.asarray(freq, dtype=float)
    num = np.sin(np.pi * freq)
    den = r_decim * np.sin(np.pi * freq / r_decim)
    with np.errstate(invalid="ignore", divide="ignore"):
        ratio = np.where(np.abs(den) < 1e-300, 1.0, num / den)
    return np.abs(ratio) ** CIC_ORDER


def fir_response(taps, freq):
    """|H| of a tap vector at freq in units of its input rate."""
    index = np.arange(len(taps))
    return np.abs(np.exp(-2j * np.pi * np.outer(freq, index)) @ taps)


def cosine_basis(freq, taps):
    """Amplitude of an even-length symmetric FIR: column k belongs to h[k] = h[T-1-k]."""
    centre = (taps - 1) / 2.0 - np.arange(taps // 2)
    return 2.0 * np.cos(2.0 * np.pi * np.outer(freq, centre))


def lawson_design(taps, freq, desired, tolerance):
    """Minimax-like fit of the amplitude to desired, error scaled by 1 / tolerance.

    Weighted least squares, the weights multiplied each pass by the weighted error
    (Lawson), with the DC gain held at exactly 1 by an unweighted constraint row.
    Returns the half table (taps / 2 values) and the worst scaled error.
    """
    basis = cosine_basis(freq, taps)
    weight = 1.0 / tolerance
    lawson = np.ones(len(freq)) / len(freq)
    dc_row = cosine_basis(np.zeros(1), taps)
    for _ in range(LAWSON_ITERATIONS):
        row_weight = weight * np.sqrt(lawson)
        scale = 1e3 * row_weight.max()
        matrix = np.vstack([basis * row_weight[:, None], dc_row * scale])
        target = np.concatenate([desired * row_weight, [scale]])
        half, *_ = np.linalg.lstsq(matrix, target, rcond=None)
        error = np.abs(basis @ half - desired) * weight
        lawson = lawson * error
        lawson = lawson / lawson.sum()
    return half, float(error.max())


def quantize(half):
    """Q2.16 integers, symmetric, the rounding residue on the two centre taps."""
    ints = np.round(half * COEF_ONE).astype(np.int64)
    residue = COEF_ONE - 2 * int(ints.sum())
    if residue % 2:
        raise ValueError("odd residue: a symmetric even-length table sums to an even number")
    ints[-1] += residue // 2
    table = np.concatenate([ints, ints[::-1]])
    assert int(table.sum()) == COEF_ONE
    return table


def design_fir1(r_decim=FIR1_DESIGN_R, taps=FIR1_TAPS):
    """D = 1: droop compensation to 0.4 f_c, tapered at the top; gain held down from 0.48.

    The taper (FIR1_TAPER_DB at 0.4 f_c, growing as f^4) uses the ripple budget to pass less
    of the modulator's shaped noise, which rises steeply towards the band edge.
    """
    freq = np.linspace(0.0, 0.5, GRID_POINTS)
    pass_band = freq <= 0.4
    stop_band = freq >= 0.48
    keep = pass_band | stop_band
    cic = cic_response(freq, r_decim)
    taper = 10 ** (-FIR1_TAPER_DB * (freq / 0.4) ** FIR1_TAPER_POWER / 20)
    desired = np.where(pass_band, taper / cic, 0.0)
    # pass: relative error of CIC x FIR; stop: absolute and loose (it only bounds the gain)
    tolerance = np.where(pass_band, (10 ** (FIR1_PASS_DB / 20) - 1) / cic, FIR1_STOP_TOL)
    half, worst = lawson_design(taps, freq[keep], desired[keep], tolerance[keep])
    return quantize(half), worst


def fir2_targets(r_decim, freq):
    """Desired amplitude and tolerance of FIR2 (f in units of f_c, decimation 2 after it).

    pass 0 .. 0.2: 1 / CIC tapered by TAPER_DB at the edge, +-PASS_DB;
    image 0.2 .. 0.3 (FIR2's transition, seen again about f_c through the CIC at 1 - f):
    CIC(1 - f) |H(f)| at most the level the passband edge gives at 0.8 f_c, so that the
    band 1.4 .. 1.6 fs_out is held there; stop 0.3 .. 0.5: CIC(f) |H(f)| (and its images)
    below FIR2_STOP_DB.
    """
    pass_band = freq <= FIR2_PASS_EDGE
    stop_band = freq >= FIR2_STOP_EDGE
    trans = ~pass_band & ~stop_band
    cic = cic_response(freq, r_decim)
    image = np.maximum(cic_response(1.0 - freq, r_decim), cic_response(1.0 + freq, r_decim))
    taper = 10 ** (-FIR2_TAPER_DB * (freq / FIR2_PASS_EDGE) ** FIR2_TAPER_POWER / 20)
    desired = np.where(pass_band, taper / cic, 0.0)
    pass_tol = (10 ** (FIR2_PASS_DB / 20) - 1) / cic
    # the passband edge seen at 0.8 f_c is CIC(0.8) / CIC(0.2) below the passband: no FIR
    # can do better there, so that is the level asked of the whole image band
    edge_db = -20 * np.log10(cic_response(0.8, r_decim) / cic_response(0.2, r_decim))
    image_db = edge_db + FIR2_TAPER_DB - FIR2_PASS_DB
    trans_tol = 10 ** (-image_db / 20) / image
    stop_tol = 10 ** (-FIR2_STOP_DB / 20) / np.maximum(cic, image)
    tolerance = np.where(pass_band, pass_tol, np.where(trans, trans_tol, stop_tol))
    return desired, tolerance


def design_fir2(r_decim=FIR2_DESIGN_R, taps=FIR2_TAPS):
    freq = np.linspace(0.0, 0.5, GRID_POINTS)
    desired, tolerance = fir2_targets(r_decim, freq)
    half, worst = lawson_design(taps, freq, desired, tolerance)
    return quantize(half), worst


def figures(table, r_decim, d_decim):
    """Figures of section 5.3 for CIC (R) x FIR (table) at decimation D; f in fs_out."""
    taps = table / COEF_ONE

    def product(f_out):
        f_c = np.asarray(f_out, dtype=float) / d_decim
        return cic_response(f_c, r_decim) * fir_response(taps, f_c)

    def atten(f_out):
        return -20 * np.log10(np.maximum(product(f_out), 1e-300))

    band = np.linspace(0.0, 0.4, 4001)
    pass_db = -atten(band)
    fig = {"ripple": (float(pass_db.min()), float(pass_db.max())), "sum_abs": float(np.abs(taps).sum())}
    # bands folding onto 0 .. 0.4 fs_out at the CIC decimation: k f_c +- f0
    cic_fold = min(float(atten(d_decim * k + s * band).min())
                   for k in range(1, r_decim) for s in (-1, 1))
    fig["cic_fold"] = cic_fold
    if d_decim == 2:
        stop = np.linspace(0.6, r_decim * d_decim / 2.0, 100001)
        stop_db = atten(stop)
        fig["stop"] = (float(stop_db.min()), float(stop[np.argmin(stop_db)]))
        for lo, hi in ((0.6, 1.4), (1.4, 1.6), (1.6, 2.4)):
            part = np.linspace(lo, hi, 8001)
            fig[f"stop_{lo}_{hi}"] = float(atten(part).min())
        # bands folding onto 0 .. 0.4 fs_out at the FIR decimation: odd k fs_out +- f0
        fig["fir_fold"] = min(float(atten(k + s * band).min())
                              for k in range(1, r_decim * d_decim, 2) for s in (-1, 1))
    else:
        fig["fold_points"] = [(x, float(atten(x).min())) for x in (0.6, 0.7, 0.8)]
    return fig


def print_table(name, table):
    half = table[:len(table) // 2]
    print(f"{name} (T = {len(table)}), h[0..{len(half) - 1}]:")
    for start in range(0, len(half), 8):
        print("  " + "".join(f"{value:8d}" for value in half[start:start + 8]))


def main():
    fir1, worst1 = design_fir1()
    fir2, worst2 = design_fir2()
    print_table("FIR1", fir1)
    print(f"  worst scaled design error {worst1:.3f}")
    print_table("FIR2", fir2)
    print(f"  worst scaled design error {worst2:.3f} (1 meets every band's tolerance)")
    for name, table, settings in (("FIR1", fir1, ((71, 1), (32, 1), (8, 1))),
                                  ("FIR2", fir2, ((43, 2), (32, 2)))):
        for r_decim, d_decim in settings:
            fig = figures(table, r_decim, d_decim)
            print(f"{name} R {r_decim} D {d_decim}: " + "; ".join(
                f"{key} {value}" for key, value in fig.items()))


if __name__ == "__main__":
    main()
