`verilator_config

// Assertions read the reset in their disable iff clause, which Verilator reports as a synchronous
// use of the asynchronous reset; no logic path is involved
lint_off -rule SYNCASYNCNET

// The package holds the constants of every unit, so a unit linted alone uses only a subset
lint_off -rule UNUSEDPARAM -file "*/gk_pkg.sv"
