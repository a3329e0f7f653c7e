[tasks]
prove_ack prove
prove_walk prove
prove_pipe prove
bmc
cover

[options]
prove: mode prove
prove_ack: depth 12
prove_walk: depth 3
prove_pipe: depth 4
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 16

[engines]
prove_ack: smtbmc yices
prove_walk: smtbmc bitwuzla
prove_pipe: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
prove_ack: read_slang -I. ysl_defs.vh ysl_clock_gate.v ysl_reset_copy.v ysl_ram_1p.v ysl_retry_replay.v ysl_retry.v ysl_retry_formal.sv --top ysl_retry_formal
prove_walk: read_slang -I. -DRETRY_FORMAL_REPLAY ysl_defs.vh ysl_clock_gate.v ysl_reset_copy.v ysl_ram_1p.v ysl_retry_replay.v ysl_retry.v ysl_retry_formal.sv --top ysl_retry_formal
prove_pipe: read_slang -I. -DRETRY_FORMAL_REPLAY -DRETRY_FORMAL_PIPE ysl_defs.vh ysl_clock_gate.v ysl_reset_copy.v ysl_ram_1p.v ysl_retry_replay.v ysl_retry.v ysl_retry_formal.sv --top ysl_retry_formal
bmc: read_slang -I. -DRETRY_FORMAL_REPLAY -DRETRY_FORMAL_ALL -DRETRY_FORMAL_FIRST ysl_defs.vh ysl_clock_gate.v ysl_reset_copy.v ysl_ram_1p.v ysl_retry_replay.v ysl_retry.v ysl_retry_formal.sv --top ysl_retry_formal
cover: read_slang -I. -DRETRY_FORMAL_REPLAY -DRETRY_FORMAL_ALL ysl_defs.vh ysl_clock_gate.v ysl_reset_copy.v ysl_ram_1p.v ysl_retry_replay.v ysl_retry.v ysl_retry_formal.sv --top ysl_retry_formal
hierarchy -top ysl_retry_formal
proc
flatten
cd ysl_retry_formal
tcl ungate.tcl
cd ..
prep -top ysl_retry_formal

[files]
rtl/ysl_defs.vh
rtl/lib/ysl_clock_gate.v
rtl/lib/ysl_reset_copy.v
rtl/lib/ysl_ram_1p.v
rtl/ysl_retry_replay.v
rtl/ysl_retry.v
formal/ysl_retry_formal.sv
formal/ungate.tcl
