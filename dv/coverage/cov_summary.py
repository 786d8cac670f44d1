#!/usr/bin/env python3
"""Merge Verilator coverage files and check line and branch coverage of the RTL."""

import argparse
import collections
import os
import re
import subprocess
import sys

LIMIT_PERCENT = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
PLAN_GROUPS = ("cg_symbol", "cg_error", "cg_backpressure", "cg_commit", "cg_reset", "cg_dl_error", "cg_dl_ready",
               "cg_track")


class InputError(Exception):
    pass


def parse_keys(text, where):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise InputError(f"{where}: field without a value: {item!r}")
        key, value = item.split("\x02", 1)
        fields[key] = value
    for key in ("t", "f", "l"):
        if key not in fields:
            raise InputError(f"{where}: point without field {key!r}")
    return fields


def span_lines(fields):
    """Source lines that a point covers (S holds ranges such as 124-125,127)."""
    span = fields.get("S", "")
    lines = set()
    for part in span.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    if not lines:
        lines.add(int(fields["l"]))
    return lines


def read_dat(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as stream:
        first = stream.readline().rstrip("\n")
        if first != HEADER:
            raise InputError(f"{path}:1: not a coverage file (header {first!r})")
        for number, line in enumerate(stream, start=2):
            line = line.rstrip("\n")
            if not line:
                continue
            match = POINT.match(line)
            if not match:
                raise InputError(f"{path}:{number}: unparsed line {line[:80]!r}")
            points.append((parse_keys(match.group(1), f"{path}:{number}"), int(match.group(2))))
    return points


def is_design_file(path):
    return path.startswith("rtl/") and not path.startswith("rtl/macros/") and not path.endswith("_chk.sv")


def function_span(source, name, where):
    """Lines from the header of function NAME to its endfunction."""
    header = re.compile(rf"\bfunction\b.*\b{name}\s*[(;]")
    first = None
    with open(source, encoding="utf-8") as stream:
        for number, line in enumerate(stream, start=1):
            if first is None and header.search(line):
                first = number
            elif first is not None and re.search(r"\bendfunction\b", line):
                return first, number
    raise InputError(f"{where}: function {name} not found in {source}")


def text_line(source, text, where):
    """The one line of the source that holds TEXT."""
    with open(source, encoding="utf-8") as stream:
        found = [number for number, line in enumerate(stream, start=1) if text in line]
    if len(found) != 1:
        raise InputError(f"{where}: {text!r} is on {len(found)} lines of {source}, it must be on one")
    return found[0], found[0]


def read_exclusions(path):
    """Entries are FILE | SELECTOR | REASON, or cover | GROUP.BIN | REASON."""
    ranges = []
    bins = []
    with open(path, encoding="utf-8") as stream:
        for number, raw in enumerate(stream, start=1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{path}:{number}"
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3:
                raise InputError(f"{where}: unparsed exclusion {line[:80]!r}")
            target, selector, reason = fields
            if len(reason.split()) < 4:
                raise InputError(f"{where}: the reason must be a sentence")
            if target == "cover":
                bins.append({"bin": selector, "reason": reason, "line": number, "used": False})
                continue
            if not target.startswith("rtl/") or not os.path.exists(target):
                raise InputError(f"{where}: no design file {target!r}")
            kind, _, value = selector.partition(" ")
            if selector == "":
                first, last = 1, sys.maxsize
            elif kind == "function":
                first, last = function_span(target, value.strip(), where)
            elif kind == "text":
                first, last = text_line(target, value.strip(), where)
            elif kind == "lines" and re.fullmatch(r"\d+(-\d+)?", value.strip()):
                bounds = value.strip().split("-")
                first, last = int(bounds[0]), int(bounds[-1])
            else:
                raise InputError(f"{where}: unknown selector {selector!r}")
            ranges.append({"file": target, "first": first, "last": last, "reason": reason, "line": number,
                           "used": False})
    return ranges, bins


def excluded(ranges, path, line):
    for entry in ranges:
        if entry["file"] == path and entry["first"] <= line <= entry["last"]:
            entry["used"] = True
            return True
    return False


def compress(numbers):
    numbers = sorted(numbers)
    parts = []
    start = previous = None
    for value in numbers:
        if start is None:
            start = previous = value
        elif value == previous + 1:
            previous = value
        else:
            parts.append(f"{start}" if start == previous else f"{start}-{previous}")
            start = previous = value
    if start is not None:
        parts.append(f"{start}" if start == previous else f"{start}-{previous}")
    return ",".join(parts)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def known_failures(path):
    names = set()
    if path and os.path.exists(path):
        with open(path, encoding="utf-8") as stream:
            for line in stream:
                words = line.split()
                if words and not words[0].startswith("#"):
                    names.add(words[0])
    return names


def design_files(rtl_root):
    listed = []
    with open(os.path.join(rtl_root, "cm_top.f"), encoding="utf-8") as stream:
        for line in stream:
            line = line.strip()
            if line.endswith(".sv") and is_design_file(line):
                listed.append(line)
    return listed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--runs", required=True, help="folder with <run>.rc, <run>.log and <run>.dat")
    parser.add_argument("--known", help="known failures list")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--annotate", help="write the merged file and annotated sources here")
    parser.add_argument("names", nargs="+", help="run names")
    args = parser.parse_args()

    errors = []
    known = known_failures(args.known)
    dat_files = []

    # RUN RESULTS
    print("run results")
    for name in args.names:
        rc_path = os.path.join(args.runs, f"{name}.rc")
        log_path = os.path.join(args.runs, f"{name}.log")
        dat_path = os.path.join(args.runs, f"{name}.dat")
        rc = open(rc_path).read().strip() if os.path.exists(rc_path) else "missing"
        log = open(log_path, errors="replace").read() if os.path.exists(log_path) else ""
        passed = (rc == "0" and re.search(r"^TEST PASSED", log, re.M) is not None
                  and re.search(r"^TEST FAILED", log, re.M) is None)
        if passed and os.path.exists(dat_path):
            dat_files.append(dat_path)
            print(f"  PASS  {name}")
        elif passed:
            errors.append(f"run {name} passed but left no coverage file")
            print(f"  FAIL  {name} (no coverage file)")
        elif name in known and rc != "missing":
            print(f"  KNOWN {name} (rc={rc}, listed in the known issues, not merged)")
        else:
            errors.append(f"run {name} failed (rc={rc}, log {log_path})")
            print(f"  FAIL  {name} (rc={rc}, log {log_path})")

    # MERGE
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    group_bins = {}
    for dat_path in dat_files:
        try:
            points = read_dat(dat_path)
        except (InputError, UnicodeDecodeError, ValueError) as error:
            errors.append(str(error))
            continue
        for fields, count in points:
            kind = fields["t"]
            path = os.path.normpath(fields["f"])
            if kind == "covergroup":
                key = fields.get("h", fields.get("page", "?"))
                group_bins[key] = group_bins.get(key, 0) + count
                continue
            if kind not in ("line", "branch") or not is_design_file(path):
                continue
            for line in span_lines(fields):
                line_hits[path][line] = max(line_hits[path].get(line, 0), count)
            if kind == "branch":
                key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                branch_hits[path][key] = branch_hits[path].get(key, 0) + count

    try:
        ranges, bin_exclusions = read_exclusions(args.exclusions)
    except InputError as error:
        print(f"error: {error}")
        return 1

    # PER FILE
    listed = design_files(args.rtl)
    seen = set(line_hits) | set(branch_hits)
    for path in listed:
        if path not in seen and not excluded(ranges, path, 1):
            errors.append(f"no coverage data for design file {path}")
    rows = []
    uncovered = {}
    for path in sorted(seen):
        lines = [line for line in line_hits[path] if not excluded(ranges, path, line)]
        branches = [key for key in branch_hits[path] if not excluded(ranges, path, key[0])]
        lines_hit = [line for line in lines if line_hits[path][line] > 0]
        branches_hit = [key for key in branches if branch_hits[path][key] > 0]
        rows.append((path, len(lines_hit), len(lines), len(branches_hit), len(branches)))
        missed_lines = set(lines) - set(lines_hit)
        missed_branches = sorted(set(branches) - set(branches_hit))
        if missed_lines or missed_branches:
            uncovered[path] = (missed_lines, missed_branches)

    units = collections.OrderedDict()
    for path, lh, lt, bh, bt in rows:
        unit = path.split("/")[1]
        total = units.setdefault(unit, [0, 0, 0, 0])
        for index, value in enumerate((lh, lt, bh, bt)):
            total[index] += value

    print()
    print(f"{'file':<44} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for path, lh, lt, bh, bt in rows:
        print(f"{path:<44} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f} {bh:>7}/{bt:<7} {percent(bh, bt):6.1f}")
    print()
    print(f"{'unit':<44} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for unit, (lh, lt, bh, bt) in units.items():
        print(f"{unit:<44} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f} {bh:>7}/{bt:<7} {percent(bh, bt):6.1f}")
    lh = sum(row[1] for row in rows)
    lt = sum(row[2] for row in rows)
    bh = sum(row[3] for row in rows)
    bt = sum(row[4] for row in rows)
    print(f"{'total':<44} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f} {bh:>7}/{bt:<7} {percent(bh, bt):6.1f}")

    # COVER POINTS
    print()
    print("cover points of the test plan")
    for group in PLAN_GROUPS:
        bins = {key: count for key, count in group_bins.items() if f"_{group}." in key or key.startswith(group)}
        if not bins:
            errors.append(f"cover group {group} has no data")
            print(f"  {group}: no data")
            continue
        missed = []
        for key in sorted(bins, key=lambda text: [int(part) if part.isdigit() else part
                                                  for part in re.split(r"(\d+)", text)]):
            name = f"{group}.{key.rsplit('.', 1)[-1]}"
            waived = [entry for entry in bin_exclusions if entry["bin"] == name]
            for entry in waived:
                entry["used"] = True
            if not bins[key] and not waived:
                missed.append(key.rsplit(".", 1)[-1])
        hit = sum(1 for count in bins.values() if count)
        print(f"  {group}: {hit} of {len(bins)} bins hit" + (f", missed: {' '.join(missed)}" if missed else ""))
        if missed:
            errors.append(f"cover group {group}: {len(missed)} bins never hit")

    # UNCOVERED
    if args.annotate:
        os.makedirs(args.annotate, exist_ok=True)
        with open(os.path.join(args.annotate, "uncovered.txt"), "w", encoding="utf-8") as stream:
            for path, (missed_lines, missed_branches) in uncovered.items():
                stream.write(f"{path}\n")
                if missed_lines:
                    stream.write(f"  lines    {compress(missed_lines)}\n")
                for line, column, comment in missed_branches:
                    stream.write(f"  branch   {line}:{column} {comment}\n")
        merged = os.path.join(args.annotate, "merged.dat")
        if dat_files:
            for command in (["verilator_coverage", "--write", merged] + dat_files,
                            ["verilator_coverage", "--annotate", args.annotate, merged]):
                if subprocess.run(command, check=False, stdout=subprocess.DEVNULL).returncode != 0:
                    errors.append(f"{command[0]} {command[1]} failed")
        print(f"\nannotated sources and the merged file: {args.annotate}")

    print()
    print("uncovered after exclusions")
    for path, (missed_lines, missed_branches) in uncovered.items():
        text = f"lines {compress(missed_lines)}" if missed_lines else ""
        if missed_branches:
            text += (", " if text else "") + "branches " + " ".join(
                f"{line}:{column}:{comment}" for line, column, comment in missed_branches)
        print(f"  {path}: {text}")

    for entry in ranges + bin_exclusions:
        if not entry["used"]:
            errors.append(f"{args.exclusions}:{entry['line']}: exclusion matches nothing")

    if percent(lh, lt) < LIMIT_PERCENT:
        errors.append(f"line coverage {percent(lh, lt):.1f}% is under {LIMIT_PERCENT:.0f}%")
    if percent(bh, bt) < LIMIT_PERCENT:
        errors.append(f"branch coverage {percent(bh, bt):.1f}% is under {LIMIT_PERCENT:.0f}%")
    if lt == 0 or bt == 0:
        errors.append("no RTL line or branch was measured")

    print()
    for error in errors:
        print(f"error: {error}")
    print("COVERAGE FAILED" if errors else "COVERAGE PASSED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
