#!/usr/bin/env bash
# =============================================================================
# run_formal.sh
# Run every SymbiYosys proof and summarize
# =============================================================================
set -uo pipefail

# The proof folder defaults to the correlator's, dv/formal.
if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: bash dv/formal/run_formal.sh <build-dir> [proof folder]" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
folder=${2:-dv/formal}
# The deepest proofs take about 200 s alone and twice that on a loaded
# machine, so each proof may run for up to 30 minutes before it fails.
limit=${FORMAL_TIMEOUT:-1800}
passed=0
failed=0

cd "$root"

for tool in sby yosys yosys-abc yices-smt2 bitwuzla timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool not found"
    echo "formal: 0 passed, 1 failed"
    exit 1
  fi
done

shopt -s nullglob
proofs=("$folder"/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no .sby file in $folder"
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

run_proof() {
  local proof=$1 name mode depth solver bound start code seconds status detail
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
    echo "formal: $name $mode $bound $solver PASS ${seconds} s" > "$build/$name.result"
  else
    detail=$(grep -m 1 -oE '(failed assertion|Assert failed in|Unreached cover statement at) [^ ]+' "$build/$name.log")
    echo "formal: $name $mode $bound $solver $status ${seconds} s ${detail:+($detail)} see $build/$name.log" \
      > "$build/$name.result"
  fi
}

# -----------------------------------------------------------------------------
# All proofs, up to FORMAL_JOBS at a time
# -----------------------------------------------------------------------------
# The longest proofs start first so that the pool drains evenly.
cores=$(nproc)
parallel=${FORMAL_JOBS:-$((cores < 4 ? cores : 4))}
run_start=$(date +%s)
ordered=()
for proof in "${proofs[@]}"; do
  weight=$(option "$proof" depth)
  printf '%s %s\n' "${weight:-0}" "$proof"
done | sort -rn -k 1,1 > "$build/order.txt"
while read -r _ proof; do
  ordered+=("$proof")
done < "$build/order.txt"

for proof in "${ordered[@]}"; do
  rm -f "$build/$(basename "$proof" .sby).result"
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  run_proof "$proof" &
done
wait

for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  if [ -f "$build/$name.result" ]; then
    line=$(cat "$build/$name.result")
  else
    line="formal: $name ERROR no result"
  fi
  echo "$line"
  case "$line" in
    *" PASS "*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "formal: wall time $(($(date +%s) - run_start)) s with up to $parallel proofs at a time"
echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
