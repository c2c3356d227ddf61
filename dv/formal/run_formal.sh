#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run the SymbiYosys tasks, print the tally
# =============================================================================
# Each argument is <unit>/<task>, run from dv/formal/<unit>/<unit>.sby. A task
# passes only on PASS, or on FAIL for a task whose options say "expect fail".
# Any other result, a time-out or a missing status fails it, unless the task
# is listed in dv/known_failures.txt as formal:<unit>/<task>, where it counts
# as a known failure.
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
  echo $? >"$dir.rc"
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
  # a bounded check prints its depth, since it proves nothing past it
  kind=$(awk '/^\[options\]/ { inside = 1; next }
              /^\[/ { inside = 0 }
              inside && $1 == "mode" { mode = $2 }
              inside && $1 == "depth" { depth = $2 }
              inside && $1 == "expect" { expect = $2 }
              END { if (mode == "bmc") printf "bmc, depth %s", (depth == "" ? 20 : depth); else printf "%s", mode
                    if (expect == "fail") printf ", fails as expected" }' \
         "$dir/config.sby" 2>/dev/null)
  # sby returns 0 only on the result that the task expects, PASS unless it says otherwise
  rc=$(cat "$dir.rc" 2>/dev/null || echo '?')
  expected=PASS
  case "$kind" in *"fails as expected"*) expected=FAIL ;; esac
  if [ "$status" = "$expected" ] && [ "$rc" = 0 ]; then
    echo "PASS formal:$id (${kind:-unknown}, ${seconds} s)"
    passed=$((passed + 1))
  elif [ "$expected" = PASS ] && [ "$status" = FAIL ] && echo "$known" | grep -qx "formal:$id"; then
    echo "KNOWN-FAIL formal:$id (${kind:-unknown}, ${seconds} s, listed in dv/known_failures.txt, see $dir.log)"
    known_failed=$((known_failed + 1))
  elif [ "$expected" = PASS ] && [ "$status" = MISSING ] && echo "$known" | grep -qx "formal:$id"; then
    # a listed proof that the time limit leaves undecided fails, and is counted apart
    echo "KNOWN-FAIL formal:$id (${kind:-unknown}, undecided at ${seconds} s, listed in dv/known_failures.txt, see $dir.log)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL formal:$id ($status, see $dir.log)"
    grep -E 'failed assertion|unreached cover|ERROR' "$dir.log" | head -5 | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
echo "formal: $passed passed, $known_failed known failures, $failed failed, ${elapsed} s"
[ "$failed" -eq 0 ]
