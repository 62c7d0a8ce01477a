#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${FORMAL_JOBS:-3}
proved=0
failed=0

for sby_file in "$here"/*.sby; do
  unit=$(basename "$sby_file" .sby)
  tasks=$(cd "$here" && sby --dumptasks "$unit.sby")
  if [ -z "$tasks" ]; then
    printf '%-28s %-10s %s\n' "$unit" "error" "no tasks read"
    failed=$((failed + 1))
    continue
  fi
  (cd "$here" && sby -f -j "$jobs" --prefix "$out/$unit" "$unit.sby") > "$out/$unit.log" 2>&1

  for task in $tasks; do
    dir="$out/${unit}_$task"
    status=$(awk 'NR == 1 { print $1 }' "$dir/status" 2>/dev/null)
    mode=$(awk '$1 == "mode" { print $2 }' "$dir/config.sby" 2>/dev/null)
    depth=$(awk '$1 == "depth" { print $2 }' "$dir/config.sby" 2>/dev/null)
    engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$dir/config.sby" 2>/dev/null)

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
    printf '%-28s %-10s %s (%s)\n' "${unit}_$task" "$result" "$scope" "${engine:-no engine}"
  done
done

echo "$proved proved, $failed failed"
test "$failed" -eq 0 && test "$proved" -gt 0
