#!/usr/bin/env bash
# =============================================================================
# run_jet_mutants.sh
# Run the jet engine mutant table
# =============================================================================
#
# Usage: dv/jet/mutants/run_jet_mutants.sh [build folder] [-j N]
# Runs dv/mutants/run_mutants.sh on the jet engine's table, waivers and
# proofs with the jet engine's test runner. The build folder defaults to
# build/jet_mutants at the repository root, jobs to the number of cores. The
# run time is printed and kept in <build>/mutants/run_time.txt.

set -u -o pipefail

repository=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$repository" || exit 2

build=build/jet_mutants
jobs=$(nproc)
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
    -*)
      echo "usage: $0 [build folder] [-j N]" >&2
      exit 2
      ;;
    *)
      build=$1
      shift
      ;;
  esac
done

start=$(date +%s)
bash dv/mutants/run_mutants.sh "$build" -j "$jobs" \
  --table dv/jet/mutants/mutants.tsv \
  --waivers dv/jet/mutants/waivers.tsv \
  --open dv/jet/mutants/open.tsv \
  --proofs dv/jet/mutants \
  --runner dv/jet/run_test.sh \
  --shared-build
status=$?
seconds=$(($(date +%s) - start))
mkdir -p "$build/mutants"
echo "$seconds s with -j $jobs on $(nproc) cores" > "$build/mutants/run_time.txt"
echo "mutants: run time $seconds s with -j $jobs on $(nproc) cores"
exit $status
