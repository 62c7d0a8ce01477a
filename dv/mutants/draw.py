#!/usr/bin/env python3
"""Draw RTL lines with shuf and add one deliberate fault per line to the mutant table."""
import argparse
import hashlib
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
HEADER = [
    "# Deliberate test bugs (mutants). Each row is applied to a copy of the RTL, never to the product,",
    "# and the named test must fail on that copy. Rows are only added; a row leaves only if it does",
    "# not build or its line is gone.",
    "id\tfile\tline\tclass\told\tnew\ttest",
]

# Fixed operator list, tried in order from a drawn start.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"(?<=[\w)\]] )\+(?= )", "-"),
    (r"(?<=[\w)\]] )-(?= )", "+"),
    (r">>>", ">>"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<=[\w)\]] )>=(?= )", ">"),
    (r"(?<=[\w)\]] )<(?= )", "<="),
]

CONTROL = re.compile(
    r"\b(if|case)\b|(valid|state|busy|ready|done|last|sof|pad|land|lock|err|cnt|count|ptr|flag|seg|epoch|take|req|ack|full|empty)\w*\s*<="
)
# A line of conditions and no arithmetic decides a flag or a select, so it counts as control.
LOGIC = re.compile(r"&&|\|\||[=!]=|!|\?")
ARITHMETIC = re.compile(r"(?<=[\w)\]] )[-+*](?= )|>>>|<<|\$signed")
# A net declared with its value is logic like an assign.
SKIP = re.compile(r"^\s*(//|`|input|output|inout|wire(?![^=;]*=)|reg|integer|localparam|parameter|module|endmodule|genvar|function|endfunction|for\b|\.)")
# Reset branches and constant loads are left out: a fault there is usually overwritten before use.
GENERATE = re.compile(r"begin\s*:\s*g_")  # elaboration-time structure
RESET = re.compile(r"if \(!?rst_n\)|<=\s*(\{+[^;]*\{1'b[01]\}\}+|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*;")


def candidates(files):
    rows = []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                code = text.split("//")[0]
                if SKIP.match(text) or RESET.search(code) or GENERATE.search(code) or not code.strip():
                    continue
                if mutate(text, 0) is not None:
                    decision = LOGIC.search(code) and not ARITHMETIC.search(code)
                    kind = "control" if CONTROL.search(code) or decision else "data"
                    rows.append((path, number, kind, text))
    return rows


def shuf(items, count, seed):
    source = f"build/mutants/random-{seed}"
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=lines, capture_output=True, text=True, check=True
    ).stdout.split()
    return [items[int(index)] for index in out]


# Replication counts only size a sign extension whose top is cut off, so a fault there changes nothing.
REPLICATION = re.compile(r"\{\([^{}]*\)\s*\{")


def mutate(text, start):
    code, _, comment = text.partition("//")
    counts = [(found.start(), found.end()) for found in REPLICATION.finditer(code)]
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        match = next((found for found in re.finditer(pattern, code)
                      if not any(low <= found.start() < high for low, high in counts)), None)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return new + (("//" + comment) if comment else "")
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--per-file", type=int, default=0, help="draw this many rows from every file instead")
    parser.add_argument("--tests", default="dv/mutants/tests.tsv")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    unit_test = {}
    with open(args.tests) as handle:
        for row in handle:
            if row.strip() and not row.startswith("#"):
                pattern, test = row.split()
                unit_test[pattern] = test

    drawn = []
    groups = [[path] for path in args.files] if args.per_file else [args.files]
    for group in groups:
        count = args.per_file or args.count
        pool = candidates(group)
        control = [row for row in pool if row[2] == "control"]
        data = [row for row in pool if row[2] == "data"]
        # Half control where the file has enough of it, the rest from the other kind.
        half = min(count // 2, len(control))
        half = max(half, count - len(data))
        salt = args.seed + (":" + os.path.basename(group[0]) if args.per_file else "")
        drawn += shuf(control, min(half, len(control)), salt + "c")
        drawn += shuf(data, min(count - half, len(data)), salt + "d")

    # Rows whose line is gone leave the table, so the next id follows the largest one left.
    exists = os.path.exists(TABLE)
    next_id = 1
    if exists:
        with open(TABLE) as handle:
            next_id += max((int(row.split("\t")[0]) for row in handle if row[:1].isdigit()), default=0)
    with open(TABLE, "a") as handle:
        if not exists:
            handle.write("\n".join(HEADER) + "\n")
        for index, (path, number, kind, text) in enumerate(drawn):
            start = int(hashlib.sha256(f"{args.seed}:{path}:{number}".encode()).hexdigest(), 16) % len(OPERATORS)
            new = mutate(text, start)
            unit = next(test for pattern, test in unit_test.items() if re.search(pattern, path))
            handle.write(f"{next_id + index}\t{path}\t{number}\t{kind}\t{text.strip()}\t{new.strip()}\t{unit}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
