[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 16
prove: mode prove

[engines]
bmc: smtbmc yices
cover: smtbmc yices
prove: abc pdr

[script]
read_slang -I. ysl_defs.vh ysl_clock_gate.v ysl_reset_copy.v ysl_ram_1p.v ysl_retry_replay.v ysl_retry.v ysl_retry_formal.sv --top ysl_retry_formal
hierarchy -top ysl_retry_formal
proc
flatten
tcl ungate.tcl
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
