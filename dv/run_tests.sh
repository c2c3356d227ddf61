#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run unit and top-level tests, print the tally
# =============================================================================
# Each argument is unit:<name>[/<target>] or top:<test>. Tests listed in
# dv/known_failures.txt are run and reported but do not fail the tally.
set -uo pipefail
build="$1"
shift
jobs="${MZD_JOBS:-4}"
mkdir -p "$build/logs"

run_one() {
  local build="$1" id="$2"
  local kind="${id%%:*}" name="${id#*:}"
  local log="$build/logs/${kind}_${name//\//_}.log"
  if [ "$kind" = unit ]; then
    local unit="${name%%/*}" target=""
    [ "$unit" != "$name" ] && target="${name#*/}"
    make --no-print-directory -f "dv/unit/$unit/unit.mk" BUILD="$build/unit/$unit" $target \
      >"$log" 2>&1
  elif [ "$kind" = corner ]; then
    local values=(${name//_/ })
    make --no-print-directory -f dv/tb/tb.mk BUILD="$build/tb_$name" CORNER="$name" \
      TEST="corner_${values[1]}_${values[2]}" run >"$log" 2>&1
  else
    local target=run
    # accuracy cases are scored after the run
    case "$name" in accuracy_*) target=accuracy ;; esac
    make --no-print-directory -f dv/tb/tb.mk BUILD="$build/tb" TEST="$name" $target >"$log" 2>&1
  fi
  echo $? >"$log.status"
}
export -f run_one

units=()
tops=()
for id in "$@"; do
  case "$id" in
    top:*) tops+=("$id") ;;
    *) units+=("$id") ;;
  esac
done

# the top-level binary builds once, alongside the unit tests
if [ ${#tops[@]} -gt 0 ]; then
  make --no-print-directory -f dv/tb/tb.mk BUILD="$build/tb" build >"$build/logs/top_build.log" 2>&1 &
  top_build=$!
fi
printf '%s\n' "${units[@]}" | xargs -r -P "$jobs" -I{} bash -c 'run_one "$0" "$1"' "$build" {}
if [ ${#tops[@]} -gt 0 ]; then
  if wait $top_build; then
    printf '%s\n' "${tops[@]}" | xargs -r -P "$jobs" -I{} bash -c 'run_one "$0" "$1"' "$build" {}
  else
    for id in "${tops[@]}"; do
      cp "$build/logs/top_build.log" "$build/logs/top_${id#top:}.log"
      echo 1 >"$build/logs/top_${id#top:}.log.status"
    done
  fi
fi

known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
passed=0
failed=0
known_failed=0
for id in "$@"; do
  kind="${id%%:*}"
  name="${id#*:}"
  log="$build/logs/${kind}_${name//\//_}.log"
  status=$(cat "$log.status" 2>/dev/null || echo 1)
  if [ "$status" -eq 0 ] && ! grep -q '^FAIL' "$log" && grep -q '^PASS' "$log"; then
    echo "PASS $id"
    grep '^FIGURE' "$log" | sed 's/^/    /'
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
