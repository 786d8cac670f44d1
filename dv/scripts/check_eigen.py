#!/usr/bin/env python3
"""Check dumped Jacobi results against numpy.linalg.eigh.

A dump file holds one or more records written by the Jacobi testbench or the
reference model. A record is a sequence of lines:

  case NAME          starts the record
  n N                matrix size
  l L                dominant subspace size, 0 for none
  sweeps S           sweeps run (reported only)
  afrac F            fraction bits of matrix and diagonal words
  vfrac F            fraction bits of V words
  matrix             followed by N*N lines, row-major, 16 hex digits
                     {re[31:0], im[31:0]} of the loaded matrix
  diag               followed by N lines of hex, the diagonal by position
  v                  followed by N*N lines, V row-major, as for matrix
  end

Words are two's complement of the width given by "width W" (32 unless
stated). Diagonal position p goes with V column p (raw array order, before
any sorting). Checks, per record:
  - largest principal angle between the dominant L-dimensional subspaces
    below 0.5 degrees (L > 0 only, so repeated eigenvalues inside the
    dominant set compare only the projector)
  - every reference eigenvalue within 30 dB of the largest matched by the
    sorted diagonal within 0.1 dB; a zero matrix needs a zero diagonal

The accuracy targets hold for eight sweeps, so a record of fewer sweeps
(below --min-sweeps) is listed with its figures and not judged.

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


def read_words(lines, count, bits):
    if len(lines) < count:
        raise ParseError(f"expected {count} words, found {len(lines)}")
    words = []
    for text in lines[:count]:
        try:
            words.append(int(text, 16))
        except ValueError as err:
            raise ParseError(f"bad hex word '{text}'") from err
        if words[-1] >> bits:
            raise ParseError(f"word '{text}' wider than expected")
    del lines[:count]
    return words


def complex_matrix(words, n, width, frac):
    out = np.empty(n * n, dtype=complex)
    for k, word in enumerate(words):
        out[k] = complex(signed(word >> width, width), signed(word, width)) / 2.0**frac
    return out.reshape(n, n)


def read_records(path, read_field, required):
    """Records of a dump between their case and end lines. read_field(record, fields, lines) takes one
    line of a record, with any words that follow it, and returns False for a line it does not know."""
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    records = []
    record = None
    while lines:
        line = lines.pop(0)
        fields = line.split()
        key = fields[0]
        if key == "case" and len(fields) == 2 and record is None:
            record = {"name": fields[1], "width": 32}
        elif record is None:
            raise ParseError(f"'{line}' outside a record")
        elif key == "end" and len(fields) == 1:
            missing = required - record.keys()
            if missing:
                raise ParseError(f"record {record['name']} lacks {sorted(missing)}")
            records.append(record)
            record = None
        elif not read_field(record, fields, lines):
            raise ParseError(f"unexpected line '{line}'")
    if record is not None:
        raise ParseError(f"record {record['name']} has no end")
    if not records:
        raise ParseError(f"{path} holds no record")
    return records


def read_field(record, fields, lines):
    key = fields[0]
    if key in ("n", "l", "sweeps", "afrac", "vfrac", "width") and len(fields) == 2:
        try:
            record[key] = int(fields[1])
        except ValueError as err:
            raise ParseError(f"bad number in '{' '.join(fields)}'") from err
    elif key in ("matrix", "v") and len(fields) == 1:
        n, width = record["n"], record["width"]
        frac = record["afrac"] if key == "matrix" else record["vfrac"]
        record[key] = complex_matrix(read_words(lines, n * n, 2 * width), n, width, frac)
    elif key == "diag" and len(fields) == 1:
        n, width = record["n"], record["width"]
        words = read_words(lines, n, width)
        record["diag"] = np.array([signed(w, width) for w in words]) / 2.0 ** record["afrac"]
    else:
        return False
    return True


def parse(path):
    return read_records(path, read_field, {"n", "l", "afrac", "vfrac", "matrix", "diag", "v"})


def principal_angle_deg(reference, measured):
    q_ref, _ = np.linalg.qr(reference)
    q_meas, _ = np.linalg.qr(measured)
    sv = np.linalg.svd(q_ref.conj().T @ q_meas, compute_uv=False)
    return float(np.degrees(np.arccos(np.clip(sv.min(), -1.0, 1.0))))


def check(record):
    matrix = record["matrix"]
    n, dominant = record["n"], record["l"]
    eigenvalues, eigenvectors = np.linalg.eigh(matrix)
    order = np.argsort(eigenvalues)[::-1]
    eigenvalues, eigenvectors = eigenvalues[order], eigenvectors[:, order]
    diag = record["diag"]
    positions = np.argsort(-diag, kind="stable")
    measured = diag[positions]

    failures = []
    unitary = float(np.abs(record["v"].conj().T @ record["v"] - np.eye(n)).max())

    if eigenvalues[0] <= 0.0:
        worst_db = float("nan")
        if np.abs(diag).max() > 2.0**-24:
            failures.append(f"zero matrix gave diagonal up to {np.abs(diag).max():.3e}")
    else:
        floor = eigenvalues[0] * 10.0 ** (-SPREAD_DB / 10.0) * (1.0 - 1e-9)
        worst_db = 0.0
        for i in np.nonzero(eigenvalues >= floor)[0]:
            if measured[i] <= 0.0:
                failures.append(f"eigenvalue {i} is {measured[i]:.3e}, reference {eigenvalues[i]:.3e}")
                continue
            error_db = abs(10.0 * np.log10(measured[i] / eigenvalues[i]))
            worst_db = max(worst_db, error_db)
        if worst_db > EIG_LIMIT_DB:
            failures.append(f"eigenvalue error {worst_db:.4f} dB over {EIG_LIMIT_DB} dB")

    angle = float("nan")
    if dominant > 0:
        angle = principal_angle_deg(eigenvectors[:, :dominant], record["v"][:, positions[:dominant]])
        if not angle < ANGLE_LIMIT_DEG:
            failures.append(f"principal angle {angle:.4f} deg over {ANGLE_LIMIT_DEG} deg")

    return angle, worst_db, unitary, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dumps", nargs="+")
    parser.add_argument("--min-sweeps", type=int, default=8)
    args = parser.parse_args()

    records = []
    try:
        for path in args.dumps:
            records.extend(parse(path))
    except (ParseError, OSError, KeyError) as err:
        print(f"ERROR: {err}")
        return 2

    failed = 0
    judged = 0
    print(f"{'case':32} {'S':>3} {'angle deg':>10} {'eig dB':>8} {'|VhV-I|':>10}  result")
    for record in records:
        angle, worst_db, unitary, failures = check(record)
        if record.get("sweeps", 0) < args.min_sweeps:
            print(f"{record['name']:32} {record.get('sweeps', 0):3d} {angle:10.4f} {worst_db:8.4f} {unitary:10.3e}  not judged")
            continue
        judged += 1
        verdict = "FAIL" if failures else "pass"
        print(f"{record['name']:32} {record.get('sweeps', 0):3d} {angle:10.4f} {worst_db:8.4f} {unitary:10.3e}  {verdict}")
        for failure in failures:
            print(f"    {failure}")
        failed += bool(failures)
    print(f"{judged - failed} of {judged} judged records pass, {len(records) - judged} not judged")
    if judged == 0:
        print("ERROR: no record was judged")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
