#!/usr/bin/env python3
"""Check the sounding jobs of a top-level run against numpy.linalg.eigh.

The sounding testbench dumps one record per job, in report order:

  job SLOT SUBBAND   starts the record (occasion slot and subband)
  n N                matrix size
  l L                beam count (dominant subspace size)
  k K                forgetting factor exponent of the occasion
  restart R          1 when the job replaced AVG with the accumulation
  no_energy E        1 when the trace was zero
  shift S            normalizer exponent e reported with the job
  samples C          followed by C lines of N hex words, the sounding vectors
                     of the subband ({Q, I} 16-bit two's complement)
  avg                followed by N(N+1)/2 lines "re im", the model's AVG after
                     the pass, packed upper triangle row by row
  eig                followed by N lines of hex, the eigenvalues the design
                     reported, largest first, as integer words of the
                     normalized matrix (accumulator scale is word * 2^-e)
  weights            followed by L lines of N hex words, the model's weights
                     (the testbench compares the beams bit for bit, so these
                     are the weights the design used)
  end

Checks, per record:
  - the accumulation computed here from the samples equals the model's AVG
    when the job replaced AVG (restart or k = 0)
  - every eigenvalue of AVG within 30 dB of the largest is matched by the
    reported one, scaled back by 2^-e, within 0.1 dB
  - the largest principal angle between the weight span and the dominant
    L-dimensional eigenspace of AVG is below 0.5 degrees, when eigenvalue L
    is above eigenvalue L+1 (so repeated eigenvalues compare only the
    projector); the gap is printed, and --min-gap-db makes a smaller gap fail
  - a no-energy job reports only zero eigenvalues

Exit status: 0 when every record passes, 1 on any failure, 2 on input that
does not parse.
"""

import argparse
import sys

import numpy as np

ANGLE_LIMIT_DEG = 0.5
EIG_LIMIT_DB = 0.1
SPREAD_DB = 30.0


class ParseError(Exception):
    pass


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def complex_word(word):
    return complex(signed(word, 16), signed(word >> 16, 16))


def take(lines, count, what):
    if len(lines) < count:
        raise ParseError(f"{what}: expected {count} lines, found {len(lines)}")
    out = lines[:count]
    del lines[:count]
    return out


def parse(path):
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    records = []
    while lines:
        fields = lines.pop(0).split()
        if fields[0] != "job" or len(fields) != 3:
            raise ParseError(f"expected a job line, found '{' '.join(fields)}'")
        record = {"slot": int(fields[1]), "subband": int(fields[2])}
        for key in ("n", "l", "k", "restart", "no_energy", "shift"):
            fields = lines.pop(0).split()
            if fields[0] != key:
                raise ParseError(f"expected '{key}', found '{fields[0]}'")
            record[key] = int(fields[1])
        n = record["n"]
        fields = lines.pop(0).split()
        if fields[0] != "samples":
            raise ParseError("expected 'samples'")
        rows = take(lines, int(fields[1]), "samples")
        record["samples"] = np.array(
            [[complex_word(int(w, 16)) for w in row.split()] for row in rows], dtype=complex
        ).reshape(len(rows), n)
        if lines.pop(0) != "avg":
            raise ParseError("expected 'avg'")
        entries = [tuple(int(v) for v in row.split()) for row in take(lines, n * (n + 1) // 2, "avg")]
        record["avg"] = entries
        if lines.pop(0) != "eig":
            raise ParseError("expected 'eig'")
        record["eig"] = np.array([signed(int(w, 16), 32) for w in take(lines, n, "eig")], dtype=float)
        if lines.pop(0) != "weights":
            raise ParseError("expected 'weights'")
        rows = take(lines, record["l"], "weights")
        record["weights"] = np.array(
            [[complex_word(int(w, 16)) for w in row.split()] for row in rows], dtype=complex
        ).reshape(record["l"], n)
        if lines.pop(0) != "end":
            raise ParseError("expected 'end'")
        records.append(record)
    if not records:
        raise ParseError(f"{path} holds no record")
    return records


def accumulation(samples, n):
    """Exact upper triangle of sum y_p conj(y_q), as Python integers."""
    re = samples.real.astype(np.int64)
    im = samples.imag.astype(np.int64)
    out = []
    for p in range(n):
        for q in range(p, n):
            acc_re = int(np.sum(re[:, p] * re[:, q] + im[:, p] * im[:, q]))
            acc_im = 0 if p == q else int(np.sum(im[:, p] * re[:, q] - re[:, p] * im[:, q]))
            out.append((acc_re, acc_im))
    return out


def hermitian(entries, n):
    matrix = np.zeros((n, n), dtype=complex)
    index = 0
    for p in range(n):
        for q in range(p, n):
            matrix[p, q] = complex(*entries[index])
            matrix[q, p] = np.conj(matrix[p, q])
            index += 1
    return matrix


def principal_angle_deg(reference, measured):
    q_ref, _ = np.linalg.qr(reference)
    q_meas, _ = np.linalg.qr(measured)
    sv = np.linalg.svd(q_ref.conj().T @ q_meas, compute_uv=False)
    return float(np.degrees(np.arccos(np.clip(sv.min(), -1.0, 1.0))))


def check(record, min_gap_db):
    n, dominant = record["n"], record["l"]
    failures = []
    if record["restart"] or record["k"] == 0:
        if accumulation(record["samples"], n) != record["avg"]:
            failures.append("AVG differs from the accumulation of the samples")
    avg = hermitian(record["avg"], n)
    eigenvalues, eigenvectors = np.linalg.eigh(avg)
    order = np.argsort(eigenvalues)[::-1]
    eigenvalues, eigenvectors = eigenvalues[order], eigenvectors[:, order]
    reported = record["eig"] * 2.0 ** (-record["shift"])

    if record["no_energy"] or eigenvalues[0] <= 0.0:
        if np.any(record["eig"] != 0):
            failures.append("no-energy job reported eigenvalues other than zero")
        return float("nan"), float("nan"), float("nan"), failures

    floor = eigenvalues[0] * 10.0 ** (-SPREAD_DB / 10.0) * (1.0 - 1e-9)
    worst_db = 0.0
    for i in np.nonzero(eigenvalues >= floor)[0]:
        if reported[i] <= 0.0:
            failures.append(f"eigenvalue {i} reported {reported[i]:.4e}, reference {eigenvalues[i]:.4e}")
            continue
        worst_db = max(worst_db, abs(10.0 * np.log10(reported[i] / eigenvalues[i])))
    if worst_db > EIG_LIMIT_DB:
        failures.append(f"eigenvalue error {worst_db:.4f} dB over {EIG_LIMIT_DB} dB")

    gap_db = float("inf")
    if dominant < n:
        below = eigenvalues[dominant]
        gap_db = float("inf") if below <= 0.0 else 10.0 * np.log10(eigenvalues[dominant - 1] / below)
    angle = float("nan")
    if gap_db < min_gap_db:
        failures.append(f"gap {gap_db:.2f} dB between eigenvalues {dominant} and {dominant + 1} below {min_gap_db} dB")
    if gap_db > 0.0:
        angle = principal_angle_deg(eigenvectors[:, :dominant], record["weights"].T / 2.0**15)
        if not angle < ANGLE_LIMIT_DEG:
            failures.append(f"principal angle {angle:.4f} deg over {ANGLE_LIMIT_DEG} deg")
    return angle, worst_db, gap_db, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dumps", nargs="+")
    parser.add_argument("--min-gap-db", type=float, default=0.0)
    args = parser.parse_args()

    records = []
    try:
        for path in args.dumps:
            records.extend(parse(path))
    except (ParseError, OSError, ValueError, IndexError) as err:
        print(f"ERROR: {err}")
        return 2

    failed = 0
    print(f"{'job':12} {'n':>3} {'L':>3} {'angle deg':>10} {'eig dB':>8} {'gap dB':>8}  result")
    for record in records:
        angle, worst_db, gap_db, failures = check(record, args.min_gap_db)
        name = f"{record['slot']}/{record['subband']}"
        verdict = "FAIL" if failures else "pass"
        print(f"{name:12} {record['n']:3d} {record['l']:3d} {angle:10.4f} {worst_db:8.4f} {gap_db:8.2f}  {verdict}")
        for failure in failures:
            print(f"    {failure}")
        failed += bool(failures)
    print(f"{len(records) - failed} of {len(records)} jobs pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
