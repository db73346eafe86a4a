#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh
# Run every mutant of the table against its test
# =============================================================================
#
# Usage: dv/mutants/run_mutants.sh [build folder] [-j N] [--table FILE]
#        [--waivers FILE] [--open FILE] [--proofs FOLDER] [--runner SCRIPT]
#        [--shared-build]
# The build folder defaults to build/ at the repository root, jobs to 4. The
# table, waivers, open survivors, proof folder (<id>.eqy or <id>.sby files)
# and top-level test runner default to the correlator's
# dv/mutants/mutants.tsv, dv/mutants/waivers.tsv, dv/mutants/open.tsv,
# dv/mutants and dv/tests/run_test.sh. Paths are relative to the repository.
# --shared-build runs the tests on the unchanged copy in one build folder.
# MUTANT_TIME_LIMIT sets the wall-clock limit per run in seconds (default
# three times the test's run on the unchanged copy, at least 1200 s).
# PROOF_TIME_LIMIT sets the limit of one eqy or sby proof (default 1800 s).
# The testbench builds go through ccache where it is installed, with its cache
# in <build>/mutants/ccache. CCACHE_DISABLE=1 builds without it.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../.." && pwd)
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
open=dv/mutants/open.tsv
proofs=dv/mutants
runner=dv/tests/run_test.sh
shared_build=""
build=$repository/build
jobs=4

while [ $# -gt 0 ]; do
  case "$1" in
    -j)
      jobs=${2:?-j needs a number}
      shift 2
      ;;
    -j*)
      jobs=${1#-j}
      shift
      ;;
    --table | --waivers | --open | --proofs | --runner)
      declare "${1#--}=${2:?$1 needs a path}"
      shift 2
      ;;
    --shared-build)
      shared_build=1
      shift
      ;;
    -*)
      echo "usage: $0 [build folder] [-j N] [--table FILE] [--waivers FILE] [--open FILE]" \
        "[--proofs FOLDER] [--runner SCRIPT] [--shared-build]" >&2
      exit 2
      ;;
    *)
      build=$1
      shift
      ;;
  esac
done

for tool in verilator python3 timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "mutants: $tool not found"
    echo "mutants: 0 killed, 0 survived, all not run"
    exit 1
  fi
done
proofs_shown=${proofs%/}
waivers_shown=$waivers
open_shown=$open
table=$repository/$table
waivers=$repository/$waivers
open=$repository/$open
proofs=$repository/$proofs_shown
if [ ! -f "$table" ]; then
  echo "mutants: $table not found"
  exit 1
fi

mkdir -p "$build/mutants"
work=$(cd "$build/mutants" && pwd)
baseline=$work/baseline

# -----------------------------------------------------------------------------
# Snapshot
# -----------------------------------------------------------------------------
# The sources, the table and the proof files are copied once, before any test.
# Every baseline and mutant copy is taken from that snapshot, so an edit of the
# repository during the run reaches none of them. A copy holds the sources
# that the tests read, never the build folder.
rm -rf "$baseline" "$work/snapshot"
mkdir -p "$baseline/source" "$work/snapshot/proofs"
for item in rtl dv sw Makefile; do
  [ -e "$repository/$item" ] && cp -a "$repository/$item" "$baseline/source/"
done
cp "$table" "$work/snapshot/mutants.tsv"
table=$work/snapshot/mutants.tsv
for file in "$proofs"/*.eqy "$proofs"/*.sby; do
  [ -f "$file" ] && cp "$file" "$work/snapshot/proofs/"
done
proofs=$work/snapshot/proofs
if [ ! -f "$baseline/source/$runner" ]; then
  echo "mutants: test runner $runner not found"
  exit 1
fi

make_copy() {
  rm -rf "$1"
  mkdir -p "$(dirname "$1")"
  cp -a "$baseline/source" "$1"
}

# A copy whose test ended in an outcome other than a pass or a fail is kept for
# diagnosis, but without its Verilator object folders, which hold nearly all
# of its size. Every object folder holds a <prefix>_classes.mk.
drop_objects() {
  [ -d "$1" ] || return 0
  find "$1" -name '*_classes.mk' -printf '%h\0' | sort -zu | xargs -0 -r rm -rf
}

# -----------------------------------------------------------------------------
# Compiler cache
# -----------------------------------------------------------------------------
# Verilator's generated makefile puts OBJCACHE before each compile. The base
# folder makes the paths of different copies hash alike. The cache lives only
# for this run.
cache=$work/ccache
rm -rf "$cache"
if ! command -v ccache >/dev/null; then
  echo "mutants: ccache not found, the testbenches build without it"
elif [ -n "${CCACHE_DISABLE:-}" ]; then
  echo "mutants: CCACHE_DISABLE is set, the testbenches build without ccache"
else
  export OBJCACHE=ccache CCACHE_DIR=$cache CCACHE_BASEDIR=$work
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-1G}
  ccache --zero-stats >/dev/null
fi

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# Runs one test in a copy. Prints one of pass, fail, build_error, time_out,
# error. A unit test passes when every case of that unit passes.
run_test() {
  local folder=$1 test=$2 limit=$3 log=$4 status unit units_variable=()
  case "$test" in
    unit:ram)
      (cd "$folder" && FU_BUILD_DIR="$folder/build" timeout --kill-after=30 "$limit" \
        bash dv/unit/run_ram_tb.sh) >"$log" 2>&1
      status=$?
      if [ $status -eq 124 ] || [ $status -eq 137 ]; then
        echo time_out
      elif grep -qs "^%Error" "$folder"/build/unit/fu_ram/*.build.log; then
        echo build_error
      elif [ $status -eq 0 ]; then
        echo pass
      else
        echo fail
      fi
      ;;
    unit:*)
      unit=${test#unit:}
      # Only the named unit is built where the unit script can select one
      if grep -q "UNITS" "$folder/dv/unit/run_unit_tests.sh"; then
        units_variable=(UNITS="$unit")
      fi
      (cd "$folder" && env "${units_variable[@]}" timeout --kill-after=30 "$limit" \
        bash dv/unit/run_unit_tests.sh "$folder/build") >"$log" 2>&1
      status=$?
      if [ $status -eq 124 ] || [ $status -eq 137 ]; then
        echo time_out
      elif grep -q "^unit: ${unit}_.* FAIL, build failed" "$log"; then
        echo build_error
      elif grep -q "^unit: ${unit}_.* FAIL" "$log"; then
        echo fail
      elif grep -q "^unit: ${unit}_.* PASS" "$log"; then
        echo pass
      else
        echo error
      fi
      ;;
    *)
      (cd "$folder" && timeout --kill-after=30 "$limit" \
        bash "$runner" "$test" "$folder/build") >"$log" 2>&1
      status=$?
      if [ $status -eq 124 ] || [ $status -eq 137 ]; then
        echo time_out
      elif grep -q "error: testbench build failed\|error: testbench warnings" "$log"; then
        echo build_error
      elif [ $status -eq 0 ] && grep -q "^PASS $test\(\$\|:\)" "$log"; then
        echo pass
      elif grep -q "^FAIL $test: \(simulation\|check\)" "$log"; then
        echo fail
      else
        echo error
      fi
      ;;
  esac
}

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
ids=()
declare -A row_file row_line row_test
while IFS=$'\t' read -r id file line _ _ _ _ test; do
  case "$id" in ''|\#*|id) continue ;; esac
  ids+=("$id")
  row_file[$id]=$file
  row_line[$id]=$line
  row_test[$id]=$test
done <"$table"
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: no rows in $table"
  exit 1
fi

# At most two waivers, each with a reason
declare -A waived
waiver_count=0
waiver_error=""
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in ''|\#*|id) continue ;; esac
    [ -z "${reason// /}" ] && waiver_error="$waiver_error $id has no reason,"
    waived[$id]=1
    waiver_count=$((waiver_count + 1))
  done <"$waivers"
fi
[ $waiver_count -gt 2 ] && waiver_error="$waiver_error $waiver_count waivers where two are allowed,"
if [ -n "$waiver_error" ]; then
  echo "mutants: waivers.tsv:${waiver_error%,}"
  exit 1
fi

# A survivor that has no test, proof or waiver yet stays in the table and is
# listed in the open file, each with the reason it is still open. It is
# reported as open and does not fail the run. A listed row that is killed,
# proved or also waived fails the run, so the list stays current.
declare -A open_row
if [ -f "$open" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in ''|\#*|id) continue ;; esac
    if [ -z "${reason// /}" ]; then
      echo "mutants: $open_shown: $id has no reason"
      exit 1
    fi
    if [ -n "${waived[$id]:-}" ]; then
      echo "mutants: $id is both waived and open"
      exit 1
    fi
    open_row[$id]=1
  done <"$open"
fi

# Jobs are started in the background, at most $jobs at a time
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# -----------------------------------------------------------------------------
# Unchanged copy
# -----------------------------------------------------------------------------
# Each test must pass on the unchanged copy, or its mutants are not run. The
# time of that run sets the limit of its mutants.
declare -A tests_seen
tests=()
for id in "${ids[@]}"; do
  if [ -z "${tests_seen[${row_test[$id]}]:-}" ]; then
    tests_seen[${row_test[$id]}]=1
    tests+=("${row_test[$id]}")
  fi
done

# With --shared-build the tests share one copy. The first test builds it
# alone and the others find the build up to date. Its time, build included,
# is added to every limit, because each mutant builds again.
[ -n "$shared_build" ] && make_copy "$baseline/shared"

baseline_one() {
  local test=$1 name=${1//:/_} folder start result
  if [ -n "$shared_build" ]; then
    folder=$baseline/shared
  else
    folder=$baseline/$name
    make_copy "$folder"
  fi
  start=$(date +%s)
  result=$(run_test "$folder" "$test" 3600 "$baseline/$name.log")
  echo "$result $(($(date +%s) - start))" >"$baseline/$name.result"
  if [ -z "$shared_build" ]; then
    if [ "$result" = pass ]; then
      rm -rf "$folder"
    else
      drop_objects "$folder"
    fi
  fi
}

for test in "${tests[@]}"; do
  throttle
  baseline_one "$test" &
  [ -n "$shared_build" ] && [ "$test" = "${tests[0]}" ] && wait
done
wait

# The shared copy is kept without its objects when a test failed there
if [ -n "$shared_build" ]; then
  if grep -qsv "^pass " "$baseline"/*.result; then
    drop_objects "$baseline/shared"
  else
    rm -rf "$baseline/shared"
  fi
fi

declare -A test_ok test_limit
build_seconds=0
if [ -n "$shared_build" ]; then
  read -r _ build_seconds <"$baseline/${tests[0]//:/_}.result" || build_seconds=0
fi
for test in "${tests[@]}"; do
  name=${test//:/_}
  read -r result seconds <"$baseline/$name.result" || result=error
  if [ "$result" = pass ]; then
    test_ok[$test]=1
  else
    echo "mutants: baseline $test $result, see $baseline/$name.log"
  fi
  [ "$test" != "${tests[0]}" ] && seconds=$((${seconds:-0} + build_seconds))
  # The limit only guards against a stuck build or simulator. A mutant that
  # runs away is stopped by the testbench's cycle watchdog, which is a kill.
  # The floor is wide because each mutant builds again, and a build on a
  # loaded machine took more than 300 s.
  limit=$((3 * ${seconds:-0}))
  [ $limit -lt 1200 ] && limit=1200
  test_limit[$test]=${MUTANT_TIME_LIMIT:-$limit}
done

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
apply_mutant() {
  local folder=$1 id=$2
  python3 - "$table" "$id" "$folder" <<'EOF'
import pathlib
import sys

table, wanted, folder = sys.argv[1:]
for line in pathlib.Path(table).read_text().splitlines():
    fields = line.split("\t")
    if line.startswith("#") or fields[0] != wanted:
        continue
    _, file, number, _, _, old, new, _ = fields
    path = pathlib.Path(folder) / file
    if not path.exists():
        sys.exit(3)
    lines = path.read_text().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index] != old:
        sys.exit(3)
    lines[index] = new
    path.write_text("\n".join(lines))
    sys.exit(0)
sys.exit(4)
EOF
}

# A survivor with <id>.eqy or <id>.sby in the proof folder is checked by that
# proof, in <build>/mutants/<id>/eqy or <id>/sby. gold/rtl is the unchanged
# copy and gate/rtl the mutant copy, and an .sby proof also finds the
# unchanged dv/ in gold/dv. An .sby proof must be in prove mode, so that a
# pass holds without a bound. Prints proved, not_proved or error.
proof_tool() {
  if [ -f "$proofs/$1.eqy" ]; then
    echo eqy
  elif [ -f "$proofs/$1.sby" ]; then
    echo sby
  fi
}

prove_mutant() {
  local id=$1 tool folder log status mode
  tool=$(proof_tool "$id")
  folder=$work/$id/$tool
  log=$work/$id/$tool.log
  if ! command -v "$tool" >/dev/null; then
    echo "$tool not found" >"$log"
    echo error
    return
  fi
  rm -rf "$folder"
  mkdir -p "$folder/gold" "$folder/gate"
  cp -a "$baseline/source/rtl" "$folder/gold/"
  cp -a "$work/$id/source/rtl" "$folder/gate/"
  cp "$proofs/$id.$tool" "$folder/"
  if [ "$tool" = eqy ]; then
    (cd "$folder" && timeout --kill-after=30 "${PROOF_TIME_LIMIT:-1800}" eqy -f -j 2 "$id.eqy") \
      >"$log" 2>&1
    status=$?
    if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$log"; then
      echo proved
    elif grep -q "Could not prove equivalence" "$log"; then
      echo not_proved
    else
      echo error
    fi
    return
  fi
  cp -a "$baseline/source/dv" "$folder/gold/"
  mode=$(awk '/^\[/ { section = $0; next } section == "[options]" && $1 == "mode" { print $2; exit }' \
    "$folder/$id.sby")
  if [ "$mode" != prove ]; then
    echo "$id.sby is in mode '$mode', not prove" >"$log"
    echo error
    return
  fi
  (cd "$folder" && timeout --kill-after=30 "${PROOF_TIME_LIMIT:-1800}" sby -f "$id.sby") \
    >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$log"; then
    echo proved
  elif grep -q "DONE (FAIL" "$log"; then
    echo not_proved
  else
    echo error
  fi
}

mutant_one() {
  local id=$1 test=${row_test[$1]} folder=$work/$1 start result status proof=none tool
  rm -rf "$folder"
  make_copy "$folder/source"
  apply_mutant "$folder/source" "$id"
  status=$?
  start=$(date +%s)
  if [ $status -ne 0 ]; then
    result=line_gone
  elif [ -z "${test_ok[$test]:-}" ]; then
    result=baseline_fails
  else
    result=$(run_test "$folder/source" "$test" "${test_limit[$test]}" "$folder/test.log")
    case "$result" in
      fail) result=killed ;;
      pass) result=survived ;;
    esac
  fi
  tool=$(proof_tool "$id")
  if [ "$result" = survived ] && [ -n "$tool" ]; then
    proof=$(prove_mutant "$id")
    echo "$proof" >"$folder/proof"
  fi
  echo "$result $(($(date +%s) - start))" >"$folder/result"
  # Only the logs stay once the outcome is known. A proof that did not pass
  # keeps its folder, which holds no simulator build.
  case "$result" in
    killed | survived)
      rm -rf "$folder/source"
      [ "$proof" = proved ] && rm -rf "${folder:?}/$tool"
      ;;
    *)
      drop_objects "$folder/source"
      ;;
  esac
  printf 'mutant %s %s:%s %s %s\n' "$id" "${row_file[$id]}" "${row_line[$id]}" "$test" "${result//_/ }"
}

for id in "${ids[@]}"; do
  throttle
  mutant_one "$id" &
done
wait

if [ "${OBJCACHE:-}" = ccache ]; then
  ccache --print-stats 2>/dev/null | awk -F'\t' '
    $1 == "direct_cache_hit" || $1 == "preprocessed_cache_hit" { hits += $2 }
    $1 == "cache_miss" { misses = $2 }
    END { printf "mutants: ccache %d hits, %d misses\n", hits, misses }'
  rm -rf "$cache"
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
killed=0
survived=0
not_run=0
unwaived=()
open_ids=()
stale_open=()
for id in "${ids[@]}"; do
  read -r result _ <"$work/$id/result" || result=error
  case "$result" in
    killed)
      killed=$((killed + 1))
      [ -n "${open_row[$id]:-}" ] && stale_open+=("$id")
      ;;
    survived)
      survived=$((survived + 1))
      proof=none
      tool=$(proof_tool "$id")
      [ -f "$work/$id/proof" ] && read -r proof <"$work/$id/proof"
      if [ "$proof" = proved ]; then
        echo "mutants: $id survived, proved equivalent by $proofs_shown/$id.$tool"
        [ -n "${open_row[$id]:-}" ] && stale_open+=("$id")
      elif [ -n "${waived[$id]:-}" ]; then
        echo "mutants: $id survived, waived in $waivers_shown"
        [ "$proof" != none ] && echo "mutants: $id proof ${proof//_/ }, see $work/$id/$tool.log"
      elif [ -n "${open_row[$id]:-}" ]; then
        echo "mutants: $id survived, open, listed in $open_shown"
        [ "$proof" != none ] && echo "mutants: $id proof ${proof//_/ }, see $work/$id/$tool.log"
        open_ids+=("$id")
      else
        [ "$proof" != none ] && echo "mutants: $id proof ${proof//_/ }, see $work/$id/$tool.log"
        unwaived+=("$id")
      fi
      ;;
    *)
      not_run=$((not_run + 1))
      echo "mutants: $id not run, ${result//_/ }, see $work/$id"
      ;;
  esac
done
[ ${#unwaived[@]} -gt 0 ] && echo "mutants: survivors without waiver: ${unwaived[*]}"
[ ${#open_ids[@]} -gt 0 ] && echo "mutants: open survivors: ${open_ids[*]}"
[ ${#stale_open[@]} -gt 0 ] && echo "mutants: listed as open but killed or proved: ${stale_open[*]}"
echo "mutants: $killed killed, $survived survived, $not_run not run"

# A mutant that could not run is no pass, so it fails the run as well
[ ${#unwaived[@]} -eq 0 ] && [ ${#stale_open[@]} -eq 0 ] && [ $not_run -eq 0 ]
