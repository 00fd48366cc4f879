#!/usr/bin/env bash
# Run the prune proof and report its verdict
# Usage: dv/formal/prune/run.sh OUT_DIR
set -u
out_dir=${1:-build/prune/formal}
here=$(cd "$(dirname "$0")" && pwd)
cd "$here/../../.." || exit 1
mkdir -p "$(dirname "$out_dir")"
echo "[formal] prune: k-induction at depth 4, MAX_L = 4, work folder $out_dir"
export TMPDIR=/tmp
sby -f -d "$out_dir" "$here/prune.sby"
rc=$?
status=$(cat "$out_dir/status" 2>/dev/null)
echo "[formal] prune: status '${status:-none}', exit $rc"
if [ $rc -eq 0 ] && [ "${status%% *}" = "PASS" ]; then
  echo "PASS formal-prune: filter and slot assignment proved by k-induction, depth 4"
else
  echo "FAIL formal-prune: proof not passed"
  exit 1
fi
