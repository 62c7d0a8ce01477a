#!/usr/bin/env python3
"""Find the worst path between laid-out units in the timing report of a synthesized full build.

Usage:
  synth_cross.py plan TOP RTL_DIR UNITS NETLIST REPORT QUERIES
  synth_cross.py check TOP RTL_DIR UNITS NETLIST REPORT QUERY_REPORT

The report lists every endpoint with its worst path. An endpoint whose worst path starts in its own
unit can still be reached from another unit with less slack than the worst crossing path found, so
plan writes one query per such unit, from everything outside the unit to those endpoints, and check
reads the answers. Every crossing path must have at least 250 ps of slack. A cell belongs to the deepest unit of the unit list above it; the logic of the top and
the ports belong to no unit, so every path that starts or ends there counts as crossing.
"""

import os
import re
import sys

BOUND_PS = 250.0
TOP_UNIT = "(top)"
PORT_UNIT = "(ports)"

ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
WORST_RE = re.compile(r"^worst slack (-?[0-9.]+)$")
INSTANCE_RE = re.compile(r"\b(bnq_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+)\s*\(")
MODULE_RE = re.compile(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", re.S)
CELL_RE = re.compile(r"^\s*\w+\s+(\\\S+|\w\S*)\s*\($")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def read_units(path):
    units = set()
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^\s*(bnq_\w+)\s+(stream|tc|both)\s", line)
            if match:
                units.add(match.group(1))
    if not units:
        fail(f"no unit in {path}")
    return units


def read_instances(rtl_dir):
    children = {}
    for name in sorted(os.listdir(rtl_dir)):
        if not name.endswith(".v"):
            continue
        with open(os.path.join(rtl_dir, name)) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        for module in MODULE_RE.finditer(text):
            table = children.setdefault(module.group(1), {})
            for instance in INSTANCE_RE.finditer(module.group(2)):
                table.setdefault(instance.group(2), instance.group(1))
    return children


class Design:
    def __init__(self, top, rtl_dir, units_path):
        self.top = top
        self.units = read_units(units_path)
        self.children = read_instances(rtl_dir)
        if top not in self.children:
            fail(f"top {top} not found in {rtl_dir}")

    def unit_of(self, point):
        """The unit path of a start or end point, TOP_UNIT or PORT_UNIT."""
        if "/" not in point:
            return PORT_UNIT
        cell = point.rsplit("/", 1)[0].lstrip("\\").split("$")[0]
        scopes = cell.split(".")[:-1]
        module = self.top
        unit = TOP_UNIT
        for depth, scope in enumerate(scopes):
            child = self.children.get(module, {}).get(re.sub(r"\[.*$", "", scope))
            if child is None:
                continue
            module = child
            if child in self.units:
                unit = ".".join(scopes[: depth + 1])
        return unit

    def module_of(self, unit):
        if unit in (TOP_UNIT, PORT_UNIT):
            return unit
        module = self.top
        for scope in unit.split("."):
            module = self.children.get(module, {}).get(re.sub(r"\[.*$", "", scope), module)
        return module


def crossing(start_unit, end_unit):
    return start_unit != end_unit or start_unit in (TOP_UNIT, PORT_UNIT)


def read_report(path, section):
    """Endpoint lines of one section of a report, and the worst slack if the section gives it."""
    if not os.path.exists(path):
        fail(f"no report {path}")
    rows = []
    worst = None
    seen = set()
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("== "):
                current = line[3:]
                seen.add(current)
                continue
            if current == "worst":
                match = WORST_RE.match(line)
                if match:
                    worst = float(match.group(1))
            if current is None or not current.startswith(section):
                continue
            if line.startswith("Endpoint"):
                match = ENDPOINT_RE.match(line)
                if not match:
                    fail(f"unparsed line in {path}: {line}")
                rows.append((current, match.group(1), float(match.group(2)), match.group(3)))
    if "end" not in seen:
        fail(f"{path} ends early, without its last section")
    return rows, worst, seen


def read_registers(netlist):
    """Names of the cell instances of the netlist, for the start lists of the queries."""
    if not os.path.exists(netlist):
        fail(f"no netlist {netlist}")
    cells = []
    with open(netlist) as handle:
        for line in handle:
            match = CELL_RE.match(line)
            if match and "$" in match.group(1) or match and ".u_macro" in match.group(1):
                cells.append(match.group(1).lstrip("\\"))
    return cells


def escape(name):
    return name.replace("\\", "\\\\").replace("[", "\\[").replace("]", "\\]")


def classify(design, rows):
    """Paths that cross, and per unit the endpoints whose worst path stays inside but is below the
    worst crossing path, so that a crossing path could hide behind it."""
    crossings = []
    inside = []
    for _, end, slack, start in rows:
        start_unit = design.unit_of(start)
        end_unit = design.unit_of(end)
        if crossing(start_unit, end_unit):
            crossings.append((slack, start, end, start_unit, end_unit))
        else:
            inside.append((slack, end, end_unit))
    limit = max(BOUND_PS, min(row[0] for row in crossings)) if crossings else None
    hidden = {}
    for slack, end, end_unit in inside:
        if limit is None or slack < limit:
            hidden.setdefault(end_unit, []).append(end)
    return crossings, hidden, limit


def start_list(design, unit, by_unit):
    """Everything outside a unit: the ports, every other unit by pattern, and the own cells of the
    units above it, which a pattern would not separate from it."""
    above = set()
    scopes = unit.split(".") if unit not in (TOP_UNIT, PORT_UNIT) else []
    for depth in range(len(scopes)):
        above.add(".".join(scopes[:depth]) if depth else TOP_UNIT)
    starts = ["[get_ports *]"]
    others = sorted(other for other in by_unit if other != unit and other not in above)
    covered = []
    for other in others:
        if other == TOP_UNIT or any(other.startswith(prefix + ".") for prefix in covered):
            continue
        if unit.startswith(other + "."):
            continue
        covered.append(other)
        starts.append(f"[get_cells {{{escape(other)}.*}}]")
    for other in sorted(above | ({TOP_UNIT} if unit != TOP_UNIT else set())):
        for cell in by_unit.get(other, []):
            starts.append(f"[get_cells {{{escape(cell)}}}]")
    return starts


def plan(design, netlist, report, queries):
    rows, _, _ = read_report(report, "endpoints")
    _, hidden, limit = classify(design, rows)
    cells = read_registers(netlist) if hidden else []
    by_unit = {}
    for cell in cells:
        by_unit.setdefault(design.unit_of(cell + "/Q"), []).append(cell)
    bound = 2500.0 if limit is None else limit
    with open(queries, "w") as handle:
        handle.write("# paths from outside a unit into its endpoints whose worst path stays inside\n")
        for index, (unit, ends) in enumerate(sorted(hidden.items())):
            handle.write(f"puts \"== query {index} {unit}\"\n")
            handle.write("set starts [list")
            for start in start_list(design, unit, by_unit):
                handle.write(f" \\\n  {start}")
            handle.write("]\n")
            handle.write("set ends [list")
            for end in ends:
                handle.write(f" \\\n  [get_pins {{{escape(end)}}}]")
            handle.write("]\n")
            handle.write(f"report_checks -from $starts -to $ends -group_path_count {len(ends) + 1} "
                         f"-slack_max {bound:.4f} -format end\n")
    print(f"{sum(len(ends) for ends in hidden.values())} endpoints in {len(hidden)} units need a query "
          f"from outside their unit, below {bound:.1f} ps")


def check(design, report, query_report):
    rows, worst, _ = read_report(report, "endpoints")
    if worst is None:
        fail(f"no worst slack in {report}")
    crossings, hidden, _ = classify(design, rows)
    if hidden:
        extra, _, seen = read_report(query_report, "query")
        asked = {name.split(" ", 2)[2] for name in seen if name.startswith("query ")}
        missing = sorted(set(hidden) - asked)
        if missing:
            fail(f"no query for the units {', '.join(missing[:10])}")
        for _, end, slack, start in extra:
            start_unit = design.unit_of(start)
            end_unit = design.unit_of(end)
            if not crossing(start_unit, end_unit):
                fail(f"a query found a path inside {end_unit}: {start} to {end}")
            crossings.append((slack, start, end, start_unit, end_unit))
    print(f"worst slack of the build: {worst:.1f} ps")
    print(f"endpoints: {len(rows)}, of them {sum(len(ends) for ends in hidden.values())} asked again "
          f"from outside their unit")
    if not crossings:
        fail("no path between units in the report")
    crossings.sort()
    for slack, start, end, start_unit, end_unit in crossings[:20]:
        print(f"{slack:9.1f} ps  {design.module_of(start_unit)} -> {design.module_of(end_unit)}  "
              f"from {start} to {end}")
    slack, start, end, start_unit, end_unit = crossings[0]
    print(f"worst path between units: {slack:.1f} ps from {start} ({design.module_of(start_unit)}) "
          f"to {end} ({design.module_of(end_unit)})")
    below = [row for row in crossings if row[0] < BOUND_PS]
    if below:
        fail(f"{len(below)} paths between units below {BOUND_PS:g} ps")
    print("PASS")


def main():
    if len(sys.argv) != 8 or sys.argv[1] not in ("plan", "check"):
        fail(__doc__.strip().splitlines()[2])
    mode, top, rtl_dir, units, netlist, report, other = sys.argv[1:]
    design = Design(top, rtl_dir, units)
    if mode == "plan":
        plan(design, netlist, report, other)
    else:
        check(design, report, other)


if __name__ == "__main__":
    main()
