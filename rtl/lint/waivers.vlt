// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// Assertions sample rst_n in disable iff, which is not a second reset style
lint_off -rule SYNCASYNCNET

// Derived-size functions take the whole configuration struct and read a field
lint_off -rule UNUSEDSIGNAL -file "*/cht_pkg.sv" -match "*function variable*cfg*"

// Package constants serve both builds and units not present in every build
lint_off -rule UNUSEDPARAM -file "*/cht_pkg.sv"

// The macro choice of the RAM wrapper applies to synthesis only
lint_off -rule UNUSEDPARAM -file "*/cht_ram_1rw.sv" -match "*PERIPHERY_BITS*"
