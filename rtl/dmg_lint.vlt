// =============================================================================
// dmg_lint.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds the parameters of both variants and of the testbench, so
// every build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/dmg_pkg.sv"
