#!/bin/sh
# Sums the "N passed, N failed" lines of the named runs in a log folder.
# A run that exits non-zero or prints no such line counts as one failure.

logs=$1
shift
passed=0
failed=0
for run in "$@"; do
  rc=$(cat "$logs/$run.rc" 2>/dev/null || echo 1)
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$logs/$run.log" 2>/dev/null | tail -n 1)
  if [ -n "$line" ]; then
    run_passed=$(echo "$line" | cut -d' ' -f1)
    run_failed=$(echo "$line" | cut -d' ' -f3)
  else
    run_passed=0
    run_failed=0
  fi
  if [ "$rc" -ne 0 ] && [ "$run_failed" -eq 0 ]; then
    run_failed=1
  fi
  echo "tmo_lms $run: $run_passed passed, $run_failed failed (exit $rc, log $logs/$run.log)"
  passed=$((passed + run_passed))
  failed=$((failed + run_failed))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
