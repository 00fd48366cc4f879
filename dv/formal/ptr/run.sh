#!/usr/bin/env bash
# Prove one pointer table and report its verdict
# Usage: dv/formal/ptr/run.sh llr|psum OUT_DIR
set -u
table=${1:?table name, llr or psum}
out_dir=${2:-build/ptr/formal_$table}
here=$(cd "$(dirname "$0")" && pwd)
cd "$here/../../.." || exit 1
mkdir -p "$(dirname "$out_dir")"
depth=$(sed -n 's/^depth *//p' "$here/$table.sby")
echo "[formal] $table pointer table: k-induction at depth $depth, MAX_L = 4, work folder $out_dir"
export TMPDIR=/tmp
sby -f -d "$out_dir" "$here/$table.sby"
rc=$?
status=$(cat "$out_dir/status" 2>/dev/null)
echo "[formal] $table pointer table: status '${status:-none}', exit $rc"
if [ $rc -eq 0 ] && [ "${status%% *}" = "PASS" ]; then
  echo "PASS formal-ptr-$table: no live path reads a slot overwritten since its clone, k-induction depth $depth"
else
  echo "FAIL formal-ptr-$table: proof not passed"
  exit 1
fi
