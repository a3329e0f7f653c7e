# Flop count on every clock net, for syn/gate_count.py. The clock gate is read
# as a black box so that each instance keeps its FLOPS parameter and its gclk
# net. Arrays are read as flops, and the large RAMs are the SRAM macros.
yosys -import

set top $::env(ELAB_TOP)
set slang_args $::env(ELAB_ARGS)

foreach liberty $::env(ELAB_LIBERTY) {
  yosys read_liberty -lib $liberty
}

yosys read_slang --top $top {*}$slang_args --blackboxed-module ysl_clock_gate --no-implicit-memories
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# CONSTANT AND UNUSED FLOPS
# Synthesis drops them, so they are not counted behind a gate either.
yosys opt_clean
yosys opt_dff
yosys opt_clean

# FLOPS AND GATES ONLY
# The logic is removed to keep the netlist small. The keep attribute stops
# opt_clean from taking the flops with it.
yosys select -set keep t:ysl_clock_gate t:\$*dff* %u
yosys setattr -set keep 1 @keep
yosys delete t:* @keep %d
yosys opt_clean -purge
yosys write_json $::env(GATE_JSON)
