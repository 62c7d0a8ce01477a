#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^  (\w+)\s*: ([\d.]+)% \( *(\d+)/ *(\d+)\)$")


class Failure(Exception):
    pass


def rtl_files(file_list):
    """RTL files of a file list and of the lists it names, macro models left out."""
    files = []
    for raw in open(file_list):
        line = raw.split("//")[0].strip()
        if line.startswith("-f "):
            files += rtl_files(line[3:].strip())
        elif line.startswith("rtl/") and not line.startswith("rtl/macro/"):
            files.append(os.path.normpath(line))
    return files


def read_exclusions(path, files):
    """Lines are 'file first[-last]|all reason' or 'cover name reason'."""
    ranges, covers = [], {}
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            raise Failure(f"{path}:{number}: an exclusion needs a place and a reason")
        if parts[0] == "cover":
            covers[parts[1]] = parts[2]
            continue
        if parts[0] not in files:
            raise Failure(f"{path}:{number}: {parts[0]} is not an RTL file of the builds")
        match = re.fullmatch(r"(\d+)(?:-(\d+))?|all", parts[1])
        if not match:
            raise Failure(f"{path}:{number}: bad line range {parts[1]!r}")
        first = int(match.group(1) or 1)
        last = int(match.group(2) or match.group(1) or sys.maxsize)
        ranges.append({"file": parts[0], "first": first, "last": last, "line": number, "used": 0})
    return ranges, covers


def read_data(path):
    """Records of one coverage file as (fields, count)."""
    records = []
    for number, raw in enumerate(open(path, encoding="latin-1"), 1):
        line = raw.rstrip("\n")
        if not line or line.startswith("# SystemC::Coverage"):
            continue
        match = RECORD.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        records.append((fields, int(match.group(2))))
    return records


def main():
    parser = argparse.ArgumentParser(description="Coverage of the shipped RTL against the target.")
    parser.add_argument("--files", nargs="+", required=True, help="file lists of the builds")
    parser.add_argument("--covers", nargs="+", required=True, help="checkers with cover points")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", nargs="+", required=True, help="run folders, named by test")
    parser.add_argument("--out", required=True, help="folder for the merged data")
    args = parser.parse_args()
    problems = []

    files = sorted(set(f for file_list in args.files for f in rtl_files(file_list)))
    for name in files:
        if not os.path.isfile(name):
            raise Failure(f"missing RTL file {name}")
    ranges, cover_waivers = read_exclusions(args.exclusions, files)
    declared = []
    for path in args.covers:
        declared += re.findall(r"^\s*(c_\w+)\s*:\s*\n?\s*cover\s+property", open(path).read(), re.M)
    if not declared:
        raise Failure("no cover point declared")

    # MERGE BY SOURCE LOCATION
    # Every instance of a unit, in either build, adds to the same point, so a line counts as
    # covered when any instance ran it.
    merged = {}
    hits = {name: {} for name in declared}
    for folder in args.runs:
        test = os.path.basename(folder.rstrip("/"))
        status = os.path.join(folder, "status")
        if not os.path.isfile(status) or open(status).read().strip() != "pass":
            problems.append(f"run {test} did not pass")
        data = os.path.join(folder, "coverage.dat")
        if not os.path.isfile(data):
            problems.append(f"run {test} left no coverage file")
            continue
        for fields, count in read_data(data):
            kind = fields.get("t")
            name = os.path.normpath(fields.get("f", ""))
            if kind == "user":
                point = fields["o"]
                if point in hits and count:
                    hits[point][test] = hits[point].get(test, 0) + count
            elif kind not in ("line", "branch") or name not in files:
                continue
            else:
                line = int(fields["l"])
                skip = [r for r in ranges if r["file"] == name and r["first"] <= line <= r["last"]]
                for entry in skip:
                    entry["used"] += 1
                if skip:
                    continue
            key = tuple((k, fields[k]) for k in ("f", "l", "n", "t", "o") if k in fields)
            merged[key] = merged.get(key, 0) + count
    # A file with processes but no point at all needs a whole-file exclusion that says why.
    seen = {os.path.normpath(dict(key)["f"]) for key in merged}
    for name in files:
        if name in seen or not re.search(r"\balways\b", open(name).read()):
            continue
        whole = [r for r in ranges if r["file"] == name and r["first"] == 1 and r["last"] == sys.maxsize]
        for entry in whole:
            entry["used"] += 1
        if not whole:
            problems.append(f"{name}: no coverage data")
    for entry in ranges:
        if not entry["used"]:
            problems.append(f"exclusion on line {entry['line']} matches no point")

    # SUMMARY BY THE COVERAGE TOOL
    os.makedirs(args.out, exist_ok=True)
    data = os.path.join(args.out, "coverage.dat")
    with open(data, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in sorted(merged.items()):
            text = "".join(f"\x01{k}\x02{v}" for k, v in key)
            handle.write(f"C '{text}' {count}\n")
    summary = subprocess.run(["verilator_coverage", "--report", "summary", data],
                             capture_output=True, text=True)
    if summary.returncode != 0:
        raise Failure(f"verilator_coverage failed: {summary.stderr.strip()}")
    figures = {}
    for line in summary.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
        elif line.strip() and line != "Coverage Summary:":
            raise Failure(f"unparsed summary line {line!r}")
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][2] == 0:
            raise Failure(f"no {kind} coverage points")
        pct, hit, total = figures[kind]
        print(f"{kind:<8} {pct:5.1f}% ({hit}/{total}), target {TARGET:.0f}%")
        if pct < TARGET:
            problems.append(f"{kind} coverage {pct:.1f}% below {TARGET:.0f}%")

    # UNCOVERED POINTS BY FILE
    missed = {}
    for key, count in merged.items():
        fields = dict(key)
        if fields["t"] in ("line", "branch") and count == 0:
            missed.setdefault(fields["f"], set()).add(int(fields["l"]))
    for name in sorted(missed, key=lambda n: -len(missed[n])):
        lines = sorted(missed[name])
        print(f"  {name}: {len(lines)} lines missed: " + " ".join(map(str, lines[:20]))
              + (" ..." if len(lines) > 20 else ""))

    # COVER POINTS
    for point in declared:
        tests = sorted(hits[point], key=lambda t: -hits[point][t])
        if tests:
            print(f"{point:<28} hit by {tests[0]}" + (f" and {len(tests) - 1} more" if len(tests) > 1 else ""))
        elif point in cover_waivers:
            print(f"{point:<28} excluded: {cover_waivers[point]}")
        else:
            print(f"{point:<28} NEVER HIT")
            problems.append(f"cover point {point} never hit")
    for point in cover_waivers:
        if point not in declared or hits[point]:
            problems.append(f"cover exclusion {point} names no missed cover point")

    for problem in problems:
        print(f"FAIL {problem}")
    print("coverage " + ("failed" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, ValueError, KeyError) as error:
        print(f"FAIL {error}")
        print("coverage failed")
        sys.exit(1)
