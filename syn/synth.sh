#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesize with the OpenROAD flow and time at the slow corner
# =============================================================================
# usage: [MZD_FILELIST=file.f] [MZD_PARAMS="Name value ..."] syn/synth.sh BUILD_DIR [TOP]
# File list paths are relative to the repository, packages first.
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(mkdir -p "$1" && cd "$1" && pwd)"
top="${2:-mzd_top}"
filelist="$(realpath "${MZD_FILELIST:-$root/rtl/mzd.f}")"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"

cd "$build"
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  MZD_ROOT="$root" MZD_TOP="$top" MZD_FILELIST="$filelist" MZD_PARAMS="${MZD_PARAMS:-}" \
  WORK_HOME="$build" synth 2>&1 | tail -5

netlist="$build/results/asap7/$top/base/1_2_yosys.v"
test -s "$netlist" || { echo "synthesis produced no netlist" >&2; exit 1; }
MZD_NETLIST="$netlist" MZD_TOP="$top" MZD_SDC="$root/syn/mzd.sdc" \
  sta -no_init -exit "$root/syn/timing.tcl" </dev/null | tee "$build/timing.rpt"
cp "$build/reports/asap7/$top/base/synth_stat.txt" "$build/cells.rpt" 2>/dev/null || true
grep -q '^worst slack' "$build/timing.rpt" || { echo "timing report incomplete" >&2; exit 1; }
echo "run time ${SECONDS} s" | tee -a "$build/timing.rpt"
