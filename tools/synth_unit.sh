#!/usr/bin/env bash
# Standalone unit synthesis at the ASAP7 slow corner
# Usage: tools/synth_unit.sh TOP FILE_LIST SDC OUT_DIR [NAME=VALUE ...]
set -euo pipefail
if [ $# -lt 4 ]; then
  echo "usage: $0 TOP FILE_LIST SDC OUT_DIR [NAME=VALUE ...]" >&2
  exit 2
fi
top=$1
file_list=$2
sdc=$3
out_dir=$4
shift 4

lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
libs=""
for kind in INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz \
            OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
            SEQ_RVT_SS_nldm_220123.lib; do
  libs="$libs $lib_dir/asap7sc7p5t_$kind"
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
read_list "$file_list"

params=""
for param in "$@"; do
  params="$params -parameter $param"
done

mkdir -p "$out_dir"
cat >"$out_dir/synth.tcl" <<TCL
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {$libs}
set_design_rules -same_polarity
read_rtl -top $top $includes $params {$sources}
read_sdc $sdc
synthesize
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
report_worst_slack > $out_dir/timing.rpt
report_checks -group_count 20 -format end >> $out_dir/timing.rpt
report_checks -to [all_registers -data_pins] -group_count 20 -format end >> $out_dir/timing.rpt
report_checks >> $out_dir/timing.rpt
TCL

echo "[synth] $top at the slow corner, reports in $out_dir"
export TMPDIR=/tmp
gatesyn "$out_dir/synth.tcl" 2>&1 | tee "$out_dir/synth.log"
slack=$(awk '/^worst slack/ {print $3}' "$out_dir/timing.rpt")
cells=$(awk '/ cells$/ {print $1; exit}' "$out_dir/cells.rpt")
if [ -z "$slack" ] || [ -z "$cells" ]; then
  echo "FAIL synthesis reports are missing a worst slack or a cell count"
  exit 1
fi
echo "[synth] $top: worst slack $slack ps, $cells cells"
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "FAIL $top misses the clock by $slack ps"
  exit 1
fi
echo "PASS $top meets the clock"
