#!/usr/bin/env python3
"""Read the layout reports of one unit and fail unless every sign-off figure is there and met.

Usage: pnr_check.py UNIT REPORTS_DIR LOGS_DIR SYNTH_SUMMARY
"""

import re
import sys

CORNERS = ("WC", "BC")
KINDS = ("setup", "hold")
SIGNOFF_KEYS = ("unrouted_nets", "cells", "macros", "area_um2", "die_um2")
DRC_LINE = re.compile(r"^(violation type:|srcs:|bbox = |congestion information:|cells:|nets:)")
ROUTE_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
SYNTH_SUMMARY = re.compile(r"^synthesis: (\d+) cells, (\d+) registers, area ([0-9.]+) um2, "
                           r"clock (\d+) ps, slack (-?\d+) ps$")


class ReportError(Exception):
    pass


def read_lines(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"missing report {path}: {error.strerror}")


# SIGN-OFF FIGURES
def read_signoff(path):
    slack = {}
    values = {}
    ended = False
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if ended:
            raise ReportError(f"{path}:{number}: text after end: {line!r}")
        if words == ["end"]:
            ended = True
        elif len(words) == 4 and words[0] == "slack" and words[1] in KINDS and words[2] in CORNERS:
            if words[3] == "none":
                raise ReportError(f"{path}:{number}: no {words[1]} path at corner {words[2]}")
            try:
                slack[(words[1], words[2])] = float(words[3])
            except ValueError:
                raise ReportError(f"{path}:{number}: unparsed slack {line!r}")
        elif len(words) == 2 and words[0] in SIGNOFF_KEYS:
            try:
                values[words[0]] = float(words[1])
            except ValueError:
                raise ReportError(f"{path}:{number}: unparsed value {line!r}")
        else:
            raise ReportError(f"{path}:{number}: unparsed line {line!r}")
    if not ended:
        raise ReportError(f"{path}: report ends early, no end line")
    for kind in KINDS:
        for corner in CORNERS:
            if (kind, corner) not in slack:
                raise ReportError(f"{path}: no {kind} slack for corner {corner}")
    for key in SIGNOFF_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    return slack, values


# ROUTER DRC
# The report lists each violation from its type line; the route log gives the router's own count.
def read_drc(report_path, log_path):
    count = 0
    for number, line in enumerate(read_lines(report_path), 1):
        text = line.strip()
        if not text:
            continue
        if not DRC_LINE.match(text):
            raise ReportError(f"{report_path}:{number}: unparsed line {line!r}")
        if text.startswith("violation type:"):
            count += 1
    counts = [int(match.group(1)) for match in map(ROUTE_COUNT.search, read_lines(log_path)) if match]
    if not counts:
        raise ReportError(f"{log_path}: no violation count of the router")
    if counts[-1] != count:
        raise ReportError(f"router counts {counts[-1]} violations, {report_path} lists {count}")
    return count


# SYNTHESIS
def read_synth(path):
    summaries = [match for match in map(SYNTH_SUMMARY.search, read_lines(path)) if match]
    if not summaries:
        raise ReportError(f"{path}: no synthesis summary")
    match = summaries[-1]
    return {"cells": int(match.group(1)), "registers": int(match.group(2)),
            "area_um2": float(match.group(3)), "slack_ps": int(match.group(5))}


def main(argv):
    if len(argv) != 5:
        print(__doc__.strip().splitlines()[-1], file=sys.stderr)
        return 2
    unit, reports, logs, synth_summary = argv[1:]
    try:
        synth = read_synth(synth_summary)
        slack, values = read_signoff(f"{reports}/6_signoff.rpt")
        drc = read_drc(f"{reports}/5_route_drc.rpt", f"{logs}/5_2_route.log")
    except ReportError as error:
        print(f"{unit}: FAIL {error}")
        return 1

    print(f"{unit}: synthesis {synth['cells']} cells, {synth['registers']} registers, "
          f"{synth['area_um2']:.1f} um2, {synth['slack_ps']} ps slack")
    print(f"{unit}: layout {values['cells']:.0f} cells, {values['macros']:.0f} macros, "
          f"{values['area_um2']:.1f} um2 of cells in {values['die_um2']:.1f} um2")
    for corner in CORNERS:
        print(f"{unit}: {corner} setup {slack[('setup', corner)]:.1f} ps, hold {slack[('hold', corner)]:.1f} ps")
    print(f"{unit}: {drc} router DRC violations, {values['unrouted_nets']:.0f} unrouted nets")
    print(f"{unit}: figures cells {values['cells']:.0f} area_um2 {values['area_um2']:.1f} "
          f"WC_set {slack[('setup', 'WC')]:.1f} WC_hld {slack[('hold', 'WC')]:.1f} "
          f"BC_set {slack[('setup', 'BC')]:.1f} BC_hld {slack[('hold', 'BC')]:.1f} "
          f"drc {drc} unr {values['unrouted_nets']:.0f}")

    faults = [f"{kind} slack {slack[(kind, corner)]:.1f} ps at {corner}"
              for (kind, corner) in sorted(slack) if slack[(kind, corner)] < 0]
    if drc:
        faults.append(f"{drc} DRC violations")
    if values["unrouted_nets"]:
        faults.append(f"{values['unrouted_nets']:.0f} unrouted nets")
    if faults:
        print(f"{unit}: FAIL " + ", ".join(faults))
        return 1
    print(f"{unit}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
