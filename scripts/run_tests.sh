#!/usr/bin/env bash
# Test builds, runs and summary
set -u
logs=build/logs
known=dv/known_failures.txt
test_timeout=${TEST_TIMEOUT:-1800}
TIMEFORMAT='%R %U %S'
mkdir -p "$logs"

# Print the wall and CPU seconds that bash's time wrote to a file
timing() {
  awk '{ printf "%.0fs, %.0f CPU-s", $1, $2 + $3 }' "$1"
}

# Build every simulator of one area before its tests start
build_area() {
  local area=$1 log=$logs/build_$1.log rc
  shift
  rm -f "$logs/build_$area.result"
  if [ "$#" = 0 ]; then
    echo "fail" >"$logs/build_$area.result"
    echo "test: build of $area FAILED, no simulator named"
    return
  fi
  { time make --no-print-directory --output-sync=none "$@" >"$log" 2>&1; } 2>"$log.time"
  rc=$?
  if [ "$rc" = 0 ]; then
    echo "pass" >"$logs/build_$area.result"
    echo "test: built $area ($(timing "$log.time"))"
  else
    echo "fail" >"$logs/build_$area.result"
    echo "test: build of $area FAILED, log in $log"
  fi
}

# Run one test under a time limit
run_one() {
  local t=$1 area=${1%%_*} log=$logs/$1.log result rc
  rm -f "$logs/$t.result"
  echo "0 0 0" >"$log.time"
  if [ "$(cat "$logs/build_$area.result" 2>/dev/null)" = fail ]; then
    echo "build of $area failed, log in $logs/build_$area.log" >"$log"
    result=fail
  else
    { time timeout "$test_timeout" make --no-print-directory --output-sync=none "run-$t" \
      >"$log" 2>&1; } 2>"$log.time"
    rc=$?
    result=pass
    if [ "$rc" = 124 ]; then
      echo "time-out after ${test_timeout}s" >>"$log"
      result=fail
    elif [ "$rc" != 0 ]; then
      result=fail
    fi
  fi
  echo "$result $(awk '{ printf "%.0f", $1 }' "$log.time")" >"$logs/$t.result"
  printf 'test %-40s %s (%s)\n' "$t" "$result" "$(timing "$log.time")"
}

# Summarize in the registered order
summary() {
  local t result is_known passed=0 failed=0 known_failed=0
  [ "$#" -gt 0 ] || echo "test: FAIL no tests registered"
  for t in "$@"; do
    result=missing
    [ -f "$logs/$t.result" ] && read -r result _ <"$logs/$t.result"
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
      echo "FAILED: $t ($result), log in $logs/$t.log"
      [ -f "$logs/$t.log" ] && tail -n 15 "$logs/$t.log" | sed 's/^/    /'
    fi
  done
  echo "$passed passed, $((failed + known_failed)) failed ($known_failed of them known issues listed in $known)"
  [ "$failed" -eq 0 ] && [ "$#" -gt 0 ]
}

mode=${1:-}
shift || true
case $mode in
  build) build_area "$@" ;;
  one) run_one "$1" ;;
  summary) summary "$@" ;;
  *)
    echo "usage: $0 build <area> <simulator>... | one <test> | summary <test>..."
    exit 2
    ;;
esac
