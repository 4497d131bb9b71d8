#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL
set -u -o pipefail
cd "$(dirname "$0")/.."
root=$PWD
out=$root/build/cov
target=${COV_TARGET:-90}
test_timeout=${COV_TEST_TIMEOUT:-3600}
exclusions=dv/cov/exclusions.txt
mk="make --no-print-directory --output-sync=none -f $root/Makefile -f $root/mk/checks.mk"
cover_sources=$(echo "$root"/dv/cov/*.sv)
coverage_flags="--coverage-line --coverage-user"

TIMEFORMAT='%R %U %S'

# Print the wall and CPU seconds that bash's time wrote to a file
timing() {
  tail -n 1 "$1" | awk '{ printf "%.0fs, %.0f CPU-s", $1, $2 + $3 }'
}

excluded() {
  awk -v kind="$1" -v name="$2" '$1 == kind && $2 == name && NF >= 3 { found = 1 } END { exit !found }' \
    "$exclusions"
}

query() {
  $mk -s "${@:2}" "cov-print-$1"
}

upper_name() {
  echo "$1" | tr a-z- A-Z_
}

# List the simulators of an area built into the coverage folder
query_vars() {
  local upper=$1
  shift
  local name
  for name in $($mk -s "$@" cov-print-vars-$upper); do
    query "$name" "$@"
  done
}

# Start from empty data
start() {
  rm -rf "$out/dat" "$out/run" "$out/logs" "$out/merged.dat" "$out/merged.info" "$out/annotate" \
    "$out/summary.txt"
  mkdir -p "$out/dat" "$out/run" "$out/logs"
}

# Build one area with coverage into its own folder
build_area() {
  local area=$1 upper sims sim source extra
  upper=$(upper_name "$area")
  sims=$(query_vars "$upper" "${upper}_BUILD=$out/$area")
  extra="$cover_sources $root/dv/cov/nd_cov_write.cpp"
  rm -f "$out/logs/build_$area.result"

  # Rebuild when a cover-point file changed, because the area's rule does not know them
  for sim in $sims; do
    for source in $extra; do
      [ "$source" -nt "$sim" ] && rm -f "$sim"
    done
  done

  # Refuse a simulator outside the coverage folder, which would overwrite the plain build
  for sim in $sims; do
    if [[ $sim != "$out/$area/"* ]]; then
      echo "coverage: FAIL $sim of area $area is not placed under ${upper}_BUILD" \
        | tee "$out/logs/build_$area.log"
      echo fail >"$out/logs/build_$area.result"
      return
    fi
  done

  if [ -z "$sims" ]; then
    echo "coverage: FAIL area $area has no ${upper}_SIM Verilator build" | tee "$out/logs/build_$area.log"
    echo fail >"$out/logs/build_$area.result"
  elif { time $mk "${upper}_BUILD=$out/$area" VERILATOR="verilator $coverage_flags $extra" $sims \
      >"$out/logs/build_$area.log" 2>&1; } 2>"$out/logs/build_$area.time"; then
    echo "coverage: built $area ($(timing "$out/logs/build_$area.time"))"
    echo pass >"$out/logs/build_$area.result"
  else
    echo "coverage: FAIL build of $area, log in $out/logs/build_$area.log"
    tail -n 15 "$out/logs/build_$area.log" | sed 's/^/    /'
    echo fail >"$out/logs/build_$area.result"
  fi
}

# Run one test in its own folder, so that its coverage.dat is not shared
run_test() {
  local test=$1 area upper sims farm entry old rc line
  area=${test%%_*}
  upper=$(upper_name "$area")
  rm -f "$out/logs/$test.result"
  if [ "$(cat "$out/logs/build_$area.result" 2>/dev/null)" != pass ]; then
    line="coverage: $test FAILED, area $area did not build"
    echo "$line" | tee "$out/logs/$test.result"
    return
  fi

  sims=$(query_vars "$upper" "${upper}_BUILD=$out/$area")
  farm=$out/run/$test
  rm -rf "$farm"
  mkdir -p "$farm/build"
  for entry in "$root"/*; do
    [ "$(basename "$entry")" = build ] || ln -sfn "$entry" "$farm/$(basename "$entry")"
  done
  old=()
  for entry in $sims; do old+=(-o "$entry"); done
  { time timeout "$test_timeout" make --no-print-directory --output-sync=none -C "$farm" \
    -f "$root/Makefile" "${upper}_BUILD=$out/$area" "${old[@]}" "run-$test" \
    >"$out/logs/$test.log" 2>&1; } 2>"$out/logs/$test.time"
  rc=$?
  if [ -f "$farm/coverage.dat" ]; then
    mv "$farm/coverage.dat" "$out/dat/$test.dat"
  fi
  if [ $rc -eq 0 ] && [ -f "$out/dat/$test.dat" ]; then
    line="coverage: $test passed ($(timing "$out/logs/$test.time"))"
  elif [ $rc -eq 124 ]; then
    line="coverage: $test FAILED, time-out after ${test_timeout}s"
  elif [ $rc -ne 0 ]; then
    line="coverage: $test FAILED (exit $rc), log in $out/logs/$test.log"
  else
    line="coverage: $test FAILED, passed but wrote no coverage data"
  fi
  echo "$line" | tee "$out/logs/$test.result"
}

# Check every area and test, then merge and score
report() {
  local status=0 fragment area upper test result failed=0 ran=0
  for fragment in dv/*/tests.mk; do
    area=$(basename "$(dirname "$fragment")")
    if [ -n "${COV_AREAS:-}" ] && [[ " $COV_AREAS " != *" $area "* ]]; then
      continue
    fi
    upper=$(upper_name "$area")
    if [ -n "$(query "${upper}_SIM")" ]; then
      [ "$(cat "$out/logs/build_$area.result" 2>/dev/null)" = pass ] || {
        echo "coverage: FAIL area $area was not built"
        status=1
      }
    elif excluded area "$area"; then
      echo "coverage: area $area skipped, listed in $exclusions"
    else
      echo "coverage: FAIL area $area has no ${upper}_SIM Verilator build and no exclusion"
      status=1
    fi
  done

  # Count the runs, and fail a test that should have run and did not
  for test in "$@"; do
    area=${test%%_*}
    if [ -n "${COV_AREAS:-}" ] && [[ " $COV_AREAS " != *" $area "* ]]; then
      continue
    fi
    if excluded test "$test"; then
      echo "coverage: $test skipped, listed in $exclusions"
      continue
    fi
    excluded area "$area" && continue
    ran=$((ran + 1))
    result=$(cat "$out/logs/$test.result" 2>/dev/null)
    if [ -z "$result" ]; then
      echo "coverage: $test FAILED, not run"
      failed=$((failed + 1))
    elif [[ $result == *FAILED* ]]; then
      echo "$result"
      failed=$((failed + 1))
    fi
  done
  echo "coverage: $((ran - failed)) tests passed, $failed failed"
  [ "$failed" -eq 0 ] || status=1

  # Merge the data files
  shopt -s nullglob
  local data=("$out"/dat/*.dat)
  if [ ${#data[@]} -eq 0 ]; then
    echo "coverage: FAIL no coverage data"
    return 1
  fi
  echo "coverage: merging ${#data[@]} data files"
  verilator_coverage --write "$out/merged.dat" "${data[@]}" || return 1
  verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || return 1
  verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" >/dev/null || return 1

  # Score the RTL against the target
  python3 dv/cov/cov_report.py "$out/merged.dat" rtl/nd_rach.f "$exclusions" dv/cov "$target" \
    | tee "$out/summary.txt"
  [ "${PIPESTATUS[0]}" -eq 0 ] || status=1
  echo "coverage: summary in $out/summary.txt, annotated sources in $out/annotate"
  return $status
}

mode=${1:-}
shift || true
case $mode in
  start) start ;;
  build) build_area "$1" ;;
  run) run_test "$1" ;;
  report) report "$@" ;;
  *)
    echo "usage: $0 start | build <area> | run <test> | report <test>..."
    exit 2
    ;;
esac
