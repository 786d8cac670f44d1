#!/usr/bin/env python3
"""Check the dumped jobs of a tracking chain against numpy.linalg.eigh."""

import argparse
import sys

import numpy as np

from check_eigen import ParseError, complex_matrix, principal_angle_deg, read_records, read_words, signed

ANGLE_LIMIT_DEG = 0.5
EIG_LIMIT_DB = 0.1
SPREAD_DB = 30.0
GAP_DB = 3.0
# Unitarity of a stored V over 256 warm jobs of up to three sweeps, from the fixed-point study
NORM_BOUND = 2.0**-9
COUPLING_BOUND = 2.0**-12


def read_field(record, fields, lines):
    key = fields[0]
    if key in ("n", "l", "sweeps", "afrac", "vfrac", "warm", "loss") and len(fields) == 2:
        record[key] = int(fields[1])
    elif key == "move" and len(fields) == 2:
        record[key] = float(fields[1])
    elif key in ("matrix", "v", "a0") and len(fields) == 1:
        n = record["n"]
        frac = record["vfrac"] if key == "v" else record["afrac"]
        record[key] = complex_matrix(read_words(lines, n * n, 64), n, 32, frac)
    elif key == "diag" and len(fields) == 1:
        words = read_words(lines, record["n"], 32)
        record["diag"] = np.array([signed(w, 32) for w in words]) / 2.0 ** record["afrac"]
    else:
        return False
    return True


def parse(path):
    return read_records(path, read_field, {"n", "l", "afrac", "vfrac", "warm", "loss", "matrix", "diag", "v"})


def unitarity(v):
    gram = v.conj().T @ v
    norm_error = float(np.abs(np.sqrt(np.real(np.diag(gram))) - 1.0).max())
    coupling = float(np.abs(gram - np.diag(np.diag(gram))).max())
    return norm_error, coupling


def check(record):
    matrix, v, diag = record["matrix"], record["v"], record["diag"]
    dominant = record["l"]
    eigenvalues, eigenvectors = np.linalg.eigh(matrix)
    order = np.argsort(eigenvalues)[::-1]
    eigenvalues, eigenvectors = eigenvalues[order], eigenvectors[:, order]
    positions = np.argsort(-diag, kind="stable")
    measured = diag[positions]
    failures = []

    gap_db = 10.0 * np.log10(eigenvalues[dominant - 1] / eigenvalues[dominant])
    if gap_db < GAP_DB:
        failures.append(f"stimulus gap {gap_db:.3f} dB under {GAP_DB} dB")

    angle = principal_angle_deg(eigenvectors[:, :dominant], v[:, positions[:dominant]])
    floor = eigenvalues[0] * 10.0 ** (-SPREAD_DB / 10.0) * (1.0 - 1e-9)
    worst_db = 0.0
    for i in range(dominant):
        if eigenvalues[i] < floor:
            continue
        if measured[i] <= 0.0:
            worst_db = float("inf")
            continue
        worst_db = max(worst_db, abs(10.0 * np.log10(measured[i] / eigenvalues[i])))

    # The job that lost track is not judged on its accuracy, only its V on unitarity
    if not record["loss"]:
        if not angle < ANGLE_LIMIT_DEG:
            failures.append(f"principal angle {angle:.4f} deg over {ANGLE_LIMIT_DEG} deg")
        if not worst_db <= EIG_LIMIT_DB:
            failures.append(f"eigenvalue error {worst_db:.4f} dB over {EIG_LIMIT_DB} dB")

    norm_error, coupling = unitarity(v)
    if norm_error > NORM_BOUND:
        failures.append(f"column norm off by {norm_error:.3e}, bound {NORM_BOUND:.3e}")
    if coupling > COUPLING_BOUND:
        failures.append(f"columns coupled by {coupling:.3e}, bound {COUPLING_BOUND:.3e}")
    return angle, worst_db, gap_db, norm_error, coupling, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dumps", nargs="+")
    parser.add_argument("--quiet", action="store_true", help="print failing records and the summary only")
    args = parser.parse_args()

    records = []
    try:
        for path in args.dumps:
            records.extend(parse(path))
    except (ParseError, OSError, ValueError) as err:
        print(f"ERROR: {err}")
        return 2

    failed = 0
    worst = {"angle": 0.0, "db": 0.0, "norm": 0.0, "coupling": 0.0}
    print(f"{'case':28} {'kind':5} {'S':>2} {'angle deg':>9} {'eig dB':>7} {'gap dB':>6} "
          f"{'|norm-1|':>9} {'coupling':>9}  result")
    for record in records:
        angle, worst_db, gap_db, norm_error, coupling, failures = check(record)
        kind = ("warm" if record["warm"] else "cold") + ("!" if record["loss"] else "")
        if not record["loss"]:
            worst["angle"] = max(worst["angle"], angle)
            worst["db"] = max(worst["db"], worst_db)
        worst["norm"] = max(worst["norm"], norm_error)
        worst["coupling"] = max(worst["coupling"], coupling)
        verdict = "FAIL" if failures else "pass"
        if failures or not args.quiet:
            print(f"{record['name']:28} {kind:5} {record['sweeps']:2d} {angle:9.4f} {worst_db:7.4f} {gap_db:6.2f} "
                  f"{norm_error:9.3e} {coupling:9.3e}  {verdict}")
        for failure in failures:
            print(f"    {failure}")
        failed += bool(failures)
    print(f"worst: angle {worst['angle']:.4f} deg, eigenvalue {worst['db']:.4f} dB, "
          f"|norm-1| {worst['norm']:.3e}, coupling {worst['coupling']:.3e}")
    print(f"{len(records) - failed} of {len(records)} records pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
