[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I. -DBOND_FORMAL_QUEUE_LIMIT ysl_defs.vh ysl_clock_gate_open.v ysl_reset_copy.v ysl_bond_rx.v ysl_bond_formal.sv --top ysl_bond_formal -G SKEW=8 -G QUEUE=64
~prove: read_slang -I. ysl_defs.vh ysl_clock_gate_open.v ysl_reset_copy.v ysl_bond_rx.v ysl_bond_formal.sv --top ysl_bond_formal -G SKEW=8 -G QUEUE=64
prep -top ysl_bond_formal
memory_map -rom-only
opt_clean

[files]
rtl/ysl_defs.vh
rtl/lib/ysl_reset_copy.v
rtl/ysl_bond_rx.v
formal/ysl_clock_gate_open.v
formal/ysl_bond_formal.sv
