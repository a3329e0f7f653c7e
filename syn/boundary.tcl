yosys -import

set top $::env(BOUNDARY_TOP)

foreach liberty $::env(ELAB_LIBERTY) {
  yosys read_liberty -lib $liberty
}

# Arrays are read as flops, so a fixed element of a register array is seen as
# the flop it is.
yosys read_slang --top $top {*}$::env(ELAB_ARGS) --no-implicit-memories
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# An output tied off through logic reads as the constant it is
yosys opt_expr
yosys opt_clean -purge
yosys write_json $::env(BOUNDARY_JSON)
