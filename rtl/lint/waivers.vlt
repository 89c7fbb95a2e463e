`verilator_config
// Lint waivers, each with its reason.

// Package constants are shared by every unit and the testbench; each build uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
