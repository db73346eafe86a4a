#!/usr/bin/env bash
# =============================================================================
# run_formal.sh
# Run every SymbiYosys proof and summarize
# =============================================================================
set -uo pipefail

if [ $# -ne 1 ]; then
  echo "usage: bash dv/formal/run_formal.sh <build-dir>" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
limit=${FORMAL_TIMEOUT:-600}
passed=0
failed=0

cd "$root"

for tool in sby yosys yosys-abc yices-smt2 timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool not found"
    echo "formal: 0 passed, 1 failed"
    exit 1
  fi
done

shopt -s nullglob
proofs=(dv/formal/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no .sby file in dv/formal"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
option() {
  awk -v key="$2" '
    /^\[/ { section = $0; next }
    section == "[options]" && $1 == key { print $2; exit }
  ' "$1"
}

engine() {
  awk '/^\[/ { section = $0; next } section == "[engines]" && NF { print $1 "-" $2; exit }' "$1"
}

for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  mode=$(option "$proof" mode)
  depth=$(option "$proof" depth)
  solver=$(engine "$proof")
  case "$solver" in
    abc-pdr) bound="unbounded" ;;
    *) bound="depth ${depth:-20}" ;;
  esac

  start=$(date +%s)
  timeout "$limit" sby -f -d "$build/$name" "$proof" > "$build/$name.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))

  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$build/$name.log" | tail -n 1)
  if [ $code -eq 124 ]; then
    status=TIMEOUT
  elif [ -z "$status" ]; then
    status=ERROR
  fi

  if [ "$status" = PASS ] && [ $code -eq 0 ]; then
    passed=$((passed + 1))
    echo "formal: $name $mode $bound $solver PASS ${seconds} s"
  else
    failed=$((failed + 1))
    detail=$(grep -m 1 -oE 'failed assertion [^ ]+' "$build/$name.log")
    echo "formal: $name $mode $bound $solver $status ${seconds} s ${detail:+($detail)} see $build/$name.log"
  fi
done

echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
