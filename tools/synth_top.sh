#!/usr/bin/env bash
# Top-level synthesis at the ASAP7 slow corner
# Usage: tools/synth_top.sh SDC OUT_DIR "KEPT_MODULES" [NAME=VALUE ...]
# KEPT_MODULES "across" keeps every module but optimizes over their borders
set -euo pipefail
if [ $# -lt 3 ]; then
  echo "usage: $0 SDC OUT_DIR KEPT_MODULES [NAME=VALUE ...]" >&2
  exit 2
fi
sdc=$1
out_dir=$2
kept=$3
shift 3
top=ogc_top

# Collect the standard cells, then the RAM macros
lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
libs=""
for kind in INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz \
            OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
            SEQ_RVT_SS_nldm_220123.lib; do
  libs="$libs $lib_dir/asap7sc7p5t_$kind"
done
macros=$(grep -rhoE '\bfake(ram|regfile)[0-9]*_[0-9]+x[0-9]+\b' rtl/common/ogc_ram_sp.v rtl/common/ogc_ram_1r1w.v | sort -u)
if [ -z "$macros" ]; then
  echo "FAIL no RAM macro found in the RAM wrappers" >&2
  exit 1
fi
for macro in $macros; do
  if [ ! -f "$lib_dir/$macro.lib" ]; then
    echo "FAIL no Liberty model for $macro in $lib_dir" >&2
    exit 1
  fi
  libs="$libs $lib_dir/$macro.lib"
done

# Take sources and include folders from the file list and the lists it names
sources=""
includes="-include rtl"
read_list() {
  local word _rest
  while read -r word _rest; do
    case "$word" in
      ''|'#'*|'//'*) ;;
      +incdir+*) includes="$includes -include ${word#+incdir+}" ;;
      -f) read_list "$_rest" ;;
      -*) echo "$0: option not read from $1: $word" >&2; exit 2 ;;
      *) sources="$sources $word" ;;
    esac
  done <"$1"
}
read_list rtl/ogc.f

params=""
for param in "$@"; do
  params="$params -parameter $param"
done

# Keep the named units apart, so that cells are counted per unit, or keep
# every module and optimize over the borders for the netlist of layout
if [ "$kept" = across ]; then
  hierarchy="set_keep_hierarchy -all -across"
else
  hierarchy="set_keep_hierarchy -in_place {$kept}"
fi

# Write the run script
mkdir -p "$out_dir"
rm -f "$out_dir/cells.rpt" "$out_dir/timing.rpt" "$out_dir/paths.rpt" "$out_dir/synth.log" "$out_dir/$top.v"
rm -rf "$out_dir/stages"
cat >"$out_dir/synth.tcl" <<TCL
set_thread_count 4
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {$libs}
set_design_rules -same_polarity
$hierarchy
read_rtl -top $top $includes $params {$sources}
read_sdc $sdc
# Buffer nets to eight or more data pins here. Left to layout, such nets are
# timed unbuffered, and the LLR bank addresses (46 macro pins) showed 3.5 ns slews.
set_layout_estimate -figures {pin_trees 8}
# Write the inner stages too, which guide the equivalence checker and leave the netlist as it is
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
report_worst_slack -as_given > $out_dir/timing.rpt
report_checks -as_given -group_count 5000 -format end >> $out_dir/timing.rpt
report_checks -as_given -path_count 10 > $out_dir/paths.rpt
TCL

echo "[synth] $top $* at the slow corner, reports in $out_dir"
export TMPDIR=/tmp
gatesyn "$out_dir/synth.tcl" >"$out_dir/synth.log" 2>&1 || {
  tail -20 "$out_dir/synth.log"
  echo "FAIL synthesis of $top stopped, see $out_dir/synth.log"
  exit 1
}
grep -E '^(Warning|Note): \[(FLOW|SDC)' "$out_dir/synth.log" || true
echo "[synth] $top done"
