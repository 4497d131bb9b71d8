#!/usr/bin/env bash
# Run every registered test and summarize
set -u
mkdir -p build/logs
known=dv/known_failures.txt
passed=0
failed=0
known_failed=0
unexpected_pass=()
failures=()
for t in "$@"; do
  log=build/logs/$t.log
  printf 'test %-40s ' "$t"
  start=$(date +%s)
  if make --no-print-directory "run-$t" >"$log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  secs=$(( $(date +%s) - start ))
  is_known=0
  if [ -f "$known" ] && grep -q "^$t\b" "$known"; then
    is_known=1
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    echo "passed (${secs}s)"
    [ "$is_known" = 1 ] && unexpected_pass+=("$t")
  elif [ "$is_known" = 1 ]; then
    known_failed=$((known_failed + 1))
    echo "failed, known issue (${secs}s)"
  else
    failed=$((failed + 1))
    failures+=("$t")
    echo "FAILED (${secs}s), log in $log"
    tail -n 20 "$log" | sed 's/^/    /'
  fi
done
for t in "${unexpected_pass[@]}"; do
  echo "note: $t is listed in $known but passed"
done
echo "$passed passed, $((failed + known_failed)) failed ($known_failed of them known issues listed in $known)"
[ "$failed" -eq 0 ]
