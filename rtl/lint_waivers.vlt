`verilator_config
// Waivers, each with its reason

// Package constants describe the whole block and the register map, and each
// build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Field extractors take the whole code state and read one bit of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nd_pkg.sv" -match "*function variable*"
