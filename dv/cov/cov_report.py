#!/usr/bin/env python3
import argparse
import os
import re
import sys

TARGET = 90.0


class Failure(Exception):
    pass


def rtl_files(file_list):
    """RTL sources of the stream build, macro models left out."""
    files = []
    with open(file_list) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line or line.startswith("+") or line.startswith("-"):
                continue
            if line.startswith("rtl/") and not line.startswith("rtl/macro/"):
                files.append(os.path.normpath(line))
    if not files:
        raise Failure(f"no RTL file in {file_list}")
    return files


def in_rtl(name):
    return name.startswith("rtl/") and not name.startswith("rtl/macro/")


def read_info(path):
    """Line hit counts of the RTL from an lcov file."""
    lines = {}
    current = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if line.startswith("SF:"):
                name = os.path.normpath(os.path.relpath(line[3:]))
                current = name if in_rtl(name) else None
                if current:
                    lines.setdefault(current, {})
            elif line == "end_of_record":
                current = None
            elif line.startswith("DA:"):
                fields = line[3:].split(",")
                if len(fields) < 2:
                    raise Failure(f"{path}:{number}: unparsed line {line!r}")
                if current:
                    key = int(fields[0])
                    lines[current][key] = lines[current].get(key, 0) + int(fields[1])
            elif line.startswith(("TN:", "FN:", "FNDA:", "FNF:", "FNH:", "LF:", "LH:", "BRDA:",
                                  "BRF:", "BRH:")):
                pass
            elif line:
                raise Failure(f"{path}:{number}: unparsed line {line!r}")
    return lines


def read_data(path):
    """Branch points of the RTL and cover point counts from a coverage data file.

    A point of a module with several parameter sets appears once per set, so
    points are merged by file, line, column and kind, and a branch counts as
    taken when any instance took it.
    """
    branches = {}
    covers = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if line.startswith("# ") or not line:
                continue
            match = pattern.match(line)
            if not match:
                raise Failure(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            count = int(match.group(2))
            page = fields.get("page", "")
            if page.startswith("v_user"):
                name = fields.get("o", "").split(".")[-1]
                covers[name] = covers.get(name, 0) + count
            elif page.startswith("v_branch"):
                name = os.path.normpath(fields.get("f", ""))
                if not in_rtl(name):
                    continue
                try:
                    key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
                except (KeyError, ValueError):
                    raise Failure(f"{path}:{number}: branch point without a line")
                points = branches.setdefault(name, {})
                points[key] = points.get(key, 0) + count
    return branches, covers


def declared_covers(path):
    names = []
    with open(path) as handle:
        text = handle.read()
    for match in re.finditer(r"^\s*(c_\w+)\s*:\s*\n?\s*cover\s+property", text, re.M):
        names.append(match.group(1))
    if not names:
        raise Failure(f"no cover point declared in {path}")
    return names


def read_exclusions(path, files):
    """Entries are 'file first[-last] reason' or 'cover name reason'."""
    ranges = []
    covers = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3 or not parts[2].strip():
                raise Failure(f"{path}:{number}: an exclusion needs a place and a reason")
            if parts[0] == "cover":
                covers[parts[1]] = parts[2]
                continue
            name = os.path.normpath(parts[0])
            if name not in files:
                raise Failure(f"{path}:{number}: {name} is not an RTL file of the build")
            if parts[1] == "all":
                first, last = 1, sys.maxsize
            else:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1])
                if not match:
                    raise Failure(f"{path}:{number}: bad line range {parts[1]!r}")
                first = int(match.group(1))
                last = int(match.group(2) or first)
            ranges.append([name, first, last, parts[2], 0, number])
    return ranges, covers


def has_process(name):
    with open(name) as handle:
        return re.search(r"\b(always|always_ff|always_comb|initial)\b", handle.read()) is not None


def excluded(ranges, name, line):
    hit = False
    for entry in ranges:
        if entry[0] == name and entry[1] <= line <= entry[2]:
            entry[4] += 1
            hit = True
    return hit


def whole_file_excluded(ranges, name):
    hit = False
    for entry in ranges:
        if entry[0] == name and entry[2] == sys.maxsize:
            entry[4] += 1
            hit = True
    return hit


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(
        description="Line, branch and cover point coverage of the RTL against the target.")
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--files", required=True, help="file list of the RTL")
    parser.add_argument("--covers", required=True, help="checker that declares the cover points")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", required=True, help="folder with one folder per run")
    parser.add_argument("--test", action="append", default=[], help="run that must have passed")
    parser.add_argument("--uncovered", type=int, default=12, help="uncovered lines listed per file")
    args = parser.parse_args()

    problems = []

    # RUNS
    for test in args.test:
        folder = os.path.join(args.runs, test)
        status = os.path.join(folder, "status")
        data = os.path.join(folder, "coverage.dat")
        if not os.path.isfile(status) or open(status).read().strip() != "pass":
            problems.append(f"run {test} did not pass")
        if not os.path.isfile(data):
            problems.append(f"run {test} left no coverage data")
    if not args.test:
        problems.append("no run given")

    lines = read_info(args.info)
    branches, counts = read_data(args.data)
    listed = rtl_files(args.files)
    files = listed + sorted((set(lines) | set(branches)) - set(listed))
    ranges, cover_waivers = read_exclusions(args.exclusions, set(files))

    # LINES AND BRANCHES
    print(f"{'file':<28} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excl':>5}")
    line_hit = line_total = branch_hit = branch_total = 0
    uncovered = {}
    for name in files:
        if name not in lines and name not in branches:
            # A file of wiring and instances alone has no coverage point. One
            # with processes needs an exclusion that says why it has none.
            if not has_process(name):
                print(f"{name:<28} {'no process':>13}")
            elif whole_file_excluded(ranges, name):
                print(f"{name:<28} {'no point, excluded':>18}")
            else:
                problems.append(f"{name}: no coverage data")
                print(f"{name:<28} {'NO DATA':>13}")
            continue
        hit = total = bhit = btotal = skipped = 0
        misses = []
        for line, count in sorted(lines.get(name, {}).items()):
            if excluded(ranges, name, line):
                skipped += 1
                continue
            total += 1
            if count > 0:
                hit += 1
            else:
                misses.append(line)
        for (line, _, _), count in sorted(branches.get(name, {}).items()):
            if excluded(ranges, name, line):
                skipped += 1
                continue
            btotal += 1
            if count > 0:
                bhit += 1
            elif line not in misses:
                misses.append(line)
        uncovered[name] = sorted(misses)
        line_hit += hit
        line_total += total
        branch_hit += bhit
        branch_total += btotal
        print(f"{name:<28} {hit:>6}/{total:<6} {percent(hit, total):>6.1f} "
              f"{bhit:>6}/{btotal:<6} {percent(bhit, btotal):>6.1f} {skipped:>5}")
    if line_total == 0:
        problems.append("no line coverage points")
    if branch_total == 0:
        problems.append("no branch coverage points")
    for entry in ranges:
        if entry[4] == 0:
            problems.append(f"exclusion on line {entry[5]} of {args.exclusions} matches no point")

    print()
    print("uncovered lines and branches, most first")
    for name in sorted(uncovered, key=lambda n: -len(uncovered[n])):
        if uncovered[name]:
            shown = ", ".join(str(line) for line in uncovered[name][:args.uncovered])
            more = len(uncovered[name]) - args.uncovered
            print(f"  {name} ({len(uncovered[name])}): {shown}" + (f" and {more} more" if more > 0 else ""))

    # COVER POINTS
    declared = declared_covers(args.covers)
    print()
    print(f"{'cover point':<28} {'hits':>10}")
    for name in declared:
        if name not in counts:
            problems.append(f"cover point {name} has no coverage data")
            print(f"{name:<28} {'missing':>10}")
            continue
        note = ""
        if counts[name] == 0:
            if name in cover_waivers:
                note = f"  excluded: {cover_waivers[name]}"
            else:
                problems.append(f"cover point {name} never hit")
                note = "  NEVER HIT"
        print(f"{name:<28} {counts[name]:>10}{note}")
    for name in cover_waivers:
        if name not in declared:
            problems.append(f"cover exclusion {name} names no cover point")
        elif counts.get(name, 0) > 0:
            problems.append(f"cover exclusion {name} names a point that is hit")

    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    if line_pct < TARGET:
        problems.append(f"line coverage {line_pct:.1f}% below {TARGET:.0f}%")
    if branch_pct < TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% below {TARGET:.0f}%")

    print()
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"coverage line {line_pct:.1f}% branch {branch_pct:.1f}% (target {TARGET:.0f}%)")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, ValueError) as error:
        print(f"FAIL {error}")
        print("coverage line unknown branch unknown (target 90%)")
        sys.exit(1)
