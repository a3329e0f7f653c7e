[tasks]
prove_order prove
prove_break prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove_order: read_slang -I. -DBOND_FORMAL_ONE -DBOND_FORMAL_ORDER ysl_defs.vh ysl_clock_gate_open.v ysl_reset_copy.v ysl_bond_rx.v ysl_bond_formal.sv --top ysl_bond_formal -G SKEW=1 -G DEPTH=8
prove_break: read_slang -I. -DBOND_FORMAL_ONE -DBOND_FORMAL_BREAK ysl_defs.vh ysl_clock_gate_open.v ysl_reset_copy.v ysl_bond_rx.v ysl_bond_formal.sv --top ysl_bond_formal -G SKEW=1 -G DEPTH=8
bmc: read_slang -I. ysl_defs.vh ysl_clock_gate_open.v ysl_reset_copy.v ysl_bond_rx.v ysl_bond_formal.sv --top ysl_bond_formal -G SKEW=8 -G DEPTH=32
cover: read_slang -I. ysl_defs.vh ysl_clock_gate_open.v ysl_reset_copy.v ysl_bond_rx.v ysl_bond_formal.sv --top ysl_bond_formal -G SKEW=8 -G DEPTH=32
prep -top ysl_bond_formal

[files]
rtl/ysl_defs.vh
rtl/lib/ysl_reset_copy.v
rtl/ysl_bond_rx.v
formal/ysl_clock_gate_open.v
formal/ysl_bond_formal.sv
