#!/usr/bin/env bash
# =============================================================================
# run_suite.sh
# Run every vertex finder test of tests.list
# =============================================================================
#
# Usage: dv/vtx/run_suite.sh [jobs] [build folder]
# Tests run in parallel, jobs at a time (default 2). A test named in
# dv/vtx/known_issues.list still runs and counts as failed when it fails, but
# does not fail the suite's exit status.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repository" || exit 2

jobs=${1:-2}
build=${2:-build/vtx_tb}
mkdir -p "$build"
build=$(cd "$build" && pwd)

VTX_BUILD_ONLY=1 bash dv/vtx/run_test.sh "" "$build" || { echo "0 passed, 1 failed"; exit 1; }

tests=$(grep -v -E '^\s*(#|$)' dv/vtx/tests.list)
results="$build/suite.txt"
printf '%s\n' $tests | xargs -P "$jobs" -I{} bash dv/vtx/run_test.sh {} "$build" > "$results" 2> "$build/suite.err"

passed=0
failed=0
blocking=0
for name in $tests; do
  line=$(grep -E "^(PASS|FAIL) $name:" "$results" | head -n 1)
  if [ -z "$line" ]; then
    line="FAIL $name: no result"
  fi
  case "$line" in
    PASS*) passed=$((passed + 1)) ;;
    *)
      failed=$((failed + 1))
      if [ -f dv/vtx/known_issues.list ] && grep -q -E "^$name(\s|$)" dv/vtx/known_issues.list; then
        line="$line (known issue)"
      else
        blocking=$((blocking + 1))
      fi
      ;;
  esac
  echo "$line"
done
echo "$passed passed, $failed failed"
[ $blocking -eq 0 ]
