# FLOW SETTINGS AND STEP CALL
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
