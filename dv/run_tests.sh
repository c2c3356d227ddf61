#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run unit and top-level tests, print the tally
# =============================================================================
# Each argument is unit:<name> or top:<test>. Tests listed in
# dv/known_failures.txt are run and reported but do not fail the tally.
set -uo pipefail
build="$1"
shift
mkdir -p "$build/logs"

known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
passed=0
failed=0
known_failed=0

for id in "$@"; do
  kind="${id%%:*}"
  name="${id#*:}"
  log="$build/logs/${kind}_${name//\//_}.log"
  if [ "$kind" = unit ]; then
    unit="${name%%/*}"
    target=""
    [ "$unit" != "$name" ] && target="${name#*/}"
    make --no-print-directory -f "dv/unit/$unit/unit.mk" BUILD="$build/unit/$unit" $target >"$log" 2>&1
  else
    make --no-print-directory -f dv/tb/tb.mk BUILD="$build/tb" TEST="$name" >"$log" 2>&1
  fi
  status=$?
  if [ $status -eq 0 ] && ! grep -q '^FAIL' "$log" && grep -q '^PASS' "$log"; then
    echo "PASS $id"
    passed=$((passed + 1))
  elif echo "$known" | grep -qx "$id"; then
    echo "KNOWN-FAIL $id (listed in dv/known_failures.txt, see $log)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $id (see $log)"
    grep -m5 -E '^FAIL|Error|error' "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
