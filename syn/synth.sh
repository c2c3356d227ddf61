#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesize with the OpenROAD flow and time at the slow corner
# =============================================================================
# usage: [MZD_FILELIST=file.f] [MZD_PARAMS="Name value ..."] syn/synth.sh BUILD_DIR [TOP]
# File list paths are relative to the repository, packages first. TOP mzd_top
# runs the full build in parts, see the README.
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(mkdir -p "$1" && cd "$1" && pwd)"
top="${2:-mzd_top}"
filelist="$(realpath "${MZD_FILELIST:-$root/rtl/mzd.f}")"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"

# -----------------------------------------------------------------------------
# Full build in parts
# -----------------------------------------------------------------------------
# The engines are identical, so one engine is synthesized once, unit by unit,
# and the top is synthesized with mzd_engine as a black box.
engine_units="mzd_order mzd_chol mzd_tree"
if [ "$top" = mzd_top ] && [ -z "${MZD_BLACKBOXES:-}" ] && [ -z "${MZD_PARAMS:-}" ]; then
  engines=$(sed -n 's/.*num_engines *: *\([0-9]*\).*/\1/p' "$root/rtl/pkg/mzd_pkg.sv" | head -1)
  [ -n "$engines" ] || { echo "no num_engines in MzdCfgDefault" >&2; exit 1; }
  pids=()
  MZD_BLACKBOXES=mzd_engine MZD_HIERARCHICAL=0 "$0" "$build/mzd_top" mzd_top \
    >"$build/mzd_top.log" 2>&1 &
  pids+=($!)
  for unit in $engine_units; do
    MZD_HIERARCHICAL=0 "$0" "$build/$unit" "$unit" >"$build/$unit.log" 2>&1 &
    pids+=($!)
  done
  status=0
  for pid in "${pids[@]}"; do wait "$pid" || status=1; done
  [ $status -eq 0 ] || { echo "a part failed, see $build/*.log" >&2; exit 1; }

  printf '%-28s %12s %14s %12s\n' part cells "area (um2)" "slack (ps)" | tee "$build/total.rpt"
  awk -v engines="$engines" -v build="$build" -v units="mzd_top $engine_units" '
    function field(file, pattern, column,   line, value, parts) {
      value = ""
      while ((getline line < file) > 0) {
        if (line ~ pattern) { split(line, parts, " "); value = (column == 0) ? line : parts[column] }
      }
      close(file)
      if (value == "") { print "missing " pattern " in " file > "/dev/stderr"; exit 1 }
      return value
    }
    BEGIN {
      count = split(units, part, " ")
      worst = 1e9
      for (i = 1; i <= count; i++) {
        stat = build "/" part[i] "/cells.rpt"
        cells = field(stat, "^ +[0-9]+ +[0-9.E+]+ +cells$", 1)
        area = field(stat, "Chip area for", 0)
        sub(/.*: /, "", area)
        slack = field(build "/" part[i] "/timing.rpt", "^worst slack", 3)
        times = (part[i] == "mzd_top") ? 1 : engines
        label = (times > 1) ? part[i] " x " times : part[i]
        printf "%-28s %12d %14.1f %12.1f\n", label, cells * times, area * times, slack
        total_cells += cells * times
        total_area += area * times
        if (slack + 0 < worst) worst = slack + 0
      }
      printf "%-28s %12d %14.1f %12.1f\n", "full build", total_cells, total_area, worst
    }' | tee -a "$build/total.rpt"
  echo "run time ${SECONDS} s" | tee -a "$build/total.rpt"
  exit 0
fi

# -----------------------------------------------------------------------------
# One block
# -----------------------------------------------------------------------------
cd "$build"
export TMPDIR=/tmp
netlist="$build/results/asap7/$top/base/1_2_yosys.v"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  MZD_ROOT="$root" MZD_TOP="$top" MZD_FILELIST="$filelist" MZD_PARAMS="${MZD_PARAMS:-}" \
  SYNTH_BLACKBOXES="${MZD_BLACKBOXES:-}" SYNTH_HIERARCHICAL="${MZD_HIERARCHICAL:-1}" \
  WORK_HOME="$build" "$netlist" 2>&1 | tail -5
test -s "$netlist" || { echo "synthesis produced no netlist" >&2; exit 1; }

# OpenSTA cannot read the parameter overrides that a black box keeps
timed="$netlist"
if [ -n "${MZD_BLACKBOXES:-}" ]; then
  timed="$build/netlist_timed.v"
  cp "$netlist" "$timed"
  for box in $MZD_BLACKBOXES; do
    perl -0pi -e "s/\\b$box #\\(\\s*(\\.\\w+\\([^()]*\\)\\s*,?\\s*)*\\)/$box/g" "$timed"
  done
fi

MZD_NETLIST="$timed" MZD_TOP="$top" MZD_SDC="$root/syn/mzd.sdc" \
  sta -no_init -exit "$root/syn/timing.tcl" </dev/null | tee "$build/timing.rpt"
cp "$build/reports/asap7/$top/base/synth_stat.txt" "$build/cells.rpt"
grep -q '^worst slack' "$build/timing.rpt" || { echo "timing report incomplete" >&2; exit 1; }
echo "run time ${SECONDS} s" | tee -a "$build/timing.rpt"
