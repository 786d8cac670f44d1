#!/usr/bin/env python3
import argparse
import os
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
SLACK = rf"(?:{NUMBER}|-)"
GLUE = "logic"
PORT = "port"

FLAT_TITLE = {"Data paths between units": "data", "Recovery and removal between units": "reset"}
FLAT_HEADER = re.compile(r"^launch\s+capture\s+(setup|recovery) ps\s+(hold|removal) ps\s+endpoints\s+\1\s+\2"
                         r"\s+worst \1 path$")
FLAT_SUBHEADER = re.compile(r"^\s+failing\s+failing$")
FLAT_ROW = re.compile(rf"^(\S+)\s+(\S+)\s+({SLACK})\s+({SLACK})\s+(\d+)\s+(\d+)\s+(\d+)(?:\s+(.*))?$")
FLAT_PATH = re.compile(r"^(\S+) to (\S+)(?: via (.+))?$")

ASSEMBLED_TITLE = re.compile(rf"^Data paths by launching and capturing unit, ({NUMBER}) ps of wire on every net"
                             r" of a unit's port$")
ASSEMBLED_HEADER = re.compile(r"^launch\s+capture\s+setup ps\s+hold ps\s+endpoints\s+worst setup path$")
ASSEMBLED_ROW = re.compile(rf"^(\S+)\s+(\S+)\s+({NUMBER})\s+({SLACK})\s+(\d+)\s+(\S+ to \S+)$")

INSTANCE_NAME = re.compile(r"\s*([A-Za-z_]\w*)\s*\(")
LIBERTY_CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")

# Words that can open a statement shaped like an instance (word word "(") in the top's source
KEYWORDS = {"assign", "always", "always_comb", "always_ff", "always_latch", "begin", "case", "else", "end", "for",
            "function", "generate", "if", "initial", "input", "inout", "localparam", "logic", "module", "output",
            "parameter", "return", "task", "typedef", "wire"}


class CompareError(Exception):
    pass


def slack(text):
    return None if text == "-" else float(text)


def strip_comments(source):
    source = re.sub(r"/\*.*?\*/", " ", source, flags=re.S)
    return re.sub(r"//[^\n]*", " ", source)


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise CompareError("unbalanced parameter list in the top's source")


def read_instances(path):
    text = strip_comments(path.read_text())
    instances = {}
    for match in re.finditer(r"(?<![\w.$])([A-Za-z_]\w*)\s*(#\s*\()?", text):
        module = match.group(1)
        if module in KEYWORDS:
            continue
        position = match.end()
        if match.group(2):
            position = closing_paren(text, match.end() - 1) + 1
        after = INSTANCE_NAME.match(text, position)
        if not after or after.group(1) in KEYWORDS:
            continue
        line_start = text.rfind("\n", 0, match.start()) + 1
        if not match.group(2) and text[line_start:match.start()].strip():
            continue
        instance = after.group(1)
        if instance in instances and instances[instance] != module:
            raise CompareError(f"{path}: instance {instance} of both {instances[instance]} and {module}")
        instances[instance] = module
    if not instances:
        raise CompareError(f"{path}: no instances found")
    return instances


def read_models(paths):
    models = set()
    for path in paths:
        for line in path.read_text().splitlines():
            match = LIBERTY_CELL.match(line)
            if match:
                models.add(match.group(1))
    if not models:
        raise CompareError("no cells in the model libraries")
    return models


def read_flat(path, problems):
    rows = []
    kind = None
    header_seen = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if line in FLAT_TITLE:
            kind = FLAT_TITLE[line]
            header_seen = False
            continue
        if kind and FLAT_HEADER.match(line):
            header_seen = True
            continue
        if header_seen and FLAT_SUBHEADER.match(line):
            continue
        match = FLAT_ROW.match(line) if header_seen else None
        if not match:
            problems.append(f"{path}:{number}: unparsed line: {line}")
            continue
        launch, capture, setup, hold, endpoints, _, _, path_text = match.groups()
        via = []
        if path_text:
            path_match = FLAT_PATH.match(path_text)
            if not path_match:
                problems.append(f"{path}:{number}: unparsed path: {path_text}")
                continue
            if path_match.group(3):
                via = [unit.strip() for unit in path_match.group(3).split(",")]
        elif setup != "-":
            problems.append(f"{path}:{number}: setup slack without its path")
            continue
        if kind == "data":
            rows.append({"launch": launch, "capture": capture, "setup": slack(setup), "hold": slack(hold),
                         "endpoints": int(endpoints), "via": via, "path": path_text or "", "line": number})
    if not rows:
        problems.append(f"{path}: no data paths between units")
    return rows


def read_assembled(path, problems):
    rows = []
    wire = None
    header_seen = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = ASSEMBLED_TITLE.match(line)
        if match and wire is None:
            wire = float(match.group(1))
            continue
        if wire is not None and not header_seen and ASSEMBLED_HEADER.match(line):
            header_seen = True
            continue
        match = ASSEMBLED_ROW.match(line) if header_seen else None
        if not match:
            problems.append(f"{path}:{number}: unparsed line: {line}")
            continue
        launch, capture, setup, hold, endpoints, path_text = match.groups()
        rows.append({"launch": launch, "capture": capture, "setup": float(setup), "hold": slack(hold),
                     "endpoints": int(endpoints), "path": path_text, "line": number})
    if wire is None:
        problems.append(f"{path}: no title line with the wire delay")
    if not rows:
        problems.append(f"{path}: no pairs")
    return rows, wire


def worst(first, second):
    if first is None:
        return second
    if second is None:
        return first
    return min(first, second)


def place(unit, instances, models, problems):
    # The glue's own registers are "top" in the flat table, and a submodule without a model is synthesized into
    # the glue, so both are the glue's logic in the assembled table.
    if unit == "top":
        return GLUE
    if unit not in instances:
        problems.append(f"flat unit {unit} is no instance of the top")
        return unit
    module = instances[unit]
    return module if module in models else GLUE


def merge_flat(rows, instances, models, problems):
    pairs = {}
    for row in rows:
        key = (place(row["launch"], instances, models, problems), place(row["capture"], instances, models, problems))
        units = {unit for unit in [row["launch"], row["capture"], *row["via"]]
                 if place(unit, instances, models, problems) != GLUE}
        entry = pairs.setdefault(key, {"setup": None, "hold": None, "units": 0, "path": "", "instances": set()})
        if entry["setup"] is None or (row["setup"] is not None and row["setup"] < entry["setup"]):
            entry["path"] = row["path"]
            if row["setup"] is not None:
                entry["units"] = len(units)
        entry["setup"] = worst(entry["setup"], row["setup"])
        entry["hold"] = worst(entry["hold"], row["hold"])
        entry["instances"].add(f"{row['launch']}>{row['capture']}")
    return pairs


def at_port(row):
    start, end = row["path"].split(" to ")
    return "/" not in start or "/" not in end


def in_scope(key):
    launch, capture = key
    return launch != capture and PORT not in key


def shown(value):
    return "-" if value is None else f"{value:.1f}"


def main():
    parser = argparse.ArgumentParser(description="Setup and hold slack of every pair of units, flat against assembled")
    parser.add_argument("flat", type=Path, help="unit_pairs.rpt of the whole netlist")
    parser.add_argument("assembled", type=Path, help="pairs.rpt of the top glue timed with unit models")
    parser.add_argument("top", type=Path, help="source of the top module")
    parser.add_argument("models", type=Path, nargs="+", help="model libraries of the units")
    parser.add_argument("--tolerance", type=float, default=os.environ.get("MODEL_TOL_PS"),
                        help="setup slack in ps by which one unit's model may exceed its netlist (MODEL_TOL_PS)")
    parser.add_argument("--worst", type=int, default=5, help="differences listed at the end")
    args = parser.parse_args()

    problems = []
    try:
        if args.tolerance is None:
            raise CompareError("no tolerance, give --tolerance or MODEL_TOL_PS")
        for path in [args.flat, args.assembled, args.top, *args.models]:
            if not path.is_file():
                raise CompareError(f"missing {path}")
        instances = read_instances(args.top)
        models = read_models(args.models)
    except CompareError as error:
        print(f"compare_assembly: {error}", file=sys.stderr)
        return 1
    tolerance = float(args.tolerance)

    flat_rows = read_flat(args.flat, problems)
    assembled_rows, wire = read_assembled(args.assembled, problems)
    if wire is not None and wire != 0:
        problems.append(f"{args.assembled}: {wire} ps of wire on unit nets, where the flat timing has none")
    flat = merge_flat(flat_rows, instances, models, problems)
    assembled = {}
    for row in assembled_rows:
        key = (row["launch"], row["capture"])
        if key in assembled:
            problems.append(f"{args.assembled}:{row['line']}: pair {key[0]} {key[1]} listed twice")
        assembled[key] = row
        for unit in key:
            if unit not in models and unit not in (GLUE, PORT):
                problems.append(f"{args.assembled}:{row['line']}: {unit} is neither a model nor glue")

    # PAIRS IN BOTH TABLES
    # A worst path that starts or ends at a top port is placed by the unit it enters or leaves, so such a row
    # hides the pair's register path and cannot stand for it.
    compared = []
    for key in sorted(set(flat) | set(assembled)):
        flat_entry = flat.get(key)
        assembled_entry = assembled.get(key)
        if not in_scope(key):
            continue
        if assembled_entry is not None and at_port(assembled_entry):
            if flat_entry is not None and flat_entry["setup"] is not None:
                problems.append(f"pair {key[0]} {key[1]}: the assembled worst path runs from or to a top port,"
                                f" so the table gives no register path of the pair")
            continue
        if flat_entry is None:
            problems.append(f"pair {key[0]} {key[1]} only in the assembled table")
            continue
        if assembled_entry is None:
            if flat_entry["setup"] is not None:
                problems.append(f"pair {key[0]} {key[1]} only in the flat table")
            continue
        if flat_entry["setup"] is None:
            problems.append(f"pair {key[0]} {key[1]} has no flat setup path")
            continue
        units = max(2, flat_entry["units"])
        difference = assembled_entry["setup"] - flat_entry["setup"]
        allowed = tolerance * units
        hold_difference = None
        if flat_entry["hold"] is not None and assembled_entry["hold"] is not None:
            hold_difference = assembled_entry["hold"] - flat_entry["hold"]
        compared.append({"key": key, "flat": flat_entry, "assembled": assembled_entry, "difference": difference,
                         "units": units, "allowed": allowed, "hold_difference": hold_difference,
                         "fail": difference > allowed})

    print(f"{'launch':<18} {'capture':<18} {'flat':>8} {'assembled':>9} {'diff':>8} {'units':>5} {'allowed':>7} "
          f"{'hold flat':>9} {'assembled':>9} {'diff':>8}")
    for row in sorted(compared, key=lambda row: -row["difference"]):
        launch, capture = row["key"]
        print(f"{launch:<18} {capture:<18} {shown(row['flat']['setup']):>8} {shown(row['assembled']['setup']):>9} "
              f"{row['difference']:>8.1f} {row['units']:>5} {row['allowed']:>7.1f} {shown(row['flat']['hold']):>9} "
              f"{shown(row['assembled']['hold']):>9} {shown(row['hold_difference']):>8}"
              f"{'  FAIL' if row['fail'] else ''}")

    # PAIRS ONLY ONE TABLE CAN HOLD
    # The flat table times only registers of one unit into another's, so pairs within one unit or the glue and
    # pairs at ports have no flat counterpart.
    outside = sorted(key for key, row in assembled.items() if not in_scope(key) or at_port(row))
    if outside:
        print()
        print(f"assembled pairs within one unit or the glue, or with the worst path at a port, not compared:"
              f" {len(outside)}")
        for key in outside:
            row = assembled[key]
            print(f"  {key[0]:<18} {key[1]:<18} {row['setup']:>8.1f} {shown(row['hold']):>8}  {row['path']}")
    flat_only = sorted(key for key, entry in flat.items() if not in_scope(key) or entry["setup"] is None)
    if flat_only:
        print()
        print(f"flat pairs within the glue, or with no setup path, not compared: {len(flat_only)}")
        for key in flat_only:
            entry = flat[key]
            print(f"  {key[0]:<18} {key[1]:<18} {shown(entry['setup']):>8} {shown(entry['hold']):>8}  "
                  f"{', '.join(sorted(entry['instances']))}")

    print()
    print("largest setup differences (assembled minus flat), ps:")
    for row in sorted(compared, key=lambda row: -row["difference"])[:args.worst]:
        launch, capture = row["key"]
        print(f"  {launch} to {capture}: {row['difference']:+.1f} (allowed {row['allowed']:.1f})")
        print(f"    flat      {row['flat']['path']}")
        print(f"    assembled {row['assembled']['path']}")

    failing = [row for row in compared if row["fail"]]
    for row in failing:
        problems.append(f"pair {row['key'][0]} {row['key'][1]}: assembled setup slack {row['difference']:+.1f} ps"
                        f" above the flat one, beyond {row['allowed']:.1f}")
    problems = list(dict.fromkeys(problems))
    print()
    print(f"compare_assembly pairs_compared {len(compared)} failing {len(failing)} not_compared {len(outside)} "
          f"not_compared_flat {len(flat_only)} problems {len(problems)} tolerance {tolerance:.1f}")
    for problem in problems:
        print(f"compare_assembly: {problem}", file=sys.stderr)
    return 1 if problems or not compared else 0


if __name__ == "__main__":
    sys.exit(main())
