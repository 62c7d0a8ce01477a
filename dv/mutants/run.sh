#!/usr/bin/env bash
# Applies each mutant row to its own copy of the tree and runs the row's test there, in parallel.
# Usage: dv/mutants/run.sh [ID ...]. With MUTANT_UNITS set, only rows of those RTL files run.
# MUTANT_JOBS sets how many rows run at once (default: one per core, as far as memory allows).
# MUTANT_TEST runs the named rows against that test in place of their own, to try a test on a row.
set -uo pipefail
table=dv/mutants/mutants.tsv
work=build/mutants
root=$PWD
mkdir -p "$work"

# A top-level simulation takes about 2.5 GB, so memory can hold fewer runs than there are cores.
default_jobs() {
  local cores available
  cores=$(nproc)
  available=$(awk '/^MemAvailable:/ {print int($2 / (2.5 * 1024 * 1024))}' /proc/meminfo)
  if [ -z "$available" ] || [ "$available" -lt 1 ]; then available=1; fi
  echo $((cores < available ? cores : available))
}

# COPY
# Every file but the mutated one is a link into the tree. Only the folders on the mutated file's
# path are real, so that the mutation never reaches the tree, and the build folder is the copy's own.
mirror() {
  local file=$1 copy=$2 folder=. part entry name
  local -a parts
  IFS=/ read -ra parts <<<"$file"
  for part in "${parts[@]}"; do
    for entry in "$folder"/*; do
      name=${entry##*/}
      if [ "$name" = "$part" ]; then continue; fi
      if [ "$folder" = . ] && [ "$name" = build ]; then continue; fi
      # With -n an existing link to a folder is not followed, so a second run of one row cannot
      # place a link inside the tree.
      ln -sn "$root/${entry#./}" "$copy/${entry#./}"
    done
    folder=$folder/$part
    if [ "$folder" = "./$file" ]; then
      cp "$folder" "$copy/$file"
    else
      mkdir -p "$copy/${folder#./}"
    fi
  done
  mkdir -p "$copy/build"
}

one() {
  local id=$1 file line kind old new test copy current start
  IFS=$'\t' read -r _ file line kind old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  test=${MUTANT_TEST:-$test}
  copy="$work/$id"
  rm -rf "$copy"; mkdir -p "$copy"
  mirror "$file" "$copy"
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    # A line that only moved is found again by its text when that text is unique.
    line=$(sed 's/^[[:space:]]*//' "$copy/$file" | grep -nxF -- "$old" | cut -d: -f1)
    if [ "$(wc -w <<<"$line")" -ne 1 ]; then echo "$id gone"; return; fi
  fi
  python3 - "$copy/$file" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  # The build check only needs the compile errors, so slang elaborates the mutated module alone, with
  # its default parameters. A fault that breaks only a larger build leaves the test's log empty.
  if ! (cd "$copy" && slang --top "$(basename "$file" .v)" -f rtl/bnq_macros.f -f rtl/bnq_tc.f >build.log 2>&1); then
    echo "$id unbuilt"; return
  fi
  # The test ends at its first failed check. A killed row then costs only the time to that check.
  # Each row compiles its own four-state run, which is cheaper than building a copy's program.
  start=$(date +%s)
  if make -C "$copy" --no-print-directory "$test" TEST_DIR=build/test STOP_ON_FAIL=1 SIM_MODE=four_state \
    >"$copy/run.log" 2>&1; then
    echo "$id survived $test $(($(date +%s) - start)) s"
  elif grep -q "^$test: exit 124," "$copy/run.log"; then
    # A wall-clock time-out is no kill. The testbench's own cycle watchdog fails the run normally.
    echo "$id timeout $test $(($(date +%s) - start)) s"
  elif grep -qE "^$test: exit (129|1[3-9][0-9]|2[0-9][0-9])," "$copy/run.log"; then
    # A run ended by a signal, such as the kernel's out-of-memory kill, is no kill either.
    echo "$id crashed $test $(($(date +%s) - start)) s"
  elif [ ! -s "$copy/build/test/$test/sim.log" ]; then
    # Nothing simulated, so the testbench did not build on this copy.
    echo "$id unbuilt"
  else
    echo "$id killed $test $(($(date +%s) - start)) s"
  fi
}
export -f one mirror
export table work root

ids=$(awk -F'\t' '$1 ~ /^[0-9]+$/ {print $1 "\t" $2}' "$table" | while IFS=$'\t' read -r id file; do
  if [ -n "${MUTANT_UNITS:-}" ] && ! echo " $MUTANT_UNITS " | grep -q " $(basename "$file" .v) "; then continue; fi
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then continue; fi
  echo "$id"
done)
start=$(date +%s)
results=$(printf '%s\n' $ids | xargs -r -P "${MUTANT_JOBS:-$(default_jobs)}" -I{} bash -c 'one {}' | sort -n)
elapsed=$(($(date +%s) - start))
# A survivor listed in waived.tsv, with its reason, is reported as waived.
waived_ids=$(awk -F'\t' '$1 ~ /^[0-9]+$/ {print $1}' dv/mutants/waived.tsv)
results=$(while read -r id verdict rest; do
  if [ "$verdict" = survived ] && grep -qx "$id" <<<"$waived_ids"; then verdict=waived; fi
  echo "$id $verdict${rest:+ $rest}"
done <<<"$results")
echo "$results"
killed=$(grep -c ' killed ' <<<"$results")
waived=$(grep -c ' waived ' <<<"$results")
survived=$(grep -c ' survived ' <<<"$results")
other=$(grep -Ec ' (gone|unbuilt)$' <<<"$results")
timeout=$(grep -c ' timeout ' <<<"$results")
crashed=$(grep -c ' crashed ' <<<"$results")
echo "$killed killed, $survived survived, $waived waived, $timeout timed out, $crashed crashed, $other gone or not built, $elapsed s"
# A row whose line is gone or that does not build leaves the table; it is reported, not run.
[ -n "$ids" ] && [ "$killed" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$timeout" -eq 0 ] && [ "$crashed" -eq 0 ]
