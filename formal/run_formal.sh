#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${FORMAL_BUILD:-$root/build/formal}")
limit=${FORMAL_TIME_LIMIT:-240}
failed=0

cd "$root/formal"
for sby_file in *.sby; do
  name=${sby_file%.sby}
  tasks=$(sby --dumptasks "$sby_file") || tasks=""
  for task in ${tasks:-""}; do
    dir=$out/$name${task:+/$task}
    mkdir -p "$(dirname "$dir")"
    start=$SECONDS

    # A run past the time limit counts as undecided.
    timeout "$limit" sby -f -d "$dir" "$sby_file" $task >"$dir.log" 2>&1
    rc=$?
    verdict=$(awk 'NR == 1 { print $1 }' "$dir/status" 2>/dev/null)
    if [[ $rc -eq 124 ]]; then
      verdict=UNKNOWN
    elif [[ $verdict != PASS && $verdict != FAIL ]]; then
      verdict=UNKNOWN
    fi

    printf '%-8s %-20s %4d s\n' "$verdict" "$name${task:+ $task}" $((SECONDS - start))
    [[ $verdict == PASS && $rc -eq 0 ]] || failed=1
  done
done

exit $failed
