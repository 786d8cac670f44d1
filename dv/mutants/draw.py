#!/usr/bin/env python3
"""Draw mutant lines across the RTL units with shuf and pick each one's fault.

Run once; later runs only add rows for new ids. An optional file pattern limits a unit's draw to some of its files,
and --since REV limits it to the lines that were added or changed after that commit. Lines are drawn per unit so
that every unit gets a share, half of the rows from control logic and half from datapath logic. Each drawn line gets
the first operator of the fixed list below that applies to it.
"""
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
SEED_FILE = ROOT / "dv" / "mutants" / "draw_seed.txt"

# Fixed operator list: (name, pattern, replacement), first match on the line wins
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("invert_not", r"!\s*(?=[A-Za-z_(])", ""),
    ("shift_right_less", r">>>\s*1\b", ">>> 2"),
]

CONTROL_WORDS = re.compile(
    r"\b\w*(valid|ready|state|enable|_en\b|count|cnt|busy|done|start|last|full|empty|ptr|flag|alarm|"
    r"pending|active|commit|stall|drop|req|ack|quiet|soft_reset)\w*\b")


def candidate_lines(path):
    rows = []
    in_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        if re.match(r"(module|import|localparam|parameter|input|output|typedef|logic|assert|assume|cover)\b", stripped):
            continue
        code = stripped.split("//")[0]
        for name, pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                column = text.index(code) + match.start()
                new_text = text[:column] + re.sub(pattern, replacement, text[column:], count=1)
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((number, kind, name, text, new_text))
                break
    return rows


def changed_lines(path, since):
    diff = subprocess.run(["git", "diff", "--unified=0", since, "--", str(path)], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, flags=re.MULTILINE):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + length))
    return lines


def shuf(items, seed):
    text = "\n".join(str(i) for i in range(len(items)))
    proc = subprocess.run(f"shuf --random-source=<(yes {seed})", shell=True, executable="/bin/bash",
                          input=text, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in proc.stdout.split()]


def main():
    units = sys.argv[1:]
    since = None
    if units[:1] == ["--since"]:
        since, units = units[1], units[2:]
    if not units:
        sys.exit("usage: draw.py [--since REV] UNIT:COUNT:TEST[:FILES] [UNIT:COUNT:TEST[:FILES] ...]")
    seed = SEED_FILE.read_text().strip()
    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = max([int(row["id"][1:]) for row in existing], default=0) + 1
    new_rows = []
    for spec in units:
        unit, count, test, *pattern = spec.split(":")
        count = int(count)
        pattern = pattern[0] if pattern else "*.sv"
        files = sorted(p for p in (ROOT / "rtl" / unit).glob(pattern) if not p.name.endswith(("_chk.sv", "_model.sv")))
        pool = {"control": [], "data": []}
        for path in files:
            fresh = changed_lines(path, since) if since else None
            for number, kind, name, old, new in candidate_lines(path):
                rel = str(path.relative_to(ROOT))
                if fresh is not None and number not in fresh:
                    continue
                if (rel, str(number)) not in taken:
                    pool[kind].append((rel, number, kind, name, old, new))
        want = {"control": (count + 1) // 2, "data": count // 2}
        for kind in ("control", "data"):
            salt = unit if pattern == "*.sv" else f"{unit}-{pattern}"
            drawn = shuf(pool[kind], f"{seed}-{salt}-{kind}")[:want[kind]]
            for rel, number, kind_name, name, old, new in drawn:
                new_rows.append({"id": f"M{next_id:02d}", "file": rel, "line": str(number), "class": kind_name,
                                 "operator": name, "old": old.strip(), "new": new.strip(), "test": test})
                next_id += 1
    fields = ["id", "file", "line", "class", "operator", "old", "new", "test"]
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing + new_rows)
    print(f"{len(new_rows)} rows added, {len(existing) + len(new_rows)} in the table")


if __name__ == "__main__":
    main()
