#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesize with the OpenROAD flow and time at the slow corner
# =============================================================================
# usage: [MZD_FILELIST=file.f] [MZD_PARAMS="Name value ..."] syn/synth.sh BUILD_DIR [TOP]
# File list paths are relative to the repository, packages first, and a top
# named mzd_ldpc* reads rtl/mzd_ldpc.f. TOP mzd_top and TOP mzd_ldpc_top run
# the full build in parts, see the README.
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(mkdir -p "$1" && cd "$1" && pwd)"
top="${2:-mzd_top}"
case $top in
  mzd_ldpc*) filelist="$root/rtl/mzd_ldpc.f" ;;
  *)         filelist="$root/rtl/mzd.f" ;;
esac
filelist="$(realpath "${MZD_FILELIST:-$filelist}")"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"

# -----------------------------------------------------------------------------
# Full builds in parts
# -----------------------------------------------------------------------------
# Each part is a unit with black boxes or parameters of its own, counted as
# many times as the build holds it. At most two parts run at once, and a part
# starts only while MZD_FREE_GB of memory are available. MZD_PARTS reruns some
# of the parts, and the sum reads the reports of all.
declare -A part_unit part_boxes part_params part_times

run_parts() {
  local part rtl
  for part in ${MZD_PARTS:-$parts}; do
    case " $parts " in *" $part "*) ;; *) echo "no part $part" >&2; exit 1 ;; esac
    while [ "$(jobs -rp | wc -l)" -ge 2 ]; do wait -n || true; done
    until [ "$(free -g | awk '/^Mem:/ {print $7}')" -ge "${MZD_FREE_GB:-8}" ]; do sleep 60; done
    mkdir -p "$build/$part"
    rm -f "$build/$part"/{cells,timing,time,rtl}.rpt
    # last commit of rtl/, marked + with changes not committed
    rtl="$(git -C "$root" log -1 --format=%h -- rtl 2>/dev/null || true)"
    git -C "$root" diff --quiet HEAD -- rtl 2>/dev/null || rtl="$rtl+"
    echo "${rtl:-unknown}" >"$build/$part/rtl.rpt"
    env MZD_BLACKBOXES="${part_boxes[$part]:-}" MZD_PARAMS="${part_params[$part]:-}" \
      MZD_HIERARCHICAL=0 /usr/bin/time -v -o "$build/$part/time.rpt" \
      "$0" "$build/$part" "${part_unit[$part]:-$part}" >"$build/$part.log" 2>&1 &
  done
  wait
}

# Sum
sum_parts() {
  local times=""
  local part
  for part in $parts; do times="$times ${part_times[$part]:-1}"; done
  printf '%-24s %10s %12s %10s %7s %8s %9s  %-14s %s\n' part cells "area (um2)" "slack (ps)" \
    macros "peak GB" "run time" rtl "worst path" | tee "$build/total.rpt"
  awk -v build="$build" -v parts="$parts" -v times="$times" -v name="$1" '
    function field(file, pattern, column,   line, value, words) {
      value = ""
      while ((getline line < file) > 0) {
        if (line ~ pattern) { split(line, words, " "); value = (column == 0) ? line : words[column] }
      }
      close(file)
      if (value == "") { print "missing " pattern " in " file > "/dev/stderr"; exit 1 }
      return value
    }
    # the last block of the report, which holds the totals of a hierarchy
    function macros(file,   line, words, total) {
      total = 0
      while ((getline line < file) > 0) {
        if (line ~ /^ +[0-9]+ +[0-9.E+]+ +cells$/) total = 0
        if (line ~ /^ +[0-9]+ +[0-9.E+-]+ +fake(ram|regfile)/) { split(line, words, " "); total += words[1] }
      }
      close(file)
      return total
    }
    BEGIN {
      count = split(parts, part, " ")
      split(times, repeat, " ")
      worst = 1e9
      for (i = 1; i <= count; i++) {
        dir = build "/" part[i]
        cells = field(dir "/cells.rpt", "^ +[0-9]+ +[0-9.E+]+ +cells$", 1)
        area = field(dir "/cells.rpt", "Chip area for", 0)
        sub(/.*: /, "", area)
        slack = field(dir "/timing.rpt", "^worst slack", 3)
        path = field(dir "/timing.rpt", "^worst path", 0)
        sub(/^worst path /, "", path)
        peak = field(dir "/time.rpt", "Maximum resident set size", 6)
        wall = field(dir "/time.rpt", "Elapsed .wall clock.", 8)
        rtl = field(dir "/rtl.rpt", ".", 1)
        rams = macros(dir "/cells.rpt")
        times = repeat[i]
        label = (times > 1) ? part[i] " x " times : part[i]
        printf "%-24s %10d %12.1f %10.1f %7d %8.1f %9s  %-14s %s\n", label, cells * times, area * times,
          slack, rams * times, peak / 1048576, wall, rtl, path
        total_cells += cells * times
        total_area += area * times
        total_rams += rams * times
        if (slack + 0 < worst) worst = slack + 0
      }
      printf "%-24s %10d %12.1f %10.1f %7d\n", name, total_cells, total_area, worst, total_rams
    }' | tee -a "$build/total.rpt" || { echo "a part failed, see $build/*.log" >&2; exit 1; }
}

# The engines are identical, so one engine is synthesized once, unit by unit,
# and the top is synthesized with mzd_engine as a black box. mzd_tree is split
# the same way into its level stages and the rest.
if [ "$top" = mzd_top ] && [ -z "${MZD_BLACKBOXES:-}" ] && [ -z "${MZD_PARAMS:-}" ]; then
  pkg="$root/rtl/pkg/mzd_pkg.sv"
  engines=$(sed -n 's/.*num_engines *: *\([0-9]*\).*/\1/p' "$pkg" | head -1)
  kmax=$(sed -n 's/.*k_max *: *\([0-9]*\).*/\1/p' "$pkg" | head -1)
  ntmax=$(sed -n 's/.* NtMax *= *\([0-9]*\);.*/\1/p' "$pkg" | head -1)
  [ -n "$engines" ] && [ -n "$kmax" ] && [ -n "$ntmax" ] || { echo "no default build in $pkg" >&2; exit 1; }
  parts="$(printf 'mzd_tree_stage_%d ' $(seq 0 $((2 * ntmax - 1))))mzd_tree mzd_order mzd_chol mzd_top"
  for part in $parts; do part_times[$part]=$engines; done
  for level in $(seq 0 $((2 * ntmax - 1))); do
    part_unit[mzd_tree_stage_$level]=mzd_tree_stage_build
    part_params[mzd_tree_stage_$level]="KMax $kmax Level $level"
  done
  part_boxes[mzd_tree]=mzd_tree_stage
  part_boxes[mzd_top]=mzd_engine
  part_times[mzd_top]=1
  run_parts
  sum_parts "full build"
  exit 0
fi

# The LDPC decoder of the default build: one check-node lane, counted ZMAX
# times, the core with its lanes as black boxes, and the top with the core as
# a black box.
if [ "$top" = mzd_ldpc_top ] && [ -z "${MZD_BLACKBOXES:-}" ] && [ -z "${MZD_PARAMS:-}" ]; then
  pkg="$root/rtl/ldpc/mzd_ldpc_pkg.sv"
  zmax=$(sed -n 's/.*LdpcCfgDefault *= *.{zmax: *\([0-9]*\)}.*/\1/p' "$pkg" | head -1)
  [ -n "$zmax" ] || { echo "no default build in $pkg" >&2; exit 1; }
  parts="mzd_ldpc_cnu mzd_ldpc_core mzd_ldpc_top"
  part_times[mzd_ldpc_cnu]=$zmax
  part_boxes[mzd_ldpc_core]=mzd_ldpc_cnu
  part_boxes[mzd_ldpc_top]=mzd_ldpc_core
  run_parts
  sum_parts "decoder, ZMAX $zmax"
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
boxes=""
if [ -n "${MZD_BLACKBOXES:-}" ]; then
  timed="$build/netlist_timed.v"
  cp "$netlist" "$timed"
  for box in $MZD_BLACKBOXES; do
    perl -0pi -e "s/\\b$box #\\(\\s*(\\.\\w+\\([^()]*\\)\\s*,?\\s*)*\\)/$box/g" "$timed"
  done

  # OpenSTA gives the pins of an unknown module no direction, and such a pin
  # takes no input delay. Each box is read as a Liberty cell of its ports
  # instead, without arcs, so that syn/mzd.sdc can charge its pins.
  boxes="$build/boxes.lib"
  awk -v boxes=" $MZD_BLACKBOXES " '
    /^attribute .blackbox/ { blackbox = 1 }
    /^module / {
      name = substr($2, 2)
      inside = blackbox && index(boxes, " " name " ")
      blackbox = 0
      if (inside) { cells = cells "  cell (" name ") {\n"; found++ }
    }
    inside && /^ *wire / {
      width = ($2 == "width") ? $3 : 1
      direction = ($2 == "width") ? $4 : $2
      port = substr($NF, 2)
      if (width == 1) {
        cells = cells "    pin (" port ") { direction : " direction "; }\n"
      } else {
        types[width] = 1
        cells = cells "    bus (" port ") { bus_type : bits_" width "; direction : " direction "; }\n"
      }
    }
    inside && /^end/ { cells = cells "  }\n"; inside = 0 }
    END {
      if (found != split(boxes, words, " ")) { print "black box missing in the design" > "/dev/stderr"; exit 1 }
      print "library (mzd_boxes) {\n  delay_model : table_lookup;\n  time_unit : \"1ps\";"
      print "  capacitive_load_unit (1, ff);"
      for (width in types) {
        print "  type (bits_" width ") { base_type : array; data_type : bit; bit_width : " width ";"
        print "    bit_from : " width - 1 "; bit_to : 0; downto : true; }"
      }
      printf "%s}\n", cells
    }' "$build/results/asap7/$top/base/1_1_yosys_canonicalize.rtlil" >"$boxes"
fi

MZD_NETLIST="$timed" MZD_TOP="$top" MZD_SDC="$root/syn/mzd.sdc" MZD_BOXES="$boxes" \
  sta -no_init -exit "$root/syn/timing.tcl" </dev/null | tee "$build/timing.rpt"
cp "$build/reports/asap7/$top/base/synth_stat.txt" "$build/cells.rpt"
awk '/^ +[0-9]+ +[0-9.E+]+ +cells$/ { total = 0 }
     /^ +[0-9]+ +[0-9.E+-]+ +fake(ram|regfile)/ { total += $1 }
     END { print "macros " total + 0 }' "$build/cells.rpt" | tee -a "$build/timing.rpt"
grep -q '^worst slack' "$build/timing.rpt" || { echo "timing report incomplete" >&2; exit 1; }
echo "run time ${SECONDS} s" | tee -a "$build/timing.rpt"
