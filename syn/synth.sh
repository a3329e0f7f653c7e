#!/usr/bin/env bash
set -euo pipefail

top=${1:-ysl_top}
build=$(realpath -m "${2:-build/syn}")
root=$(cd "$(dirname "$0")/.." && pwd)

: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"

work=$build/$top
results=$work/results/ihp-sg13g2/yonne_slc/$top
reports=$work/sta
mkdir -p "$work" "$reports"

# SYNTHESIS
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  WORK_HOME="$work" \
  YSL_ROOT="$root" \
  YSL_TOP="$top" \
  synth > "$work/flow.log" 2>&1 || {
  tail -40 "$work/flow.log"
  echo "synthesis of $top failed, see $work/flow.log"
  exit 1
}

# STATIC TIMING
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib
stdcell=$FLOW_HOME/platforms/ihp-sg13g2/lib
STA_TOP=$top \
  STA_NETLIST=$results/1_2_yosys.v \
  STA_SDC=$root/syn/constraints.sdc \
  STA_SLOW_LIBS="$stdcell/sg13g2_stdcell_slow_1p08V_125C.lib $(ls "$sram"/*_slow_1p08V_125C.lib | tr '\n' ' ')" \
  STA_FAST_LIBS="$stdcell/sg13g2_stdcell_fast_1p32V_m40C.lib $(ls "$sram"/*_fast_1p32V_m55C.lib | tr '\n' ' ')" \
  STA_REPORTS=$reports \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$work/sta.log" 2>&1 || {
  tail -40 "$work/sta.log"
  echo "static timing of $top failed, see $work/sta.log"
  exit 1
}
if grep -q -E '^(Error|\[ERROR)' "$work/sta.log"; then
  grep -E '^(Error|\[ERROR)' "$work/sta.log"
  exit 1
fi

# SUMMARY
python3 "$root/syn/summary.py" \
  --stat "$work/reports/ihp-sg13g2/yonne_slc/$top/synth_stat.txt" \
  --setup "$reports/setup_slow_groups.txt" \
  --hold "$reports/hold_fast_groups.txt" \
  --check "$reports/check.txt" \
  --violators "$reports/setup_slow_violators.txt" | tee "$work/summary.txt"
