#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESET_CHECKS = ("recovery", "removal")

SLACK_LINE = re.compile(r"^(WC|BC)\s+(setup|hold)\s+worst_slack\s+(-?\d+(?:\.\d+)?)\s+tns\s+(-?\d+(?:\.\d+)?)$")
RESET_LINE = re.compile(r"^(WC|BC)\s+(recovery|removal)\s+worst_slack\s+(-?\d+(?:\.\d+)?)\s+tns\s+(-?\d+(?:\.\d+)?)"
                        r"\s+endpoints\s+(\d+)$")
RESET_NONE = re.compile(r"^(WC|BC)\s+(recovery|removal)\s+worst_slack\s+none\s+endpoints\s+0$")
COUNT_LINE = re.compile(r"^(signal_nets|unrouted_nets|instances)\s+(\d+)$")
DRC_LINES = (
    re.compile(r"^violation type: .+$"),
    re.compile(r"^\s+srcs: .*$"),
    re.compile(r"^\s+comment: .*$"),
    re.compile(r"^\s+bbox = \(.*\) - \(.*\) on Layer .+$"),
)
DRC_METRIC = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slacks = {}
    counts = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = SLACK_LINE.match(line)
        if match:
            corner, check, worst, total = match.groups()
            slacks[(corner, check)] = (float(worst), float(total))
            continue
        match = RESET_LINE.match(line)
        if match:
            corner, check, worst, total, endpoints = match.groups()
            if int(endpoints) == 0:
                raise ReportError(f"{path}:{number}: {corner} {check} on no endpoint")
            slacks[(corner, check)] = (float(worst), float(total))
            continue
        match = RESET_NONE.match(line)
        if match:
            raise ReportError(f"{path}:{number}: no {match.group(1)} {match.group(2)} path, the reset pins are untimed")
        match = COUNT_LINE.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for corner in CORNERS:
        for check in CHECKS + RESET_CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {corner} {check} slack")
    for name in ("signal_nets", "unrouted_nets"):
        if name not in counts:
            raise ReportError(f"{path}: no {name} count")
    return slacks, counts


def read_drc(report_path, metrics_path):
    # The route step records its violation count as a metric; the report lists each one.
    if not metrics_path.is_file():
        raise ReportError(f"missing {metrics_path}")
    metrics = json.loads(metrics_path.read_text())
    if DRC_METRIC not in metrics:
        raise ReportError(f"{metrics_path}: no {DRC_METRIC}")
    count = int(metrics[DRC_METRIC])
    if report_path.is_file():
        listed = 0
        for number, line in enumerate(report_path.read_text().splitlines(), 1):
            if not line.strip():
                continue
            if not any(pattern.match(line) for pattern in DRC_LINES):
                raise ReportError(f"{report_path}:{number}: unparsed line: {line}")
            if line.startswith("violation type:"):
                listed += 1
        if listed != count:
            raise ReportError(f"{report_path}: {listed} violations listed, {count} in {metrics_path.name}")
    elif count != 0:
        raise ReportError(f"missing {report_path} with {count} violations")
    return count


def read_exit_code(path):
    if not path.is_file():
        raise ReportError(f"missing {path}, the layout did not run")
    text = path.read_text().strip()
    if text != "0":
        raise ReportError(f"layout flow exit code {text}")


def unit_row(pnr_dir, layout):
    build, unit = layout.split("/")
    nickname = f"{unit}_{build}"
    work = pnr_dir / build / unit
    read_exit_code(pnr_dir / build / f"{unit}.rc")
    reports = work / "reports" / "asap7" / nickname / "base"
    logs = work / "logs" / "asap7" / nickname / "base"
    slacks, counts = read_corners(reports / "6_corners.rpt")
    drc = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    passed = counts["unrouted_nets"] == 0 and drc == 0
    passed = passed and all(worst >= 0 for worst, _ in slacks.values())
    return slacks, counts, drc, passed


def main():
    if len(sys.argv) < 3:
        print("usage: layout_report.py PNR_DIR BUILD/UNIT...", file=sys.stderr)
        return 2
    pnr_dir = Path(sys.argv[1])
    header = f"{'layout':<26} {'instances':>9} {'unrouted':>8} {'drc':>5}"
    for corner in CORNERS:
        for check in CHECKS + RESET_CHECKS:
            header += f" {corner + ' ' + check:>19}"
    print(header + "  result")
    failed = 0
    for layout in sys.argv[2:]:
        try:
            slacks, counts, drc, passed = unit_row(pnr_dir, layout)
        except (ReportError, ValueError) as error:
            print(f"{layout:<26} ERROR {error}")
            failed += 1
            continue
        row = f"{layout:<26} {counts.get('instances', 0):>9} {counts['unrouted_nets']:>8} {drc:>5}"
        for corner in CORNERS:
            for check in CHECKS + RESET_CHECKS:
                worst, total = slacks[(corner, check)]
                row += f" {f'{worst:.1f}/{total:.1f}':>19}"
        print(row + ("  pass" if passed else "  FAIL"))
        failed += not passed
    print("Slack columns give the worst slack and the total negative slack in ps.")
    print(f"{len(sys.argv) - 2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
