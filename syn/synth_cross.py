#!/usr/bin/env python3
"""Check the paths between laid-out units in a full build synthesized for a clock shortened by the margin.

Usage:
  synth_cross.py sdc SDC MARGIN_PS OUT_SDC
  synth_cross.py units TOP RTL_DIR UNITS OUT_TCL
  synth_cross.py check TOP RTL_DIR UNITS REPORT_DIR

sdc writes a copy of the SDC whose clock period is MARGIN_PS shorter. units writes the table of module
instances and units that the synthesis run reads to tell the unit of a cell. check reads the reports of
that run: every endpoint at or below the bound with its worst path, then the queries from outside a unit
into its endpoints whose worst path stays inside. Every crossing path found is written to
REPORT_DIR/crossings.txt, the worst first. A cell belongs to the deepest unit of the unit list
above it; the logic of the top and the ports belong to no unit, so every path that starts or ends there
counts as crossing. At the shortened clock every crossing path must have no negative slack, which is
the margin at the clock of the SDC.
"""

import os
import re
import sys

TOP_UNIT = "(top)"
PORT_UNIT = "(ports)"

PERIOD_RE = re.compile(r"^set clock_period ([0-9.]+)\s*$")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
QUERY_RE = re.compile(r"^== query (\S+) (\d+) endpoints (\d+) starts$")
LIMIT_RE = re.compile(r"^limit (-?[0-9.]+)$")
INSTANCE_RE = re.compile(r"\b(bnq_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+)\s*\(")
MODULE_RE = re.compile(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", re.S)


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def read_lines(path):
    if not os.path.exists(path):
        fail(f"no file {path}")
    with open(path) as handle:
        return handle.read().split("\n")


def shorten_sdc(sdc, margin, out):
    lines = read_lines(sdc)
    periods = [index for index, line in enumerate(lines) if PERIOD_RE.match(line)]
    if len(periods) != 1:
        fail(f"{sdc} has {len(periods)} lines 'set clock_period', not one")
    period = float(PERIOD_RE.match(lines[periods[0]]).group(1))
    shorter = period - float(margin)
    if shorter <= 0:
        fail(f"a margin of {margin} ps leaves no period")
    lines[periods[0]] = f"set clock_period {shorter:g}"
    with open(out, "w") as handle:
        handle.write("\n".join(lines))
    print(f"{out}: clock period {shorter:g} ps, {margin} ps below {period:g} ps")


def read_units(path):
    units = set()
    for line in read_lines(path):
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
        """The unit path of a start or end point, TOP_UNIT or PORT_UNIT. The synthesis run has its
        own copy of this walk."""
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


def tcl_word(text):
    if not re.fullmatch(r"[\w.]+", text):
        fail(f"name {text} needs quoting")
    return text


def write_units(design, out):
    with open(out, "w") as handle:
        handle.write(f"set unit_top {tcl_word(design.top)}\n")
        handle.write("set unit_list [list")
        for unit in sorted(design.units):
            handle.write(f" {tcl_word(unit)}")
        handle.write("]\n")
        handle.write("set unit_children [dict create]\n")
        for module, table in sorted(design.children.items()):
            for instance, child in sorted(table.items()):
                handle.write(f"dict set unit_children {tcl_word(module)} {tcl_word(instance)} {tcl_word(child)}\n")
    print(f"{out}: {len(design.units)} units, {len(design.children)} modules")


def crossing(start_unit, end_unit):
    return start_unit != end_unit or start_unit in (TOP_UNIT, PORT_UNIT)


def endpoint_row(line):
    match = ENDPOINT_RE.match(line)
    return (match.group(1), float(match.group(2)), match.group(3)) if match else None


def read_endpoints(lines, path):
    rows = []
    for line in lines:
        if not line.strip():
            continue
        row = endpoint_row(line)
        if row is None:
            fail(f"unparsed line in {path}: {line}")
        rows.append(row)
    return rows


def check(design, report_dir):
    endpoint_path = os.path.join(report_dir, "endpoints.txt")
    rows = read_endpoints(read_lines(endpoint_path), endpoint_path)
    if not rows:
        fail(f"{endpoint_path} lists no endpoint")

    # The queries give the worst crossing path into endpoints whose own worst path stays inside.
    query_path = os.path.join(report_dir, "queries.txt")
    query_lines = read_lines(query_path)
    if not query_lines or not LIMIT_RE.match(query_lines[0]):
        fail(f"{query_path} does not begin with its limit")
    if "== end" not in query_lines:
        fail(f"{query_path} ends early, without its last line")
    limit = float(LIMIT_RE.match(query_lines[0]).group(1))
    asked = {}
    extra = []
    for line in query_lines[1:]:
        match = QUERY_RE.match(line)
        row = endpoint_row(line)
        if match:
            if match.group(1) in asked:
                fail(f"{query_path} asks twice for the unit {match.group(1)}")
            asked[match.group(1)] = int(match.group(2))
        elif row is not None:
            extra.append(row)
        elif line.strip() and line != "== end":
            fail(f"unparsed line in {query_path}: {line}")

    crossings = []
    hidden = {}
    for end, slack, start in rows:
        start_unit = design.unit_of(start)
        end_unit = design.unit_of(end)
        if crossing(start_unit, end_unit):
            crossings.append((slack, start, end, start_unit, end_unit))
        elif slack < limit:
            hidden[end_unit] = hidden.get(end_unit, 0) + 1
    if hidden != asked:
        units = sorted(set(hidden) | set(asked))
        counts = [f"{unit} {hidden.get(unit, 0)}/{asked.get(unit, 0)}" for unit in units
                  if hidden.get(unit, 0) != asked.get(unit, 0)]
        fail(f"endpoints to ask for and asked for differ (unit, to ask/asked): {', '.join(counts)}")
    for end, slack, start in extra:
        start_unit = design.unit_of(start)
        end_unit = design.unit_of(end)
        if not crossing(start_unit, end_unit):
            fail(f"query answer from inside its unit: {start} to {end}")
        crossings.append((slack, start, end, start_unit, end_unit))

    print(f"{len(rows)} endpoints at or below the bound, {len(extra)} more paths from outside "
          f"{len(asked)} units, {len(crossings)} crossing paths")
    if not crossings:
        fail("no crossing path at or below the bound, so the worst one is not known")
    crossings.sort()
    with open(os.path.join(report_dir, "crossings.txt"), "w") as handle:
        for slack, start, end, start_unit, end_unit in crossings:
            handle.write(f"{slack:.4f} {design.module_of(start_unit)} {design.module_of(end_unit)} "
                         f"{start} {end}\n")
    for slack, start, end, start_unit, end_unit in crossings[:20]:
        print(f"{slack:9.1f} ps  {design.module_of(start_unit)} -> {design.module_of(end_unit)}  "
              f"from {start} to {end}")
    slack, start, end, start_unit, end_unit = crossings[0]
    print(f"worst path between units: {slack:.1f} ps from {start} ({design.module_of(start_unit)}) "
          f"to {end} ({design.module_of(end_unit)})")
    below = [row for row in crossings if row[0] < 0.0]
    pairs = {}
    for slack, start, end, start_unit, end_unit in below:
        pair = (design.module_of(start_unit), design.module_of(end_unit))
        count, worst = pairs.get(pair, (0, slack))
        pairs[pair] = (count + 1, min(worst, slack))
    for (start_module, end_module), (count, worst) in sorted(pairs.items(), key=lambda item: item[1][1]):
        print(f"negative: {count:6d} paths, worst {worst:7.1f} ps, {start_module} -> {end_module}")
    if below:
        fail(f"{len(below)} paths between units with negative slack at the shortened clock")
    print("PASS")


def main():
    mode = sys.argv[1] if len(sys.argv) > 1 else ""
    if mode == "sdc" and len(sys.argv) == 5:
        shorten_sdc(*sys.argv[2:])
    elif mode == "units" and len(sys.argv) == 6:
        write_units(Design(*sys.argv[2:5]), sys.argv[5])
    elif mode == "check" and len(sys.argv) == 6:
        check(Design(*sys.argv[2:5]), sys.argv[5])
    else:
        fail("usage: " + " | ".join(__doc__.strip().splitlines()[3:6]).replace("  ", ""))


if __name__ == "__main__":
    main()
