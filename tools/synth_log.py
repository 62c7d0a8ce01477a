#!/usr/bin/env python3
"""Fail unless a gatesyn log shows a finished run that applied its SDC and met the clock.

Usage: synth_log.py LOG SUMMARY
"""

import re
import sys

# FLOW-040 ends every finished run. FLOW-042 means the clock was given up as out of reach and
# synthesis aimed at a longer period, and SDC-002 marks an SDC line that was not applied.
FINISHED = re.compile(r"\[FLOW-040\]")
SUMMARY = re.compile(r"\[FLOW-040\] ([\d,]+) cells, ([\d,]+) of them registers, area ([\d,.]+); "
                     r"the clock of ([\d,]+) ps is (?:met with (-?[\d,]+) ps to spare|missed by ([\d,]+) ps)")
REFUSED = re.compile(r"\[(SDC-002|FLOW-042)\]")


def number(text):
    return float(text.replace(",", ""))


def check(lines):
    faults = [line.strip() for line in lines if REFUSED.search(line)]
    finished = [line for line in lines if FINISHED.search(line)]
    if not finished:
        return None, faults + ["no FLOW-040 line, so the run did not finish"]

    match = SUMMARY.search(finished[-1])
    if not match:
        return None, faults + [f"unparsed FLOW-040 line {finished[-1].strip()!r}"]
    cells, registers, area, period, spare, missed = match.groups()
    slack = number(spare) if spare is not None else -number(missed)
    figures = (f"synthesis: {number(cells):.0f} cells, {number(registers):.0f} registers, "
               f"area {number(area):.1f} um2, clock {number(period):.0f} ps, slack {slack:.0f} ps")
    if slack < 0:
        faults.append(f"the clock of {number(period):.0f} ps is missed by {-slack:.0f} ps")
    return figures, faults


def main(argv):
    if len(argv) != 3:
        print(__doc__.strip().splitlines()[-1], file=sys.stderr)
        return 2
    log, summary = argv[1:]
    try:
        with open(log, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        lines = None
        figures, faults = None, [f"no log {log}: {error.strerror}"]
    if lines is not None:
        figures, faults = check(lines)

    report = [figures] if figures else []
    report += [f"synthesis: FAIL {fault}" for fault in faults] or ["synthesis: PASS"]
    with open(summary, "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
