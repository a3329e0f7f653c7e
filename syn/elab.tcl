# Elaboration check: reads the design, then fails on any latch outside
# ysl_clock_gate, combinational loop, undriven net or multiply driven net.
# Environment: ELAB_TOP, ELAB_ARGS (slang arguments: file lists, defines,
# extra files), ELAB_LIBERTY (optional liberty files read as black boxes).
yosys -import

set top $::env(ELAB_TOP)
set slang_args $::env(ELAB_ARGS)

if {[info exists ::env(ELAB_LIBERTY)]} {
  foreach liberty $::env(ELAB_LIBERTY) {
    yosys read_liberty -lib $liberty
  }
}

yosys read_slang --top $top {*}$slang_args
yosys hierarchy -check -top $top
yosys proc

# LATCHES
# The slang frontend flattens the design, so the clock gate latch is told
# apart by its source file. A static function or task variable assigned
# under a condition also becomes a latch here, and is reported as well.
yosys select -set unintended */t:\$dlatch */t:\$adlatch %u */t:\$dlatchsr %u */a:src=*ysl_clock_gate.v:* %d
yosys log "Unintended latches, by output net:"
yosys select -list @unintended %co:+\[Q\] @unintended %d
yosys select -assert-none @unintended

# LOOPS AND DRIVERS
yosys flatten
yosys opt_clean -purge
yosys check -assert
