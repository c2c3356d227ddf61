#!/usr/bin/env bash
# =============================================================================
# pnr.sh : lay out one unit with the OpenROAD flow
# =============================================================================
# usage: [MZD_PARAMS="Name value ..."] syn/pnr.sh BUILD_DIR TOP [VARIABLE=value ...]
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(mkdir -p "$1" && cd "$1" && pwd)"
top="$2"
shift 2
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    MZD_ROOT="$root" MZD_TOP="$top" MZD_PARAMS="${MZD_PARAMS:-}" WORK_HOME="$build" \
    NUM_CORES="${NUM_CORES:-3}" "$@"
}

cd "$build"
export TMPDIR=/tmp
status=0
flow "$@" finish >"$build/flow.log" 2>&1 || status=$?
tail -5 "$build/flow.log"
echo "run time ${SECONDS} s" | tee "$build/run_time.txt"

# Per-corner check of the final database
if [ "$status" = 0 ]; then
  flow "$@" RUN_SCRIPT="$root/syn/pnr_check.tcl" RUN_LOG_NAME_STEM=7_mzd_check run \
    >"$build/check.log" 2>&1 || status=$?
fi
python3 "$root/syn/pnr_report.py" "$build" "$top" || status=1
exit "$status"
