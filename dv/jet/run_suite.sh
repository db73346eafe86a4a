#!/usr/bin/env bash
# =============================================================================
# run_suite.sh
# Run every jet engine test of tests.list
# =============================================================================
#
# Usage: dv/jet/run_suite.sh [jobs] [build folder]
# Tests run in parallel, jobs at a time (default 2). JET_REGIONS and JET_KEPT
# set the size, and a test that cannot apply at that size is listed as
# skipped with its reason. A test named in dv/jet/known_issues.list still
# runs and counts as failed when it fails, but does not fail the suite's
# exit status.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

jobs=${1:-2}
build=${2:-build/jet_tb}
mkdir -p "$build"
build=$(cd "$build" && pwd)
echo "size: REGIONS ${JET_REGIONS:-18} KEPT ${JET_KEPT:-8}"

tests=$(grep -v -E '^\s*(#|$)' dv/jet/tests.list)
count=$(printf '%s\n' $tests | wc -l)
JET_BUILD_ONLY=1 bash dv/jet/run_test.sh "" "$build" || { echo "0 passed, $count failed"; exit 1; }

results="$build/suite.txt"
# Built once, so that sources edited during the run cannot start a rebuild
# under the tests still running
printf '%s\n' $tests | JET_PREBUILT=1 xargs -P "$jobs" -I{} bash dv/jet/run_test.sh {} "$build" > "$results" \
  2> "$build/suite.err"

passed=0
failed=0
skipped=0
blocking=0
for name in $tests; do
  line=$(grep -E "^(PASS|FAIL|SKIP) $name:" "$results" | head -n 1)
  if [ -z "$line" ]; then
    line="FAIL $name: no result"
  fi
  case "$line" in
    PASS*) passed=$((passed + 1)) ;;
    SKIP*) skipped=$((skipped + 1)) ;;
    *)
      failed=$((failed + 1))
      if [ -f dv/jet/known_issues.list ] && grep -q -E "^$name(\s|$)" dv/jet/known_issues.list; then
        line="$line (known issue)"
      else
        blocking=$((blocking + 1))
      fi
      ;;
  esac
  echo "$line"
done
echo "$skipped skipped at REGIONS ${JET_REGIONS:-18} KEPT ${JET_KEPT:-8}"
echo "$passed passed, $failed failed"
[ $blocking -eq 0 ]
