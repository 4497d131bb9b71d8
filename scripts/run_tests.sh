#!/usr/bin/env bash
# Test builds, runs, summary and coverage
set -u
logs=build/logs
cov=build/cov
known=dv/known_failures.txt
test_timeout=${TEST_TIMEOUT:-1800}
TIMEFORMAT='%R %U %S'
mkdir -p "$logs"

# Run a command under bash's time, logging to $1; print the wall and CPU seconds
timed() {
  local log=$1 rc
  shift
  { time "$@" >"$log" 2>&1; } 2>"$log.time"
  rc=$?
  timing=$(tail -n 1 "$log.time" | awk '{ printf "%.0fs, %.0f CPU-s", $1, $2 + $3 }')
  return $rc
}

# Build every simulator of one area before its tests start
build_area() {
  local area=$1 result=fail
  shift
  if [ "$#" = 0 ]; then
    echo "test: build of $area FAILED, no simulator named"
  elif timed "$logs/build_$area.log" make --no-print-directory --output-sync=none "$@"; then
    result=pass
    echo "test: built $area ($timing)"
  else
    echo "test: build of $area FAILED, log in $logs/build_$area.log"
  fi
  echo $result >"$logs/build_$area.result"
}

# Run one test under a time limit, which also writes its coverage data
run_one() {
  local t=$1 area=${1%%_*} log=$logs/$1.log result=pass rc
  rm -f "$logs/$t.result" "$cov/data/$t.dat"
  timing="0s, 0 CPU-s"
  if [ "$(cat "$logs/build_$area.result" 2>/dev/null)" = fail ]; then
    echo "build of $area failed, log in $logs/build_$area.log" >"$log"
    result=fail
  else
    timed "$log" timeout "$test_timeout" make --no-print-directory --output-sync=none "run-$t"
    rc=$?
    [ $rc = 124 ] && echo "time-out after ${test_timeout}s" >>"$log"
    [ $rc = 0 ] || result=fail
  fi
  echo "$result" >"$logs/$t.result"
  printf 'test %-40s %s (%s)\n' "$t" "$result" "$timing"
}

# Summarize in the registered order
summary() {
  local t result passed=0 failed=0 known_failed=0
  [ "$#" -gt 0 ] || echo "test: FAIL no tests registered"
  for t in "$@"; do
    result=$(cat "$logs/$t.result" 2>/dev/null || echo missing)
    if [ "$result" = pass ]; then
      passed=$((passed + 1))
      grep -q "^$t\b" "$known" && echo "note: $t is listed in $known but passed"
    elif grep -q "^$t\b" "$known"; then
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

# Merge the data of the given tests, which must all have passed, and score the RTL
coverage() {
  local t failed=0 data=()
  [ -z "${COV_UNBUILT:-}" ] || { echo "coverage: FAIL no simulator and no exclusion for areas: $COV_UNBUILT"; failed=1; }
  for t in "$@"; do
    if [ "$(cat "$logs/$t.result" 2>/dev/null)" != pass ]; then
      echo "coverage: $t FAILED or did not run, log in $logs/$t.log"
      failed=$((failed + 1))
    elif [ ! -s "$cov/data/$t.dat" ]; then
      echo "coverage: $t FAILED, passed but wrote no coverage data"
      failed=$((failed + 1))
    else
      data+=("$cov/data/$t.dat")
    fi
  done
  echo "coverage: merging ${#data[@]} data files of $# tests"
  [ ${#data[@]} -gt 0 ] || { echo "coverage: FAIL no coverage data"; return 1; }
  rm -rf "$cov/annotate"
  verilator_coverage --write "$cov/merged.dat" "${data[@]}" &&
    verilator_coverage --write-info "$cov/merged.info" "$cov/merged.dat" &&
    verilator_coverage --annotate "$cov/annotate" --annotate-min 1 "$cov/merged.dat" >/dev/null ||
    return 1
  python3 dv/cov/cov_report.py "$cov/merged.dat" rtl/nd_rach.f dv/cov/exclusions.txt dv/cov \
    "${COV_TARGET:-90}" | tee "$cov/summary.txt"
  [ "${PIPESTATUS[0]}" -eq 0 ] && [ "$failed" -eq 0 ]
}

mode=${1:-}
shift || true
case $mode in
  build) build_area "$@" ;;
  one) run_one "$1" ;;
  summary) summary "$@" ;;
  coverage) coverage "$@" ;;
  *)
    echo "usage: $0 build <area> <simulator>... | one <test> | summary <test>... | coverage <test>..."
    exit 2
    ;;
esac
