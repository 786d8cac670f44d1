#!/usr/bin/env python3
"""Check the DL deadline tables of the selector section and list the mixes at 4 cold and 3 warm sweeps."""

import re
import sys
from pathlib import Path

SELECTOR = Path(__file__).resolve().parents[2] / "doc" / "spec" / "selector.rst"

SLOT = 184_320  # 30 kHz slot
SYMBOL = 13_152  # normal symbol
ADVANCE_MAX = 13
CLOSE = 2_048  # UL boundary into n + 1 to the occasion close
SUBBANDS = 4

# Hand-offs of the selector section (Job cycle count)
CLOSE_TO_FIRST_JOB = 3  # close to the first averaging start
JOB_TO_NEXT_JOB = 3  # end of a job to the next averaging start
HANDOFFS = CLOSE_TO_FIRST_JOB + (SUBBANDS - 1) * JOB_TO_NEXT_JOB

JOB_FIXED = 988  # C_avg + C_load + C_sel
JACOBI_8 = 31_766
SWEEP = 3_969
TRANSFORM = 6_426  # C_trk
WRITE_BACK = 69  # C_wb


def number(text):
    return int(text.strip().strip("`").replace(",", ""))


def list_tables(path):
    """Rows of every list-table of an RST file, each row a list of cell texts."""
    tables = []
    rows = None
    for line in path.read_text().splitlines():
        if line.strip() == ".. list-table::":
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        if line and not line.startswith(" "):
            rows = None
            continue
        cell = re.match(r"\s*(\* )?- (.*)", line)
        if cell:
            if cell.group(1) or not rows:
                rows.append([])
            rows[-1].append(cell.group(2).strip())
        elif rows and line.strip():
            rows[-1][-1] += " " + line.strip()
    return tables


def printed_rows(tables, first_header):
    """(sweeps, complete, largest DL_ADVANCE, margin) of the table whose first header cell is given."""
    for rows in tables:
        if rows and rows[0][0] == first_header:
            return [tuple(number(cell) for cell in row) for row in rows[1:]]
    raise SystemExit(f"no table headed '{first_header}' in {SELECTOR}")


def jacobi(sweeps):
    return JACOBI_8 + (sweeps - 8) * SWEEP


def cold(sweeps):
    return JOB_FIXED + jacobi(sweeps) + WRITE_BACK


def warm(sweeps):
    return JOB_FIXED + TRANSFORM + jacobi(sweeps) + WRITE_BACK


def complete(warm_jobs, cold_sweeps, warm_sweeps):
    """Last weight write of the set, in cycles after the UL boundary into n + 1."""
    jobs = warm_jobs * warm(warm_sweeps) + (SUBBANDS - warm_jobs) * cold(cold_sweeps)
    return CLOSE + HANDOFFS + jobs - WRITE_BACK


def dl_boundary(advance):
    """DL boundary into n + 2, in cycles after the UL boundary into n + 1."""
    return SLOT - advance * SYMBOL


def largest_advance(done):
    meets = [a for a in range(ADVANCE_MAX + 1) if done < dl_boundary(a)]
    if not meets:
        return None, None
    best = max(meets)
    return best, dl_boundary(best) - done


def check(title, rows, done_of):
    errors = 0
    print(title)
    print(f"{'sweeps':>8} {'complete':>10} {'advance':>8} {'margin':>8}")
    for sweeps, printed_done, printed_advance, printed_margin in rows:
        done = done_of(sweeps)
        advance, margin = largest_advance(done)
        flag = ""
        if (done, advance, margin) != (printed_done, printed_advance, printed_margin):
            flag = f"  printed {printed_done}, {printed_advance}, {printed_margin}"
            errors += 1
        print(f"{sweeps:>8} {done:>10,} {advance:>8} {margin:>8,}{flag}")
    print()
    return errors


def main():
    tables = list_tables(SELECTOR)
    cold_rows = printed_rows(tables, "Sweeps")
    warm_rows = printed_rows(tables, "Warm sweeps")

    print(f"hand-offs per set: {HANDOFFS}")
    print()
    errors = check("Four cold jobs", cold_rows, lambda s: complete(0, s, 1))
    errors += check("Four warm jobs", warm_rows, lambda s: complete(SUBBANDS, 8, s))

    # the only pairing where a warm job is longer than a cold one
    longer = [(s, w) for s in range(4, 11) for w in range(1, 4) if warm(w) > cold(s)]
    print(f"warm job longer than cold (cold sweeps, warm sweeps): {longer}")
    print()

    print("Mixes at 4 cold and 3 warm sweeps")
    print(f"{'warm':>6} {'complete':>10} {'advance 7':>12} {'advance 8':>12}")
    for k in range(SUBBANDS + 1):
        done = complete(k, 4, 3)
        sides = []
        for advance in (7, 8):
            slack = dl_boundary(advance) - done
            sides.append(f"{'meets' if slack > 0 else 'misses'} {abs(slack):>5,}")
        print(f"{k:>6} {done:>10,} {sides[0]:>12} {sides[1]:>12}")

    if errors:
        print(f"{errors} printed rows differ from the computation")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
