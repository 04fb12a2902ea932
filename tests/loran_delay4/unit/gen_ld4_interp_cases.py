"""Case file of the ld4_interp unit bench: runs of three pairs, with expected results.

The expected values of every pair come from interpolate() of the block's reference model;
each is also checked here against exact rational rounding (specification, section 6.2),
and the rows of the worked-example table (section 6.8) against their printed numbers.
Writes one line per run: span, abort, soft-reset and hard-reset clocks (-1: none), then
per pair k a b c oor, then per pair lag value prev next delta frac ns oor flat.
"""

import argparse
import os
import sys
from fractions import Fraction
from random import Random

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import ld4_model  # noqa: E402

MAX_LAG = 146
NUM_PAIRS = 3
FRAC_ONE = 1 << 16
R_LIMIT = 1 << 24  # largest |R| of a 1024-sample window of 8-bit samples
DONE_CLOCK = 68
RUN_SPAN_MIN = 68  # a new load may come on the done clock of the previous run
DROP_SETTLE = 3  # clocks from a dropped run to the next load
RESULT_KEYS = ("lag", "value", "prev", "next", "delta", "frac", "ns", "oor", "flat")

# Section 6.8, typed from the table: k, a, b, c, N, D, Q1, d, L, ns, OOR, FLAT
# (None where the table prints n/a).
TABLE_6_8 = [
    [12, 9000, 10000, 7000, 2000, 8000, 32768, -16384, 770048, 266960, 0, 0],
    [-40, 500, 500, 100, 400, 800, 65536, -32768, -2654208, -920160, 0, 0],
    [3, 100, 500, 500, 400, 800, 65536, 32768, 229376, 79520, 0, 0],
    [5, 1, 3, 0, 1, 10, 13107, -6554, 321126, 111328, 0, 0],
    [7, -20, 100, -20, 0, 480, 0, 0, 458752, 159040, 0, 0],
    [0, 34463, 100000, 34465, 2, 1 << 18, 1, 1, 1, 0, 0, 0],
    [0, 0, 0, 0, 0, 0, None, 0, 0, 0, 0, 1],
    [146, 5000, 8000, 0, None, None, None, 0, 9568256, 3317120, 1, 0],
]


def round_half_away(value):
    """Nearest integer of a non-negative Fraction, ties up."""
    return (value.numerator * 2 + value.denominator) // (value.denominator * 2)


def exact_interpolation(k, a, b, c, ns_per_sample):
    """Section 6.2 from its prose: the exact quotient and product, rounded on the magnitude."""
    oor = int(abs(k) == MAX_LAG)
    u = b - a
    v = b - c
    flat = int(not oor and u + v <= 0)
    delta = 0
    if not (oor or flat):
        magnitude = round_half_away(Fraction(abs(u - v), 2 * (u + v)) * FRAC_ONE)
        delta = -magnitude if u < v else magnitude
    frac = k * FRAC_ONE + delta
    ns = round_half_away(Fraction(abs(frac) * ns_per_sample, FRAC_ONE))
    ns = -ns if frac < 0 else ns
    return {"lag": k, "value": b, "prev": a, "next": c, "delta": delta, "frac": frac,
            "ns": ns, "oor": oor, "flat": flat}


def expected(k, a, b, c, ns_per_sample):
    """The model's result, refused when it disagrees with the exact computation."""
    result = ld4_model.interpolate(k, a, b, c, ns_per_sample=ns_per_sample)
    exact = exact_interpolation(k, a, b, c, ns_per_sample)
    got = {key: int(result[key]) for key in RESULT_KEYS}
    if got != exact:
        sys.exit(f"FAIL model and exact rounding differ at k={k} a={a} b={b} c={c}: "
                 f"{got} against {exact}")
    return got


def check_table(ns_per_sample):
    """The model against the printed worked examples (at their NS_PER_SAMPLE only)."""
    for row in TABLE_6_8:
        k, a, b, c, numer, denom, quot, delta, frac, ns, oor, flat = row
        u, v = b - a, b - c
        if numer is not None and (numer, denom) != (abs(u - v), 2 * (u + v)):
            sys.exit(f"FAIL table 6.8 row k={k}: N, D of the row are not |u - v|, 2 (u + v)")
        if quot is not None and quot != (numer << 17) // denom:
            sys.exit(f"FAIL table 6.8 row k={k}: Q1 of the row is not floor(N 2^17 / D)")
        if ns_per_sample != ld4_model.NS_PER_SAMPLE:
            continue
        got = expected(k, a, b, c, ns_per_sample)
        want = {"lag": k, "value": b, "prev": a, "next": c, "delta": delta, "frac": frac,
                "ns": ns, "oor": oor, "flat": flat}
        if got != want:
            sys.exit(f"FAIL table 6.8 row k={k}: model {got}, table {want}")


def neighbours_for(k, a, b, c):
    """peak reports 0 for a neighbour outside -146..+146."""
    if k == -MAX_LAG:
        a = 0
    if k == MAX_LAG:
        c = 0
    return k, a, b, c


def tie_delta(rng, sign):
    """A peak whose exact d is an odd number of half units: the rounding of d ties."""
    odd = rng.randrange(1, FRAC_ONE, 2)
    scale = rng.randint(1, (1 << 25) // (FRAC_ONE + odd))
    b = rng.randint(-R_LIMIT + (FRAC_ONE + odd) * scale, R_LIMIT)
    u, v = scale * (FRAC_ONE - odd), scale * (FRAC_ONE + odd)
    if sign > 0:
        u, v = v, u
    return b - u, b, b - v


def tie_ns(rng, sign):
    """A peak whose d is an exact odd multiple of 512 units: L = 512 mod 1024, ns ties."""
    odd = rng.randrange(1, 64, 2)
    scale = rng.randint(1, 1000)
    b = rng.randint(-R_LIMIT + 128 * scale, R_LIMIT)
    u, v = scale * (64 - odd), scale * (64 + odd)
    if sign > 0:
        u, v = v, u
    return b - u, b, b - v


def directed_triples(rng):
    """Section 6.3, 6.8 and 12.1: the named cases, as (k, a, b, c)."""
    cases = [tuple(row[:4]) for row in TABLE_6_8]
    cases += [
        (-146, 0, 700, 650), (146, 650, 700, 0), (-146, 0, -5, -5), (146, 0, 0, 0),
        (146, 8000, 8000, 0), (-146, 0, R_LIMIT, -R_LIMIT),
        (9, 42, 42, 42), (-9, -42, -42, -42), (0, R_LIMIT, R_LIMIT, R_LIMIT),
        (-3, 600, 1000, 600), (100, -R_LIMIT, R_LIMIT, -R_LIMIT),
        (20, 900, 900, 10), (-20, 10, 900, 900), (33, R_LIMIT, R_LIMIT, -R_LIMIT),
        (-33, -R_LIMIT, R_LIMIT, R_LIMIT), (0, -R_LIMIT, R_LIMIT, -R_LIMIT),
        (0, -R_LIMIT, R_LIMIT, R_LIMIT), (0, R_LIMIT, R_LIMIT, -R_LIMIT),
        (145, 100, 900, 900), (-145, 900, 900, 100), (145, 900, 900, 100),
        (-145, 100, 900, 900), (145, 1, 2, 0), (-145, 0, 2, 1),
        (0, 935, 1000, 937), (0, 937, 1000, 935), (1, 1, 3, 2), (-1, 2, 3, 1),
        (2, 0, 1, 0), (0, 65536, 131073, 65538), (0, 65538, 131073, 65536),
    ]
    for sign in (1, -1, 1, -1, 1, -1):
        cases.append((rng.randint(-145, 145),) + tie_delta(rng, sign))
        cases.append((rng.randint(-145, 145),) + tie_ns(rng, sign))
    return [neighbours_for(*case) for case in cases]


def random_triple(rng):
    """(k, a, b, c) with b >= a, b >= c, many equal values, ends and extremes often."""
    roll = rng.random()
    if roll < 0.08:
        k = rng.choice((-MAX_LAG, MAX_LAG, -MAX_LAG + 1, MAX_LAG - 1, 0))
    else:
        k = rng.randint(-MAX_LAG, MAX_LAG)
    if roll > 0.97:
        return neighbours_for(k, *(tie_delta if roll > 0.985 else tie_ns)(rng, rng.choice((1, -1))))
    b = rng.choice((
        rng.randint(-R_LIMIT, R_LIMIT), rng.randint(-R_LIMIT, R_LIMIT),
        rng.randint(-200, 200), rng.choice((R_LIMIT, -R_LIMIT, 0, R_LIMIT - 1)),
        rng.randint(R_LIMIT // 2, R_LIMIT)))
    room = b + R_LIMIT

    def drop():
        pick = rng.random()
        if pick < 0.2:
            return 0
        if pick < 0.45:
            return min(room, rng.randint(1, 12))
        if pick < 0.55:
            return min(room, 1 << rng.randint(0, 25))
        if pick < 0.65:
            return room
        return rng.randint(0, room)

    u = drop()
    v = u if rng.random() < 0.15 else drop()
    return neighbours_for(k, b - u, b, b - v)


def categories(k, a, b, c, ns_per_sample):
    """The named cases of section 12.1 that one pair's load falls in."""
    u, v = b - a, b - c
    names = set()
    if abs(k) == MAX_LAG:
        names.add(f"k = {k}")
        return names
    if abs(k) == MAX_LAG - 1:
        names.add(f"k = {k}")
    if u + v <= 0:
        names.add("flat")
        return names
    names.update(name for name, hit in (
        ("u = v", u == v), ("u = 0", u == 0), ("v = 0", v == 0),
        ("largest D", 2 * (u + v) == 1 << 27), ("largest N", abs(u - v) == 1 << 25)) if hit)
    # d ties when |u - v| 2^16 / (u + v) is odd; ns ties when |L| 355 = 512 mod 1024 at the
    # default scale (|L| x NS_PER_SAMPLE / 2^16 an odd number of halves in general).
    scaled = Fraction(abs(u - v) * FRAC_ONE, u + v)
    if scaled.denominator == 1 and scaled.numerator % 2 == 1:
        names.add("d tie, d < 0" if u < v else "d tie, d > 0")
    frac = expected(k, a, b, c, ns_per_sample)["frac"]
    ns_scaled = Fraction(abs(frac) * ns_per_sample * 2, FRAC_ONE)
    if ns_scaled.denominator == 1 and ns_scaled.numerator % 2 == 1:
        names.add("ns tie, L < 0" if frac < 0 else "ns tie, L > 0")
    return names


DIRECTED_CATEGORIES = (
    "k = -146", "k = 146", "k = -145", "k = 145", "flat", "u = v", "u = 0", "v = 0",
    "largest D", "largest N", "d tie, d < 0", "d tie, d > 0", "ns tie, L < 0", "ns tie, L > 0")


def run_line(span, events, triples, ns_per_sample, seen):
    fields = [span] + list(events)
    results = []
    for k, a, b, c in triples:
        fields += [k, a, b, c, int(abs(k) == MAX_LAG)]
        results.append(expected(k, a, b, c, ns_per_sample))
        for name in categories(k, a, b, c, ns_per_sample):
            seen[name] = seen.get(name, 0) + 1
    for result in results:
        fields += [result[key] for key in RESULT_KEYS]
    return " ".join(str(value) for value in fields)


def plan_directed(rng):
    """Runs: each named case in each pair with different cases beside it; abort, soft and
    hard reset on every clock of a run, each after a completed run; back-to-back loads."""
    triples = directed_triples(rng)
    count = len(triples)
    runs = []
    for index in range(count):
        runs.append(([triples[(index + pair * 7) % count] for pair in range(NUM_PAIRS)],
                     (-1, -1, -1)))
    for event in range(3):
        clocks = range(0, DONE_CLOCK + 2) if event < 2 else (0, 1, 30, 66, 67, 68, 69)
        for clock in clocks:
            runs.append(([rng.choice(triples) for _ in range(NUM_PAIRS)], (-1, -1, -1)))
            events = [-1, -1, -1]
            events[event] = clock
            runs.append(([rng.choice(triples) for _ in range(NUM_PAIRS)], tuple(events)))
    return runs


def plan_random(rng, count):
    runs = []
    for _ in range(count):
        events = [-1, -1, -1]
        roll = rng.random()
        if roll < 0.04:
            events[0] = rng.randint(0, DONE_CLOCK + 1)
        elif roll < 0.07:
            events[1] = rng.randint(0, DONE_CLOCK + 1)
        runs.append(([random_triple(rng) for _ in range(NUM_PAIRS)], tuple(events)))
    return runs


def span_after(events, rng, back_to_back):
    """Clocks from a run's load to the next load: a dropped run may be followed early."""
    drop = max(events)
    if back_to_back:
        return RUN_SPAN_MIN
    return max(RUN_SPAN_MIN + rng.randint(0, 12), drop + DROP_SETTLE)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", choices=("directed", "random"), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--runs", type=int, default=4000)
    parser.add_argument("--ns-per-sample", type=int, default=ld4_model.NS_PER_SAMPLE)
    parser.add_argument("--out", default="interp_cases.txt")
    args = parser.parse_args()
    rng = Random(args.seed)
    check_table(args.ns_per_sample)
    if args.case == "directed":
        runs = plan_directed(rng)
    else:
        runs = plan_random(rng, args.runs)
    seen = {}
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"// ld4_interp {args.case} runs, seed {args.seed}, NS_PER_SAMPLE "
                     f"{args.ns_per_sample}: from ld4_model.interpolate\n")
        for index, (triples, events) in enumerate(runs):
            span = span_after(events, rng, index % 9 == 4)
            handle.write(run_line(span, events, triples, args.ns_per_sample, seen) + "\n")
    print("pairs per case: " + ", ".join(f"{name} {seen.get(name, 0)}"
                                         for name in DIRECTED_CATEGORIES))
    missing = [name for name in DIRECTED_CATEGORIES if name not in seen]
    if args.case == "directed" and missing:
        sys.exit(f"FAIL no pair of the directed runs is {', '.join(missing)}")
    print(f"PASS {len(runs)} runs written to {args.out}; the table of section 6.8 and every "
          f"pair agree with exact rounding")


if __name__ == "__main__":
    main()
