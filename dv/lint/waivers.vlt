`verilator_config

// The clock gate is a latch by design, and FLOPS is read only by the power
// measurement in the testbench.
lint_off -rule LATCH -file "*rtl/lib/ysl_clock_gate.v"
lint_off -rule UNUSEDPARAM -file "*rtl/lib/ysl_clock_gate.v" -match "*FLOPS*"

// ysl_crc8_scw takes the whole control word so that callers need not slice
// it, and uses bytes 1 and 2 only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/ysl_crc.vh" -match "*'word'*"
