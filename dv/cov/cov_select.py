#!/usr/bin/env python3
"""Choose the coverage runs: a short set whose union hits every point that all the runs hit."""
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from cov_report import Failure, read_data, read_exclusions, rtl_files  # noqa: E402


def run_points(folder, files, ranges, declared):
    """Points a run hits, keyed as the report merges them."""
    points = set()
    for fields, count in read_data(os.path.join(folder, "coverage.dat")):
        if not count:
            continue
        kind = fields.get("t")
        if kind == "user":
            if fields["o"] in declared:
                points.add(("cover", fields["o"]))
            continue
        name = os.path.normpath(fields.get("f", ""))
        if kind not in ("line", "branch") or name not in files:
            continue
        line = int(fields["l"])
        if any(r["file"] == name and r["first"] <= line <= r["last"] for r in ranges):
            continue
        points.add(tuple((k, fields[k]) for k in ("f", "l", "n", "t", "o") if k in fields))
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", nargs="+", required=True, help="file lists of the builds")
    parser.add_argument("--covers", nargs="+", required=True, help="checkers with cover points")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", nargs="+", required=True, help="run folders, named by test")
    args = parser.parse_args()

    files = sorted(set(f for file_list in args.files for f in rtl_files(file_list)))
    ranges, _ = read_exclusions(args.exclusions, files)
    declared = set()
    for path in args.covers:
        declared |= set(re.findall(r"^\s*(c_\w+)\s*:\s*\n?\s*cover\s+property", open(path).read(), re.M))

    runs = {}
    for folder in args.runs:
        name = os.path.basename(folder.rstrip("/"))
        status = os.path.join(folder, "status")
        if not os.path.isfile(status) or open(status).read().strip() != "pass":
            raise Failure(f"run {name} did not pass")
        seconds = os.path.join(folder, "seconds")
        if not os.path.isfile(seconds):
            raise Failure(f"run {name} has no time")
        runs[name] = (run_points(folder, files, ranges, declared), max(float(open(seconds).read()), 1.0))
    wanted = set().union(*(points for points, _ in runs.values()))

    # WEIGHTED GREEDY COVER
    # Each step takes the run with the most new points per second. Runs that later choices make
    # redundant are then dropped, longest first.
    chosen, left = [], set(wanted)
    while left:
        name = max(runs, key=lambda n: (len(runs[n][0] & left) / runs[n][1], -runs[n][1]))
        chosen.append(name)
        left -= runs[name][0]
    for name in sorted(chosen, key=lambda n: -runs[n][1]):
        rest = [n for n in chosen if n != name]
        if wanted <= set().union(*(runs[n][0] for n in rest)):
            chosen = rest

    total = sum(seconds for _, seconds in runs.values())
    kept = sum(runs[n][1] for n in chosen)
    print(f"{len(wanted)} points hit by the {len(runs)} runs in {total:.0f} s")
    print(f"{len(chosen)} runs chosen, {kept:.0f} s")
    for name in sorted(chosen, key=lambda n: -runs[n][1]):
        only = [p for p in runs[name][0] if not any(p in runs[n][0] for n in chosen if n != name)]
        print(f"  {name:<28} {runs[name][1]:7.0f} s  {len(runs[name][0])} points, {len(only)} in no other")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, ValueError, KeyError) as error:
        print(f"FAIL {error}")
        sys.exit(1)
