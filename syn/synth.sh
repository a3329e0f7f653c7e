#!/usr/bin/env bash
set -euo pipefail

top=${1:-ysl_top}
work=$(realpath -m "${2:-build/syn/$top}")
syn=$(cd "$(dirname "$0")" && pwd)
source_root=$(realpath "${YSL_SRC:-$syn/..}")

source "$syn/flow.sh"

# SYNTHESIS
flow synth.log synth

# HIERARCHICAL CELL COUNT
# The flow's netlist is flat, so the cells of each unit are counted on a
# second synthesis of the flow's own elaborated design that keeps every
# module. It runs beside the layout steps.
stat_liberty="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
stat_liberty+=" $(ls "$PDK_ROOT"/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_bm_bist_typ_1p20V_25C.lib | tr '\n' ' ')"
YSL_STAT_TOP=$top YSL_STAT_LIBERTY=$stat_liberty \
  YSL_STAT_RTLIL="$results/1_1_yosys_canonicalize.rtlil" YSL_STAT_JSON="$work/hier_stat.json" \
  yosys -q -l "$work/hier_stat.log" -c "$syn/hier_stat.tcl" > /dev/null 2>&1 &
stat_pid=$!
trap 'kill $stat_pid 2> /dev/null || true' EXIT

# FANOUT BEFORE REPAIR
flow fanout.log run RUN_SCRIPT="$syn/fanout.tcl" YSL_FANOUT_REPORT="$work/fanout.txt"
test -s "$work/fanout.txt" || { echo "no fanout report in $work/fanout.txt"; exit 1; }

# FLOORPLAN, PLACEMENT AND CLOCK TREE
# The flow's 4_cts stage builds the clock tree, legalizes the placement and
# runs repair_timing for setup and hold. Routing belongs to make pnr.
flow layout.log "$results/4_cts.odb"

# STATIC TIMING WITH PLACEMENT PARASITICS AND PROPAGATED CLOCKS
flow sta.log run RUN_SCRIPT="$syn/sta.tcl" \
  YSL_STA_REPORTS="$reports" YSL_STA_STAGE=4_cts
if grep -q -E '^(Error|\[ERROR)' "$work/sta.log"; then
  grep -E '^(Error|\[ERROR)' "$work/sta.log"
  exit 1
fi

wait $stat_pid || {
  tail -20 "$work/hier_stat.log"
  echo "hierarchical cell count for $top failed, see $work/hier_stat.log"
  exit 1
}
trap - EXIT

# SUMMARY
python3 "$syn/summary.py" \
  --top "$top" \
  --stat "$work/reports/ihp-sg13g2/yonne_slc/$top/synth_stat.txt" \
  --hier-stat "$work/hier_stat.json" \
  --reports "$reports" \
  --fanout "$work/fanout.txt" | tee "$work/summary.txt"
