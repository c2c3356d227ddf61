#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run unit and top-level tests, print the tally
# =============================================================================
# Each argument is unit:<name>[/<target>], top:<test>, corner:<build>[/<test>] or
# system:<test>.
# Tests listed in dv/known_failures.txt are run and reported but do not fail the
# tally. With --one, a single test runs, its log goes to stdout and the exit
# status is its verdict. COVERAGE=1 builds with coverage and leaves one data
# folder per test under <build>/coverage.
set -uo pipefail
one=0
if [ "${1:-}" = --one ]; then
  one=1
  shift
fi
build="$1"
shift
# half the cores by default, as every build also compiles on all of them
cores=$(nproc)
jobs="${MZD_JOBS:-$((cores > 3 ? cores / 2 : 2))}"
export COVERAGE="${COVERAGE:-0}"
mkdir -p "$build/logs"

# ccache where installed, so each build compiles the Verilator runtime and
# the C++ of models it shares with an earlier build only once
if [ -z "${OBJCACHE:-}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${MZD_CCACHE_DIR:-$(realpath -m "$build/ccache")}"
  export CCACHE_BASEDIR="${CCACHE_BASEDIR:-$PWD}"
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

log_of() {
  local kind="${2%%:*}" name="${2#*:}"
  echo "$1/logs/${kind}_${name//\//_}.log"
}

run_one() {
  local build="$1" id="$2"
  local kind="${id%%:*}" name="${id#*:}"
  local log start=$SECONDS
  log=$(log_of "$build" "$id")
  local coverage=()
  if [ "$COVERAGE" = 1 ]; then
    local data
    data="$(realpath -m "$build/coverage/${kind}_${name//\//_}")"
    rm -rf "$data"
    mkdir -p "$data"
    coverage=(COVERAGE=1 COVERAGE_DIR="$data")
  fi
  if [ "$kind" = unit ]; then
    local unit="${name%%/*}" target=""
    [ "$unit" != "$name" ] && target="${name#*/}"
    make --no-print-directory -f "dv/unit/$unit/unit.mk" BUILD="$build/unit/$unit" \
      "${coverage[@]}" $target >"$log" 2>&1
  elif [ "$kind" = corner ]; then
    local corner="${name%%/*}"
    local values=(${corner//_/ })
    local test="corner_${values[1]}_${values[2]}"
    [ "$corner" != "$name" ] && test="${name#*/}"
    make --no-print-directory -f dv/tb/tb.mk BUILD="$build/tb_$corner" CORNER="$corner" \
      TEST="$test" "${coverage[@]}" run >"$log" 2>&1
  elif [ "$kind" = system ]; then
    make --no-print-directory -f dv/system/system.mk BUILD="$build/system" TEST="$name" \
      "${coverage[@]}" run >"$log" 2>&1
  else
    local target=run
    # accuracy cases are scored after the run
    case "$name" in accuracy_*) target=accuracy ;; esac
    make --no-print-directory -f dv/tb/tb.mk BUILD="$build/tb" TEST="$name" "${coverage[@]}" \
      $target >"$log" 2>&1
  fi
  echo $? >"$log.status"
  echo $((SECONDS - start)) >"$log.seconds"
}
export -f log_of run_one

# a test passes on exit status 0 with a PASS line and no FAIL line
test_passed() {
  local log
  log=$(log_of "$1" "$2")
  local status
  status=$(cat "$log.status" 2>/dev/null || echo 1)
  [ "$status" -eq 0 ] && ! grep -q '^FAIL' "$log" && grep -q '^PASS' "$log"
}

# one test; with coverage its line in the test list is replaced
if [ $one = 1 ]; then
  run_one "$build" "$1"
  cat "$(log_of "$build" "$1")"
  test_passed "$build" "$1"
  verdict=$?
  if [ "$COVERAGE" = 1 ]; then
    list="$build/coverage/tests.txt"
    touch "$list"
    grep -v "^$1 " "$list" >"$list.new"
    if [ $verdict = 0 ]; then echo "$1 PASS"; else echo "$1 FAIL"; fi >>"$list.new"
    mv "$list.new" "$list"
  fi
  exit $verdict
fi

# a full run replaces every data folder and lists its tests for the report
if [ "$COVERAGE" = 1 ]; then
  rm -rf "$build/coverage"
  mkdir -p "$build/coverage"
fi

units=()
tops=()
declare -A shared_job
for id in "$@"; do
  case "$id" in
    top:*) tops+=("$id") ;;
    corner:* | unit:*)
      # tests of one corner or of one unit share its build folder, so they run
      # in turn as one job
      folder="${id%%/*}"
      if [ -z "${shared_job[$folder]:-}" ]; then
        shared_job[$folder]=${#units[@]}
        units+=("$id")
      else
        units[${shared_job[$folder]}]+=" $id"
      fi
      ;;
    *) units+=("$id") ;;
  esac
done

# The top-level binary builds once, alongside the unit tests. Its tests queue
# behind the units in the same pool and wait for the build there.
if [ ${#tops[@]} -gt 0 ]; then
  rm -f "$build/logs/top_build.status"
  (
    start=$SECONDS
    make --no-print-directory -f dv/tb/tb.mk BUILD="$build/tb" COVERAGE="$COVERAGE" build \
      >"$build/logs/top_build.log" 2>&1
    status=$?
    echo "top-level build took $((SECONDS - start)) s" >>"$build/logs/top_build.log"
    echo $status >"$build/logs/top_build.status"
  ) &
fi

run_job() {
  local build="$1" id
  shift
  for id in "$@"; do
    if [ "${id%%:*}" = top ]; then
      while [ ! -s "$build/logs/top_build.status" ]; do sleep 2; done
      if [ "$(cat "$build/logs/top_build.status")" != 0 ]; then
        cp "$build/logs/top_build.log" "$(log_of "$build" "$id")"
        echo 1 >"$(log_of "$build" "$id").status"
        continue
      fi
    fi
    run_one "$build" "$id"
  done
}
export -f run_job

printf '%s\n' "${units[@]}" "${tops[@]}" | xargs -r -P "$jobs" -I{} bash -c 'run_job "$0" $1' "$build" {}
wait

known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
passed=0
failed=0
known_failed=0
for id in "$@"; do
  log=$(log_of "$build" "$id")
  if test_passed "$build" "$id"; then
    echo "PASS $id ($(cat "$log.seconds" 2>/dev/null || echo '?') s)"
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

if [ "$COVERAGE" = 1 ]; then
  for id in "$@"; do
    if test_passed "$build" "$id"; then echo "$id PASS"; else echo "$id FAIL"; fi
  done >"$build/coverage/tests.txt"
fi

echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
