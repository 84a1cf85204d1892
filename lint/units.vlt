// ============================================================================
// units.vlt : Verilator waivers of the unit lint runs
// ============================================================================
`verilator_config

// A unit linted alone uses few of the package constants
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ino_pkg.sv"
