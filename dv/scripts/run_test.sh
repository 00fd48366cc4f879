#!/usr/bin/env bash
# Run one test command and record its result
# Usage: run_test.sh NAME RESULT_DIR -- COMMAND...
set -u
name=$1
result_dir=$2
shift 3
mkdir -p "$result_dir"
log="$result_dir/$name.log"
rm -f "$result_dir/$name.pass" "$result_dir/$name.fail"
echo "[test] $name: running"
start=$(date +%s)
"$@" >"$log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))
# Catch a run that exits 0 but reports an error or never reports a pass
if [ $rc -eq 0 ] && grep -q -E "^(FAIL|ERROR)|%Error|Assertion failed|\\\$error" "$log"; then
  rc=1
fi
if [ $rc -eq 0 ] && ! grep -q -E "^PASS" "$log"; then
  echo "no PASS line in log" >>"$log"
  rc=1
fi
if [ $rc -eq 0 ]; then
  touch "$result_dir/$name.pass"
  echo "[test] $name: PASS (${secs}s)"
else
  touch "$result_dir/$name.fail"
  echo "[test] $name: FAIL (${secs}s), log $log"
  tail -n 20 "$log" | sed 's/^/    /'
fi
exit 0
