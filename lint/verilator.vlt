`verilator_config
// Package constants serve only some builds and units
lint_off -rule UNUSEDPARAM -file "*/gft_pkg.sv"
// Assertions disable on the asynchronous reset that the flops use
lint_off -rule SYNCASYNCNET
// The macro stubs hold several modules in one file
lint_off -rule DECLFILENAME -file "*/gft_sram_macro_stubs.sv"
// The macro stubs have ports only
lint_off -rule UNUSEDSIGNAL -file "*/gft_sram_macro_stubs.sv"
lint_off -rule UNDRIVEN -file "*/gft_sram_macro_stubs.sv"
