#!/usr/bin/env bash
# =============================================================================
# synth.sh
# Synthesis and slow-corner timing of the full design
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export FU_SYNTH_TOP=${FU_SYNTH_TOP:-fu_top}
export FU_SYNTH_FILELIST=${FU_SYNTH_FILELIST:-rtl/fu.f}
export FU_SYNTH_INCLUDE=${FU_SYNTH_INCLUDE:-rtl/include}
out=${1:-${FU_SYNTH_OUT:-$root/build/synth}}
mkdir -p "$out"
FU_SYNTH_OUT=$(cd "$out" && pwd)
export FU_SYNTH_OUT
export FU_SYNTH_SDC=${FU_SYNTH_SDC:-$root/syn/fu_constraints.sdc}
export FU_SYNTH_PERIOD=${FU_SYNTH_PERIOD:-2353}
# Targets of the top level and the make target that reports them
export FU_SYNTH_CELL_LIMIT=${FU_SYNTH_CELL_LIMIT:-120000}
export FU_SYNTH_FLOP_LIMIT=${FU_SYNTH_FLOP_LIMIT:-25000}
export FU_SYNTH_TARGET=${FU_SYNTH_TARGET:-synth}
export FU_SYNTH_SLANG_ARGS=${FU_SYNTH_SLANG_ARGS:-}
export FU_SYNTH_FLATTEN=${FU_SYNTH_FLATTEN:-0}

fail() {
  echo "synth: $*" >&2
  exit 1
}

for tool in yosys sta python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
[ -d "$lib_dir" ] || fail "ASAP7 libraries not found in $lib_dir"

cd "$root"
[ -f "$FU_SYNTH_FILELIST" ] || fail "file list $FU_SYNTH_FILELIST not found"

# The macro tiling module joins the list unless the list names it already.
tiling=rtl/asap7/fu_ram_1r1w_asap7.v
export FU_SYNTH_EXTRA=""
grep -q "$(basename "$tiling")" "$FU_SYNTH_FILELIST" || FU_SYNTH_EXTRA=$root/$tiling
rm -f "$FU_SYNTH_OUT"/{report.txt,timing.txt,stat.json,sta.log,"$FU_SYNTH_TOP".v}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
start=$(date +%s)
if ! yosys -q -l "$FU_SYNTH_OUT/yosys.log" -c "$root/syn/synth.tcl" >/dev/null; then
  grep -m 3 -E "^ERROR|error:" "$FU_SYNTH_OUT/yosys.log" >&2 || true
  fail "yosys failed, see $FU_SYNTH_OUT/yosys.log"
fi
synth_seconds=$(($(date +%s) - start))

macros=()
for lib in "$lib_dir"/fakeregfile*.lib; do
  macros+=(--macro "$(basename "$lib" .lib)")
done
report_status=0
# The run with unit boundaries gives the per-unit figures and the timing. The
# flattened run gives the total that is judged against the cell targets.
judge=()
[ "$FU_SYNTH_FLATTEN" = 1 ] || judge=(--informational)
python3 "$root/syn/synth_report.py" --stat "$FU_SYNTH_OUT/stat.json" --top "$FU_SYNTH_TOP" \
  --seq-lib "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "${macros[@]}" \
  --cell-limit "$FU_SYNTH_CELL_LIMIT" --flop-limit "$FU_SYNTH_FLOP_LIMIT" --target "$FU_SYNTH_TARGET" \
  --out "$FU_SYNTH_OUT/report.txt" "${judge[@]}" >/dev/null || report_status=$?
[ -s "$FU_SYNTH_OUT/report.txt" ] || fail "no report written"

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
if [ "$FU_SYNTH_FLATTEN" = 1 ]; then
  # The flattened netlist loses the reset synchronizer boundary that the
  # timing run needs, so its timing comes from the run with unit boundaries.
  echo "setup_slack_ps   not measured in the flattened run" >>"$FU_SYNTH_OUT/report.txt"
  echo "synthesis_seconds $synth_seconds" >>"$FU_SYNTH_OUT/report.txt"
  cat "$FU_SYNTH_OUT/report.txt"
  exit "$report_status"
fi

start=$(date +%s)
sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$FU_SYNTH_OUT/sta.log" 2>&1 ||
  fail "sta failed, see $FU_SYNTH_OUT/sta.log"
[ -s "$FU_SYNTH_OUT/timing.txt" ] || fail "no timing report, see $FU_SYNTH_OUT/sta.log"
sta_seconds=$(($(date +%s) - start))

slack=$(awk '$1 == "worst_setup_slack_ps" { print $2 }' "$FU_SYNTH_OUT/timing.txt")
[ -n "$slack" ] || fail "no setup slack in $FU_SYNTH_OUT/timing.txt"
timing_result=PASS
awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }' && timing_result=FAIL

{
  printf '%-16s %9s %2s %9s %s\n' setup_slack_ps "$slack" ">=" 0 "$timing_result"
  echo ""
  echo "yosys_warnings $(grep -c -E '^Warning|: warning:' "$FU_SYNTH_OUT/yosys.log" || true)"
  echo "synthesis_seconds $synth_seconds"
  echo "timing_seconds $sta_seconds"
} >>"$FU_SYNTH_OUT/report.txt"
cat "$FU_SYNTH_OUT/report.txt"

[ "$report_status" -eq 0 ] && [ "$timing_result" = PASS ] || exit 1
