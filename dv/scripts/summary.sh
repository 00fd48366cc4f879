#!/usr/bin/env bash
# Summarize test results; known failures do not fail the run
# Usage: summary.sh RESULT_DIR KNOWN_LIST EXPECTED_NAMES...
set -u
result_dir=$1
known=$2
shift 2
passed=0
failed=0
known_failed=0
for name in "$@"; do
  if [ -f "$result_dir/$name.pass" ]; then
    passed=$((passed + 1))
    if grep -q -x "$name" "$known" 2>/dev/null; then
      echo "[summary] $name passes but is listed as a known failure"
    fi
  elif [ -f "$result_dir/$name.fail" ] && grep -q -x "$name" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "[summary] $name: known failure"
  else
    failed=$((failed + 1))
    echo "[summary] $name: FAILED or did not run"
  fi
done
echo "[summary] $known_failed known failures (see doc/known_issues.rst)"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
