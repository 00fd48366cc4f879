#!/usr/bin/env bash
# Prove one pointer table or the partial-sum stores and report the verdict
# Usage: dv/formal/ptr/run.sh llr|psum|walk|store|store-cover OUT_DIR
set -u
table=${1:?check name, llr, psum, walk, store or store-cover}
out_dir=${2:-build/ptr/formal_$table}
here=$(cd "$(dirname "$0")" && pwd)
cd "$here/../../.." || exit 1
export TMPDIR=/tmp

# Name each check, its tasks and what passing shows
sby_name=$table
case $table in
  llr|psum) name=formal-ptr-$table; tasks=""
    what="no live path reads a slot overwritten since its clone" ;;
  walk) name=formal-ptr-llr-node; tasks="prove cover"
    what="every read of a node walk, through the table as it will be, finds a level written in this codeword and the path's own copy of it" ;;
  store) name=formal-psum-store; tasks="prove"
    what="every combine chunk is the codes XOR the rows each path reads through Q, a flagged level as zero" ;;
  store-cover) name=formal-psum-store-cover; tasks="cover"; sby_name=store
    what="reads of every stored level, of flagged levels and of copied rows reached" ;;
  *) echo "FAIL formal-ptr: unknown check '$table'"; exit 1 ;;
esac

# Run one sby task and list the covers it reached
verdict=0
summary=""
run_task() {
  local task=$1 dir=$2 kind depth rc status start secs
  if [ -n "$task" ]; then
    depth=$(sed -n "s/^$task: depth *//p" "$here/$sby_name.sby")
    kind=$(sed -n "s/^$task: mode *//p" "$here/$sby_name.sby")
  else
    depth=$(sed -n 's/^depth *//p' "$here/$sby_name.sby")
    kind=$(sed -n 's/^mode *//p' "$here/$sby_name.sby")
  fi
  if [ -z "$depth" ] || [ -z "$kind" ]; then
    echo "[formal] $name: no mode or depth for task '${task:-default}' in $sby_name.sby"
    verdict=1
    return
  fi
  case $kind in
    prove) summary="$summary, k-induction depth $depth" ;;
    bmc) summary="$summary, bounded to $depth cycles from reset" ;;
    cover) summary="$summary, covers reached within $depth cycles" ;;
  esac
  echo "[formal] $name ${task:-$kind}: $kind at depth $depth, MAX_L = 4, work folder $dir"
  mkdir -p "$(dirname "$dir")"
  start=$(date +%s)
  sby -f -d "$dir" "$here/$sby_name.sby" $task
  rc=$?
  secs=$(( $(date +%s) - start ))
  status=$(cat "$dir/status" 2>/dev/null)
  echo "[formal] $name ${task:-$kind}: status '${status:-none}', exit $rc, ${secs} s"
  if [ "$kind" = cover ]; then
    grep -h "Reached cover statement in step" "$dir/logfile.txt" 2>/dev/null |
      sed 's/^.*engine_0: ## *[0-9:]* */[formal] /'
  fi
  if [ $rc -ne 0 ] || [ "${status%% *}" != "PASS" ]; then
    verdict=1
  fi
}

if [ -z "$tasks" ]; then
  run_task "" "$out_dir"
else
  for task in $tasks; do
    run_task "$task" "$out_dir/$task"
  done
fi

if [ $verdict -eq 0 ]; then
  echo "PASS $name: $what$summary"
  exit 0
fi
echo "FAIL $name: check not passed"
exit 1
