dir=$1
pass=0
fail=0
for status_file in "$dir"/*.rc; do
  run=$(basename "$status_file" .rc)
  status=$(cat "$status_file")
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/$run.log" 2>/dev/null | tail -n 1)
  # A run that printed no result, or ended with a non-zero status, fails.
  if [ -z "$line" ]; then
    echo "$run: no result, exit status $status"
    fail=$((fail + 1))
    continue
  fi
  run_pass=${line%% passed*}
  run_fail=${line#*, }
  run_fail=${run_fail%% failed*}
  if [ "$status" != 0 ] && [ "$run_fail" = 0 ]; then
    run_fail=1
  fi
  echo "$run: $run_pass passed, $run_fail failed (exit status $status)"
  pass=$((pass + run_pass))
  fail=$((fail + run_fail))
done
echo "$pass passed, $fail failed"
[ "$fail" = 0 ]
