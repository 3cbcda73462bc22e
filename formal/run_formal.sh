#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${FORMAL_BUILD:-$root/build/formal}")
limit=${FORMAL_TIME_LIMIT:-480}
jobs=${FORMAL_JOBS:-$(nproc)}
failed=0

# One proof or cover task, its verdict line written to its own file.
run_task() {
  local sby_file=$1 task=$2
  local name=${sby_file%.sby}
  local dir=$out/$name${task:+/$task}
  mkdir -p "$(dirname "$dir")"
  local start=$SECONDS

  # A run past the time limit counts as undecided.
  timeout "$limit" sby -f -d "$dir" "$sby_file" $task >"$dir.log" 2>&1
  local rc=$?
  local verdict
  verdict=$(awk 'NR == 1 { print $1 }' "$dir/status" 2>/dev/null)
  if [[ $rc -eq 124 ]]; then
    verdict=UNKNOWN
  elif [[ $verdict != PASS && $verdict != FAIL ]]; then
    verdict=UNKNOWN
  fi
  [[ $rc -eq 0 ]] || [[ $verdict != PASS ]] || verdict=FAIL

  # A cover task passes only when it reached every cover statement, and it
  # must have reached at least one, so that a harness without covers fails.
  local note=""
  if [[ $task == cover* ]]; then
    local reached deepest
    reached=$(grep -c 'summary: *reached cover statement' "$dir.log")
    deepest=$(grep -o 'summary: *reached cover statement .* step [0-9]*' "$dir.log" \
      | awk '{ print $NF }' | sort -n | tail -1)
    if [[ $verdict == PASS && $reached -eq 0 ]]; then
      verdict=FAIL
    fi
    note="  $reached covers reached, deepest at step ${deepest:-none}"
  fi

  printf '%-8s %-24s %4d s%s\n' "$verdict" "$name${task:+ $task}" $((SECONDS - start)) "$note" \
    >"$dir.verdict"
}

cd "$root/formal"
mkdir -p "$out"

# TASK LIST
list=()
for sby_file in *.sby; do
  tasks=$(sby --dumptasks "$sby_file") || tasks=""
  for task in ${tasks:-""}; do
    list+=("$sby_file:$task")
  done
done

# START ORDER
# The forest proof's seven tasks take up to about a minute each, among the
# longest, so they start first and the short tasks fill the cores at the end.
# Verdicts keep the order of the list.
long_first=(tag_forest.sby)
queue=()
for sby_file in "${long_first[@]}"; do
  for entry in "${list[@]}"; do
    [[ ${entry%%:*} == "$sby_file" ]] && queue+=("$entry")
  done
done
for entry in "${list[@]}"; do
  [[ " ${long_first[*]} " == *" ${entry%%:*} "* ]] || queue+=("$entry")
done

# The tasks are independent, so they run side by side.
running=0
for entry in "${queue[@]}"; do
  run_task "${entry%%:*}" "${entry#*:}" &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# VERDICTS
# A task without a verdict line failed to run and counts as failed.
for entry in "${list[@]}"; do
  sby_file=${entry%%:*}
  task=${entry#*:}
  name=${sby_file%.sby}
  verdict_file=$out/$name${task:+/$task}.verdict
  if [[ -s $verdict_file ]]; then
    cat "$verdict_file"
    [[ $(awk '{ print $1; exit }' "$verdict_file") == PASS ]] || failed=1
  else
    printf '%-8s %-24s\n' MISSING "$name${task:+ $task}"
    failed=1
  fi
  rm -f "$verdict_file"
done

exit $failed
