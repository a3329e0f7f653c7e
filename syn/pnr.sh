#!/usr/bin/env bash
set -euo pipefail

top=${1:?unit to lay out}
work=$(realpath -m "${2:-build/pnr/$top}")
syn=$(cd "$(dirname "$0")" && pwd)
source_root=$(realpath "${YSL_SRC:-$syn/..}")

: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"

results=$work/results/ihp-sg13g2/yonne_slc/$top
reports=$work/sta
mkdir -p "$work" "$reports"

flow() {
  local log=$1
  shift
  # The flow's Makefile runs its steps in order and must not take the -k or
  # the job server of a make that calls this script.
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$syn/config.mk" \
    WORK_HOME="$work" \
    YSL_ROOT="$source_root" \
    YSL_TOP="$top" \
    ${NUM_CORES:+NUM_CORES=$NUM_CORES} \
    "$@" > "$work/$log" 2>&1 || {
    tail -40 "$work/$log"
    echo "flow step '$*' for $top failed, see $work/$log"
    exit 1
  }
}

# SYNTHESIS TO ROUTED LAYOUT
# The flow's finish step fills the rows, extracts the routed wires with
# OpenRCX and writes the SPEF and the GDS.
flow layout.log finish

# STATIC TIMING WITH EXTRACTED PARASITICS
flow sta.log run RUN_SCRIPT="$syn/sta.tcl" \
  YSL_STA_REPORTS="$reports" YSL_STA_STAGE=6_final \
  YSL_STA_SPEF="$results/6_final.spef" YSL_STA_ROUTED=1
if grep -q -E '^(Error|\[ERROR)' "$work/sta.log"; then
  grep -E '^(Error|\[ERROR)' "$work/sta.log"
  exit 1
fi

# SUMMARY
python3 "$syn/summary.py" \
  --top "$top" \
  --stat "$work/reports/ihp-sg13g2/yonne_slc/$top/synth_stat.txt" \
  --reports "$reports" \
  --drc "$work/reports/ihp-sg13g2/yonne_slc/$top/5_route_drc.rpt" | tee "$work/summary.txt"
