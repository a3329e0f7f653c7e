#!/usr/bin/env bash
set -euo pipefail

top=${1:?unit to lay out}
work=$(realpath -m "${2:-build/pnr/$top}")
syn=$(cd "$(dirname "$0")" && pwd)
source_root=$(realpath "${YSL_SRC:-$syn/..}")

source "$syn/flow.sh"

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
