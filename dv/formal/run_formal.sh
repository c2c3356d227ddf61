#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run the SymbiYosys tasks, print the tally
# =============================================================================
# Each argument is <unit>/<task>, run from dv/formal/<unit>/<unit>.sby. A task
# passes only on PASS. FAIL, UNKNOWN, ERROR, a time-out or a missing status
# fails it, unless the task is listed in dv/known_failures.txt as
# formal:<unit>/<task>.
set -uo pipefail
build="$1"
shift
jobs="${MZD_JOBS:-$(nproc)}"
mkdir -p "$build"

run_task() {
  local build="$1" id="$2"
  local unit="${id%%/*}" task="${id#*/}"
  local dir="$build/${unit}_${task}"
  local start=$SECONDS
  timeout 900 sby -f -d "$dir" "dv/formal/$unit/$unit.sby" "$task" >"$dir.log" 2>&1
  echo $((SECONDS - start)) >"$dir.seconds"
}
export -f run_task

start=$SECONDS
printf '%s\n' "$@" | xargs -r -P "$jobs" -I{} bash -c 'run_task "$0" "$1"' "$build" {}
elapsed=$((SECONDS - start))

known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
passed=0
failed=0
known_failed=0
for id in "$@"; do
  dir="$build/${id%%/*}_${id#*/}"
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null || echo MISSING)
  seconds=$(cat "$dir.seconds" 2>/dev/null || echo '?')
  if [ "$status" = PASS ]; then
    echo "PASS formal:$id (${seconds} s)"
    passed=$((passed + 1))
  elif [ "$status" = FAIL ] && echo "$known" | grep -qx "formal:$id"; then
    echo "KNOWN-FAIL formal:$id (listed in dv/known_failures.txt, see $dir.log)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL formal:$id ($status, see $dir.log)"
    grep -E 'failed assertion|unreached cover|ERROR' "$dir.log" | head -5 | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
echo "formal: $passed passed, $known_failed known failures, $failed failed, ${elapsed} s"
[ "$failed" -eq 0 ]
