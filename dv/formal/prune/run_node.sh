#!/usr/bin/env bash
# Prove the pruner with node steps, reach its covers and report the verdict
# Usage: dv/formal/prune/run_node.sh OUT_DIR
set -u
out_dir=${1:-build/prune/formal_node}
here=$(cd "$(dirname "$0")" && pwd)
cd "$here/../../.." || exit 1
mkdir -p "$out_dir"
name=formal-prune-node
sby_file=$here/prune_node.sby
verdict=0
export TMPDIR=/tmp

for task in prove cover; do
  depth=$(sed -n "s/^$task: depth *//p" "$sby_file")
  if [ -z "$depth" ]; then
    echo "FAIL $name: no depth for task $task in prune_node.sby"
    exit 1
  fi
  echo "[formal] $name $task: depth $depth, MAX_L = 4, work folder $out_dir/$task"
  start=$(date +%s)
  sby -f -d "$out_dir/$task" "$sby_file" "$task"
  rc=$?
  secs=$(( $(date +%s) - start ))
  status=$(cat "$out_dir/$task/status" 2>/dev/null)
  echo "[formal] $name $task: status '${status:-none}', exit $rc, ${secs} s"

  # List the step at which every cover was first reached
  if [ "$task" = cover ]; then
    grep -h "Reached cover statement in step" "$out_dir/$task/logfile.txt" 2>/dev/null |
      sed 's/^.*engine_0: ## *[0-9:]* */[formal] /'
  fi
  if [ $rc -ne 0 ] || [ "${status%% *}" != "PASS" ]; then
    verdict=1
  fi
done

if [ $verdict -eq 0 ]; then
  echo "PASS $name: leaf and node steps against the metric, survivor, bit and live-count rules, k-induction depth 6, tie and saturation covers reached"
  exit 0
fi
echo "FAIL $name: proof or cover not passed"
exit 1
