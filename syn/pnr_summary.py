#!/usr/bin/env python3
"""List each layout row of make pnr-all with pass or FAIL and its figures, and fail if any row failed.

Usage: pnr_summary.py ROWS_DIR PNR_DIR TABLE_ROWS SELECTED_ROWS JOBS [UNIT..]
"""

import sys


def read_lines(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError:
        return None


# ONE ROW
# A row passes only if make pnr ended with 0, the layout check printed PASS and the equivalence ended
# with exit 0. Whatever is missing is named.
def summarize(rows_dir, pnr_dir, index):
    record = read_lines(f"{rows_dir}/{index}.row")
    if record is None or len(record) != 4:
        return False, f"row {index}: no record of its run"
    status, name, unit, params = record
    label = f"{unit} ({params})" if params else unit
    work = f"{pnr_dir}/{name}"
    notes = []

    check = read_lines(f"{work}/check.txt")
    figures = ""
    check_passed = False
    if check is None:
        synth = read_lines(f"{work}/synth/synth.txt")
        failures = [line for line in synth or [] if line.startswith("synthesis: FAIL")]
        if synth is None:
            notes.append("no synthesis summary")
        elif failures:
            notes += failures
        else:
            notes.append("the layout did not finish")
        notes.append("no layout check")
    else:
        prefix = f"{name}: "
        for line in check:
            text = line[len(prefix):] if line.startswith(prefix) else line
            if text.startswith("figures "):
                figures = text[len("figures "):]
            elif text == "PASS":
                check_passed = True
            elif text.startswith("FAIL"):
                notes.append(f"check {text}")

    result = read_lines(f"{work}/eq/result.txt")
    if result is None or not result:
        equivalence = "not run"
    elif result[-1].endswith(": exit 0"):
        equivalence = "proved"
    else:
        equivalence = result[-1].rsplit(": ", 1)[-1]

    passed = status == "0" and check_passed and equivalence == "proved"
    if status != "0":
        notes.append(f"make pnr exit {status}, see {rows_dir}/{name}.log")
    fields = [f"{'pass' if passed else 'FAIL':4}  {label:32}", figures, f"equiv {equivalence}"]
    line = "  ".join(field for field in fields if field)
    if notes:
        line += "; " + "; ".join(notes)
    return passed, line


def main(argv):
    if len(argv) < 6:
        print(__doc__.strip().splitlines()[-1], file=sys.stderr)
        return 2
    rows_dir, pnr_dir, table_rows, selected_rows, jobs = argv[1:6]
    units = argv[6:]
    selection = f"the rows of {' '.join(units)}" if units else "every row"
    print(f"make pnr-all: {selected_rows} of the {table_rows} rows of the unit table ({selection}), "
          f"{jobs} at a time")

    passes = 0
    count = int(selected_rows)
    for index in range(1, count + 1):
        passed, line = summarize(rows_dir, pnr_dir, index)
        passes += passed
        print(line)
    print(f"{passes} of {count} rows pass")
    return 0 if passes == count else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
