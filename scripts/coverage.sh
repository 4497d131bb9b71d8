#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL
set -u -o pipefail
cd "$(dirname "$0")/.."
root=$PWD
out=$root/build/cov
target=${COV_TARGET:-90}
jobs=${COV_JOBS:-4}
test_timeout=${COV_TEST_TIMEOUT:-3600}
exclusions=dv/cov/exclusions.txt
mk="make --no-print-directory -f $root/Makefile -f $root/mk/checks.mk"
cover_sources=$(echo "$root"/dv/cov/*.sv)
coverage_flags="--coverage-line --coverage-user"

# Start from empty data
mkdir -p "$out"
rm -rf "$out/dat" "$out/run" "$out/logs" "$out/merged.dat" "$out/merged.info" "$out/annotate"
mkdir -p "$out/dat" "$out/run" "$out/logs"
status=0

excluded() {
  awk -v kind="$1" -v name="$2" '$1 == kind && $2 == name && NF >= 3 { found = 1 } END { exit !found }' \
    "$exclusions"
}

query() {
  $mk -s "${@:2}" "cov-print-$1"
}

# List the test areas
areas=()
for fragment in dv/*/tests.mk; do
  area=$(basename "$(dirname "$fragment")")
  if [ -n "${COV_AREAS:-}" ] && [[ " $COV_AREAS " != *" $area "* ]]; then
    continue
  fi
  upper=$(echo "$area" | tr a-z- A-Z_)
  sim=$(query "${upper}_SIM")
  if [ -n "$sim" ]; then
    areas+=("$area")
  elif excluded area "$area"; then
    echo "coverage: area $area skipped, listed in $exclusions"
  else
    echo "coverage: FAIL area $area has no ${upper}_SIM Verilator build and no exclusion"
    status=1
  fi
done
all_tests=$(query TESTS)

# Build every area with coverage into its own folder
build_area() {
  local area=$1 upper sims sim source extra overrides
  upper=$(echo "$area" | tr a-z- A-Z_)
  overrides=("${upper}_BUILD=$out/$area")
  sims=$(query_vars "$upper" "${overrides[@]}")
  extra="$cover_sources $root/dv/cov/nd_cov_write.cpp"

  # Rebuild when a cover-point file changed, because the area's rule does not know them
  for sim in $sims; do
    for source in $extra; do
      [ "$source" -nt "$sim" ] && rm -f "$sim"
    done
  done

  echo "coverage: building $area ("$sims")"
  if $mk "${overrides[@]}" VERILATOR="verilator $coverage_flags $extra" $sims \
      >"$out/logs/build_$area.log" 2>&1; then
    echo "coverage: built $area"
  else
    echo "coverage: FAIL build of $area, log in $out/logs/build_$area.log"
    tail -n 15 "$out/logs/build_$area.log" | sed 's/^/    /'
    return 1
  fi
}

query_vars() {
  local upper=$1
  shift
  local name
  for name in $($mk -s "$@" cov-print-vars-$upper); do
    query "$name" "$@"
  done
}
export -f build_area query query_vars
export root out mk cover_sources coverage_flags

# Run one test in its own folder, so that its coverage.dat is not shared
run_test() {
  local test=$1 area upper sims farm entry old rc start
  area=${test%%_*}
  upper=$(echo "$area" | tr a-z- A-Z_)
  sims=$(query_vars "$upper" "${upper}_BUILD=$out/$area")
  farm=$out/run/$test
  mkdir -p "$farm/build"
  for entry in "$root"/*; do
    [ "$(basename "$entry")" = build ] || ln -sfn "$entry" "$farm/$(basename "$entry")"
  done
  old=()
  for entry in $sims; do old+=(-o "$entry"); done
  start=$(date +%s)
  timeout "$test_timeout" make --no-print-directory -C "$farm" -f "$root/Makefile" \
    "${upper}_BUILD=$out/$area" "${old[@]}" "run-$test" >"$out/logs/$test.log" 2>&1
  rc=$?
  if [ -f "$farm/coverage.dat" ]; then
    mv "$farm/coverage.dat" "$out/dat/$test.dat"
  fi
  if [ $rc -eq 0 ] && [ -f "$out/dat/$test.dat" ]; then
    echo "coverage: $test passed ($(($(date +%s) - start))s)"
  elif [ $rc -eq 124 ]; then
    echo "coverage: $test FAILED, time-out after ${test_timeout}s"
  elif [ $rc -ne 0 ]; then
    echo "coverage: $test FAILED (exit $rc), log in $out/logs/$test.log"
  else
    echo "coverage: $test FAILED, passed but wrote no coverage data"
  fi
}
export -f run_test
export test_timeout

# Build the areas three at a time
built=()
for area in "${areas[@]}"; do
  echo "$area"
done | xargs -P 3 -I{} bash -c 'build_area {}' | tee "$out/logs/builds.txt"
for area in "${areas[@]}"; do
  if grep -qx "coverage: built $area" "$out/logs/builds.txt"; then
    built+=("$area")
  else
    status=1
  fi
done

# Run the tests of every built area
tests=()
for test in $all_tests; do
  area=${test%%_*}
  if excluded test "$test"; then
    echo "coverage: $test skipped, listed in $exclusions"
  elif [[ " ${built[*]} " == *" $area "* ]]; then
    tests+=("$test")
  elif [[ " ${areas[*]} " == *" $area "* ]]; then
    echo "coverage: $test FAILED, area $area did not build"
    status=1
  fi
done
echo "coverage: running ${#tests[@]} tests, $jobs at a time"
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_test {}' \
  | tee "$out/logs/runs.txt"
failed=$(grep -c 'FAILED' "$out/logs/runs.txt")
echo "coverage: $((${#tests[@]} - failed)) tests passed, $failed failed"
[ "$failed" -eq 0 ] || status=1

# Merge the data files
shopt -s nullglob
data=("$out"/dat/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: FAIL no coverage data"
  exit 1
fi
echo "coverage: merging ${#data[@]} data files"
verilator_coverage --write "$out/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" >/dev/null || exit 1

# Score the RTL against the target
python3 dv/cov/cov_report.py "$out/merged.dat" rtl/nd_rach.f "$exclusions" dv/cov "$target" \
  | tee "$out/summary.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1
echo "coverage: summary in $out/summary.txt, annotated sources in $out/annotate"
exit $status
