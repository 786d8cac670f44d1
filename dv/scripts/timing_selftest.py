#!/usr/bin/env python3
import argparse
import bisect
import gzip
import re
import sys
from pathlib import Path

# CONSTRAINTS
# The same figures as the top's constraints, taken as given rather than read from them.
PERIOD_PS = 2713.0
INPUT_DELAY_PS = 0.30 * PERIOD_PS
OUTPUT_DELAY_PS = 0.30 * PERIOD_PS
OUTPUT_LOAD_FF = 2.0
DRIVING_CELL = ("BUFx2_ASAP7_75t_R", "A", "Y")
MODEL_TOLERANCE_PS = 50.0

INVERTER = ("INVx1_ASAP7_75t_R", "A", "Y")
FLOP = ("DFFHQNx1_ASAP7_75t_R", "CLK", "D", "QN")

# An expected outcome must lie at least this far from its threshold, because the estimate leaves
# out what the models and the timer add (extrapolation, pin capacitance by edge, model tables).
GUARD_PS = 60.0

UNIT_MODULES = {"source": "selftest_source", "feedthrough": "selftest_feedthrough", "sink": "selftest_sink"}
TOP_MODULE = "selftest_top"


# LIBERTY
def liberty_tokens(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = text.replace("\\\n", " ")
    return re.findall(r'"[^"]*"|[A-Za-z0-9_.+\-!*\[\]]+|[(){}:;,]', text)


def parse_group(tokens, position):
    """Parse the body of a group after its opening brace, up to the closing one."""
    attributes = {}
    children = []
    while tokens[position] != "}":
        name = tokens[position]
        position += 1
        if tokens[position] == ":":
            value = tokens[position + 1]
            attributes[name] = value.strip('"')
            position += 2
            if tokens[position] == ";":
                position += 1
            continue
        if tokens[position] != "(":
            raise ValueError(f"Liberty: unexpected token {tokens[position]!r} after {name}")
        arguments = []
        position += 1
        while tokens[position] != ")":
            if tokens[position] != ",":
                arguments.append(tokens[position].strip('"'))
            position += 1
        position += 1
        if tokens[position] == "{":
            group_attributes, group_children, position = parse_group(tokens, position + 1)
            children.append((name, arguments, group_attributes, group_children))
        else:
            attributes.setdefault(name, arguments)
            if tokens[position] == ";":
                position += 1
    return attributes, children, position + 1


class Table:
    def __init__(self, template, group_attributes):
        self.variables = template["variables"]
        self.axes = []
        for index in ("index_1", "index_2"):
            source = group_attributes.get(index) or template.get(index)
            if source:
                self.axes.append([float(value) for value in ",".join(source).split(",")])
        rows = [[float(value) for value in row.split(",")] for row in group_attributes["values"]]
        self.values = rows

    def lookup(self, **quantities):
        points = [quantities[variable] for variable in self.variables]
        if len(self.axes) == 1:
            return interpolate_1d(self.axes[0], self.values[0], points[0])
        row_weights = segment(self.axes[0], points[0])
        column_weights = segment(self.axes[1], points[1])
        total = 0.0
        for row, row_weight in row_weights:
            for column, column_weight in column_weights:
                total += row_weight * column_weight * self.values[row][column]
        return total


def segment(axis, point):
    """Indices and weights of a linear interpolation, extrapolating from the end segments."""
    if len(axis) == 1:
        return [(0, 1.0)]
    upper = min(max(bisect.bisect_left(axis, point), 1), len(axis) - 1)
    lower = upper - 1
    fraction = (point - axis[lower]) / (axis[upper] - axis[lower])
    return [(lower, 1.0 - fraction), (upper, fraction)]


def interpolate_1d(axis, values, point):
    return sum(weight * values[index] for index, weight in segment(axis, point))


VARIABLE_NAMES = {
    "input_net_transition": "slew",
    "total_output_net_capacitance": "load",
    "constrained_pin_transition": "slew",
    "related_pin_transition": "clock_slew",
}


class Library:
    def __init__(self, paths, cells):
        self.cells = {}
        for path in paths:
            opener = gzip.open if str(path).endswith(".gz") else open
            with opener(path, "rt") as handle:
                tokens = liberty_tokens(handle.read())
            children = self.first_group(tokens)
            templates = {}
            for name, group_arguments, group_attributes, _ in children:
                if name == "lu_table_template":
                    names = [group_attributes[key] for key in ("variable_1", "variable_2") if key in group_attributes]
                    if not all(variable in VARIABLE_NAMES for variable in names):
                        continue
                    variables = [VARIABLE_NAMES[variable] for variable in names]
                    templates[group_arguments[0]] = {"variables": variables, **{
                        key: group_attributes[key] for key in ("index_1", "index_2") if key in group_attributes}}
            for name, group_arguments, _, cell_children in children:
                if name == "cell" and group_arguments[0] in cells:
                    self.cells[group_arguments[0]] = self.read_cell(cell_children, templates)
        missing = set(cells) - set(self.cells)
        if missing:
            raise SystemExit(f"timing self-test: no cell {', '.join(sorted(missing))} in the libraries")

    @staticmethod
    def first_group(tokens):
        _, children, _ = parse_group(tokens, tokens.index("{") + 1)
        return children

    @staticmethod
    def read_cell(children, templates):
        pins = {}
        for name, arguments, attributes, pin_children in children:
            if name != "pin":
                continue
            pin = {"capacitance": {}, "arcs": []}
            for edge in ("rise", "fall"):
                value = attributes.get(f"{edge}_capacitance", attributes.get("capacitance"))
                if value is not None:
                    pin["capacitance"][edge] = float(value)
            for timing_name, _, timing_attributes, tables in pin_children:
                if timing_name != "timing":
                    continue
                arc = {"related": timing_attributes["related_pin"], "type": timing_attributes.get("timing_type", "combinational"),
                       "sense": timing_attributes.get("timing_sense"), "tables": {}}
                for table_name, table_arguments, table_attributes, _ in tables:
                    arc["tables"][table_name] = Table(templates[table_arguments[0]], table_attributes)
                pin["arcs"].append(arc)
            pins[arguments[0]] = pin
        return pins

    def arc(self, cell, pin, related, kind):
        for arc in self.cells[cell][pin]["arcs"]:
            if arc["related"] == related and arc["type"] == kind:
                return arc
        raise SystemExit(f"timing self-test: no {kind} arc {related} to {pin} of {cell}")

    def capacitance(self, cell, pin, edge):
        return self.cells[cell][pin]["capacitance"][edge]


# ESTIMATE
# A path is timed edge by edge, rise and fall apart, as a flat netlist of the same cells. Wire is
# a delay on the net and leaves the slew as it is. The clock is ideal, with no slew.
OTHER_EDGE = {"rise": "fall", "fall": "rise"}


class Edge:
    def __init__(self, arrival, slew):
        self.arrival = arrival
        self.slew = slew


def drive(library, cell, input_pin, output_pin, kind, edges, load):
    """Propagate {edge at the input: Edge} through one arc into {edge at the output: Edge}."""
    arc = library.arc(cell, output_pin, input_pin, kind)
    result = {}
    for output_edge in ("rise", "fall"):
        if kind == "rising_edge":
            input_edge = "rise"
        elif arc["sense"] == "negative_unate":
            input_edge = OTHER_EDGE[output_edge]
        else:
            input_edge = output_edge
        if input_edge not in edges:
            continue
        start = edges[input_edge]
        delay = arc["tables"][f"cell_{output_edge}"].lookup(slew=start.slew, load=load)
        slew = arc["tables"][f"{output_edge}_transition"].lookup(slew=start.slew, load=load)
        result[output_edge] = Edge(start.arrival + delay, slew)
    return result


def load_of(library, loads, edge):
    return sum(OUTPUT_LOAD_FF if load == "port" else library.capacitance(load[0], load[1], edge) for load in loads)


def net_load(library, loads):
    # The timer takes one capacitance per pin for a net; the larger edge is the later one
    return max(load_of(library, loads, "rise"), load_of(library, loads, "fall"))


def path_slack(library, stages):
    """Setup slack of a path given as stages, each of which drives the first load of the next."""
    edges = None
    required = None
    for position, (kind, detail) in enumerate(stages):
        following = [stage for stage in stages[position + 1:] if stage[0] != "wire"]
        loads = first_loads(following[0] if following else None)
        if kind == "launch_flop":
            clock = {"rise": Edge(0.0, 0.0)}
            edges = drive(library, FLOP[0], FLOP[1], FLOP[3], "rising_edge", clock, net_load(library, loads))
        elif kind == "input_port":
            start = {edge: Edge(INPUT_DELAY_PS, 0.0) for edge in ("rise", "fall")}
            edges = drive(library, DRIVING_CELL[0], DRIVING_CELL[1], DRIVING_CELL[2], "combinational", start,
                          net_load(library, loads))
        elif kind == "chain":
            for stage in range(detail):
                stage_loads = [(INVERTER[0], INVERTER[1])] if stage + 1 < detail else loads
                edges = drive(library, INVERTER[0], INVERTER[1], INVERTER[2], "combinational", edges,
                              net_load(library, stage_loads))
        elif kind == "wire":
            edges = {edge: Edge(value.arrival + detail, value.slew) for edge, value in edges.items()}
        elif kind == "capture_flop":
            arc = library.arc(FLOP[0], FLOP[2], FLOP[1], "setup_rising")
            required = min(PERIOD_PS - arc["tables"][f"{edge}_constraint"].lookup(slew=value.slew, clock_slew=0.0)
                           - value.arrival for edge, value in edges.items())
        elif kind == "output_port":
            required = min(PERIOD_PS - OUTPUT_DELAY_PS - value.arrival for value in edges.values())
    return required


def first_loads(stage):
    if stage is None:
        return []
    kind, _ = stage
    if kind == "chain":
        return [(INVERTER[0], INVERTER[1])]
    if kind == "capture_flop":
        return [(FLOP[0], FLOP[2])]
    if kind == "output_port":
        return ["port"]
    return []


# CASES
# A case file line declares a unit, an assembly of units in path order with its wire, or a model
# check of one unit's netlist against another unit's model. The last word of a unit or assembly
# line is the outcome the case was built to give, which the estimate must confirm.
def read_cases(path):
    units = {}
    designs = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        kind = words[0]
        if kind == "unit":
            _, case, role, length, intent = words
            units[f"{case}/{role}"] = {"case": case, "role": role, "length": int(length), "intent": intent}
        elif kind == "assembly":
            _, case, name, wire, *chain, intent = words
            designs.append({"kind": "assembly", "case": case, "name": name, "wire": float(wire),
                            "chain": [f"{case}/{role}" for role in chain], "intent": intent})
        elif kind == "model_check":
            _, case, netlist, model, intent = words
            designs.append({"kind": "model_check", "case": case, "name": "model_check", "netlist": netlist,
                            "model": model, "intent": intent})
        else:
            raise SystemExit(f"{path}:{number}: unknown line kind {kind}")
    return units, designs


def unit_slack(library, unit):
    """Worst setup slack of a unit alone, with the neighbours' budgets at its ports."""
    role = unit["role"]
    stages = [("launch_flop", None) if role == "source" else ("input_port", None), ("chain", unit["length"]),
              ("capture_flop", None) if role == "sink" else ("output_port", None)]
    slacks = [path_slack(library, stages)]
    if role == "source":
        slacks.append(path_slack(library, [("input_port", None), ("capture_flop", None)]))
    if role == "sink":
        slacks.append(path_slack(library, [("launch_flop", None), ("output_port", None)]))
    return min(slacks)


def assembly_slack(library, chain, wire):
    """Worst setup slack and margin of units in path order, with wire on every net of a unit port."""
    first, last = chain[0]["role"], chain[-1]["role"]
    if first == "source":
        stages = [("launch_flop", None)]
    else:
        stages = [("input_port", None), ("wire", wire)]
    for unit in chain:
        stages += [("chain", unit["length"]), ("wire", wire)]
    if last == "sink":
        stages[-1] = ("capture_flop", None)
    else:
        stages.append(("output_port", None))
    paths = [(stages, len(chain))]

    # The short register paths between a port and the end units
    if first == "source":
        paths.append(([("input_port", None), ("wire", wire), ("capture_flop", None)], 1))
    if last == "sink":
        paths.append(([("launch_flop", None), ("wire", wire), ("output_port", None)], 1))

    slacks = [path_slack(library, path) for path, _ in paths]
    margins = [slack - MODEL_TOLERANCE_PS * count for slack, (_, count) in zip(slacks, paths)]
    return min(slacks), min(margins)


def outcome(values):
    return "fail" if min(values) < 0 else "pass"


def confirmed(values, intent, name):
    """The outcome of the decisive value, which must lie outside the guard and agree with the intent."""
    decisive = min(values)
    if abs(decisive) < GUARD_PS:
        raise SystemExit(f"timing self-test: {name} lies {decisive:.1f} ps from its threshold, "
                         f"inside the guard of {GUARD_PS:.0f} ps")
    result = outcome(values)
    if result != intent:
        raise SystemExit(f"timing self-test: {name} was meant to {intent} and would {result}")
    return result


# NETLISTS
DATA_PORTS = ("din", "dout")


def chain_lines(length, first, last):
    lines = []
    for stage in range(length):
        source = first if stage == 0 else f"chain_{stage}"
        target = last if stage == length - 1 else f"chain_{stage + 1}"
        lines.append(f"  {INVERTER[0]} chain_inv_{stage} (.{INVERTER[1]}({source}), .{INVERTER[2]}({target}));")
    return lines


def header(module):
    return [f"module {module} (clk, din, dout);", "  input clk;", "  input din;", "  output dout;"]


def unit_netlist(unit):
    role, length = unit["role"], unit["length"]
    wires = [f"chain_{stage}" for stage in range(1, length)]
    body = []
    if role == "source":
        wires.append("q_n")
        body.append(f"  {FLOP[0]} launch_reg (.{FLOP[1]}(clk), .{FLOP[2]}(din), .{FLOP[3]}(q_n));")
        body += chain_lines(length, "q_n", "dout")
    elif role == "feedthrough":
        body += chain_lines(length, "din", "dout")
    else:
        wires.append("d")
        body += chain_lines(length, "din", "d")
        body.append(f"  {FLOP[0]} capture_reg (.{FLOP[1]}(clk), .{FLOP[2]}(d), .{FLOP[3]}(dout));")
    lines = header(UNIT_MODULES[role]) + [f"  wire {name};" for name in wires] + body + ["endmodule"]
    return "\n".join(lines) + "\n"


def top_netlist(chain):
    nets = [f"link_{position}" for position in range(1, len(chain))]
    lines = header(TOP_MODULE) + [f"  wire {name};" for name in nets]
    for position, unit in enumerate(chain):
        source = "din" if position == 0 else nets[position - 1]
        target = "dout" if position == len(chain) - 1 else nets[position]
        lines.append(f"  {UNIT_MODULES[unit['role']]} u_{unit['role']} (.clk(clk), .din({source}), .dout({target}));")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


# GENERATE
# runs.txt holds one run a line for the make target, expected.txt one check a line:
# name, folder, kind, outcome, estimated slack or model optimism, estimated margin, count. The
# count is the number of ports a model check must compare, or of unit models in an assembly.
def check_name(folder, suffix=""):
    return "timing_selftest_" + folder.replace("/", "_") + suffix


def generate(arguments):
    library = Library(arguments.libs.split(), [INVERTER[0], FLOP[0], DRIVING_CELL[0]])
    units, designs = read_cases(arguments.cases)
    out = Path(arguments.out)
    runs = []
    expected = []

    for folder, unit in units.items():
        (out / folder).mkdir(parents=True, exist_ok=True)
        (out / folder / "netlist.v").write_text(unit_netlist(unit))
        slack = unit_slack(library, unit)
        result = confirmed([slack], unit["intent"], folder)
        runs.append(f"unit {folder} {UNIT_MODULES[unit['role']]}")
        expected.append(f"{check_name(folder)} {folder} unit {result} {slack:.1f} - -")
        expected.append(f"{check_name(folder, '_model')} {folder} model_check pass - - {len(DATA_PORTS)}")

    for design in designs:
        folder = f"{design['case']}/{design['name']}"
        (out / folder).mkdir(parents=True, exist_ok=True)
        if design["kind"] == "assembly":
            chain = [units[name] for name in design["chain"]]
            (out / folder / "netlist.v").write_text(top_netlist(chain))
            slack, margin = assembly_slack(library, chain, design["wire"])
            result = confirmed([slack, margin], design["intent"], folder)
            runs.append(f"assembly {folder} {TOP_MODULE} {design['wire']:.1f} {' '.join(design['chain'])}")
            expected.append(f"{check_name(folder)} {folder} assembly {result} {slack:.1f} {margin:.1f} {len(chain)}")
        else:
            netlist_unit, model_unit = units[design["netlist"]], units[design["model"]]
            if netlist_unit["role"] != model_unit["role"]:
                raise SystemExit(f"timing self-test: {folder} pairs a netlist and a model of different units")
            optimism = unit_slack(library, model_unit) - unit_slack(library, netlist_unit)
            result = confirmed([MODEL_TOLERANCE_PS - optimism], design["intent"], folder)
            runs.append(f"model_check {folder} {UNIT_MODULES[netlist_unit['role']]} {design['netlist']} {design['model']}")
            expected.append(f"{check_name(folder)} {folder} model_check {result} {optimism:.1f} - {len(DATA_PORTS)}")

    (out / "runs.txt").write_text("\n".join(runs) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")


# CHECK
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"


def find_line(path, pattern):
    if not path.is_file():
        return None
    for line in path.read_text().splitlines():
        match = re.match(pattern, line)
        if match:
            return match.groups()
    return None


def off_estimate(seen, estimate):
    return estimate != "-" and abs(float(seen) - float(estimate)) > GUARD_PS


def judge(out, folder, kind, estimate, estimated_margin, count):
    """Seen outcome, seen figures and the first problem of one check."""
    if kind == "unit":
        report = out / folder / "sta.rpt"
        found = find_line(report, rf"^setup data worst_slack {NUMBER} ")
        if found is None:
            return "none", "-", "no report" if not report.is_file() else "unparsed report"
        slack = float(found[0])
        problem = f"slack {slack - float(estimate):+.1f} ps off the estimate" if off_estimate(slack, estimate) else ""
        return outcome([slack]), f"{slack:.1f}", problem

    if kind == "model_check":
        report = out / folder / "model_check.rpt"
        found = find_line(report, rf"^model_check setup_checked ([0-9]+) mismatches ([0-9]+) setup_optimism {NUMBER} ")
        if found is None:
            return "none", "-", "no report" if not report.is_file() else "unparsed report"
        checked, mismatches, optimism = int(found[0]), int(found[1]), float(found[2])
        problem = ""
        if checked != int(count):
            problem = f"{checked} ports checked, {count} expected"
        elif off_estimate(optimism, estimate):
            problem = f"optimism {optimism - float(estimate):+.1f} ps off the estimate"
        return ("fail" if mismatches else "pass"), f"{optimism:.1f}", problem

    report = out / folder / "assembly.rpt"
    units = find_line(report, r"^units ([0-9]+) ")
    slack = find_line(report, rf"^setup data worst_slack {NUMBER} ")
    margin = find_line(report, rf"^setup data worst_margin {NUMBER} ")
    if units is None or slack is None or margin is None:
        return "none", "-", "no report" if not report.is_file() else "unparsed report"
    slack, margin = float(slack[0]), float(margin[0])
    problem = ""
    if int(units[0]) != int(count):
        problem = f"{units[0]} unit models, {count} expected"
    elif off_estimate(slack, estimate) or off_estimate(margin, estimated_margin):
        problem = f"slack {slack - float(estimate):+.1f} ps off the estimate"
    return outcome([slack, margin]), f"{slack:.1f}/{margin:.1f}", problem


def check(arguments):
    out = Path(arguments.out)
    expected_file = out / "expected.txt"
    if not expected_file.is_file():
        print(f"timing self-test: no {expected_file}")
        return 1
    known = set()
    if arguments.known and Path(arguments.known).is_file():
        known = {line.split()[0] for line in Path(arguments.known).read_text().splitlines() if line.strip()}

    print(f"{'check':<42} {'expected':<9} {'seen':<5} {'estimate ps':>15} {'seen ps':>15}")
    passed = failed = known_failed = 0
    for line in expected_file.read_text().splitlines():
        name, folder, kind, wanted, estimate, estimated_margin, count = line.split()
        seen, figures, problem = judge(out, folder, kind, estimate, estimated_margin, count)
        if not problem and seen != wanted:
            problem = "unexpected outcome"
        if estimate != "-" and estimated_margin != "-":
            estimate = f"{estimate}/{estimated_margin}"
        flag = ""
        if not problem:
            passed += 1
        elif name in known:
            known_failed += 1
            flag = f"  KNOWN ({problem})"
        else:
            failed += 1
            flag = f"  FAIL ({problem})"
        print(f"{name:<42} {wanted:<9} {seen:<5} {estimate:>15} {figures:>15}{flag}")
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed + known_failed == 0 else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    generate_parser = commands.add_parser("generate")
    generate_parser.add_argument("--cases", required=True)
    generate_parser.add_argument("--libs", required=True, help="Liberty files, separated by spaces")
    generate_parser.add_argument("out")
    check_parser = commands.add_parser("check")
    check_parser.add_argument("--known", help="known failures, a check name first on each line")
    check_parser.add_argument("out")
    arguments = parser.parse_args()
    if arguments.command == "generate":
        generate(arguments)
        return 0
    return check(arguments)


if __name__ == "__main__":
    sys.exit(main())
