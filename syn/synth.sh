#!/usr/bin/env bash
set -euo pipefail

top=${1:-ysl_top}
work=$(realpath -m "${2:-build/syn/$top}")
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
  TMPDIR=/tmp make -f "$FLOW_HOME/Makefile" \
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

# SYNTHESIS
flow synth.log synth

# FANOUT BEFORE REPAIR
flow fanout.log run RUN_SCRIPT="$syn/fanout.tcl" YSL_FANOUT_REPORT="$work/fanout.txt"
test -s "$work/fanout.txt" || { echo "no fanout report in $work/fanout.txt"; exit 1; }

# FLOORPLAN, PLACEMENT AND REPAIR
# The flow stops after repair_design (3_4_place_resized). Detailed
# placement, clock tree and routing belong to make pnr.
flow place.log "$results/3_4_place_resized.odb"

# STATIC TIMING WITH PLACEMENT PARASITICS
flow sta.log run RUN_SCRIPT="$syn/sta.tcl" \
  YSL_STA_REPORTS="$reports" YSL_STA_STAGE=3_4_place_resized
if grep -q -E '^(Error|\[ERROR)' "$work/sta.log"; then
  grep -E '^(Error|\[ERROR)' "$work/sta.log"
  exit 1
fi

# SUMMARY
python3 "$syn/summary.py" \
  --stat "$work/reports/ihp-sg13g2/yonne_slc/$top/synth_stat.txt" \
  --reports "$reports" \
  --fanout "$work/fanout.txt" | tee "$work/summary.txt"
