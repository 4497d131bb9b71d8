#!/usr/bin/env bash
# Shared simulator check
set -u -o pipefail
cd "$(dirname "$0")/.."
mk="make --no-print-directory -s -f Makefile"

# Read the test order, each area's simulators and the rule database
order=$($mk cov-print-TEST_ORDER) || { echo "test: FAIL cannot list the tests"; exit 1; }
areas=$($mk test-area-sims) || { echo "test: FAIL cannot list the area simulators"; exit 1; }
db=$($mk -pq list-tests 2>/dev/null)
[ $? -lt 2 ] && [ -n "$db" ] || { echo "test: FAIL cannot read the make database"; exit 1; }

# A file that two tests need must come from their area build, or from the first test of an
# area that has no build, because tests of one area start side by side.
awk -v order="$order" '
  function same_area(names, area,    list, count, k) {
    count = split(names, list, " ")
    for (k = 1; k <= count; k++) if (index(list[k], area "_") != 1) return 0
    return 1
  }
  FNR == 1 { part++ }
  part == 1 { sims[$1] = " " substr($0, length($1) + 2) " "; next }
  part == 2 && /^\.PHONY:/ { for (i = 2; i <= NF; i++) phony[$i] = 1; next }
  part == 2 && /^run-[^:]*:/ && !/[:+?]?=/ { rule[substr($1, 1, length($1) - 1)] = $0 }
  END {
    count = split(order, tests, " ")
    for (n = 1; n <= count; n++) {
      test = tests[n]
      area = test; sub(/_.*/, "", area)
      if (!(area in first)) first[area] = test
      if (!(("run-" test) in rule)) { print "test: FAIL no rule run-" test; bad = 1; continue }
      fields = split(rule["run-" test], words, " ")
      for (i = 2; i <= fields && words[i] != "|"; i++) {
        if (words[i] in phony) continue
        users[words[i]] = users[words[i]] " " test
        needs[test, words[i]] = 1
      }
    }
    for (file in users) {
      if (split(users[file], list, " ") < 2) continue
      for (i in list) {
        area = list[i]; sub(/_.*/, "", area)
        if (index(sims[area], " " file " ")) continue
        if (sims[area] ~ /^ *$/ && needs[first[area], file] && same_area(users[file], area)) continue
        if (sims[area] ~ /^ *$/)
          print "test: FAIL" users[file] " share " file ", which the first test of area " area \
            " does not build"
        else
          print "test: FAIL" users[file] " share " file ", which the build of area " area \
            " does not make; name it " toupper(area) "_SIM or " toupper(area) "_<NAME>_SIM"
        bad = 1
        break
      }
    }
    if (!bad) print "test: every shared simulator is built before its tests"
    exit bad
  }' <(echo "$areas") <(echo "$db")
