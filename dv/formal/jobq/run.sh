#!/usr/bin/env bash
# Run one job-queue check and report its verdict
# Usage: dv/formal/jobq/run.sh bmc|small|found|deep|cover OUT_DIR
set -u
task=${1:?task name, bmc, small, found, deep or cover}
out_dir=${2:-build/jobq/formal_$task}
here=$(cd "$(dirname "$0")" && pwd)
cd "$here/../../.." || exit 1
mkdir -p "$(dirname "$out_dir")"
case $task in
  bmc) name=formal-jobq
    what="one record per posted job in index order with its own tag, dispatch once and never after a found abort, record after the engine's answer, bounded progress, abort reports, free contexts claimed, each job's own ADAPT and retry flags" ;;
  small) name=formal-jobq-small
    what="the checks of formal-jobq without the downlink side, where no search is offered and every search record is INVALID, FETCH_ERR or ABORTED" ;;
  found) name=formal-jobq-found
    what="a job whose abort was found completes ABORTED" ;;
  deep) name=formal-jobq-deep
    what="bounded progress of answered jobs, with memory bounded and without" ;;
  cover) name=formal-jobq-cover
    what="two records per ring and ABORTED records of a waiting and a running job in one trace, a record with both retry flags, retry flags cleared by an abort, and an OK and an INVALID search record in one trace" ;;
  *) echo "FAIL formal-jobq: unknown task '$task'"; exit 1 ;;
esac
depth=$(sed -n "s/^$task: depth *//p" "$here/jobq.sby")
if [ -z "$depth" ]; then
  echo "FAIL $name: no depth for task $task in jobq.sby"
  exit 1
fi
echo "[formal] $name: depth $depth, rings 0 and 1 of 4 entries, work folder $out_dir"
export TMPDIR=/tmp
start=$(date +%s)
sby -f -d "$out_dir" "$here/jobq.sby" "$task"
rc=$?
secs=$(( $(date +%s) - start ))
status=$(cat "$out_dir/status" 2>/dev/null)
echo "[formal] $name: status '${status:-none}', exit $rc, ${secs} s"

# List the step at which every cover was first reached
if [ "$task" = cover ]; then
  grep -h -E "Reached cover statement|reachable at bound" "$out_dir/logfile.txt" 2>/dev/null |
    sed 's/^.*engine_0: */[formal] /'
fi
if [ $rc -eq 0 ] && [ "${status%% *}" = "PASS" ]; then
  echo "PASS $name: $what, depth $depth"
  exit 0
fi

# Replay a counterexample into a waveform, since the solver replay is slow
if [ -f "$out_dir/engine_0/trace.aiw" ]; then
  echo "[formal] $name: writing $out_dir/engine_0/trace.vcd"
  (cd "$out_dir" && yosys-witness aiw2yw engine_0/trace.aiw model/design_aiger.ywa engine_0/trace_aiw.yw) &&
  (cd "$out_dir/model" && sed -n '/^write_aiger/q;p' design_aiger.ys >replay.ys &&
    echo "sim -r ../engine_0/trace_aiw.yw -vcd ../engine_0/trace.vcd -hdlname" >>replay.ys &&
    yosys -q replay.ys)
fi
echo "FAIL $name: check not passed"
exit 1
