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

    # A cover task passes only when it reached every cover statement, and it
    # must have reached at least one, so that a harness without covers fails.
    note=""
    if [[ $task == cover ]]; then
      reached=$(grep -c 'summary: *reached cover statement' "$dir.log")
      deepest=$(grep -o 'summary: *reached cover statement .* step [0-9]*' "$dir.log" \
        | awk '{ print $NF }' | sort -n | tail -1)
      if [[ $verdict == PASS && $reached -eq 0 ]]; then
        verdict=FAIL
      fi
      note="  $reached covers reached, deepest at step ${deepest:-none}"
    fi

    printf '%-8s %-20s %4d s%s\n' "$verdict" "$name${task:+ $task}" $((SECONDS - start)) "$note"
    [[ $verdict == PASS && $rc -eq 0 ]] || failed=1
  done
done

exit $failed
