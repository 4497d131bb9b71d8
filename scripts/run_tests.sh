#!/usr/bin/env bash
# Run every registered test and summarize
set -u
mkdir -p build/logs
known=dv/known_failures.txt
jobs=${TEST_JOBS:-$(nproc)}

# Run one test and record its result
run_test() {
  local t=$1 log=build/logs/$1.log start secs result
  start=$(date +%s)
  if make --no-print-directory "run-$t" >"$log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  secs=$(($(date +%s) - start))
  echo "$result $secs" >"build/logs/$t.result"
  printf 'test %-40s %s (%ss)\n' "$t" "$result" "$secs"
}
export -f run_test

# Build each area once with its first test, then run the rest side by side
rm -f build/logs/*.result
echo "tests: $# tests, $jobs at a time"
areas=$(for t in "$@"; do echo "${t%%_*}"; done | sort -u)
for area in $areas; do
  (
    members=()
    for t in "$@"; do
      [ "${t%%_*}" = "$area" ] && members+=("$t")
    done
    run_test "${members[0]}"
    printf '%s\n' "${members[@]:1}" | grep . | xargs -r -P "$jobs" -I{} bash -c 'run_test {}'
  ) &
done
wait

# Summarize in the registered order
passed=0
failed=0
known_failed=0
for t in "$@"; do
  result=missing
  [ -f "build/logs/$t.result" ] && read -r result _ <"build/logs/$t.result"
  is_known=0
  if [ -f "$known" ] && grep -q "^$t\b" "$known"; then
    is_known=1
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    [ "$is_known" = 1 ] && echo "note: $t is listed in $known but passed"
  elif [ "$is_known" = 1 ]; then
    known_failed=$((known_failed + 1))
    echo "known failure: $t"
  else
    failed=$((failed + 1))
    echo "FAILED: $t ($result), log in build/logs/$t.log"
    tail -n 15 "build/logs/$t.log" | sed 's/^/    /'
  fi
done
echo "$passed passed, $((failed + known_failed)) failed ($known_failed of them known issues listed in $known)"
[ "$failed" -eq 0 ]
