yosys -import

set top $::env(YSL_STAT_TOP)

foreach liberty $::env(YSL_STAT_LIBERTY) {
  yosys read_liberty -lib $liberty
}
yosys read_rtlil $::env(YSL_STAT_RTLIL)
yosys hierarchy -check -top $top

# The flow maps the flat netlist. Here every module keeps its own cells, so
# the count of a unit takes in its submodules and nothing across its ports.
yosys synth -top $top -noabc -nofsm
yosys dfflibmap -liberty [lindex $::env(YSL_STAT_LIBERTY) 0]
yosys abc -liberty [lindex $::env(YSL_STAT_LIBERTY) 0]
yosys opt_clean -purge

set stat_args {}
foreach liberty $::env(YSL_STAT_LIBERTY) {
  lappend stat_args -liberty $liberty
}
yosys tee -q -o $::env(YSL_STAT_JSON) stat -json -hierarchy -top $top {*}$stat_args
