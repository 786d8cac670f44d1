#!/usr/bin/env python3
"""Fixed-point study of the tracking transform and of the unitarity of the stored V."""

import argparse
import math
import re
import sys
import zlib

import numpy as np

from check_tracking import NORM_BOUND, COUPLING_BOUND, parse, unitarity

A_FRAC = 31
V_FRAC = 30
T_W = 36
A_W = 32


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def to_words(matrix, frac, width):
    """Complex float matrix to integer parts, rounded and saturated."""
    scale = float(1 << frac)
    re = [[saturate(int(np.floor(x.real * scale + 0.5)), width) for x in row] for row in matrix]
    im = [[saturate(int(np.floor(x.imag * scale + 0.5)), width) for x in row] for row in matrix]
    return re, im


def transform(rn_re, rn_im, v_re, v_im):
    """A0 = V^H Rn V with the transform's integer arithmetic. Rn is read from its
    upper triangle only, V is Q2.30, the result is the Jacobi word Q1.31."""
    n = len(rn_re)
    b_re = [[0] * n for _ in range(n)]
    b_im = [[0] * n for _ in range(n)]
    for r in range(n):
        for c in range(n):
            if c >= r:
                b_re[r][c], b_im[r][c] = rn_re[r][c] << 3, rn_im[r][c] << 3
            else:
                b_re[r][c], b_im[r][c] = rn_re[c][r] << 3, -(rn_im[c][r] << 3)

    # Phase 1: T = B V, one rounding to 36 bits (LSB 2^-34)
    t_re = [[0] * n for _ in range(n)]
    t_im = [[0] * n for _ in range(n)]
    for r in range(n):
        row_re, row_im = b_re[r], b_im[r]
        for j in range(n):
            acc_re = 0
            acc_im = 0
            for c in range(n):
                x_re, x_im = v_re[c][j], v_im[c][j]
                acc_re += row_re[c] * x_re - row_im[c] * x_im
                acc_im += row_re[c] * x_im + row_im[c] * x_re
            t_re[r][j] = saturate(round_shift(acc_re, 30), T_W)
            t_im[r][j] = saturate(round_shift(acc_im, 30), T_W)

    # Phase 2: A0 = V^H T, upper triangle, one rounding to 32 bits (LSB 2^-31)
    a_re = [[0] * n for _ in range(n)]
    a_im = [[0] * n for _ in range(n)]
    for i in range(n):
        for j in range(i, n):
            acc_re = 0
            acc_im = 0
            for r in range(n):
                x_re, x_im = v_re[r][i], -v_im[r][i]
                acc_re += x_re * t_re[r][j] - x_im * t_im[r][j]
                acc_im += x_re * t_im[r][j] + x_im * t_re[r][j]
            a_re[i][j] = saturate(round_shift(acc_re, 33), A_W)
            a_im[i][j] = 0 if i == j else saturate(round_shift(acc_im, 33), A_W)
    return a_re, a_im


def upper_error_lsb(a_re, a_im, reference):
    """Largest error of the upper triangle in LSBs of the Jacobi word."""
    n = len(a_re)
    worst = 0.0
    scale = float(1 << A_FRAC)
    for i in range(n):
        for j in range(i, n):
            want = reference[i, j] * scale
            want_im = 0.0 if i == j else want.imag
            worst = max(worst, abs(a_re[i][j] - want.real), abs(a_im[i][j] - want_im))
    return worst


def haar_unitary(rng, n):
    z = (rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))) / np.sqrt(2)
    q, r = np.linalg.qr(z)
    d = np.diag(r)
    return q * (d / np.abs(d))


def random_case(rng, n):
    """Random covariance with a spread spectrum at the normalizer's trace, and a random unitary V."""
    spectrum = 10.0 ** (-3.0 * rng.uniform(0.0, 1.0, n))
    u = haar_unitary(rng, n)
    rn = (u * spectrum) @ u.conj().T
    rn *= 0.375 / np.real(np.trace(rn))
    return rn, haar_unitary(rng, n)


def narrow(parts, bits):
    """V rounded to a word of the given width, kept on the Q2.30 grid."""
    if bits >= 32:
        return parts
    shift = 32 - bits
    return [[round_shift(x, shift) << shift for x in row] for row in parts]


def study_case(rn_re, rn_im, v_re, v_im, v_bits=32):
    """Fixed-point A0 and its error against the float transform of the same integer inputs,
    with the transform's V optionally rounded to a narrower word."""
    n = len(rn_re)
    rn = np.array(rn_re, dtype=float) + 1j * np.array(rn_im, dtype=float)
    upper = np.triu(rn)
    rn = (upper + np.triu(upper, 1).conj().T) / float(1 << A_FRAC)
    rn = rn - 1j * np.diag(np.diag(rn).imag)
    v = (np.array(v_re, dtype=float) + 1j * np.array(v_im, dtype=float)) / float(1 << V_FRAC)
    a_re, a_im = transform(rn_re, rn_im, narrow(v_re, v_bits), narrow(v_im, v_bits))
    return a_re, a_im, upper_error_lsb(a_re, a_im, v.conj().T @ rn @ v)


def record_parts(matrix, frac):
    scale = float(1 << frac)
    re = [[int(round(x.real * scale)) for x in row] for row in matrix]
    im = [[int(round(x.imag * scale)) for x in row] for row in matrix]
    return re, im


RUN_LINE = re.compile(r"^(\S+) (flat|sample) floor, (\d+) of (\d+) antennas, L (\d+), k (\d+),")
DRAW_LINE = re.compile(r"^stationary channel of (\d+) snapshots .* spread ([-\d.]+) dB")
LOW_LINE = re.compile(r"^capture \S+: lowest ratio ([\d.]+) at job (-?\d+), CAPTURE_THR (\d+)")
AFTER_LINE = re.compile(r"^capture \S+: ratios from the replacement at job \d+ up to the first loss:(.*)$")


def capture_run(path):
    """Figures of one run of the model-only bench: its kind and its captured-energy ratios."""
    run = {"path": path, "draw": 0, "spread": None, "after": None, "low": None}
    with open(path) as log:
        for line in log:
            line = line.strip()
            match = RUN_LINE.match(line)
            if match:
                run["antennas"], run["k"] = int(match.group(3)), int(match.group(6))
                run["beams"] = int(match.group(5))
            match = DRAW_LINE.match(line)
            if match:
                run["draw"], run["spread"] = int(match.group(1)), float(match.group(2))
            match = LOW_LINE.match(line)
            if match:
                run["low"] = float(match.group(1)) if int(match.group(2)) >= 0 else None
                run["thr"] = int(match.group(3))
            match = AFTER_LINE.match(line)
            if match:
                run["after"] = [float(x) for x in match.group(1).split()]
    if "antennas" not in run:
        raise ValueError(f"{path}: no summary line of the bench")
    return run


def capture_derivation(paths):
    """Default CAPTURE_THR from the ratios of the runs: the geometric mean of the highest ratio that must flag
    (the first warm job after a replacement at k = 0 or 1 with L <= N/4) and the lowest one that must not (moving
    and stationary channels with a spread spectrum), rounded down to 8 bits."""
    quiet = []
    flag = []
    late = []
    apart = []
    for path in paths:
        run = capture_run(path)
        name = path.split("/")[-1]
        if run["after"] is not None:
            if run["low"] is not None:
                quiet.append((run["low"], name))
            first = run["after"][0] if run["after"] else None
            if first is None:
                continue
            if run["k"] <= 1 and run["beams"] * 4 <= run["antennas"]:
                flag.append((first, name))
            else:
                late.append((run["k"], run["after"], name))
        elif run["draw"] and run["spread"] == 0.0:
            apart.append((run["low"], name))
        elif run["low"] is not None:
            quiet.append((run["low"], name))
    if not quiet or not flag:
        print("ERROR: the derivation needs runs that must flag and runs that must not")
        return 2
    low, low_name = min(quiet)
    high, high_name = max(flag)
    threshold = int(math.floor(256.0 * math.sqrt(low * high)))
    print(f"lowest ratio that must not flag: {low:.4f} ({low_name}), over {len(quiet)} runs")
    print(f"highest ratio that must flag: {high:.4f} ({high_name}), over {len(flag)} runs")
    print(f"CAPTURE_THR {threshold} ({threshold / 256.0:.4f}), margins {low - threshold / 256.0:.4f} and "
          f"{threshold / 256.0 - high:.4f}")
    for k, after, name in sorted(late):
        flagged = next((i + 1 for i, ratio in enumerate(after) if ratio * 256.0 < threshold), None)
        text = f"flags on warm job {flagged} after it" if flagged else "never flags"
        print(f"k = {k}: ratios {' '.join(f'{x:.4f}' for x in after[:4])} after the replacement, {text} ({name})")
    for ratio, name in apart:
        print(f"equal dominant eigenvalues, outside the derivation: lowest ratio {ratio:.4f} ({name})")
    return 0 if high * 256.0 < threshold <= low * 256.0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps", nargs="*", help="dumps of the model-only chain bench, one run each")
    parser.add_argument("--random", type=int, default=4, help="random cases at N = 64")
    parser.add_argument("--narrow", type=int, default=24, help="a narrower V word to compare, 0 for none")
    parser.add_argument("--tracking", type=int, default=4,
                        help="first warm jobs of each dump to transform, besides the last one")
    parser.add_argument("--capture", nargs="+", metavar="LOG",
                        help="logs of the model-only bench: derive the default CAPTURE_THR from their ratios")
    args = parser.parse_args()
    if args.capture:
        try:
            return capture_derivation(args.capture)
        except (OSError, ValueError) as err:
            print(f"ERROR: {err}")
            return 2
    failures = 0

    rng = np.random.default_rng(zlib.crc32(b"track_study_random"))
    print("A0 error in LSBs of the Jacobi word (2^-31), against V^H Rn V in float64")
    worst_random = 0.0
    worst_narrow = 0.0
    for case in range(args.random):
        rn, v = random_case(rng, 64)
        rn_re, rn_im = to_words(rn, A_FRAC, 32)
        v_re, v_im = to_words(v, V_FRAC, 32)
        _, _, error = study_case(rn_re, rn_im, v_re, v_im)
        worst_random = max(worst_random, error)
        line = f"  random {case}: {error:.3f}"
        if args.narrow:
            _, _, error = study_case(rn_re, rn_im, v_re, v_im, args.narrow)
            worst_narrow = max(worst_narrow, error)
            line += f", with V rounded to {args.narrow} bits {error:.1f}"
        print(line)

    worst_tracking = 0.0
    for path in args.dumps:
        try:
            records = parse(path)
        except (OSError, ValueError) as err:
            print(f"ERROR: {err}")
            return 2
        pairs = [(previous, record) for previous, record in zip(records, records[1:]) if record["warm"]]
        for previous, record in pairs[: args.tracking] + pairs[-1:]:
            rn_re, rn_im = record_parts(record["matrix"], A_FRAC)
            v_re, v_im = record_parts(previous["v"], V_FRAC)
            a_re, a_im, error = study_case(rn_re, rn_im, v_re, v_im)
            worst_tracking = max(worst_tracking, error)
            line = f"  {record['name']}: {error:.3f}"
            # The simulator's transform must agree bit for bit where the dump holds it
            if "a0" in record:
                seen_re, seen_im = record_parts(record["a0"], A_FRAC)
                n = len(a_re)
                bad = sum(1 for i in range(n) for j in range(i, n)
                          if (seen_re[i][j], seen_im[i][j]) != (a_re[i][j], a_im[i][j]))
                line += f", {bad} entries differ from the model's A0"
                failures += bad != 0
            print(line)
    print(f"worst A0 error: random {worst_random:.3f} LSB, tracking {worst_tracking:.3f} LSB")
    if args.narrow:
        print(f"worst A0 error of a random case with V rounded to {args.narrow} bits: {worst_narrow:.1f} LSB")

    print("Unitarity of the stored V, worst over each run")
    for path in args.dumps:
        records = parse(path)
        norm_worst = 0.0
        coupling_worst = 0.0
        warm = 0
        growth = []
        for record in records:
            norm_error, coupling = unitarity(record["v"])
            norm_worst = max(norm_worst, norm_error)
            coupling_worst = max(coupling_worst, coupling)
            warm += record["warm"]
            growth.append(norm_error)
        verdict = "within" if norm_worst <= NORM_BOUND and coupling_worst <= COUPLING_BOUND else "OVER"
        failures += verdict == "OVER"
        print(f"  {path.split('/')[-1]}: {warm} warm jobs of {records[-1]['sweeps']} sweeps, "
              f"|norm-1| {norm_worst:.3e}, coupling {coupling_worst:.3e}, "
              f"{verdict} the bounds {NORM_BOUND:.3e} and {COUPLING_BOUND:.3e}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
