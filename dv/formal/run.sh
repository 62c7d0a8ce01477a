#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${FORMAL_JOBS:-3}
proved=0
failed=0

# TASK LIST
# Every task of every unit runs in one pool of jobs, so a unit with few tasks leaves no core idle. The
# tasks that took longest in the last run start first.
: > "$out/times.txt"
for sby_file in "$here"/*.sby; do
  unit=$(basename "$sby_file" .sby)
  tasks=$(cd "$here" && sby --dumptasks "$unit.sby")
  if [ -z "$tasks" ]; then
    printf '%-28s %-10s %s\n' "$unit" "error" "no tasks read"
    failed=$((failed + 1))
    continue
  fi
  for task in $tasks; do
    last=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$out/$unit.$task/${unit}_$task/logfile.txt" 2>/dev/null | head -n 1)
    rm -rf "${out:?}/$unit.$task"
    echo "${last:-0} $unit $task" >> "$out/times.txt"
  done
done
sort -k1,1nr -s "$out/times.txt" | awk '{ print $2, $3 }' > "$out/tasks.txt"

# Each task gets a folder of its own, because the tasks of one unit would otherwise share one status
# database, and parallel runs of them failed on it with disk I/O errors.
# shellcheck disable=SC2016
xargs -P "$jobs" -L 1 sh -c 'cd "$0" && sby -f --prefix "$1/$2.$3/$2" "$2.sby" "$3" > "$1/$2_$3.log" 2>&1' \
  "$here" "$out" < "$out/tasks.txt"

# REPORT
while read -r unit task; do
  dir="$out/$unit.$task/${unit}_$task"
  status=$(awk 'NR == 1 { print $1 }' "$dir/status" 2>/dev/null)
  mode=$(awk '$1 == "mode" { print $2 }' "$dir/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" { print $2 }' "$dir/config.sby" 2>/dev/null)
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$dir/config.sby" 2>/dev/null)
  seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2>/dev/null | head -n 1)

  case "$mode" in
    prove) scope="unbounded" ;;
    cover) scope="cover to depth ${depth:-20}" ;;
    bmc) scope="bounded to depth ${depth:-20}" ;;
    *) scope="unknown mode" ;;
  esac

  if [ "$status" = "PASS" ]; then
    case "$mode" in
      cover) result="reached" ;;
      *) result="proved" ;;
    esac
    proved=$((proved + 1))
  else
    case "$status" in
      FAIL)
        result="failed"
        step=$(grep -o 'failed assertion .* step [0-9]*' "$dir/logfile.txt" | awk '{ print $NF; exit }')
        [ -n "$step" ] && scope="counterexample at step $step"
        ;;
      UNKNOWN | TIMEOUT) result="undecided" ;;
      *) result="error" ;;
    esac
    failed=$((failed + 1))
  fi
  printf '%-28s %-10s %s (%s) %s s\n' "${unit}_$task" "$result" "$scope" "${engine:-no engine}" "${seconds:-?}"
done < <(awk '{ print $2, $3 }' "$out/times.txt")

echo "$proved proved, $failed failed in $SECONDS s"
test "$failed" -eq 0 && test "$proved" -gt 0
