#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh
# Place and route of the reduced build through OpenROAD
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
work=${1:-$root/build/pnr}
mkdir -p "$work"
work=$(cd "$work" && pwd)

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || {
  echo "run_pnr: OpenROAD-flow-scripts not found, FLOW_HOME is '${FLOW_HOME:-}'" >&2
  exit 1
}

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/orfs/config.mk" WORK_HOME="$work" finish
