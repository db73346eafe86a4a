#!/usr/bin/env bash
# =============================================================================
# run_layouts.sh
# Layouts of every block, whole or unit by unit
# =============================================================================
#
# Usage: syn/orfs/run_layouts.sh [--check] [work folder] [block ...]
# Blocks are correlator, vtx and jet, all three when none is named. --check
# reads the reports of finished layouts without running the flow again.
# FU_PNR_JOBS sets how many layouts run at once, FU_PNR_THREADS the threads of
# each, and FU_PNR_ONLY names the layouts to run, as block/name words.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
check=()
if [ "${1:-}" = "--check" ]; then
  check=(--check)
  shift
fi
work=${1:-$root/build/pnr}
shift || true
blocks=("$@")
[ ${#blocks[@]} -gt 0 ] || blocks=(correlator vtx jet)
mkdir -p "$work"
work=$(cd "$work" && pwd)

fail() {
  echo "run_layouts: $*" >&2
  exit 1
}

# -----------------------------------------------------------------------------
# Sizes
# -----------------------------------------------------------------------------
# A unit laid out alone takes the values that its block's reduced build gives
# the parameters it declares.
reduced_pairs() {
  local file=$root/$1 name=$2 line
  line=$(sed -n "s/^$name[[:space:]]*:=[[:space:]]*//p" "$file")
  [ -n "$line" ] || fail "$name not found in $file"
  set -- $line
  [ $(($# % 2)) -eq 0 ] || fail "$name in $file is not in name and value pairs"
  echo "$line"
}

declared() {
  grep -q -E "^[[:space:]]*parameter[[:space:]]+$2[[:space:]]*=" "$root/rtl/$1.v"
}

unit_params() {
  local unit=$1 top=$2
  shift 2
  local pairs=("$@") params=() index hadronic="" em=""
  [ -f "$root/rtl/$unit.v" ] || fail "rtl/$unit.v not found"
  for ((index = 0; index < ${#pairs[@]}; index += 2)); do
    case "${pairs[index]}" in
      HADRONIC) hadronic=${pairs[index + 1]} ;;
      EM) em=${pairs[index + 1]} ;;
    esac
    if declared "$unit" "${pairs[index]}"; then
      params+=("${pairs[index]}" "${pairs[index + 1]}")
    fi
  done
  # fu_top derives NEUTRALS for fu_puppi from the two calorimeter sizes.
  if declared "$unit" NEUTRALS; then
    grep -q -E "^[[:space:]]*localparam NEUTRALS = HADRONIC \+ EM;" "$root/rtl/$top.v" ||
      fail "rtl/$top.v no longer derives NEUTRALS as HADRONIC + EM"
    [ -n "$hadronic" ] && [ -n "$em" ] || fail "no HADRONIC and EM sizes for NEUTRALS of $unit"
    params+=(NEUTRALS $((hadronic + em)))
  fi
  echo "${params[*]}"
}

# Every module that the top instantiates from its own file in rtl/, in the
# order given and then any other, so that no unit is left out.
units() {
  local top=$1 unit
  shift
  local found
  found=$(sed -n -E 's/^[[:space:]]+(fu_[a-z0-9_]+)[[:space:]]+(#\(|u_[a-z0-9_]+[[:space:]]*\().*/\1/p' \
    "$root/rtl/$top.v" | sort -u)
  [ -n "$found" ] || fail "no unit instances found in rtl/$top.v"
  for unit in "$@" $found; do
    if [ -f "$root/rtl/$unit.v" ] && echo "$found" | grep -q -x "$unit"; then
      echo "$unit"
    fi
  done | awk '!seen[$0]++'
}

# -----------------------------------------------------------------------------
# Layouts
# -----------------------------------------------------------------------------
# Each line is block, name, configuration, unit (or - for the whole top) and
# parameters. The list runs largest first so that the long layouts start early.
layouts=()
for block in "${blocks[@]}"; do
  case "$block" in
    correlator)
      line=$(reduced_pairs syn/reduced.mk FU_REDUCED_PARAMS)
      read -r -a pairs <<<"$line"
      list=$(units fu_top fu_puppi fu_csr fu_link fu_sort fu_in fu_esum fu_pv fu_out)
      for unit in $list; do
        params=$(unit_params "$unit" fu_top "${pairs[@]}")
        layouts+=("correlator|$unit|syn/orfs/config.mk|$unit|$params")
      done
      ;;
    vtx)
      layouts+=("vtx|fu_vtx_top|syn/orfs/vtx_config.mk|-|")
      ;;
    jet)
      line=$(reduced_pairs syn/jet_reduced.mk FU_JET_REDUCED_PARAMS)
      read -r -a pairs <<<"$line"
      list=$(units fu_jet_top fu_jet_cluster fu_jet_in fu_jet_seed fu_jet_sums fu_jet_csr fu_jet_out fu_jet_store)
      for unit in $list; do
        params=$(unit_params "$unit" fu_jet_top "${pairs[@]}")
        layouts+=("jet|$unit|syn/orfs/jet_config.mk|$unit|$params")
      done
      ;;
    *) fail "unknown block $block, expected correlator, vtx or jet" ;;
  esac
done

# fu_reset_sync serves every block and is laid out once.
declare -A seen_units=()
kept=()
for layout in "${layouts[@]}"; do
  IFS='|' read -r block name _ unit _ <<<"$layout"
  if [ "$unit" != "-" ]; then
    [ -z "${seen_units[$unit]:-}" ] || continue
    seen_units[$unit]=1
  fi
  kept+=("$layout")
done
layouts=("${kept[@]}")

if [ -n "${FU_PNR_ONLY:-}" ]; then
  selected=()
  for layout in "${layouts[@]}"; do
    IFS='|' read -r block name _ <<<"$layout"
    for only in $FU_PNR_ONLY; do
      [ "$only" = "$block/$name" ] && selected+=("$layout")
    done
  done
  [ ${#selected[@]} -gt 0 ] || fail "FU_PNR_ONLY '$FU_PNR_ONLY' names no layout"
  layouts=("${selected[@]}")
fi

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A layout of about 18,000 cells peaks near 9 GB with six threads, so the jobs
# are set by memory as well as by cores.
cores=$(nproc)
memory_gb=$(awk '$1 == "MemTotal:" { printf "%d", $2 / 1048576 }' /proc/meminfo)
jobs=${FU_PNR_JOBS:-$(( cores / 3 < memory_gb / 8 ? cores / 3 : memory_gb / 8 ))}
[ "$jobs" -ge 1 ] || jobs=1
threads=${FU_PNR_THREADS:-$(( cores / jobs > 1 ? cores / jobs : 1 ))}
[ ${#check[@]} -gt 0 ] ||
  echo "run_layouts: ${#layouts[@]} layout(s), $jobs at a time with $threads threads each, in $work"

run_one() {
  local block=$1 name=$2 config=$3 unit=$4 params=$5 folder=$work/$1/$2
  mkdir -p "$folder"
  local environment=(FU_PNR_CONFIG="$config" FU_PNR_PARAMS="$params" NUM_CORES="$threads")
  [ "$unit" = "-" ] || environment+=(FU_PNR_UNIT="$unit")
  local status=0
  rm -f "$folder/status"
  env "${environment[@]}" bash "$root/syn/orfs/run_pnr.sh" "${check[@]}" "$folder" >"$folder/run_pnr.log" 2>&1 ||
    status=$?
  echo "$status" >"$folder/status"
}

names=()
for layout in "${layouts[@]}"; do
  IFS='|' read -r block name config unit params <<<"$layout"
  if [ ${#check[@]} -eq 0 ]; then
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n || true
    done
    echo "run_layouts: start $block/$name${params:+ ($params)} at $(date +%H:%M:%S)"
  fi
  names+=("$block/$name")
  if [ ${#check[@]} -eq 0 ]; then
    run_one "$block" "$name" "$config" "$unit" "$params" &
  else
    run_one "$block" "$name" "$config" "$unit" "$params"
  fi
done
wait

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
result=PASS
summary=$work/layouts_summary.txt
: >"$summary"
for name in "${names[@]}"; do
  report=$work/$name/run_pnr.log
  status=$(cat "$work/$name/status" 2>/dev/null || echo none)
  verdict=FAIL
  [ "$status" = 0 ] && [ "$(tail -n 1 "$report")" = "pnr: PASS" ] && verdict=PASS
  [ "$verdict" = PASS ] || result=FAIL
  {
    echo "== $name: $verdict"
    if [ "$verdict" = PASS ]; then
      sed -n '/^synthesized cells/,$p' "$report" | grep -v '^pnr: ' | sed 's/^/   /'
    else
      tail -n 12 "$report" | sed 's/^/   /'
    fi
  } >>"$summary"
done
echo "layouts: $result" >>"$summary"
cat "$summary"
[ "$result" = PASS ]
