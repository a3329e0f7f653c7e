[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I. ysl_defs.vh ysl_clock_gate.v ysl_reset_copy.v ysl_vcbuf_credit_ram.v ysl_vcbuf_rxout.v ysl_vcbuf_rx.v ysl_vcbuf_credit_formal.sv --top ysl_vcbuf_credit_formal
hierarchy -top ysl_vcbuf_credit_formal
proc
flatten
cd ysl_vcbuf_credit_formal
tcl ungate.tcl
cd ..
prep -top ysl_vcbuf_credit_formal

[files]
rtl/ysl_defs.vh
rtl/lib/ysl_clock_gate.v
rtl/lib/ysl_reset_copy.v
rtl/ysl_vcbuf_rxout.v
rtl/ysl_vcbuf_rx.v
formal/ysl_vcbuf_credit_ram.v
formal/ungate.tcl
formal/ysl_vcbuf_credit_formal.sv
