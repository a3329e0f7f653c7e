`verilator_config

// The PDK SRAM models are read only to check the macro ports of the RAM
// wrappers. Their own code is not ours to lint.
lint_off -file "*/sg13g2_sram/*"
lint_off -rule MULTIDRIVEN -file "*/sg13g2_sram/*"
